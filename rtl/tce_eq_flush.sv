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
  localparam int unsigned OPEN_W = 20;

  typedef logic [OPEN_W-1:0] open_t;

  // Samples of accepted data symbols not yet carried by a lane or a record
  open_t [  NUM_CTX-1:0][    MAX_USERS-1:0]                open_q;
  logic  [  NUM_CTX-1:0][SYMS_PER_SLOT-1:0]                pending_q;

  // Snapshots taken at a flush, sent one context at a time
  logic  [  NUM_CTX-1:0]                                   walk_q;
  open_t [  NUM_CTX-1:0][    MAX_USERS-1:0]                snap_q;
  slot_t [  NUM_CTX-1:0]                                   snap_slot_q;
  sym_t  [  NUM_CTX-1:0]                                   snap_sym_q;
  ctx_t                                                    walk_ctx;
  user_t                                                   user_q;

  logic  [  NUM_CTX-1:0][    MAX_USERS-1:0][MAX_USERS-1:0] precede_q;
  logic  [  NUM_CTX-1:0][    MAX_USERS-1:0][      PRB_W:0] start_q;
  logic  [  NUM_CTX-1:0][    MAX_USERS-1:0][      PRB_W:0] end_q;
  logic  [  NUM_CTX-1:0][    MAX_USERS-1:0][      PRB_W:0] own_first_q;
  logic  [  NUM_CTX-1:0][    MAX_USERS-1:0]                valid_q;
  logic  [  NUM_CTX-1:0][    MAX_USERS-1:0]                owner_q;
  open_t [MAX_USERS-1:0]                                   accept_add;
  sym_t  [  NUM_CTX-1:0]                                   lowest;
  logic                                                    step;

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
        accept_add[u] = open_t'(count) << ANT_SHIFT;
      end
    end
  end

  // Keep the open counts and the unfinished symbols of each context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q    <= '0;
      pending_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_flush[c] || !ctx_cfg[c].valid) begin
          open_q[c]    <= '0;
          pending_q[c] <= '0;
        end else begin
          for (int u = 0; u < MAX_USERS; u++) begin
            open_q[c][u] <= open_q[c][u]
                + ((accept_valid && (accept_ctx == ctx_t'(c))) ? accept_add[u] : '0)
                - ((carried_valid && (carried_ctx == ctx_t'(c)) && (carried_owner == user_t'(u)))
                   ? (open_t'(carried_count) << ANT_SHIFT) : '0)
                - ((commit_valid && (commit_ctx == ctx_t'(c))) ? open_t'(commit_count[u]) : '0);
          end
          for (int t = 0; t < SYMS_PER_SLOT; t++) begin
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

  // Lowest unfinished symbol of each context
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      lowest[c] = '0;
      for (int t = SYMS_PER_SLOT - 1; t >= 0; t--) begin
        if (pending_q[c][t]) begin
          lowest[c] = sym_t'(t);
        end
      end
    end
  end

  // Take a snapshot at the flush and walk its owners
  assign walk_ctx = walk_q[0] ? ctx_t'(0) : ctx_t'(1);
  assign step     = (walk_q != '0) && (!rec_valid || rec_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q      <= '0;
      snap_q      <= '0;
      snap_slot_q <= '0;
      snap_sym_q  <= '0;
      user_q      <= '0;
    end else begin
      if (step) begin
        user_q <= user_q + user_t'(1);
        if (user_q == user_t'(MAX_USERS - 1)) begin
          walk_q[walk_ctx] <= 1'b0;
        end
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_flush[c] && ctx_cfg[c].valid && (open_q[c] != '0)) begin
          walk_q[c]      <= 1'b1;
          snap_q[c]      <= open_q[c];
          snap_slot_q[c] <= ctx_cfg[c].slot;
          snap_sym_q[c]  <= lowest[c];
        end
      end
    end
  end

  assign rec_valid           = (walk_q != '0) && (snap_q[walk_ctx][user_q] != '0);
  assign rec_event.code      = REC_COUNT_FLUSHED;
  assign rec_event.ctx       = walk_ctx;
  assign rec_event.slot      = snap_slot_q[walk_ctx];
  assign rec_event.all_users = 1'b0;
  assign rec_event.user      = user_q;
  assign rec_event.sym       = snap_sym_q[walk_ctx];
  assign rec_event.count     = 32'(snap_q[walk_ctx][user_q]);
  assign busy                = walk_q;

`ifndef SYNTHESIS
  // Assertions
  rec_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_event
  ));

  snapshot_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_flush[0] && (open_q[0] != '0) |-> !walk_q[0]);

  walk_starts_at_user_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n) (walk_q == '0) |-> (user_q == '0));
`endif

endmodule
