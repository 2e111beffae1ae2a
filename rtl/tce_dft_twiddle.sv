// DFT twiddle generator
module tce_dft_twiddle
  import tce_dft_pkg::*;
  import tce_dft_rom_pkg::*;
(
    input  logic   clk,
    input  turn_t  turn,
    input  logic   conj,
    output ccoef_t twiddle
);

  localparam int unsigned PROD_W = 2 * COEF_W;
  localparam logic signed [PROD_W:0] ROUND = (PROD_W + 1)'(1) <<< (COEF_FRAC - 1);

  ccoef_t                       turn_1024;
  ccoef_t                       turn_729;
  ccoef_t                       turn_125;
  ccoef_t                       rom_1024_q;
  ccoef_t                       rom_729_q;
  ccoef_t                       rom_125_q;
  coef_t                        first_a;
  coef_t                        first_b;
  coef_t                        first_c;
  coef_t                        first_ab;
  coef_t                        first_cd;
  coef_t                        first_dc;
  logic signed [    PROD_W-1:0] first_1;
  logic signed [    PROD_W-1:0] first_2;
  logic signed [    PROD_W-1:0] first_3;
  ccoef_t                       partial;
  coef_t                        second_a;
  coef_t                        second_b;
  coef_t                        second_ab;
  logic signed [    PROD_W-1:0] second_1;
  logic signed [    PROD_W-1:0] second_2;
  logic signed [    PROD_W-1:0] second_3;
  logic        [           6:0] c125_d1;
  logic        [           6:0] c125_d2;
  logic        [           6:0] c125_d3;
  coef_t                        last_c;
  coef_t                        last_cd;
  coef_t                        last_dc;
  logic        [TW_LATENCY-2:0] conj_pipe;
  logic signed [      PROD_W:0] second_re;
  logic signed [      PROD_W:0] second_im;
  logic signed [      PROD_W:0] partial_re;
  logic signed [      PROD_W:0] partial_im;

  // Read a chunked table. Each row is read with a constant row index and
  // the rows are muxed after, because Yosys would otherwise build one ROM
  // of the whole table, over the flow's 4,096-bit limit.
  function automatic coef_t read_rows(coef_t rows[3][128], logic [8:0] index);
    case (index[8:7])
      2'd0: return rows[0][index[6:0]];
      2'd1: return rows[1][index[6:0]];
      default: return rows[2][index[6:0]];
    endcase
  endfunction

  // Look up the 1,024-point circle by quadrant
  always_comb begin
    logic [8:0] index;
    coef_t near;
    coef_t far;
    index = {1'b0, turn.a1024[7:0]};
    near  = read_rows(TW_SIN_1024, index);
    far   = read_rows(TW_SIN_1024, 9'd256 - index);
    case (turn.a1024[9:8])
      2'd0: begin
        turn_1024.re = far;
        turn_1024.im = near;
      end
      2'd1: begin
        turn_1024.re = -near;
        turn_1024.im = far;
      end
      2'd2: begin
        turn_1024.re = -far;
        turn_1024.im = -near;
      end
      default: begin
        turn_1024.re = near;
        turn_1024.im = -far;
      end
    endcase
  end

  // Look up the odd circles by half
  always_comb begin
    logic       upper_729;
    logic       upper_125;
    logic [8:0] index_729;
    logic [5:0] index_125;
    upper_729   = turn.b729 > 10'd364;
    upper_125   = c125_d3 > 7'd62;
    index_729   = upper_729 ? 9'(10'd729 - turn.b729) : turn.b729[8:0];
    index_125   = upper_125 ? 6'(7'd125 - c125_d3) : c125_d3[5:0];
    turn_729.re = read_rows(TW_COS_729, index_729);
    turn_729.im = upper_729 ? -read_rows(TW_SIN_729, index_729) : read_rows(TW_SIN_729, index_729);
    turn_125.re = TW_COS_125[index_125];
    turn_125.im = upper_125 ? -TW_SIN_125[index_125] : TW_SIN_125[index_125];
  end

  // Multiply the three residues in two rounded steps, each with three
  // products k1 = c (a + b), k2 = b (c + d) and k3 = a (d - c) for the
  // product of a + jb and c + jd. The sums of two table values fit 18 bits.
  assign partial_re = (PROD_W + 1)'(first_1) - (PROD_W + 1)'(first_2) + ROUND;
  assign partial_im = (PROD_W + 1)'(first_1) + (PROD_W + 1)'(first_3) + ROUND;
  assign second_re  = (PROD_W + 1)'(second_1) - (PROD_W + 1)'(second_2) + ROUND;
  assign second_im  = (PROD_W + 1)'(second_1) + (PROD_W + 1)'(second_3) + ROUND;

  // Read the tables, that of 125 three cycles later for the second product
  always_ff @(posedge clk) begin
    rom_1024_q <= turn_1024;
    rom_729_q  <= turn_729;
    c125_d1    <= turn.c125;
    c125_d2    <= c125_d1;
    c125_d3    <= c125_d2;
    rom_125_q  <= turn_125;
  end

  // Form the operand sums of the first product
  always_ff @(posedge clk) begin
    first_a  <= rom_1024_q.re;
    first_b  <= rom_1024_q.im;
    first_c  <= rom_729_q.re;
    first_ab <= rom_1024_q.re + rom_1024_q.im;
    first_cd <= rom_729_q.re + rom_729_q.im;
    first_dc <= rom_729_q.im - rom_729_q.re;
  end

  // Multiply and round the first product
  always_ff @(posedge clk) begin
    first_1    <= first_c * first_ab;
    first_2    <= first_b * first_cd;
    first_3    <= first_a * first_dc;

    partial.re <= coef_t'(partial_re >>> COEF_FRAC);
    partial.im <= coef_t'(partial_im >>> COEF_FRAC);
  end

  // Form the operand sum of the second product
  always_ff @(posedge clk) begin
    second_a  <= partial.re;
    second_b  <= partial.im;
    second_ab <= partial.re + partial.im;
    last_c    <= rom_125_q.re;
    last_cd   <= rom_125_q.re + rom_125_q.im;
    last_dc   <= rom_125_q.im - rom_125_q.re;
  end

  // Multiply and round the second product
  always_ff @(posedge clk) begin
    second_1 <= last_c * second_ab;
    second_2 <= second_b * last_cd;
    second_3 <= second_a * last_dc;

    twiddle.re <= coef_t'(second_re >>> COEF_FRAC);
    twiddle.im <= conj_pipe[TW_LATENCY-2] ? -coef_t'(second_im >>> COEF_FRAC) :
        coef_t'(second_im >>> COEF_FRAC);
  end

  // Delay the direction to the output
  always_ff @(posedge clk) begin
    conj_pipe <= {conj_pipe[TW_LATENCY-3:0], conj};
  end

endmodule
