// Reciprocal square root by seed table and Newton steps
module tce_solve_rsq
  import tce_pkg::*;
  import tce_solve_pkg::*;
#(
    parameter type tag_t = logic [5:0]
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start,
    input  tag_t              start_tag,
    input  logic [ RAW_W-1:0] pivot,
    output logic              done,
    output tag_t              done_tag,
    output logic [ REC_W-1:0] recip,
    output logic [HALF_W-1:0] half_exp
);

  localparam int unsigned NEWTON_STEPS = 2;
  localparam int unsigned STAGES = 3 + 3 * NEWTON_STEPS;
  localparam int unsigned SEED_ENTRIES = 64;
  localparam int unsigned X_W = 17;
  localparam logic [X_W-1:0] X_MAX = '1;
  localparam logic [REC_W-1:0] Y_MAX = '1;
  localparam logic [MAN_W-1:0] T_MAX = '1;
  localparam logic [MAN_W:0] THREE = (MAN_W + 1)'(3 * (1 << 16));

  typedef logic [REC_W-1:0] seed_table_t[SEED_ENTRIES];

  function automatic seed_table_t seed_table();
    seed_table_t table_out;
    for (int i = 0; i < SEED_ENTRIES; i++) table_out[i] = rsq_seed(i);
    return table_out;
  endfunction

  localparam seed_table_t SEED = seed_table();

  logic [STAGES-1:0] valid_q;
  tag_t              tag_q   [STAGES];
  logic [   X_W-1:0] x_q     [STAGES];
  logic [ REC_W-1:0] y_q     [STAGES];
  logic [ MAN_W-1:0] term_q  [STAGES];
  logic [HALF_W-1:0] half_q  [STAGES];
  logic [ RAW_W-1:0] pivot_q;
  logic [       6:0] even_q;

  // Find the even exponent of the pivot
  always_ff @(posedge clk) begin
    logic [6:0] len;
    len = bitlen(64'(pivot));
    pivot_q  <= pivot;
    even_q   <= len[0] ? len - 7'd1 : len - 7'd2;
    tag_q[0] <= start_tag;
  end

  // Scale it to Q2.15 and look up the seed
  always_ff @(posedge clk) begin
    logic signed [RAW_W-1:0] scaled;
    logic [X_W-1:0] x;
    scaled = rnd_fit(RAW_W'(pivot_q), amount_of(int'(even_q) - 15));
    x = (scaled > RAW_W'(X_MAX)) ? X_MAX : X_W'(scaled);
    x_q[1] <= x;
    y_q[1] <= SEED[6'(x>>11)];
    half_q[1] <= HALF_W'(even_q >> 1);
    tag_q[1] <= tag_q[0];
  end

  // Newton steps, one product a stage
  for (genvar s = 0; s < NEWTON_STEPS; s++) begin : g_step
    localparam int unsigned B = 1 + 3 * s;

    // Square the estimate
    always_ff @(posedge clk) begin
      logic [2*REC_W-1:0] square;
      square = y_q[B] * y_q[B];
      term_q[B+1] <= MAN_W'(rnd_right(RAW_W'(square), 16));
      x_q[B+1] <= x_q[B];
      y_q[B+1] <= y_q[B];
      half_q[B+1] <= half_q[B];
      tag_q[B+1] <= tag_q[B];
    end

    // Form 3 - x y^2
    always_ff @(posedge clk) begin
      logic [X_W+MAN_W-1:0] product;
      logic [MAN_W+2:0] q;
      logic signed [MAN_W+3:0] t;
      product = x_q[B+1] * term_q[B+1];
      q = (MAN_W + 3)'(rnd_right(RAW_W'(product), 15));
      t = (MAN_W + 4)'(THREE) - $signed({1'b0, q});
      if (t < 0) term_q[B+2] <= '0;
      else if (t > (MAN_W + 4)'(T_MAX)) term_q[B+2] <= T_MAX;
      else term_q[B+2] <= MAN_W'(t);
      x_q[B+2] <= x_q[B+1];
      y_q[B+2] <= y_q[B+1];
      half_q[B+2] <= half_q[B+1];
      tag_q[B+2] <= tag_q[B+1];
    end

    // Scale the estimate by it
    always_ff @(posedge clk) begin
      logic [REC_W+MAN_W-1:0] product;
      logic [RAW_W-1:0] next;
      product = y_q[B+2] * term_q[B+2];
      next = RAW_W'(rnd_right(RAW_W'(product), 17));
      y_q[B+3] <= (next > RAW_W'(Y_MAX)) ? Y_MAX : REC_W'(next);
      x_q[B+3] <= x_q[B+2];
      half_q[B+3] <= half_q[B+2];
      tag_q[B+3] <= tag_q[B+2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], start};
    end
  end

  assign done = valid_q[STAGES-2];
  assign done_tag = tag_q[STAGES-2];
  assign recip = y_q[STAGES-2];
  assign half_exp = half_q[STAGES-2];

`ifndef SYNTHESIS
  pivot_positive_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> pivot != '0);
`endif

endmodule
