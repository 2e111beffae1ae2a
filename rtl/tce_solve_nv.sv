// Solver noise variance of each layer
module tce_solve_nv
  import tce_pkg::*;
  import tce_solve_pkg::*;
#(
    parameter int unsigned CAND = CAND_PASS0
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      clear,
    input  logic                      start,
    input  logic                      cancel,
    input  logic     [     ACC_W-1:0] snv       [MAX_LAYERS],
    input  sexp_t                     em,
    input  logic     [    MANT_W-1:0] noise_mant,
    input  sexp_t                     noise_exp,
    input  logic     [MAX_LAYERS-1:0] valid,
    input  logic     [MAX_LAYERS-1:0] dead,
    output mant_t    [MAX_LAYERS-1:0] nv_mant,
    output bfp_exp_t [MAX_LAYERS-1:0] nv_exp,
    output logic                      saturated,
    output logic                      done
);

  localparam int unsigned NL = MAX_LAYERS;
  localparam logic IS_MRC = (CAND == CAND_MRC);
  localparam int unsigned PART_W = 17;

  typedef enum logic [2:0] {
    NV_IDLE,
    NV_SPLIT,
    NV_ROUND,
    NV_SCALE,
    NV_LEN,
    NV_OUT
  } nv_state_e;

  nv_state_e state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= NV_IDLE;
    end else if (cancel) begin
      state_q <= NV_IDLE;
    end else begin
      unique case (state_q)
        NV_IDLE:  if (start) state_q <= NV_SPLIT;
        NV_SPLIT: state_q <= NV_ROUND;
        NV_ROUND: state_q <= NV_SCALE;
        NV_SCALE: state_q <= NV_LEN;
        NV_LEN:   state_q <= NV_OUT;
        default:  state_q <= NV_IDLE;
      endcase
    end
  end

  assign done = (state_q == NV_OUT);

  sexp_t split_q[NL];
  logic [PART_W-1:0] part_q[NL];
  logic [ACC_W-1:0] value_q[NL];
  sexp_t ev_q[NL];
  sexp_t len_shift_q[NL];
  logic [NL-1:0] sat_q;

  always_ff @(posedge clk) begin
    for (int l = 0; l < NL; l++) begin
      // Keep 16 significant bits of S for the MRC noise product
      if (state_q == NV_SPLIT) begin
        int s;
        s = int'(bitlen(128'(snv[l]))) - 16;
        split_q[l] <= (s < 0) ? '0 : sexp_t'(s);
      end

      if (state_q == NV_ROUND) part_q[l] <= PART_W'(rnd(128'(snv[l]), int'(split_q[l])));

      // Form V and its exponent
      if (state_q == NV_SCALE) begin
        if (IS_MRC) begin
          value_q[l] <= ACC_W'(part_q[l]) * ACC_W'(noise_mant);
          ev_q[l] <= sexp_t'(int'(split_q[l]) - 32 - int'(em) + int'(noise_exp));
        end else begin
          value_q[l] <= snv[l];
          ev_q[l] <= sexp_t'(-32 - int'(em));
        end
      end

      if (state_q == NV_LEN) len_shift_q[l] <= sexp_t'(int'(bitlen(128'(value_q[l]))) - 16);

      // Round to a 16-bit mantissa and limit the exponent
      if (clear) sat_q[l] <= 1'b0;
      if (state_q == NV_OUT) begin
        logic [127:0] mant;
        int           s;
        int           e;
        s = int'(len_shift_q[l]);
        mant = rnd($signed(128'(value_q[l])), s);
        if (mant == 128'd65536) begin
          mant = 128'd32768;
          s = s + 1;
        end
        e = int'(ev_q[l]) + s;
        if (value_q[l] == '0 || !valid[l]) begin
          nv_mant[l] <= '0;
          nv_exp[l]  <= '0;
        end else if (dead[l]) begin
          nv_mant[l] <= '1;
          nv_exp[l]  <= bfp_exp_t'(63);
        end else if (e > 63) begin
          nv_mant[l] <= '1;
          nv_exp[l]  <= bfp_exp_t'(63);
          sat_q[l]   <= 1'b1;
        end else if (e < -64) begin
          nv_mant[l] <= '0;
          nv_exp[l]  <= '0;
        end else begin
          nv_mant[l] <= mant_t'(mant);
          nv_exp[l]  <= bfp_exp_t'(e);
        end
      end
    end
  end

  assign saturated = |sat_q;

endmodule
