// Ingress slot binding and user tests
module tce_ingress_users
  import tce_pkg::*;
  import tce_ingress_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    // Only the binding, timer and user fields of a context are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_cfg_t   [  NUM_CTX-1:0]                                    ctx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [  NUM_CTX-1:0][     MAX_USERS-1:0]                user_abort,
    input  logic       [  NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] pilot_ready,
    input  logic                                                          tick,
    input  slot_t                                                         new_slot,
    // Only the context, slot and pilot mask of the binding are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_bind_t                                                    binding,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sym_t                                                          start_sym,
    input  logic       [MAX_USERS-1:0]                                    active_users,
    input  prb_t                                                          prb,
    output slot_bind_t                                                    new_bind,
    output beats_t                                                        new_expected,
    output logic                                                          next_loaded,
    output pidx_t                                                         start_pidx,
    output logic       [MAX_USERS-1:0]                                    late_users,
    output logic       [MAX_USERS-1:0]                                    sym_users,
    output logic                                                          in_alloc
);

  localparam int unsigned SYMS = SYMS_PER_SLOT;
  localparam int unsigned GROUPS = (CFG.num_antennas > GROUP_ANT) ? 2 : 1;

  ctx_t                        now_ctx;
  logic        [     SYMS-1:0] now_mask;
  user_range_t [MAX_USERS-1:0] ranges_q;
  user_range_t [MAX_USERS-1:0] now_ranges;

  // Bind the next slot at the tick
  always_comb begin
    new_bind = '0;
    new_bind.slot = new_slot;
    for (int ctx = NUM_CTX - 1; ctx >= 0; ctx--) begin
      if (ctx_cfg[ctx].valid && ctx_cfg[ctx].loaded && !ctx_cfg[ctx].slot_ended &&
          (ctx_cfg[ctx].slot == new_slot)) begin
        new_bind.has_job    = 1'b1;
        new_bind.ctx        = ctx_t'(ctx);
        new_bind.epoch      = ctx_cfg[ctx].epoch;
        new_bind.pilot_mask = ctx_cfg[ctx].pilot_mask;
      end
    end
  end

  assign now_ctx = tick ? new_bind.ctx : binding.ctx;
  assign now_mask = tick ? new_bind.pilot_mask : binding.pilot_mask;

  assign new_expected = beats_t'((GROUPS * SC_PER_PRB) * ctx_cfg[new_bind.ctx].carrier_prb);

  // Look ahead for a job of the following slot
  always_comb begin
    next_loaded = 1'b0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (ctx_cfg[ctx].valid && ctx_cfg[ctx].loaded &&
          (ctx_cfg[ctx].slot == (tick ? new_slot : binding.slot) + 1'b1)) begin
        next_loaded = 1'b1;
      end
    end
  end

  // Pilot index and late users of the symbol that starts
  always_comb begin
    logic [SYMS-1:0] below;
    below = (SYMS'(1) << start_sym) - SYMS'(1);
    start_pidx = pilots_before(now_mask & below);
    for (int index = 0; index < MAX_USERS; index++) begin
      late_users[index] = ctx_cfg[now_ctx].users[index].valid &&
          (ctx_cfg[now_ctx].users[index].sym_first <= start_sym) &&
          (start_sym <= ctx_cfg[now_ctx].users[index].sym_last) &&
          !user_abort[now_ctx][index] && !pilot_ready[now_ctx][start_pidx][index];
    end
  end

  // Copy the user ranges at the tick, so that a flushed context can be
  // released and loaded again while its slot is still arriving.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ranges_q <= '0;
    end else if (tick) begin
      for (int index = 0; index < MAX_USERS; index++) begin
        ranges_q[index].valid     <= new_bind.has_job && ctx_cfg[new_bind.ctx].users[index].valid;
        ranges_q[index].prb_start <= ctx_cfg[new_bind.ctx].users[index].prb_start;
        ranges_q[index].prb_count <= ctx_cfg[new_bind.ctx].users[index].prb_count;
        ranges_q[index].sym_first <= ctx_cfg[new_bind.ctx].users[index].sym_first;
        ranges_q[index].sym_last  <= ctx_cfg[new_bind.ctx].users[index].sym_last;
      end
    end
  end

  always_comb begin
    for (int index = 0; index < MAX_USERS; index++) begin
      if (tick) begin
        now_ranges[index].valid     = new_bind.has_job && ctx_cfg[new_bind.ctx].users[index].valid;
        now_ranges[index].prb_start = ctx_cfg[new_bind.ctx].users[index].prb_start;
        now_ranges[index].prb_count = ctx_cfg[new_bind.ctx].users[index].prb_count;
        now_ranges[index].sym_first = ctx_cfg[new_bind.ctx].users[index].sym_first;
        now_ranges[index].sym_last  = ctx_cfg[new_bind.ctx].users[index].sym_last;
      end else begin
        now_ranges[index] = ranges_q[index];
      end
    end
  end

  // Users active in the symbol that starts
  always_comb begin
    for (int index = 0; index < MAX_USERS; index++) begin
      sym_users[index] = now_ranges[index].valid && (now_ranges[index].sym_first <= start_sym) &&
          (start_sym <= now_ranges[index].sym_last);
    end
  end

  // Find whether the beat's PRB belongs to an active user
  always_comb begin
    in_alloc = 1'b0;
    for (int index = 0; index < MAX_USERS; index++) begin
      if (active_users[index] && (prb >= now_ranges[index].prb_start) &&
          ((prb - now_ranges[index].prb_start) < now_ranges[index].prb_count)) begin
        in_alloc = 1'b1;
      end
    end
  end

endmodule
