// Equalizer flushed sample counts
module tce_eq_flush
  import tce_pkg::*;
  import tce_eq_pkg::*;
#(
    parameter tce_cfg_t CFG = tce_pkg::TCE_CFG
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // Only the users' ranges, the slot and the flags are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_cfg_t   [  NUM_CTX-1:0]               ctx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [  NUM_CTX-1:0]               ctx_flush,
    input  logic                                     accept_valid,
    input  ctx_t                                     accept_ctx,
    input  sym_t                                     accept_sym,
    input  sc_t                                      accept_num_sc,
    input  logic                                     carried_valid,
    input  ctx_t                                     carried_ctx,
    input  user_t                                    carried_owner,
    input  logic       [          2:0]               carried_count,
    input  logic                                     commit_valid,
    input  ctx_t                                     commit_ctx,
    input  sym_t                                     commit_sym,
    input  logic       [MAX_USERS-1:0][SAMPLE_W-1:0] commit_count,
    input  logic                                     end_valid,
    input  ctx_t                                     end_ctx,
    input  sym_t                                     end_sym,
    output logic       [  NUM_CTX-1:0]               busy,
    output logic                                     rec_valid,
    input  logic                                     rec_ready,
    output rec_event_t                               rec_event
);

  localparam int unsigned ANT_SHIFT = $clog2(CFG.num_antennas);
  localparam int unsigned SYMS = SYMS_PER_SLOT;
  localparam int unsigned OPEN_W = 20;
  localparam int unsigned ROW_W = MAX_USERS * SAMPLE_W;
  localparam int unsigned ROWS = NUM_CTX * (2 ** SYM_W);
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned SCAN_W = $clog2(SYMS + 1);
  localparam int unsigned SUM_W = SAMPLE_W + 2;

  typedef logic [SAMPLE_W-1:0] left_t;
  typedef logic [OPEN_W-1:0] open_t;
  typedef logic [ROW_ADDR_W-1:0] row_addr_t;
  typedef logic [SCAN_W-1:0] scan_t;

  // Every row of a symbol and owner is written once into one of three RAMs:
  // its received samples when the symbol is accepted, the aborted counts
  // when the scheduler commits them, and the lanes carried when its end
  // marker passes. The walk reads all three and finds what is left. A row
  // bit marks each RAM word as written since the context was cleared.
  logic       [  NUM_CTX-1:0][     SYMS-1:0] added_q;
  logic       [  NUM_CTX-1:0][     SYMS-1:0] committed_q;
  logic       [  NUM_CTX-1:0][     SYMS-1:0] folded_q;
  left_t      [  NUM_CTX-1:0][MAX_USERS-1:0] lane_q;
  left_t      [  NUM_CTX-1:0][MAX_USERS-1:0] lane_next;
  open_t      [  NUM_CTX-1:0][MAX_USERS-1:0] open_q;
  logic       [  NUM_CTX-1:0][     SYMS-1:0] pending_q;
  sym_t       [  NUM_CTX-1:0]                lowest;
  logic       [  NUM_CTX-1:0]                frozen;
  logic       [  NUM_CTX-1:0]                live;
  logic       [  NUM_CTX-1:0]                clear;
  logic                                      fold;
  logic       [    ROW_W-1:0]                added_row;
  logic       [    ROW_W-1:0]                committed_row;
  logic       [    ROW_W-1:0]                carried_row;

  // Walk of a flushed context, rows first, then one owner a cycle
  logic       [  NUM_CTX-1:0]                walk_q;
  logic                                      walking_q;
  ctx_t                                      walk_ctx_q;
  scan_t                                     scan_row_q;
  logic                                      scan_done_q;
  logic                                      check_q;
  sym_t                                      check_sym_q;
  logic       [MAX_USERS-1:0]                left_nonzero;
  logic       [MAX_USERS-1:0]                found_q;
  sym_t       [MAX_USERS-1:0]                first_q;
  user_t                                     user_q;
  logic                                      offer_q;
  rec_event_t                                offer_event_q;
  logic                                      step;
  logic                                      walk_done;

  // Owner search, one context a cycle
  logic                                      turn_q;
  ctx_t                                      search_ctx_q;
  ctx_t                                      own_ctx_q;
  logic       [MAX_USERS-1:0][MAX_USERS-1:0] precede_q;
  logic       [MAX_USERS-1:0][      PRB_W:0] start_q;
  logic       [MAX_USERS-1:0][      PRB_W:0] end_q;
  logic       [MAX_USERS-1:0]                valid_q;
  logic       [MAX_USERS-1:0][      PRB_W:0] own_first_q;
  logic       [MAX_USERS-1:0][      PRB_W:0] own_end_q;
  logic       [MAX_USERS-1:0]                own_valid_q;
  logic       [  NUM_CTX-1:0][MAX_USERS-1:0] owner_q;
  sc_t        [  NUM_CTX-1:0][MAX_USERS-1:0] first_sc_q;
  sc_t        [  NUM_CTX-1:0][MAX_USERS-1:0] stop_sc_q;
  left_t      [MAX_USERS-1:0]                accept_add;

  // Accepted symbol, one cycle behind the symbol event
  logic                                      accept_q;
  ctx_t                                      accept_ctx_q;
  sym_t                                      accept_sym_q;
  sc_t                                       accept_num_sc_q;
  logic       [MAX_USERS-1:0]                accept_in_range_q;
  logic                                      accept_nonzero;
  logic       [  NUM_CTX-1:0]                adding;

  // Find the owned subcarriers of every user in three register steps, for
  // the two contexts in turn. A context's users change only when it is
  // loaded, long before its first data symbol. Precedence is a total order,
  // so each pair of users is compared once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q       <= 1'b0;
      search_ctx_q <= '0;
      own_ctx_q    <= '0;
      precede_q    <= '0;
      start_q      <= '0;
      end_q        <= '0;
      valid_q      <= '0;
      own_first_q  <= '0;
      own_end_q    <= '0;
      own_valid_q  <= '0;
      owner_q      <= '0;
      first_sc_q   <= '0;
      stop_sc_q    <= '0;
    end else begin
      // Compare the users of one context
      turn_q       <= !turn_q;
      search_ctx_q <= ctx_t'(turn_q);
      for (int u = 0; u < MAX_USERS; u++) begin
        valid_q[u] <= ctx_cfg[turn_q].users[u].valid;
        start_q[u] <= {1'b0, ctx_cfg[turn_q].users[u].prb_start};
        end_q[u] <= {1'b0, ctx_cfg[turn_q].users[u].prb_start}
            + {1'b0, ctx_cfg[turn_q].users[u].prb_count};
        precede_q[u][u] <= 1'b0;
        for (int v = u + 1; v < MAX_USERS; v++) begin
          logic both;
          logic u_first;
          both = ctx_cfg[turn_q].users[u].valid && ctx_cfg[turn_q].users[v].valid;
          u_first = user_precedes(
            ctx_cfg[turn_q].users[u].prb_start,
            ctx_cfg[turn_q].users[u].prb_count,
            user_t'(u),
            ctx_cfg[turn_q].users[v].prb_start,
            ctx_cfg[turn_q].users[v].prb_count,
            user_t'(v)
          );
          precede_q[v][u] <= both && u_first;
          precede_q[u][v] <= both && !u_first;
        end
      end

      // Start of each user's owned range
      own_ctx_q <= search_ctx_q;
      for (int u = 0; u < MAX_USERS; u++) begin
        logic [MAX_USERS-1:0][PRB_W:0] bounds;
        for (int v = 0; v < MAX_USERS; v++) begin
          bounds[v] = precede_q[u][v] ? end_q[v] : start_q[u];
        end
        own_first_q[u] <= bound_max(bounds);
        own_end_q[u]   <= end_q[u];
        own_valid_q[u] <= valid_q[u];
      end

      // Keep the owned subcarriers of the context
      for (int u = 0; u < MAX_USERS; u++) begin
        owner_q[own_ctx_q][u] <= own_valid_q[u] && (own_first_q[u] < own_end_q[u]);
        first_sc_q[own_ctx_q][u] <= sc_t'(own_first_q[u]) * sc_t'(SC_PER_PRB);
        stop_sc_q[own_ctx_q][u] <= sc_t'(own_end_q[u]) * sc_t'(SC_PER_PRB);
      end
    end
  end

  // Register the accepted symbol ahead of the counts. It is added one cycle
  // late even if its context is flushed in that cycle, because it was live
  // when the event arrived.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q          <= 1'b0;
      accept_ctx_q      <= '0;
      accept_sym_q      <= '0;
      accept_num_sc_q   <= '0;
      accept_in_range_q <= '0;
    end else begin
      accept_q <= accept_valid && live[accept_ctx];
      if (accept_valid) begin
        accept_ctx_q    <= accept_ctx;
        accept_sym_q    <= accept_sym;
        accept_num_sc_q <= accept_num_sc;
        for (int u = 0; u < MAX_USERS; u++) begin
          accept_in_range_q[u] <= (accept_sym >= ctx_cfg[accept_ctx].users[u].sym_first)
              && (accept_sym <= ctx_cfg[accept_ctx].users[u].sym_last);
        end
      end
    end
  end

  // Received samples of each owner in the accepted symbol
  always_comb begin
    for (int u = 0; u < MAX_USERS; u++) begin
      sc_t first;
      sc_t stop;
      sc_t count;
      first = first_sc_q[accept_ctx_q][u];
      stop = (stop_sc_q[accept_ctx_q][u] < accept_num_sc_q) ? stop_sc_q[accept_ctx_q][u]
          : accept_num_sc_q;
      count = stop - first;
      accept_add[u] = '0;
      if (owner_q[accept_ctx_q][u] && accept_in_range_q[u] && (stop > first)) begin
        accept_add[u] = left_t'(count) << ANT_SHIFT;
      end
    end
  end

  assign accept_nonzero = accept_q && (accept_add != '0);

  // Lowest unfinished symbol of each context, the one the packers are on
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      lowest[c] = '0;
      for (int t = SYMS - 1; t >= 0; t--) begin
        if (pending_q[c][t]) begin
          lowest[c] = sym_t'(t);
        end
      end
      frozen[c] = ctx_flush[c] || walk_q[c];
      live[c] = ctx_cfg[c].valid && !frozen[c];
      adding[c] = accept_nonzero && (accept_ctx_q == ctx_t'(c));
      clear[c] = (walk_done && (walk_ctx_q == ctx_t'(c)))
          || (ctx_flush[c] && !walk_q[c] && !(ctx_cfg[c].valid && ((open_q[c] != '0) || adding[c])))
          || (!ctx_cfg[c].valid && !walk_q[c]);
    end
  end

  // Add the carried lanes of the lowest unfinished symbol
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int u = 0; u < MAX_USERS; u++) begin
        lane_next[c][u] = lane_q[c][u];
        if (carried_valid && (carried_ctx == ctx_t'(c)) && (carried_owner == user_t'(u))) begin
          lane_next[c][u] = lane_q[c][u] + (left_t'(carried_count) << ANT_SHIFT);
        end
      end
    end
  end

  assign fold = end_valid && live[end_ctx] && pending_q[end_ctx][end_sym];

  // Keep the symbol states, the lanes of the current symbol and the totals
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      added_q     <= '0;
      committed_q <= '0;
      folded_q    <= '0;
      pending_q   <= '0;
      lane_q      <= '0;
      open_q      <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (clear[c]) begin
          added_q[c]     <= '0;
          committed_q[c] <= '0;
          folded_q[c]    <= '0;
          pending_q[c]   <= '0;
          lane_q[c]      <= '0;
          open_q[c]      <= '0;
        end else begin
          if (live[c]) begin
            lane_q[c] <= (fold && (end_ctx == ctx_t'(c))) ? '0 : lane_next[c];
          end
          for (int u = 0; u < MAX_USERS; u++) begin
            open_q[c][u] <= open_q[c][u]
                + ((accept_q && (accept_ctx_q == ctx_t'(c))) ? open_t'(accept_add[u]) : '0)
                - ((live[c] && carried_valid && (carried_ctx == ctx_t'(c))
                    && (carried_owner == user_t'(u))) ? (open_t'(carried_count) << ANT_SHIFT) : '0)
                - ((live[c] && commit_valid && (commit_ctx == ctx_t'(c)))
                   ? open_t'(commit_count[u]) : '0);
          end
          for (int t = 0; t < SYMS; t++) begin
            if (accept_q && (accept_ctx_q == ctx_t'(c)) && (accept_sym_q == sym_t'(t))) begin
              added_q[c][t]     <= 1'b1;
              committed_q[c][t] <= 1'b0;
              folded_q[c][t]    <= 1'b0;
              pending_q[c][t]   <= 1'b1;
            end else if (live[c]) begin
              if (commit_valid && (commit_ctx == ctx_t'(c)) && (commit_sym == sym_t'(t))) begin
                committed_q[c][t] <= 1'b1;
              end
              if (fold && (end_ctx == ctx_t'(c)) && (end_sym == sym_t'(t))) begin
                folded_q[c][t]  <= 1'b1;
                pending_q[c][t] <= 1'b0;
              end
            end
          end
        end
      end
    end
  end

  // Symbol rows
  tce_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS)
  ) u_added (
      .clk    (clk),
      .wr_en  (accept_q),
      .wr_addr(row_addr_t'({accept_ctx_q, accept_sym_q})),
      .wr_data(accept_add),
      .rd_en  (walking_q && !scan_done_q),
      .rd_addr(row_addr_t'({walk_ctx_q, sym_t'(scan_row_q)})),
      .rd_data(added_row)
  );

  tce_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS)
  ) u_committed (
      .clk    (clk),
      .wr_en  (commit_valid && live[commit_ctx]),
      .wr_addr(row_addr_t'({commit_ctx, commit_sym})),
      .wr_data(commit_count),
      .rd_en  (walking_q && !scan_done_q),
      .rd_addr(row_addr_t'({walk_ctx_q, sym_t'(scan_row_q)})),
      .rd_data(committed_row)
  );

  tce_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS)
  ) u_carried (
      .clk    (clk),
      .wr_en  (fold),
      .wr_addr(row_addr_t'({end_ctx, end_sym})),
      .wr_data(lane_next[end_ctx]),
      .rd_en  (walking_q && !scan_done_q),
      .rd_addr(row_addr_t'({walk_ctx_q, sym_t'(scan_row_q)})),
      .rd_data(carried_row)
  );

  // Compare what each owner received in the checked row with what left it
  always_comb begin
    for (int u = 0; u < MAX_USERS; u++) begin
      logic [SUM_W-1:0] added;
      logic [SUM_W-1:0] taken;
      added = added_q[walk_ctx_q][check_sym_q] ? SUM_W'(added_row[u*SAMPLE_W+:SAMPLE_W]) : '0;
      taken = (committed_q[walk_ctx_q][check_sym_q]
               ? SUM_W'(committed_row[u*SAMPLE_W+:SAMPLE_W]) : '0)
          + (folded_q[walk_ctx_q][check_sym_q] ? SUM_W'(carried_row[u*SAMPLE_W+:SAMPLE_W]) : '0)
          + ((pending_q[walk_ctx_q][check_sym_q] && (lowest[walk_ctx_q] == check_sym_q))
             ? SUM_W'(lane_q[walk_ctx_q][u]) : '0);
      left_nonzero[u] = (added != taken);
    end
  end

  // Walk the flushed contexts one at a time. Read every symbol row of the
  // context to find each owner's lowest symbol with samples left, then offer
  // one record for each owner with samples left.
  assign step      = walking_q && scan_done_q && !check_q && (!offer_q || rec_ready);
  assign walk_done = step && (user_q == user_t'(MAX_USERS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q        <= '0;
      walking_q     <= 1'b0;
      walk_ctx_q    <= '0;
      scan_row_q    <= '0;
      scan_done_q   <= 1'b0;
      check_q       <= 1'b0;
      check_sym_q   <= '0;
      found_q       <= '0;
      first_q       <= '0;
      user_q        <= '0;
      offer_q       <= 1'b0;
      offer_event_q <= '0;
    end else begin
      // Start the walk of one flushed context
      if (!walking_q && (walk_q != '0)) begin
        walking_q  <= 1'b1;
        walk_ctx_q <= walk_q[0] ? ctx_t'(0) : ctx_t'(1);
      end

      // Read the symbol rows
      check_q <= walking_q && !scan_done_q;
      check_sym_q <= sym_t'(scan_row_q);
      if (walking_q && !scan_done_q) begin
        scan_row_q <= scan_row_q + scan_t'(1);
        if (scan_row_q == scan_t'(SYMS - 1)) begin
          scan_done_q <= 1'b1;
        end
      end

      // Note each owner's lowest symbol with samples left
      if (check_q) begin
        for (int u = 0; u < MAX_USERS; u++) begin
          if (left_nonzero[u] && !found_q[u]) begin
            found_q[u] <= 1'b1;
            first_q[u] <= check_sym_q;
          end
        end
      end

      // Offer the owners' records
      if (offer_q && rec_ready) begin
        offer_q <= 1'b0;
      end

      if (step) begin
        user_q <= user_q + user_t'(1);
        if (open_q[walk_ctx_q][user_q] != '0) begin
          offer_q <= 1'b1;
          offer_event_q <= '{
              code: REC_COUNT_FLUSHED,
              ctx: walk_ctx_q,
              slot: ctx_cfg[walk_ctx_q].slot,
              all_users: 1'b0,
              user: user_q,
              sym: first_q[user_q],
              count: 32'(open_q[walk_ctx_q][user_q])
          };
        end
        if (walk_done) begin
          walk_q[walk_ctx_q] <= 1'b0;
          walking_q          <= 1'b0;
          scan_row_q         <= '0;
          scan_done_q        <= 1'b0;
          found_q            <= '0;
          first_q            <= '0;
        end
      end

      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_flush[c] && ctx_cfg[c].valid && ((open_q[c] != '0) || adding[c])) begin
          walk_q[c] <= 1'b1;
        end
      end
    end
  end

  assign rec_valid = offer_q;
  assign rec_event = offer_event_q;

  always_comb begin
    busy = walk_q;
    if (offer_q) begin
      busy[offer_event_q.ctx] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Users table behind each context's owner state
  typedef logic [MAX_USERS-1:0][2*PRB_W:0] owner_users_t;

  owner_users_t [NUM_CTX-1:0]                users_now;
  owner_users_t                              search_users_q;
  owner_users_t                              own_users_q;
  owner_users_t [NUM_CTX-1:0]                taken_users_q;
  logic         [NUM_CTX-1:0]                taken;
  logic         [NUM_CTX-1:0]                taken_q;
  logic         [NUM_CTX-1:0][MAX_USERS-1:0] user_valid;
  run_bounds_t  [NUM_CTX-1:0]                user_start;
  run_bounds_t  [NUM_CTX-1:0]                user_finish;
  run_bounds_t  [NUM_CTX-1:0]                owned_first;
  run_bounds_t  [NUM_CTX-1:0]                owned_stop;
  logic         [NUM_CTX-1:0]                owners_checked_q;
  logic         [NUM_CTX-1:0]                owners_disjoint_q;
  logic         [NUM_CTX-1:0]                owners_cover_q;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int u = 0; u < MAX_USERS; u++) begin
        users_now[c][u] = {
          ctx_cfg[c].users[u].valid, ctx_cfg[c].users[u].prb_start, ctx_cfg[c].users[u].prb_count
        };
        user_valid[c][u] = ctx_cfg[c].users[u].valid;
        user_start[c][u] = 16'(ctx_cfg[c].users[u].prb_start) * 16'(SC_PER_PRB);
        user_finish[c][u] = (16'(ctx_cfg[c].users[u].prb_start)
            + 16'(ctx_cfg[c].users[u].prb_count)) * 16'(SC_PER_PRB);
        owned_first[c][u] = 16'(first_sc_q[c][u]);
        owned_stop[c][u] = 16'(stop_sc_q[c][u]);
      end
      taken[c] = (taken_users_q[c] == users_now[c]);
    end
  end

  // Follow the users table through the owner search, and check each owner
  // table once, in the cycle it has taken a new users table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_users_q    <= '0;
      own_users_q       <= '0;
      taken_users_q     <= '0;
      taken_q           <= '0;
      owners_checked_q  <= '0;
      owners_disjoint_q <= '0;
      owners_cover_q    <= '0;
    end else begin
      search_users_q <= users_now[turn_q];
      own_users_q <= search_users_q;
      taken_users_q[own_ctx_q] <= own_users_q;
      taken_q <= taken;
      owners_checked_q <= taken & ~taken_q;
      for (int c = 0; c < NUM_CTX; c++) begin
        if (taken[c] && !taken_q[c]) begin
          owners_disjoint_q[c] <= owned_disjoint(owner_q[c], owned_first[c], owned_stop[c]);
          owners_cover_q[c] <= owned_cover(
              user_valid[c],
              user_start[c],
              user_finish[c],
              owner_q[c],
              owned_first[c],
              owned_stop[c]
          );
        end
      end
    end
  end

  // Assertions
  owners_taken_before_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) accept_q |-> taken[accept_ctx_q]);

  rec_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_event
  ));

  walk_starts_at_user_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n) !walking_q |-> (user_q == '0));

  accept_before_commit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept_q && commit_valid |-> !((commit_ctx == accept_ctx_q) && (commit_sym == accept_sym_q)));

  accept_before_end_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept_q && fold |-> !((end_ctx == accept_ctx_q) && (end_sym == accept_sym_q)));

  end_at_lowest_a :
  assert property (@(posedge clk) disable iff (!rst_n) fold |-> (end_sym == lowest[end_ctx]));

  walk_ctx_frozen_a :
  assert property (@(posedge clk) disable iff (!rst_n) walking_q |-> walk_q[walk_ctx_q]);

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_owner_checks
    owners_disjoint_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      owners_checked_q[c] |-> owners_disjoint_q[c]);

    owners_cover_a :
    assert property (@(posedge clk) disable iff (!rst_n) owners_checked_q[c] |-> owners_cover_q[c]);
  end

  for (genvar u = 0; u < MAX_USERS; u++) begin : g_row_checks
    row_not_overdrawn_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      check_q && added_q[walk_ctx_q][check_sym_q] |->
        (SUM_W'(added_row[u*SAMPLE_W+:SAMPLE_W]) >=
         (committed_q[walk_ctx_q][check_sym_q] ? SUM_W'(committed_row[u*SAMPLE_W+:SAMPLE_W]) : '0)
         + (folded_q[walk_ctx_q][check_sym_q] ? SUM_W'(carried_row[u*SAMPLE_W+:SAMPLE_W]) : '0)));
  end
`endif

endmodule
