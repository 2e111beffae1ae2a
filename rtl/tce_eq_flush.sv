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

  typedef logic [SAMPLE_W-1:0] left_t;
  typedef logic [OPEN_W-1:0] open_t;
  typedef left_t [SYMS-1:0][MAX_USERS-1:0] table_t;

  // Samples of each accepted data symbol and owner not yet carried by a lane
  // or an aborted count, and their sum over the symbols. A symbol can end
  // before the scheduler commits its aborted counts, so its row stays open
  // until both have happened.
  table_t     [  NUM_CTX-1:0]                               left_q;
  open_t      [  NUM_CTX-1:0][MAX_USERS-1:0]                open_q;
  logic       [  NUM_CTX-1:0][     SYMS-1:0]                pending_q;
  sym_t       [  NUM_CTX-1:0]                               lowest;
  logic       [  NUM_CTX-1:0]                               frozen;

  // Walk of a flushed context, one owner a cycle
  logic       [  NUM_CTX-1:0]                               walk_q;
  ctx_t                                                     walk_ctx;
  user_t                                                    user_q;
  logic                                                     offer_q;
  rec_event_t                                               offer_event_q;
  logic                                                     step;
  logic                                                     walk_done;
  sym_t                                                     walk_first;

  logic       [  NUM_CTX-1:0][MAX_USERS-1:0][MAX_USERS-1:0] precede_q;
  logic       [  NUM_CTX-1:0][MAX_USERS-1:0][      PRB_W:0] start_q;
  logic       [  NUM_CTX-1:0][MAX_USERS-1:0][      PRB_W:0] end_q;
  logic       [  NUM_CTX-1:0][MAX_USERS-1:0][      PRB_W:0] own_first_q;
  logic       [  NUM_CTX-1:0][MAX_USERS-1:0]                valid_q;
  logic       [  NUM_CTX-1:0][MAX_USERS-1:0]                owner_q;
  left_t      [MAX_USERS-1:0]                               accept_add;
  logic                                                     carried_in_commit;
  left_t      [MAX_USERS-1:0]                               commit_next;
  left_t                                                    carried_next;

  // Find the owned PRBs of every user in two register steps. A context's
  // users change only when it is loaded, long before its first data symbol.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      precede_q   <= '0;
      start_q     <= '0;
      end_q       <= '0;
      own_first_q <= '0;
      valid_q     <= '0;
      owner_q     <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        for (int u = 0; u < MAX_USERS; u++) begin
          logic [MAX_USERS-1:0][PRB_W:0] bounds;
          logic [      PRB_W:0]          first;
          valid_q[c][u] <= ctx_cfg[c].users[u].valid;
          start_q[c][u] <= {1'b0, ctx_cfg[c].users[u].prb_start};
          end_q[c][u] <= {1'b0, ctx_cfg[c].users[u].prb_start} + {1'b0, ctx_cfg[c].users[u].prb_count};
          for (int v = 0; v < MAX_USERS; v++) begin
            precede_q[c][u][v] <= ctx_cfg[c].users[u].valid && ctx_cfg[c].users[v].valid && (v != u)
                && user_precedes(
                ctx_cfg[c].users[v].prb_start,
                ctx_cfg[c].users[v].prb_count,
                user_t'(v),
                ctx_cfg[c].users[u].prb_start,
                ctx_cfg[c].users[u].prb_count,
                user_t'(u)
            );
            bounds[v] = precede_q[c][u][v] ? end_q[c][v] : start_q[c][u];
          end
          first = bound_max(bounds);
          own_first_q[c][u] <= first;
          owner_q[c][u] <= valid_q[c][u] && (first < end_q[c][u]);
        end
      end
    end
  end

  // Received samples of each owner in an accepted symbol
  always_comb begin
    for (int u = 0; u < MAX_USERS; u++) begin
      sc_t first;
      sc_t stop;
      sc_t count;
      first = sc_t'(own_first_q[accept_ctx][u]) * sc_t'(SC_PER_PRB);
      stop = (sc_t'(ctx_cfg[accept_ctx].users[u].prb_start)
          + sc_t'(ctx_cfg[accept_ctx].users[u].prb_count)) * sc_t'(SC_PER_PRB);
      stop = (stop < accept_num_sc) ? stop : accept_num_sc;
      count = stop - first;
      accept_add[u] = '0;
      if (owner_q[accept_ctx][u] && (accept_sym >= ctx_cfg[accept_ctx].users[u].sym_first)
          && (accept_sym <= ctx_cfg[accept_ctx].users[u].sym_last) && (stop > first)) begin
        accept_add[u] = left_t'(count) << ANT_SHIFT;
      end
    end
  end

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
    end
  end

  // Subtract the commit and the carried lane from the entries they hit. Each
  // hits one row or entry a cycle, so the table is read here and shares one
  // subtractor per owner instead of one per entry.
  always_comb begin
    left_t carried_lane;
    carried_lane = left_t'(carried_count) << ANT_SHIFT;
    carried_in_commit = carried_valid && commit_valid && (carried_ctx == commit_ctx)
        && (lowest[carried_ctx] == commit_sym);
    for (int u = 0; u < MAX_USERS; u++) begin
      commit_next[u] = left_q[commit_ctx][commit_sym][u] - commit_count[u]
          - ((carried_in_commit && (carried_owner == user_t'(u))) ? carried_lane : '0);
    end
    carried_next = left_q[carried_ctx][lowest[carried_ctx]][carried_owner] - carried_lane;
  end

  // Keep the open counts of each symbol and owner. Carried lanes belong to the
  // lowest unfinished symbol because the packers finish symbols in order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q    <= '0;
      open_q    <= '0;
      pending_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (walk_done && (walk_ctx == ctx_t'(c))) begin
          left_q[c]    <= '0;
          open_q[c]    <= '0;
          pending_q[c] <= '0;
        end else if (ctx_flush[c]) begin
          pending_q[c] <= '0;
        end else if (!ctx_cfg[c].valid && !walk_q[c]) begin
          left_q[c]    <= '0;
          open_q[c]    <= '0;
          pending_q[c] <= '0;
        end else if (!frozen[c]) begin
          for (int u = 0; u < MAX_USERS; u++) begin
            open_q[c][u] <= open_q[c][u]
                + ((accept_valid && (accept_ctx == ctx_t'(c))) ? open_t'(accept_add[u]) : '0)
                - ((carried_valid && (carried_ctx == ctx_t'(c)) && (carried_owner == user_t'(u)))
                   ? (open_t'(carried_count) << ANT_SHIFT) : '0)
                - ((commit_valid && (commit_ctx == ctx_t'(c))) ? open_t'(commit_count[u]) : '0);
          end
          for (int t = 0; t < SYMS; t++) begin
            for (int u = 0; u < MAX_USERS; u++) begin
              logic hit_accept;
              logic hit_carried;
              logic hit_commit;
              hit_accept = accept_valid && (accept_ctx == ctx_t'(c)) && (accept_sym == sym_t'(t));
              hit_carried = carried_valid && (carried_ctx == ctx_t'(c)) && (lowest[c] == sym_t'(t))
                  && (carried_owner == user_t'(u));
              hit_commit = commit_valid && (commit_ctx == ctx_t'(c)) && (commit_sym == sym_t'(t));
              if (hit_accept) begin
                left_q[c][t][u] <= accept_add[u];
              end else if (hit_commit) begin
                left_q[c][t][u] <= commit_next[u];
              end else if (hit_carried) begin
                left_q[c][t][u] <= carried_next;
              end
            end
            if (accept_valid && (accept_ctx == ctx_t'(c)) && (accept_sym == sym_t'(t))) begin
              pending_q[c][t] <= 1'b1;
            end else if (end_valid && (end_ctx == ctx_t'(c)) && (end_sym == sym_t'(t))) begin
              pending_q[c][t] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Walk the flushed context owner by owner and offer one record for each
  // owner with samples left, under its lowest such symbol
  assign walk_ctx  = walk_q[0] ? ctx_t'(0) : ctx_t'(1);
  assign step      = (walk_q != '0) && !offer_q;
  assign walk_done = step && (user_q == user_t'(MAX_USERS - 1));

  always_comb begin
    walk_first = '0;
    for (int t = SYMS - 1; t >= 0; t--) begin
      if (left_q[walk_ctx][t][user_q] != '0) begin
        walk_first = sym_t'(t);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q        <= '0;
      user_q        <= '0;
      offer_q       <= 1'b0;
      offer_event_q <= '0;
    end else begin
      if (offer_q && rec_ready) begin
        offer_q <= 1'b0;
      end

      if (step) begin
        user_q <= user_q + user_t'(1);
        if (open_q[walk_ctx][user_q] != '0) begin
          offer_q <= 1'b1;
          offer_event_q <= '{
              code: REC_COUNT_FLUSHED,
              ctx: walk_ctx,
              slot: ctx_cfg[walk_ctx].slot,
              all_users: 1'b0,
              user: user_q,
              sym: walk_first,
              count: 32'(open_q[walk_ctx][user_q])
          };
        end
        if (walk_done) begin
          walk_q[walk_ctx] <= 1'b0;
        end
      end

      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_flush[c] && ctx_cfg[c].valid && (open_q[c] != '0)) begin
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
  // Assertions
  rec_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_event
  ));

  walk_starts_at_user_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n) (walk_q == '0) |-> (user_q == '0));

  carried_has_row_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    carried_valid && !frozen[carried_ctx] |->
      (left_q[carried_ctx][lowest[carried_ctx]][carried_owner] >=
       (left_t'(carried_count) << ANT_SHIFT)));

  for (genvar u = 0; u < MAX_USERS; u++) begin : g_commit_checks
    commit_within_row_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && !frozen[commit_ctx] |->
        (left_q[commit_ctx][commit_sym][u] >= commit_count[u]));
  end

  function automatic open_t row_sum(table_t counts, user_t user);
    open_t sum;
    sum = '0;
    for (int t = 0; t < SYMS; t++) begin
      sum = sum + open_t'(counts[t][user]);
    end
    return sum;
  endfunction

  walk_counts_agree_a :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> (row_sum(
      left_q[walk_ctx], user_q
  ) == open_q[walk_ctx][user_q]));
`endif

endmodule
