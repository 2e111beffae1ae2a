// Solver engine: eight candidate threads taking turns on four complex lanes
module tce_solve_engine
  import tce_pkg::*;
  import tce_solve_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  slot_idx_t               start_slot,
    input  thread_ctx_t             start_ctx,
    input  logic                    in_we,
    input  slot_idx_t               in_slot,
    input  logic        [      3:0] in_entry,
    input  in_word_t                in_word,
    output logic        [SLOTS-1:0] free,
    output logic                    res_valid,
    input  logic                    res_ready,
    output res_word_t               res
);

  // Keep every instance a class of its own in Verilator
  /* verilator no_inline_module */

  localparam int unsigned NA = CFG.num_antennas;
  localparam int unsigned A_AW = $clog2(SLOTS * A_WORDS);
  localparam int unsigned B_AW = $clog2(SLOTS * B_WORDS);
  localparam int unsigned W_AW = $clog2(SLOTS * W_WORDS);
  localparam int unsigned RES_DEPTH = 4;
  localparam int unsigned RES_CNT_W = $clog2(RES_DEPTH + 1);
  localparam int unsigned PIPE = 7;

  localparam int unsigned RSQ_DONE = 10;
  localparam int unsigned ALU_POS = (SLOTS - PIPE) % SLOTS;
  localparam int unsigned RSQ_POS = (2 * SLOTS - RSQ_DONE) % SLOTS;

  // The thread contexts form a ring that turns once a cycle, with the slot in
  // turn at position 0. Each write then lands at a fixed position, except
  // the start of a thread.
  typedef struct packed {
    logic [MAX_ANT-1:0][REC_W-1:0]  recip;
    logic [MAX_ANT-1:0][HALF_W-1:0] half;
  } slot_rsq_t;

  thread_ctx_t                 ctx_ring_q [SLOTS];
  thread_ctx_t                 ctx_next   [SLOTS];
  slot_rsq_t                   rsq_ring_q [SLOTS];
  slot_rsq_t                   rsq_next   [SLOTS];
  slot_idx_t                   turn_q;
  logic        [    REC_W-1:0] recip1_q;
  logic        [   HALF_W-1:0] half1_q;

  // --------------------------------------------------------------------------
  // Turn: the operation of the slot in turn and its reads
  // --------------------------------------------------------------------------
  thread_ctx_t                 ctx0;
  // Only the position fields of the next context are taken
  /* verilator lint_off UNUSEDSIGNAL */
  thread_ctx_t                 next0;
  /* verilator lint_on UNUSEDSIGNAL */
  op_e                         op0;
  logic                        first0;
  logic                        last0;
  logic                        issue0;
  logic                        stall0;
  logic                        produces0;
  logic        [  RES_CNT_W:0] reserved_q;
  logic        [RES_CNT_W-1:0] res_count;

  assign ctx0 = ctx_ring_q[0];

  tce_solve_prog #(
      .NA(NA)
  ) u_prog (
      .ctx  (ctx0),
      .op   (op0),
      .first(first0),
      .last (last0),
      .next (next0)
  );

  // Hold a result-producing operation while the result queue could overflow
  assign produces0 = (op0 == OP_RNDW) || (op0 == OP_NV) || (op0 == OP_FAIL);
  assign stall0 = produces0 && (32'(reserved_q) + 32'(res_count) >= RES_DEPTH);
  assign issue0 = ctx0.active && (op0 != OP_NOP) && !stall0;

  logic [A_AW-1:0] a_rd_addr;
  logic [B_AW-1:0] b_rd_addr;
  logic [W_AW-1:0] w_rd_addr;
  logic [SLOT_IDX_W+3:0] in_rd_addr;

  // Read words of the operation in turn, one case for each RAM
  always_comb begin
    int a_idx;
    int b_idx;
    int w_idx;
    int j;
    int k;
    j = int'(ctx0.j);
    k = int'(ctx0.k);

    unique case (op0)
      OP_CHOL, OP_INV: a_idx = A_LX + k;
      OP_DOTG: a_idx = A_AN + k;
      OP_Z, OP_ZMRC: a_idx = A_AN + j;
      OP_V: a_idx = A_ZN + k;
      OP_U: a_idx = A_VN + k;
      default: a_idx = A_PN;
    endcase

    unique case (op0)
      OP_INV: b_idx = (ctx0.fac ? B_KM : B_KR) + k;
      OP_DOTA, OP_Z: b_idx = B_KR + k;
      OP_DOTG: b_idx = B_AN + j;
      OP_V, OP_SQ: b_idx = B_KM + j;
      OP_U: b_idx = B_KM + k;
      default: b_idx = B_KR;
    endcase

    unique case (op0)
      OP_BASE: w_idx = W_GRAM;
      OP_CHOL: w_idx = (first0 && ctx0.fac) ? W_GRAM + j : W_SUM;
      OP_DOTG: w_idx = W_GRAM + j;
      OP_DOTA, OP_Z, OP_V, OP_U, OP_RNDA, OP_RNDZ, OP_RNDV, OP_RNDW: w_idx = W_ROW + j;
      default: w_idx = W_SUM;
    endcase

    // Covariance column j for a factor of Rn, channel row j otherwise
    in_rd_addr = {turn_q, (op0 == OP_BASE || op0 == OP_CHOL) ? 1'b0 : 1'b1, ctx0.j};

    a_rd_addr  = A_AW'(int'(turn_q) * A_WORDS + a_idx);
    b_rd_addr  = B_AW'(int'(turn_q) * B_WORDS + b_idx);
    w_rd_addr  = W_AW'(int'(turn_q) * W_WORDS + w_idx);
  end

  // --------------------------------------------------------------------------
  // Memories
  // --------------------------------------------------------------------------
  logic                 a_we;
  logic                 b_we;
  logic                 lo_we;
  logic                 hi_we;
  logic      [A_AW-1:0] a_wr_addr;
  logic      [B_AW-1:0] b_wr_addr;
  logic      [W_AW-1:0] w_wr_addr;
  mword_t               a_rd;
  mword_t               b_rd;
  mword_t               b_wr_data;
  rhalf_t               lo_rd;
  rhalf_t               hi_rd;
  in_word_t             in_rd;

  logic                 alu_valid;
  op_e                  alu_op;
  slot_idx_t            alu_slot;
  // Only the result fields of the context come back from the datapath
  /* verilator lint_off UNUSEDSIGNAL */
  pipe_ctx_t            alu_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  exp_wr_t              alu_exp;
  logic                 alu_lo_we;
  logic                 alu_hi_we;
  rhalf_t               alu_lo;
  rhalf_t               alu_hi;
  mword_t               alu_word;
  logic                 alu_fail;
  logic                 alu_res;
  res_word_t            alu_res_word;

  tce_ram_1r1w #(
      .WIDTH($bits(mword_t)),
      .DEPTH(SLOTS * A_WORDS)
  ) u_ram_a (
      .clk    (clk),
      .wr_en  (a_we),
      .wr_addr(a_wr_addr),
      .wr_data(alu_word),
      .rd_en  (issue0),
      .rd_addr(a_rd_addr),
      .rd_data(a_rd)
  );

  tce_ram_1r1w #(
      .WIDTH($bits(mword_t)),
      .DEPTH(SLOTS * B_WORDS)
  ) u_ram_b (
      .clk    (clk),
      .wr_en  (b_we),
      .wr_addr(b_wr_addr),
      .wr_data(b_wr_data),
      .rd_en  (issue0),
      .rd_addr(b_rd_addr),
      .rd_data(b_rd)
  );

  tce_ram_1r1w #(
      .WIDTH($bits(rhalf_t)),
      .DEPTH(SLOTS * W_WORDS)
  ) u_ram_lo (
      .clk    (clk),
      .wr_en  (lo_we),
      .wr_addr(w_wr_addr),
      .wr_data(alu_lo),
      .rd_en  (issue0),
      .rd_addr(w_rd_addr),
      .rd_data(lo_rd)
  );

  tce_ram_1r1w #(
      .WIDTH($bits(rhalf_t)),
      .DEPTH(SLOTS * W_WORDS)
  ) u_ram_hi (
      .clk    (clk),
      .wr_en  (hi_we),
      .wr_addr(w_wr_addr),
      .wr_data(alu_hi),
      .rd_en  (issue0),
      .rd_addr(w_rd_addr),
      .rd_data(hi_rd)
  );

  tce_ram_1r1w #(
      .WIDTH($bits(in_word_t)),
      .DEPTH(SLOTS * IN_WORDS)
  ) u_ram_in (
      .clk    (clk),
      .wr_en  (in_we),
      .wr_addr({in_slot, in_entry}),
      .wr_data(in_word),
      .rd_en  (issue0),
      .rd_addr(in_rd_addr),
      .rd_data(in_rd)
  );

  // --------------------------------------------------------------------------
  // Datapath
  // --------------------------------------------------------------------------
  logic        valid1_q;
  op_e         op1_q;
  logic        first1_q;
  logic        last1_q;
  slot_idx_t   slot1_q;
  thread_ctx_t ctx1_q;

  always_ff @(posedge clk) begin
    op1_q    <= issue0 ? op0 : OP_NOP;
    first1_q <= first0;
    last1_q  <= last0;
    slot1_q  <= turn_q;
    ctx1_q   <= ctx0;
    recip1_q <= rsq_ring_q[0].recip[ctx0.j];
    half1_q  <= rsq_ring_q[0].half[ctx0.j];
  end

  // Add the step exponents of the factor in turn here, because the operand
  // stage chains their sums into its range maxima and alignment shifts
  sexp_t [MAX_ANT-1:0] step_exp1_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < MAX_ANT; i++) begin
      step_exp1_q[i] <= ctx0.el[i] + (ctx0.fac ? ctx0.ekm[i%MAX_LAYERS] : ctx0.ekr[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid1_q <= 1'b0;
    else valid1_q <= issue0;
  end

  logic                  rsq_start;
  logic      [RAW_W-1:0] rsq_pivot;
  slot_idx_t             rsq_slot;
  logic      [      2:0] rsq_index;

  tce_solve_alu #(
      .CFG(CFG)
  ) u_alu (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid1_q),
      .in_op       (op1_q),
      .in_first    (first1_q),
      .in_last     (last1_q),
      .in_slot     (slot1_q),
      .in_ctx      (ctx1_q),
      .in_a        (a_rd),
      .in_b        (b_rd),
      .in_lo       (lo_rd),
      .in_hi       (hi_rd),
      .in_thread   (in_rd),
      .in_recip    (recip1_q),
      .in_half     (half1_q),
      .in_step_exp (step_exp1_q),
      .rsq_start   (rsq_start),
      .rsq_pivot   (rsq_pivot),
      .rsq_slot    (rsq_slot),
      .rsq_index   (rsq_index),
      .out_valid   (alu_valid),
      .out_op      (alu_op),
      .out_slot    (alu_slot),
      .out_ctx     (alu_ctx),
      .out_exp     (alu_exp),
      .out_lo_we   (alu_lo_we),
      .out_hi_we   (alu_hi_we),
      .out_lo      (alu_lo),
      .out_hi      (alu_hi),
      .out_word    (alu_word),
      .out_fail    (alu_fail),
      .out_res     (alu_res),
      .out_res_word(alu_res_word)
  );

  // Reciprocal square roots of the pivots
  typedef struct packed {
    slot_idx_t  slot;
    logic [2:0] index;
  } rsq_tag_t;

  logic                  rsq_done;
  rsq_tag_t              rsq_done_tag;
  logic     [ REC_W-1:0] rsq_recip;
  logic     [HALF_W-1:0] rsq_half;

  tce_solve_rsq #(
      .tag_t(rsq_tag_t)
  ) u_rsq (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (rsq_start),
      .start_tag('{slot: rsq_slot, index: rsq_index}),
      .pivot    (rsq_pivot),
      .done     (rsq_done),
      .done_tag (rsq_done_tag),
      .recip    (rsq_recip),
      .half_exp (rsq_half)
  );


  // --------------------------------------------------------------------------
  // Write-back
  // --------------------------------------------------------------------------
  always_comb begin
    int j;
    int a_idx;
    int b_idx;
    int w_idx;
    j = int'(alu_ctx.j);
    a_we = 1'b0;
    b_we = 1'b0;
    a_idx = A_PN;
    b_idx = B_KR;
    w_idx = W_SUM;
    b_wr_data = alu_word;
    unique case (alu_op)
      OP_PIVOT: a_we = 1'b1;
      OP_SCALE: begin
        a_we  = 1'b1;
        a_idx = A_LX + j;
      end
      OP_ROWFIN: begin
        b_we  = 1'b1;
        b_idx = (alu_ctx.fac ? B_KM : B_KR) + j;
      end
      OP_RNDA: begin
        a_we  = 1'b1;
        b_we  = 1'b1;
        a_idx = A_AN + j;
        b_idx = B_AN + j;
      end
      OP_RNDZ: begin
        a_we  = 1'b1;
        a_idx = A_ZN + j;
      end
      OP_RNDV: begin
        a_we  = 1'b1;
        a_idx = A_VN + j;
      end
      OP_DOTA, OP_AMRC, OP_Z, OP_ZMRC, OP_V, OP_U: w_idx = W_ROW + j;
      OP_DOTG: w_idx = W_GRAM + j;
      default: ;
    endcase
    a_we = a_we && alu_valid;
    b_we = b_we && alu_valid;
    lo_we = alu_lo_we && alu_valid;
    hi_we = alu_hi_we && alu_valid;
    a_wr_addr = A_AW'(int'(alu_slot) * A_WORDS + a_idx);
    b_wr_addr = B_AW'(int'(alu_slot) * B_WORDS + b_idx);
    w_wr_addr = W_AW'(int'(alu_slot) * W_WORDS + w_idx);
  end

  // Results to the segment table
  logic res_in_ready;

  tce_fifo #(
      .T    (res_word_t),
      .DEPTH(RES_DEPTH)
  ) u_res_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (alu_valid && alu_res),
      .in_ready (res_in_ready),
      .in_data  (alu_res_word),
      .out_valid(res_valid),
      .out_ready(res_ready),
      .out_data (res),
      .count    (res_count)
  );

  // --------------------------------------------------------------------------
  // Thread contexts
  // --------------------------------------------------------------------------
  always_comb begin
    logic [SLOT_IDX_W-1:0] start_pos;
    start_pos = start_slot - turn_q;
    for (int p = 0; p < SLOTS; p++) begin
      ctx_next[p] = ctx_ring_q[p];
      rsq_next[p] = rsq_ring_q[p];
    end

    // Advance the thread in turn
    if (issue0) begin
      ctx_next[0].phase = next0.phase;
      ctx_next[0].fac   = next0.fac;
      ctx_next[0].step  = next0.step;
      ctx_next[0].j     = next0.j;
      ctx_next[0].k     = next0.k;
      ctx_next[0].h     = next0.h;
    end

    // Take the results of the operation leaving the datapath
    if (alu_valid) begin
      ctx_next[ALU_POS].active = alu_ctx.active;
      ctx_next[ALU_POS].dead   = alu_ctx.dead;
      ctx_next[ALU_POS].fail   = alu_ctx.fail;
      ctx_next[ALU_POS].sat    = alu_ctx.sat;
      ctx_next[ALU_POS].ex     = alu_ctx.ex;
      ctx_next[ALU_POS].ew     = alu_ctx.ew;
      ctx_next[ALU_POS].smax   = alu_ctx.smax;
      ctx_next[ALU_POS].snz    = alu_ctx.snz;
      ctx_next[ALU_POS].sp     = alu_ctx.sp;
      ctx_next[ALU_POS].diag   = alu_ctx.diag;
      ctx_next[ALU_POS].bg     = alu_ctx.bg;

      // Write the exponent of an operation to its own entry
      for (int e = 0; e < MAX_ANT; e++) begin
        if (alu_ctx.j == 3'(e)) begin
          if (alu_exp.el) ctx_next[ALU_POS].el[e] = alu_exp.value;
          if (alu_exp.ek && !alu_ctx.fac) ctx_next[ALU_POS].ekr[e] = alu_exp.value;
          if (alu_exp.ek && alu_ctx.fac && e < MAX_LAYERS) begin
            ctx_next[ALU_POS].ekm[e%MAX_LAYERS] = alu_exp.value;
          end
        end
        // Keep the column exponents of An in the upper entries of el
        if (alu_exp.ea && e >= EA_ENTRY && alu_ctx.j == 3'(e - EA_ENTRY)) begin
          ctx_next[ALU_POS].el[e] = alu_exp.value;
        end
      end
      if (alu_exp.ez) ctx_next[ALU_POS].ez = alu_exp.value;
      if (alu_exp.ev) ctx_next[ALU_POS].ev = alu_exp.value;
    end

    // Keep the reciprocal square root of a pivot
    for (int e = 0; e < MAX_ANT; e++) begin
      if (rsq_done && rsq_done_tag.index == 3'(e)) begin
        rsq_next[RSQ_POS].recip[e] = rsq_recip;
        rsq_next[RSQ_POS].half[e]  = rsq_half;
      end
    end

    // Start a thread in a free slot
    for (int p = 0; p < SLOTS; p++) begin
      if (start && start_pos == SLOT_IDX_W'(p)) ctx_next[p] = start_ctx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= '0;
      reserved_q <= '0;
      for (int p = 0; p < SLOTS; p++) ctx_ring_q[p] <= '0;
    end else begin
      turn_q <= turn_q + slot_idx_t'(1);
      reserved_q <= reserved_q + ((issue0 && produces0) ? 1 : 0) - ((alu_valid && alu_res) ? 1 : 0);
      for (int p = 0; p < SLOTS; p++) ctx_ring_q[p] <= ctx_next[(p+1)%SLOTS];
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < SLOTS; p++) rsq_ring_q[p] <= rsq_next[(p+1)%SLOTS];
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) free[s] = !ctx_ring_q[SLOT_IDX_W'(s)-turn_q].active;
  end

`ifndef SYNTHESIS
  start_free_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> !ctx_ring_q[start_slot-turn_q].active);

  result_position_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    alu_valid |-> alu_slot == turn_q + slot_idx_t'(ALU_POS));

  rsq_position_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsq_done |-> rsq_done_tag.slot == turn_q + slot_idx_t'(RSQ_POS));

  start_out_of_pipe_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> !(alu_valid && alu_slot == start_slot));

  result_queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) alu_valid && alu_res |-> res_in_ready);

  reserve_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reserved_q) <= RES_DEPTH);

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fail;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_fail = alu_fail ^ PIPE[0];
`endif

endmodule
