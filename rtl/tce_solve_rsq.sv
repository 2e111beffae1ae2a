// Reciprocal square root by seed table and Newton steps
module tce_solve_rsq
  import tce_pkg::*;
  import tce_solve_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start,
    input  logic [ RAW_W-1:0] pivot,
    output logic              done,
    output logic              busy,
    output logic [ RSQ_W-1:0] recip,
    output logic [HALF_W-1:0] half_exp
);

  localparam int unsigned NEWTON_STEPS = 2;
  localparam int unsigned STAGES = 3 + 3 * NEWTON_STEPS;
  localparam int unsigned SEED_ENTRIES = 64;
  localparam int unsigned X_W = 24;
  localparam logic [X_W-1:0] X_MAX = '1;
  localparam logic [RSQ_W-1:0] Y_MAX = '1;
  localparam logic signed [2*RSQ_W+1:0] THREE = (2 * RSQ_W + 2)'(3 * (1 << 23));

  typedef logic [RSQ_W-1:0] seed_table_t[SEED_ENTRIES];

  // Integer square root of floor(2^51 / (2 i + 1)), a constant at elaboration
  function automatic seed_table_t seed_table();
    seed_table_t table_out;
    for (int i = 0; i < SEED_ENTRIES; i++) begin
      logic [63:0] target;
      logic [63:0] root;
      target = (64'd1 << 51) / 64'(2 * i + 1);
      root   = '0;
      for (int b = 31; b >= 0; b--) begin
        logic [63:0] trial;
        trial = root | (64'd1 << b);
        if (trial * trial <= target) root = trial;
      end
      table_out[i] = RSQ_W'(root);
    end
    return table_out;
  endfunction

  localparam seed_table_t SEED = seed_table();

  localparam int unsigned DATA_STAGES = STAGES - 1;

  logic [ STAGES-1:0] valid_q;
  logic [    X_W-1:0] x_q        [DATA_STAGES];
  logic [  RSQ_W-1:0] y_q        [DATA_STAGES];
  logic [2*RSQ_W+1:0] term_q     [DATA_STAGES];
  logic [ HALF_W-1:0] half_q     [DATA_STAGES];

  // Find the even exponent of the pivot
  logic [  RAW_W-1:0] pivot_q;
  logic [        7:0] even_exp_q;

  always_ff @(posedge clk) begin
    logic [7:0] len;
    len = bitlen(128'(pivot));
    pivot_q    <= pivot;
    even_exp_q <= (len[0] == 1'b1) ? len - 8'd1 : len - 8'd2;
  end

  // Normalize the pivot to [1, 4) in Q2.22
  always_ff @(posedge clk) begin
    logic signed [127:0] scaled;
    scaled = rnd($signed({64'd0, pivot_q}), int'($signed(even_exp_q)) - 22);
    x_q[0] <= (scaled > 128'(X_MAX)) ? X_MAX : X_W'(scaled);
    half_q[0] <= HALF_W'($signed(even_exp_q) >>> 1);
    y_q[0] <= '0;
    term_q[0] <= '0;
  end

  // Look up the seed
  always_ff @(posedge clk) begin
    x_q[1]    <= x_q[0];
    half_q[1] <= half_q[0];
    y_q[1]    <= SEED[x_q[0][X_W-1:18]];
    term_q[1] <= '0;
  end

  // Newton steps: S = Y Y, Q = x S, Y = Y (3 - Q) / 2
  for (genvar step = 0; step < NEWTON_STEPS; step++) begin : g_newton
    localparam int unsigned S0 = 2 + 3 * step;

    always_ff @(posedge clk) begin
      x_q[S0]    <= x_q[S0-1];
      half_q[S0] <= half_q[S0-1];
      y_q[S0]    <= y_q[S0-1];
      term_q[S0] <= (2 * RSQ_W + 2)'(rnd(128'(y_q[S0-1]) * 128'(y_q[S0-1]), 23));
    end

    always_ff @(posedge clk) begin
      x_q[S0+1]    <= x_q[S0];
      half_q[S0+1] <= half_q[S0];
      y_q[S0+1]    <= y_q[S0];
      term_q[S0+1] <= (2 * RSQ_W + 2)'(rnd(128'(x_q[S0]) * 128'(term_q[S0]), 22));
    end

    // Y (3 - Q) is formed as Y 3 - Y Q in one sum, which is exact
    always_ff @(posedge clk) begin
      logic signed [127:0] next;
      next = rnd(128'(y_q[S0+1]) * 128'(THREE) - 128'(y_q[S0+1]) * 128'(term_q[S0+1]), 24);
      x_q[S0+2]    <= x_q[S0+1];
      half_q[S0+2] <= half_q[S0+1];
      term_q[S0+2] <= '0;
      if (next < 0) y_q[S0+2] <= '0;
      else if (next > 128'(Y_MAX)) y_q[S0+2] <= Y_MAX;
      else y_q[S0+2] <= RSQ_W'(next);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], start};
    end
  end

  assign done     = valid_q[STAGES-1];
  assign busy     = valid_q != '0;
  assign recip    = y_q[DATA_STAGES-1];
  assign half_exp = half_q[DATA_STAGES-1];

endmodule
