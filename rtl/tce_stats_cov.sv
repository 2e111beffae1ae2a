// Segment interference-plus-noise covariance
module tce_stats_cov
  import tce_pkg::*;
#(
    parameter tce_cfg_t    CFG   = TCE_CFG,
    parameter int unsigned RES_W = 20
) (
    input logic               clk,
    input logic               rst_n,
    input logic [NUM_CTX-1:0] ctx_flush,

    // Residual of one RE of the segment being walked
    input logic                    re_valid,
    input logic                    re_first,
    input logic                    re_last,
    input logic                    re_free,
    input logic signed [RES_W-1:0] re_real [MAX_ANT],
    input logic signed [RES_W-1:0] re_imag [MAX_ANT],

    // Segment close, held from the end of the walk until taken
    input  logic                      close_valid,
    input  logic                      close_take,
    input  ctx_t                      close_ctx,
    input  seg_t                      close_seg,
    input  logic                      close_first,
    input  logic     [           4:0] close_port_res,
    input  logic     [           4:0] close_free_res,
    input  logic     [MAX_LAYERS-1:0] close_present,
    output logic                      close_done,
    output cplx24_t  [          35:0] cov,
    output bfp_exp_t                  cov_exp
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned ENTRIES = 36;
  localparam int unsigned ACC_W = 48;
  localparam int unsigned PROD_W = 2 * RES_W + 1;
  localparam int unsigned D_W = 7;
  localparam int unsigned R_W = 23;
  localparam int unsigned Q_W = ACC_W + R_W + 1;
  localparam int unsigned LANE_ENTRIES = 4;
  localparam int unsigned SCALE_STEPS = ENTRIES / LANE_ENTRIES;
  localparam int unsigned WORD_W = 2 * ENTRIES * ACC_W + D_W;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef acc_t [ENTRIES-1:0][1:0] cov_acc_t;

  // Entry k holds R(i, j) for i <= j
  typedef struct packed {
    logic [2:0] i;
    logic [2:0] j;
  } pair_t;

  typedef pair_t [ENTRIES-1:0] pair_table_t;

  function automatic pair_table_t make_pairs();
    pair_table_t table_value;
    int k;
    k = 0;
    for (int i = 0; i < 8; i++) begin
      for (int j = i; j < 8; j++) begin
        table_value[k].i = 3'(i);
        table_value[k].j = 3'(j);
        k++;
      end
    end
    return table_value;
  endfunction

  localparam pair_table_t PAIRS = make_pairs();

  // Reciprocal table, RECIP[n] = 2^22 / n rounded half up
  typedef logic [R_W-1:0] recip_table_t[128];

  function automatic recip_table_t make_recip_table();
    recip_table_t table_value;
    table_value[0] = '0;
    for (int n = 1; n < 128; n++) begin
      table_value[n] = R_W'(((1 << 23) + n) / (2 * n));
    end
    return table_value;
  endfunction

  localparam recip_table_t RECIP = make_recip_table();

  function automatic logic [6:0] bitlen(input logic [Q_W-1:0] value);
    logic [6:0] len;
    len = '0;
    for (int b = 0; b < Q_W; b++) begin
      if (value[b]) len = 7'(b + 1);
    end
    return len;
  endfunction

  // --------------------------------------------------------------------------
  // Products of every antenna pair
  // --------------------------------------------------------------------------
  logic prod_valid_q;
  logic prod_first_q;
  logic prod_last_q;
  logic prod_free_q;
  // Keep the products packed, so synthesis maps them to registers and never
  // infers a memory from the unrolled writes
  prod_t [ENTRIES-1:0][1:0] prod_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < ENTRIES; k++) begin
      logic signed [RES_W-1:0] ar;
      logic signed [RES_W-1:0] ai;
      logic signed [RES_W-1:0] br;
      logic signed [RES_W-1:0] bi;
      ar = re_real[PAIRS[k].i];
      ai = re_imag[PAIRS[k].i];
      br = re_real[PAIRS[k].j];
      bi = re_imag[PAIRS[k].j];
      prod_q[k][0] <= PROD_W'(ar * br) + PROD_W'(ai * bi);
      prod_q[k][1] <= PROD_W'(ai * br) - PROD_W'(ar * bi);
    end
    prod_free_q  <= re_free;
    prod_first_q <= re_first;
    prod_last_q  <= re_last;
  end

  // --------------------------------------------------------------------------
  // Segment sums, port REs and free REs apart, restarted by the first RE
  // --------------------------------------------------------------------------
  cov_acc_t port_sum_q;
  cov_acc_t free_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= re_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_sum_q <= '0;
      free_sum_q <= '0;
    end else if (prod_valid_q) begin
      for (int k = 0; k < ENTRIES; k++) begin
        for (int c = 0; c < 2; c++) begin
          acc_t port_base;
          acc_t free_base;
          port_base = prod_first_q ? '0 : port_sum_q[k][c];
          free_base = prod_first_q ? '0 : free_sum_q[k][c];
          free_sum_q[k][c] <= free_base + (prod_free_q ? ACC_W'(prod_q[k][c]) : '0);
          port_sum_q[k][c] <= port_base + (prod_free_q ? '0 : ACC_W'(prod_q[k][c]));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot sums per context and segment
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    C_IDLE,
    C_ADD,
    C_SHIFT,
    C_SCALE,
    C_ROUND,
    C_DONE
  } cov_state_e;

  cov_state_e              state_q;
  logic                    first_q;
  logic                    use_port_q;
  logic                    present_q;
  logic       [   D_W-1:0] pass_dof_q;
  logic       [WORD_W-1:0] rd_word;
  logic       [WORD_W-1:0] wr_word;
  logic                    wr_en;
  logic       [   SEG_W:0] addr_q;
  cov_acc_t                total_q;
  logic       [   D_W-1:0] dof_q;
  logic       [       5:0] shift_q;
  logic       [       3:0] step_q;
  logic                    flush_close;
  logic                    sums_done;

  assign flush_close = close_valid && ctx_flush[close_ctx];

  // The close starts with the last product of the segment, because the first
  // product of the next segment may restart the sums one cycle later
  assign sums_done = (state_q == C_IDLE) && prod_valid_q && prod_last_q && close_valid
                  && !flush_close;

  tce_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(NUM_CTX * 256)
  ) u_sum_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(addr_q),
      .wr_data(wr_word),
      .rd_en  (sums_done),
      .rd_addr({close_ctx, close_seg}),
      .rd_data(rd_word)
  );

  // Capture the close
  always_ff @(posedge clk) begin
    if (sums_done) begin
      logic [5:0] lanes_total;
      logic [5:0] layers;
      lanes_total = 6'(close_port_res);
      layers      = 6'($countones(close_present));
      addr_q     <= {close_ctx, close_seg};
      first_q    <= close_first;
      present_q  <= close_present != '0;
      use_port_q <= lanes_total > layers;
      if (lanes_total > layers) begin
        pass_dof_q <= D_W'(lanes_total) - D_W'(layers) + D_W'(close_free_res);
      end else begin
        pass_dof_q <= D_W'(close_free_res);
      end
    end
  end

  // Add the pass to the slot sums
  assign wr_en   = (state_q == C_ADD) && present_q;
  assign wr_word = {total_q, dof_q};

  always_comb begin
    cov_acc_t old_sum;
    logic [D_W-1:0] old_dof;
    {old_sum, old_dof} = rd_word;
    for (int k = 0; k < ENTRIES; k++) begin
      for (int c = 0; c < 2; c++) begin
        acc_t pass_sum;
        pass_sum = free_sum_q[k][c] + (use_port_q ? port_sum_q[k][c] : '0);
        total_q[k][c] = first_q ? pass_sum : pass_sum + old_sum[k][c];
      end
    end
    dof_q = first_q ? pass_dof_q : pass_dof_q + old_dof;
  end

  cov_acc_t           keep_q;
  logic     [D_W-1:0] keep_dof_q;

  always_ff @(posedge clk) begin
    if (state_q == C_ADD) begin
      keep_q     <= total_q;
      keep_dof_q <= dof_q;
    end
  end

  // Block exponent from the largest sum and the reciprocal's length
  logic [Q_W-1:0] magnitude;
  logic [R_W-1:0] recip;

  assign recip = RECIP[keep_dof_q];

  always_comb begin
    magnitude = '0;
    for (int k = 0; k < ENTRIES; k++) begin
      for (int c = 0; c < 2; c++) begin
        if (int'(PAIRS[k].j) < NUM_ANT) begin
          acc_t value;
          value = keep_q[k][c];
          magnitude = magnitude | Q_W'($unsigned(value[ACC_W-1] ? -value : value));
        end
      end
    end
  end

  logic zero_q;

  always_ff @(posedge clk) begin
    if (state_q == C_SHIFT) begin
      int total;
      total = int'(bitlen(magnitude)) + int'(bitlen(Q_W'(recip))) - 23;
      shift_q <= (total > 0) ? 6'(total) : '0;
      zero_q  <= magnitude == '0;
    end
  end

  // Scale four entries a cycle, products then rounding
  logic                  scale_valid_q;
  logic        [    3:0] scale_step_q;
  logic signed [Q_W-1:0] scale_q       [LANE_ENTRIES][2];

  always_ff @(posedge clk) begin
    for (int e = 0; e < LANE_ENTRIES; e++) begin
      for (int c = 0; c < 2; c++) begin
        scale_q[e][c] <= Q_W'(keep_q[int'(step_q)*LANE_ENTRIES+e][c]) * $signed({1'b0, recip});
      end
    end
    scale_step_q <= step_q;
  end

  always_ff @(posedge clk) begin
    if (scale_valid_q) begin
      for (int e = 0; e < LANE_ENTRIES; e++) begin
        int k;
        k = int'(scale_step_q) * LANE_ENTRIES + e;
        for (int c = 0; c < 2; c++) begin
          // The block exponent leaves only sign bits above bit 23
          /* verilator lint_off UNUSEDSIGNAL */
          logic signed [Q_W-1:0] r;
          /* verilator lint_on UNUSEDSIGNAL */
          r = (shift_q == '0) ? scale_q[e][c]
            : ((scale_q[e][c] + (Q_W'(1) <<< (shift_q - 6'd1))) >>> shift_q);
          if (int'(PAIRS[k].j) >= NUM_ANT) r = '0;
          if (c == 0) cov[k].re <= r[23:0];
          else cov[k].im <= r[23:0];
        end
      end
    end
    if (state_q == C_DONE) cov_exp <= zero_q ? '0 : bfp_exp_t'(int'(shift_q) - 52);
  end

  // Sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid_q <= 1'b0;
    end else begin
      scale_valid_q <= state_q == C_SCALE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= C_IDLE;
      step_q  <= '0;
    end else if ((state_q != C_IDLE) && (!close_valid || flush_close || close_take)) begin
      state_q <= C_IDLE;
    end else begin
      case (state_q)
        C_IDLE: begin
          if (sums_done) state_q <= C_ADD;
        end
        C_ADD:   state_q <= C_SHIFT;
        C_SHIFT: begin
          state_q <= C_SCALE;
          step_q  <= '0;
        end
        C_SCALE: begin
          step_q <= step_q + 4'd1;
          if (step_q == 4'(SCALE_STEPS - 1)) state_q <= C_ROUND;
        end
        C_ROUND: state_q <= C_DONE;
        C_DONE:  state_q <= C_DONE;
        default: state_q <= C_IDLE;
      endcase
    end
  end

  // The exponent is written in the first cycle of C_DONE
  logic done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_q <= 1'b0;
    else done_q <= (state_q == C_DONE) && close_valid && !close_take && !flush_close;
  end

  assign close_done = done_q && close_valid;

`ifndef SYNTHESIS
  // Assertions
  dof_nonzero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == C_ADD) && present_q |-> dof_q != '0);

  one_close_at_a_time_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    prod_valid_q && prod_last_q && close_valid |-> state_q == C_IDLE);
`endif

endmodule
