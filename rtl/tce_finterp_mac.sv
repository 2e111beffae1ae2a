// LMMSE filter of one antenna
module tce_finterp_mac
  import tce_pkg::*;
  import tce_finterp_pkg::*;
#(
    parameter int unsigned TAPS = 12,
    parameter int unsigned COEF_W = 16,
    parameter int unsigned FRAC_BITS = 14
) (
    input logic clk,
    input logic advance,

    input logic    [TAPS-1:0][COEF_W-1:0] coef,
    input cplx16_t [TAPS-1:0]             taps,

    output cplx16_t       h,
    output logic    [1:0] saturated
);

  localparam int unsigned PROD_W = 32;
  localparam int unsigned PART_W = 34;
  localparam int unsigned TOTAL_W = 36;
  localparam int unsigned GROUPS = TAPS / 3;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [TOTAL_W-1:0] total_t;

  prod_t [  TAPS-1:0][1:0] prod_q;
  part_t [GROUPS-1:0][1:0] part_q;

  // Multiply each tap by its coefficient
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        prod_q[tap][0] <= prod_t'($signed(coef[tap])) * prod_t'(taps[tap].re);
        prod_q[tap][1] <= prod_t'($signed(coef[tap])) * prod_t'(taps[tap].im);
      end
    end
  end

  // Add the products in groups of three
  always_ff @(posedge clk) begin
    if (advance) begin
      for (int group = 0; group < GROUPS; group++) begin
        for (int part = 0; part < 2; part++) begin
          part_q[group][part] <= part_t'(prod_q[3*group][part]) + part_t'(prod_q[3*group+1][part])
              + part_t'(prod_q[3*group+2][part]);
        end
      end
    end
  end

  // Add the groups, round and saturate
  always_comb begin
    total_t        total;
    total_t        rounded;
    logic   [16:0] limited;
    for (int part = 0; part < 2; part++) begin
      total = '0;
      for (int group = 0; group < GROUPS; group++) begin
        total = total + total_t'(part_q[group][part]);
      end
      rounded = (total + total_t'(1 << (FRAC_BITS - 1))) >>> FRAC_BITS;
      limited = saturate16(SAT_IN_W'(rounded));
      saturated[part] = limited[16];
      if (part == 0) begin
        h.re = limited[15:0];
      end else begin
        h.im = limited[15:0];
      end
    end
  end

endmodule
