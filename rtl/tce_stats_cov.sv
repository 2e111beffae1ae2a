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
    input logic                    re_counted,
    input logic signed [RES_W-1:0] re_real   [MAX_ANT],
    input logic signed [RES_W-1:0] re_imag   [MAX_ANT],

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
  localparam int unsigned NUM_DIAG = 8;
  localparam int unsigned NUM_OFF = ENTRIES - NUM_DIAG;
  localparam int unsigned ACC_W = 48;
  localparam int unsigned HIGH_W = 2 * (RES_W - 2) + 1;
  localparam int unsigned LOW_W = RES_W + 5;
  localparam int unsigned PAIR_W = RES_W + 1;
  localparam int unsigned CROSS_W = 2 * (RES_W - 2);
  localparam int unsigned CROSS_LOW_W = RES_W + 6;
  localparam int unsigned D_W = 7;
  localparam int unsigned R_W = 23;
  localparam int unsigned Q_W = ACC_W + R_W + 1;
  localparam int unsigned STORED = 2 * ENTRIES - NUM_DIAG;
  localparam int unsigned SCALE_LANES = 8;
  localparam int unsigned SCALE_STEPS = STORED / SCALE_LANES;
  localparam int unsigned WORD_W = STORED * ACC_W + D_W;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [RES_W-1:0] res_t;
  typedef logic signed [PAIR_W-1:0] pair_sum_t;
  typedef logic signed [CROSS_W-1:0] cross_t;
  typedef logic signed [CROSS_LOW_W-1:0] cross_low_t;
  typedef logic signed [HIGH_W-1:0] high_t;
  typedef logic signed [LOW_W-1:0] low_t;
  typedef acc_t [ENTRIES-1:0][1:0] cov_acc_t;
  typedef acc_t [STORED-1:0] stored_t;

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

  // Stored component n is part c of entry k, without the imaginary parts of
  // the diagonal
  typedef struct packed {
    logic [5:0] k;
    logic       c;
  } comp_t;

  typedef comp_t [2*ENTRIES-NUM_DIAG-1:0] comp_table_t;

  function automatic comp_table_t make_comps();
    comp_table_t table_value;
    int n;
    n = 0;
    for (int k = 0; k < ENTRIES; k++) begin
      for (int c = 0; c < 2; c++) begin
        if ((c == 0) || (PAIRS[k].i != PAIRS[k].j)) begin
          table_value[n].k = 6'(k);
          table_value[n].c = 1'(c);
          n++;
        end
      end
    end
    return table_value;
  endfunction

  localparam comp_table_t COMPS = make_comps();

  // Entries off the diagonal, and the entry of each antenna's diagonal
  typedef struct packed {
    logic [2:0] i;
    logic [2:0] j;
    logic [5:0] k;
  } off_pair_t;

  typedef off_pair_t [NUM_OFF-1:0] off_table_t;
  typedef logic [NUM_DIAG-1:0][5:0] diag_table_t;

  function automatic off_table_t make_off_pairs();
    off_table_t table_value;
    int n;
    n = 0;
    for (int k = 0; k < ENTRIES; k++) begin
      if (PAIRS[k].i != PAIRS[k].j) begin
        table_value[n].i = PAIRS[k].i;
        table_value[n].j = PAIRS[k].j;
        table_value[n].k = 6'(k);
        n++;
      end
    end
    return table_value;
  endfunction

  function automatic diag_table_t make_diag_entries();
    diag_table_t table_value;
    for (int k = 0; k < ENTRIES; k++) begin
      if (PAIRS[k].i == PAIRS[k].j) table_value[PAIRS[k].i] = 6'(k);
    end
    return table_value;
  endfunction

  localparam off_table_t OFF_PAIRS = make_off_pairs();
  localparam diag_table_t DIAG_ENTRY = make_diag_entries();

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

  // Split a residual into its top 18 bits and its two low bits, and a
  // pre-added pair into its top 18 bits and its three low bits, so that no
  // product between two registers is wider than 18 by 18 bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [RES_W-3:0] top(input res_t value);
    return value[RES_W-1:2];
  endfunction

  function automatic logic signed [2:0] tail(input res_t value);
    return $signed({1'b0, value[1:0]});
  endfunction

  function automatic logic signed [RES_W-3:0] pair_top(input pair_sum_t value);
    return value[RES_W:3];
  endfunction

  function automatic logic signed [3:0] pair_tail(input pair_sum_t value);
    return $signed({1'b0, value[2:0]});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Low part of a square, (xh yl + xl yh) 4 + xl yl
  function automatic low_t low_part(input res_t x, input res_t y);
    return (LOW_W'(top(x) * tail(y)) + LOW_W'(tail(x) * top(y))) * 4 + LOW_W'(tail(x) * tail(y));
  endfunction

  // Low part of a residual times a pair, (xh yl) 4 + (xl yh) 8 + xl yl
  function automatic cross_low_t cross_low(input res_t x, input pair_sum_t y);
    return (CROSS_LOW_W'(top(x) * pair_tail(y)) <<< 2) +
        (CROSS_LOW_W'(tail(x) * pair_top(y)) <<< 3) + CROSS_LOW_W'(tail(x) * pair_tail(y));
  endfunction

  // --------------------------------------------------------------------------
  // Products of every antenna pair
  // --------------------------------------------------------------------------
  // Form the sum and difference of each residual's parts
  logic                    pre_valid_q;
  logic                    pre_first_q;
  logic                    pre_last_q;
  logic                    pre_counted_q;
  res_t      [MAX_ANT-1:0] pre_re_q;
  res_t      [MAX_ANT-1:0] pre_im_q;
  pair_sum_t [MAX_ANT-1:0] pre_sum_q;
  pair_sum_t [MAX_ANT-1:0] pre_diff_q;

  always_ff @(posedge clk) begin
    for (int a = 0; a < MAX_ANT; a++) begin
      pre_re_q[a]   <= re_real[a];
      pre_im_q[a]   <= re_imag[a];
      pre_sum_q[a]  <= PAIR_W'(re_real[a]) + PAIR_W'(re_imag[a]);
      pre_diff_q[a] <= PAIR_W'(re_real[a]) - PAIR_W'(re_imag[a]);
    end
    pre_counted_q <= re_counted;
    pre_first_q   <= re_first;
    pre_last_q    <= re_last;
  end

  // An entry off the diagonal, r[i] conj(r[j]) with r[i] = a + jb and
  // r[j] = c + jd, takes three products: k1 = c (a + b), k2 = a (c + d) and
  // k3 = b (c - d). Its real part is k1 - k3 and its imaginary part k1 - k2.
  // A product of an RE that is not counted is held at zero.
  logic                           prod_valid_q;
  logic                           prod_first_q;
  logic                           prod_last_q;
  high_t      [NUM_DIAG-1:0]      diag_high_q;
  low_t       [NUM_DIAG-1:0]      diag_low_q;
  cross_t     [ NUM_OFF-1:0][2:0] off_high_q;
  cross_low_t [ NUM_OFF-1:0][2:0] off_low_q;

  always_ff @(posedge clk) begin
    for (int a = 0; a < NUM_DIAG; a++) begin
      if (pre_counted_q) begin
        diag_high_q[a] <= HIGH_W'(top(
            pre_re_q[a]
        ) * top(
            pre_re_q[a]
        )) + HIGH_W'(top(
            pre_im_q[a]
        ) * top(
            pre_im_q[a]
        ));
        diag_low_q[a] <= low_part(pre_re_q[a], pre_re_q[a]) + low_part(pre_im_q[a], pre_im_q[a]);
      end else begin
        diag_high_q[a] <= '0;
        diag_low_q[a]  <= '0;
      end
    end
    for (int n = 0; n < NUM_OFF; n++) begin
      int i;
      int j;
      i = int'(OFF_PAIRS[n].i);
      j = int'(OFF_PAIRS[n].j);
      if (pre_counted_q) begin
        off_high_q[n][0] <= CROSS_W'(top(pre_re_q[j]) * pair_top(pre_sum_q[i]));
        off_high_q[n][1] <= CROSS_W'(top(pre_re_q[i]) * pair_top(pre_sum_q[j]));
        off_high_q[n][2] <= CROSS_W'(top(pre_im_q[i]) * pair_top(pre_diff_q[j]));
        off_low_q[n][0]  <= cross_low(pre_re_q[j], pre_sum_q[i]);
        off_low_q[n][1]  <= cross_low(pre_re_q[i], pre_sum_q[j]);
        off_low_q[n][2]  <= cross_low(pre_im_q[i], pre_diff_q[j]);
      end else begin
        off_high_q[n] <= '0;
        off_low_q[n]  <= '0;
      end
    end
    prod_first_q <= pre_first_q;
    prod_last_q  <= pre_last_q;
  end

  // --------------------------------------------------------------------------
  // Segment sums, restarted by the first RE
  // --------------------------------------------------------------------------
  cov_acc_t sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_valid_q  <= 1'b0;
      prod_valid_q <= 1'b0;
    end else begin
      pre_valid_q  <= re_valid;
      prod_valid_q <= pre_valid_q;
    end
  end

  // Add every term of an entry part in one sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else if (prod_valid_q) begin
      for (int a = 0; a < NUM_DIAG; a++) begin
        int k;
        k = int'(DIAG_ENTRY[a]);
        sum_q[k][0] <= (prod_first_q ? '0 : sum_q[k][0]) + (ACC_W'(diag_high_q[a]) <<< 4)
                     + ACC_W'(diag_low_q[a]);
        sum_q[k][1] <= '0;
      end
      for (int n = 0; n < NUM_OFF; n++) begin
        int k;
        k = int'(OFF_PAIRS[n].k);
        sum_q[k][0] <= (prod_first_q ? '0 : sum_q[k][0]) + (ACC_W'(off_high_q[n][0]) <<< 5)
                     - (ACC_W'(off_high_q[n][2]) <<< 5) + ACC_W'(off_low_q[n][0])
                     - ACC_W'(off_low_q[n][2]);
        sum_q[k][1] <= (prod_first_q ? '0 : sum_q[k][1]) + (ACC_W'(off_high_q[n][0]) <<< 5)
                     - (ACC_W'(off_high_q[n][1]) <<< 5) + ACC_W'(off_low_q[n][0])
                     - ACC_W'(off_low_q[n][1]);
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
    C_SUM,
    C_ROUND,
    C_DONE
  } cov_state_e;

  cov_state_e              state_q;
  logic                    first_q;
  logic                    present_q;
  logic       [   D_W-1:0] pass_dof_q;
  logic       [WORD_W-1:0] rd_word;
  logic       [WORD_W-1:0] wr_word;
  logic                    wr_en;
  logic       [   SEG_W:0] addr_q;
  cov_acc_t                total_q;
  logic       [   D_W-1:0] dof_q;
  logic       [       5:0] shift_q;
  logic       [       2:0] step_q;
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
      addr_q    <= {close_ctx, close_seg};
      first_q   <= close_first;
      present_q <= close_present != '0;
      if (lanes_total > layers) begin
        pass_dof_q <= D_W'(lanes_total) - D_W'(layers) + D_W'(close_free_res);
      end else begin
        pass_dof_q <= D_W'(close_free_res);
      end
    end
  end

  // Add the pass to the slot sums
  assign wr_en   = (state_q == C_ADD) && present_q;
  assign wr_word = {pack_sums(total_q), dof_q};

  // The RAM word leaves out the imaginary parts of the diagonal
  function automatic stored_t pack_sums(input cov_acc_t sums);
    stored_t packed_value;
    int n;
    n = 0;
    for (int k = 0; k < ENTRIES; k++) begin
      for (int c = 0; c < 2; c++) begin
        if ((c == 0) || (PAIRS[k].i != PAIRS[k].j)) begin
          packed_value[n] = sums[k][c];
          n++;
        end
      end
    end
    return packed_value;
  endfunction

  function automatic cov_acc_t unpack_sums(input stored_t packed_value);
    cov_acc_t sums;
    int n;
    n = 0;
    sums = '0;
    for (int k = 0; k < ENTRIES; k++) begin
      for (int c = 0; c < 2; c++) begin
        if ((c == 0) || (PAIRS[k].i != PAIRS[k].j)) begin
          sums[k][c] = packed_value[n];
          n++;
        end
      end
    end
    return sums;
  endfunction

  always_comb begin
    cov_acc_t old_sum;
    stored_t old_stored;
    logic [D_W-1:0] old_dof;
    {old_stored, old_dof} = rd_word;
    old_sum = unpack_sums(old_stored);
    for (int k = 0; k < ENTRIES; k++) begin
      for (int c = 0; c < 2; c++) begin
        total_q[k][c] = first_q ? sum_q[k][c] : sum_q[k][c] + old_sum[k][c];
      end
    end
    dof_q = first_q ? pass_dof_q : pass_dof_q + old_dof;
  end

  // Keep the slot sums in the order in which the lanes scale them
  acc_t [SCALE_STEPS-1:0][SCALE_LANES-1:0] keep_q;
  logic [        D_W-1:0]                  keep_dof_q;

  always_ff @(posedge clk) begin
    if (state_q == C_ADD) begin
      keep_q     <= pack_sums(total_q);
      keep_dof_q <= dof_q;
    end
  end

  // Block exponent from the largest sum and the reciprocal's length
  logic [Q_W-1:0] magnitude;
  logic [R_W-1:0] recip;

  assign recip = RECIP[keep_dof_q];

  always_comb begin
    stored_t kept;
    kept      = keep_q;
    magnitude = '0;
    for (int n = 0; n < STORED; n++) begin
      if (int'(PAIRS[COMPS[n].k].j) < NUM_ANT) begin
        acc_t value;
        value = kept[n];
        magnitude = magnitude | Q_W'($unsigned(value[ACC_W-1] ? -value : value));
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

  // Scale eight sums a cycle: partial products, their sum, then rounding.
  // A sum is split into three 16-bit parts and the reciprocal into two, so
  // that every product between two registers fits 18 by 18 bits.
  localparam int unsigned PARTS = 6;

  typedef logic signed [30:0] part_t;
  typedef logic signed [Q_W-1:0] q_t;

  acc_t  [SCALE_LANES-1:0]                        lane_value;
  logic                                           part_valid_q;
  logic  [            2:0]                        part_step_q;
  part_t [SCALE_LANES-1:0][      PARTS-1:0]       part_q;
  logic                                           scaled_valid_q;
  logic  [            2:0]                        scaled_step_q;
  q_t    [SCALE_LANES-1:0]                        scaled_q;
  logic  [SCALE_STEPS-1:0][SCALE_LANES-1:0][23:0] mant_q;

  // Read the sums of this step
  assign lane_value = keep_q[step_q];

  always_ff @(posedge clk) begin
    logic signed [11:0] recip_high;
    logic signed [12:0] recip_low;
    recip_high = $signed({1'b0, recip[22:12]});
    recip_low  = $signed({1'b0, recip[11:0]});
    for (int e = 0; e < SCALE_LANES; e++) begin
      logic signed [15:0] value_high;
      logic signed [16:0] value_mid;
      logic signed [16:0] value_low;
      value_high = lane_value[e][47:32];
      value_mid  = $signed({1'b0, lane_value[e][31:16]});
      value_low  = $signed({1'b0, lane_value[e][15:0]});
      part_q[e][0] <= part_t'(value_high * recip_high);
      part_q[e][1] <= part_t'(value_high * recip_low);
      part_q[e][2] <= part_t'(value_mid * recip_high);
      part_q[e][3] <= part_t'(value_mid * recip_low);
      part_q[e][4] <= part_t'(value_low * recip_high);
      part_q[e][5] <= part_t'(value_low * recip_low);
    end
    part_step_q <= step_q;
  end

  // Add the partial products
  always_ff @(posedge clk) begin
    for (int e = 0; e < SCALE_LANES; e++) begin
      scaled_q[e] <= (Q_W'(part_q[e][0]) <<< 44) + (Q_W'(part_q[e][1]) <<< 32)
                   + (Q_W'(part_q[e][2]) <<< 28) + (Q_W'(part_q[e][3]) <<< 16)
                   + (Q_W'(part_q[e][4]) <<< 12) + Q_W'(part_q[e][5]);
    end
    scaled_step_q <= part_step_q;
  end

  // Shift and round each lane, and write it on a compare with the step
  always_ff @(posedge clk) begin
    if (scaled_valid_q) begin
      for (int e = 0; e < SCALE_LANES; e++) begin
        // The block exponent leaves only sign bits above bit 23
        /* verilator lint_off UNUSEDSIGNAL */
        logic signed [Q_W-1:0] shifted;
        /* verilator lint_on UNUSEDSIGNAL */
        logic                  round_bit;
        shifted   = scaled_q[e] >>> shift_q;
        round_bit = (shift_q != '0) && scaled_q[e][7'(shift_q)-7'd1];
        for (int s = 0; s < SCALE_STEPS; s++) begin
          if (scaled_step_q == 3'(s)) mant_q[s][e] <= shifted[23:0] + 24'(round_bit);
        end
      end
    end
    if (state_q == C_DONE) cov_exp <= zero_q ? '0 : bfp_exp_t'(int'(shift_q) - 52);
  end

  // Place the mantissas, with zero for the imaginary parts of the diagonal
  // and for antennas that the build leaves out
  always_comb begin
    cov = '0;
    for (int n = 0; n < STORED; n++) begin
      if (int'(PAIRS[COMPS[n].k].j) < NUM_ANT) begin
        if (COMPS[n].c == 1'b0) cov[COMPS[n].k].re = mant_q[n/SCALE_LANES][n%SCALE_LANES];
        else cov[COMPS[n].k].im = mant_q[n/SCALE_LANES][n%SCALE_LANES];
      end
    end
  end

  // Sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid_q   <= 1'b0;
      scaled_valid_q <= 1'b0;
    end else begin
      part_valid_q   <= state_q == C_SCALE;
      scaled_valid_q <= part_valid_q;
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
          step_q <= step_q + 3'd1;
          if (step_q == 3'(SCALE_STEPS - 1)) state_q <= C_SUM;
        end
        C_SUM:   state_q <= C_ROUND;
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
