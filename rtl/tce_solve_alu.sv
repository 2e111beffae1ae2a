// Solver engine datapath, from the operands to the written results
module tce_solve_alu
  import tce_pkg::*;
  import tce_solve_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Operation and its operands, one cycle after the turn
    input  logic                      in_valid,
    input  op_e                       in_op,
    input  logic                      in_first,
    input  logic                      in_last,
    input  slot_idx_t                 in_slot,
    input  thread_ctx_t               in_ctx,
    input  mword_t                    in_a,
    input  mword_t                    in_b,
    input  rhalf_t                    in_lo,
    input  rhalf_t                    in_hi,
    input  in_word_t                  in_thread,
    input  logic        [  REC_W-1:0] in_recip,
    input  logic        [ HALF_W-1:0] in_half,
    input  sexp_t       [MAX_ANT-1:0] in_step_exp,
    // Pivot to the reciprocal square root
    output logic                      rsq_start,
    output logic        [  RAW_W-1:0] rsq_pivot,
    output slot_idx_t                 rsq_slot,
    output logic        [        2:0] rsq_index,
    // Results, seven cycles after the turn
    output logic                      out_valid,
    output op_e                       out_op,
    output slot_idx_t                 out_slot,
    output pipe_ctx_t                 out_ctx,
    output exp_wr_t                   out_exp,
    output logic                      out_lo_we,
    output logic                      out_hi_we,
    output rhalf_t                    out_lo,
    output rhalf_t                    out_hi,
    output mword_t                    out_word,
    output logic                      out_fail,
    output logic                      out_res,
    output res_word_t                 out_res_word
);

  alu_ctl_t c2;
  alu_ctl_t c4;
  alu_ctl_t c6;
  opnd_t d2;
  late_t d4;
  late_t d6;
  logic [7:2] valid_q;
  real_t [REALS-1:0] ma4;
  real_t [REALS-1:0] mb4;
  craw_t [MAX_ANT-1:0] r6;
  logic [BASE_W-1:0] diag6;

  // Track the valid of each stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[6:2], in_valid};
  end

  // Select the operands
  tce_solve_operand #(
      .CFG(CFG)
  ) u_operand (
      .clk        (clk),
      .in_op      (in_op),
      .in_first   (in_first),
      .in_last    (in_last),
      .in_slot    (in_slot),
      .in_ctx     (in_ctx),
      .in_a       (in_a),
      .in_b       (in_b),
      .in_lo      (in_lo),
      .in_hi      (in_hi),
      .in_thread  (in_thread),
      .in_recip   (in_recip),
      .in_half    (in_half),
      .in_step_exp(in_step_exp),
      .out_ctl    (c2),
      .out_data   (d2)
  );

  // Form set exponents and round to mantissas
  tce_solve_round u_round (
      .clk      (clk),
      .in_valid (valid_q[2]),
      .in_ctl   (c2),
      .in_data  (d2),
      .rsq_start(rsq_start),
      .rsq_pivot(rsq_pivot),
      .rsq_slot (rsq_slot),
      .rsq_index(rsq_index),
      .out_ctl  (c4),
      .out_data (d4),
      .out_ma   (ma4),
      .out_mb   (mb4)
  );

  // Multiply and sum
  tce_solve_mac u_mac (
      .clk     (clk),
      .in_ctl  (c4),
      .in_data (d4),
      .in_ma   (ma4),
      .in_mb   (mb4),
      .out_ctl (c6),
      .out_data(d6),
      .out_raw (r6),
      .out_diag(diag6)
  );

  // Find set maxima and write back
  tce_solve_result u_result (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_q[7]),
      .in_ctl      (c6),
      .in_data     (d6),
      .in_raw      (r6),
      .in_diag     (diag6),
      .out_valid   (out_valid),
      .out_op      (out_op),
      .out_slot    (out_slot),
      .out_ctx     (out_ctx),
      .out_exp     (out_exp),
      .out_lo_we   (out_lo_we),
      .out_hi_we   (out_hi_we),
      .out_lo      (out_lo),
      .out_hi      (out_hi),
      .out_word    (out_word),
      .out_fail    (out_fail),
      .out_res     (out_res),
      .out_res_word(out_res_word)
  );

endmodule
