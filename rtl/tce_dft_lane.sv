// DFT lane stage
module tce_dft_lane
  import tce_dft_pkg::*;
  import tce_dft_rom_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      in_valid,
    input logic      in_sof,
    input dft_info_t in_info,
    input dword_t    in_word,

    output logic                         out_valid,
    output logic                         out_sof,
    output logic                         out_eof,
    output dft_info_t                    out_info,
    output order_addr_t                  out_pos,
    output fcplx_t      [WORD_LANES-1:0] out_lanes
);

  localparam int unsigned Z_W = DATA_W + 1;
  localparam int unsigned TW_AT = 3;
  localparam int unsigned ROT_AT = TW_AT + TW_LATENCY;
  localparam int unsigned ROT_LATENCY = 4;
  localparam int unsigned WR_DEPTH = ROT_AT + ROT_LATENCY + 2;
  localparam int unsigned LAST = WR_DEPTH - 1;

  typedef logic signed [Z_W-1:0] zval_t;
  typedef struct packed {
    zval_t im;
    zval_t re;
  } zcplx_t;

  typedef logic signed [Z_W:0] yval_t;
  typedef struct packed {
    yval_t im;
    yval_t re;
  } ycplx_t;

  typedef struct packed {
    logic        sof;
    logic        eof;
    dft_info_t   info;
    order_addr_t pos;
  } wr_tag_t;

  // --------------------------------------------------------------------------
  // Output index of each word
  // --------------------------------------------------------------------------
  logic                                      in_valid_q;
  logic                                      in_sof_q;
  dft_info_t                                 in_info_q;
  dword_t                                    in_word_q;
  logic        [DFT_STAGES-1:0][RADIX_W-1:0] cur_radix;
  logic        [DFT_STAGES-1:0][ JUMP_W-1:0] cur_jump;
  turn_t       [DFT_STAGES-1:0]              cur_jump_step;
  logic        [DFT_STAGES-1:0][RADIX_W-1:0] digit;
  logic        [DFT_STAGES-1:0][RADIX_W-1:0] digit_next;
  logic signed [    JUMP_W-1:0]              index_q;
  logic signed [    JUMP_W-1:0]              index_next;
  turn_t                                     turn_q;
  turn_t                                     turn_next;
  words_t                                    word_count;
  order_addr_t                               wr_pos;
  order_addr_t                               frame_base;

  // Register the incoming word
  tce_dft_input u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_sof   (in_sof),
      .in_info  (in_info),
      .in_word  (in_word),
      .out_valid(in_valid_q),
      .out_sof  (in_sof_q),
      .out_info (in_info_q),
      .out_word (in_word_q)
  );

  // Step the digit-reversed index, fastest digit last
  always_comb begin
    logic carry;
    logic [DFT_STAGES-1:0][RADIX_W-1:0] radix;
    logic [DFT_STAGES-1:0][JUMP_W-1:0] jump;
    turn_t [DFT_STAGES-1:0] jump_step;
    radix      = cur_radix;
    jump       = cur_jump;
    jump_step  = cur_jump_step;
    digit_next = digit;
    index_next = index_q;
    turn_next  = turn_q;
    carry      = 1'b1;
    for (int s = DFT_STAGES - 1; s >= 0; s--) begin
      if (carry) begin
        if (digit[s] == radix[s] - 1'b1) begin
          digit_next[s] = '0;
        end else begin
          digit_next[s] = digit[s] + 1'b1;
          index_next    = index_q + $signed(jump[s]);
          turn_next     = turn_add(turn_q, jump_step[s]);
          carry         = 1'b0;
        end
      end
    end
    if (in_sof_q) begin
      digit_next = '0;
      index_next = '0;
      turn_next  = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      digit      <= '0;
      index_q    <= '0;
      turn_q     <= '0;
      word_count <= '0;
      wr_pos     <= '0;
      frame_base <= '0;
    end else if (in_valid_q) begin
      digit      <= digit_next;
      index_q    <= index_next;
      turn_q     <= turn_next;
      word_count <= in_sof_q ? words_t'(1) : word_count + 1'b1;
      wr_pos     <= (wr_pos == order_addr_t'(ORDER_WORDS - 1)) ? '0 : wr_pos + 1'b1;
      if (in_sof_q) begin
        frame_base <= wr_pos;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q && in_sof_q) begin
      for (int stage = 0; stage < DFT_STAGES; stage++) begin
        cur_radix[stage]     <= PLAN_RADIX[stage][in_info_q.plan];
        cur_jump[stage]      <= PLAN_JUMP[stage][in_info_q.plan];
        cur_jump_step[stage] <= PLAN_JUMP_STEP[stage][in_info_q.plan];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lane twiddles and the radix-4 across lanes
  // --------------------------------------------------------------------------
  logic        [   WR_DEPTH-1:0] wr_valid;
  wr_tag_t     [   WR_DEPTH-1:1] wr_tag;
  logic                          place_sof;
  logic                          place_eof;
  dft_info_t                     place_info;
  order_addr_t                   place_base;
  words_t                        place_index;
  dword_t      [       ROT_AT:1] wr_word;
  turn_t                         turn_1;
  turn_t                         turn_1_d;
  turn_t                         turn_2;
  turn_t                         turn_1_dd;
  turn_t                         turn_2_d;
  turn_t                         turn_3;
  ccoef_t      [            3:1] twiddle;
  dcplx_t      [ROT_LATENCY-1:0] rot_lane0;
  zcplx_t      [            3:0] rot_z;
  ycplx_t                        sum_02;
  ycplx_t                        diff_02;
  ycplx_t                        sum_13;
  ycplx_t                        diff_13;
  fcplx_t      [            3:0] lane_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid <= '0;
    end else begin
      wr_valid <= {wr_valid[WR_DEPTH-2:0], in_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    place_sof <= in_sof_q;
    place_eof <= (in_sof_q ? words_t'(0) : word_count) == in_info_q.words - 1'b1;
    place_info <= in_info_q;
    place_base <= in_sof_q ? wr_pos : frame_base;
    place_index <= words_t'(index_next);

    // Place word q of a frame at base + q, a cycle after q is known
    wr_tag[1].sof <= place_sof;
    wr_tag[1].eof <= place_eof;
    wr_tag[1].info <= place_info;
    wr_tag[1].pos <= order_wrap({1'b0, place_base} + (ORDER_AW + 1)'(place_index));
    for (int i = 2; i < WR_DEPTH; i++) begin
      wr_tag[i] <= wr_tag[i-1];
    end
    wr_word[1] <= in_word_q;
    for (int i = 2; i <= ROT_AT; i++) begin
      wr_word[i] <= wr_word[i-1];
    end
    turn_1    <= turn_next;
    turn_1_d  <= turn_1;
    turn_2    <= turn_add(turn_1, turn_1);
    turn_1_dd <= turn_1_d;
    turn_2_d  <= turn_2;
    turn_3    <= turn_add(turn_2, turn_1_d);
  end

  tce_dft_twiddle u_twiddle_1 (
      .clk    (clk),
      .turn   (turn_1_dd),
      .conj   (!wr_tag[2].info.inverse),
      .twiddle(twiddle[1])
  );

  tce_dft_twiddle u_twiddle_2 (
      .clk    (clk),
      .turn   (turn_2_d),
      .conj   (!wr_tag[2].info.inverse),
      .twiddle(twiddle[2])
  );

  tce_dft_twiddle u_twiddle_3 (
      .clk    (clk),
      .turn   (turn_3),
      .conj   (!wr_tag[2].info.inverse),
      .twiddle(twiddle[3])
  );

  // Rotate lanes 1 to 3, and delay lane 0 to match
  always_ff @(posedge clk) begin
    rot_lane0 <= {rot_lane0[ROT_LATENCY-2:0], wr_word[ROT_AT][0]};
  end

  assign rot_z[0].re = zval_t'(rot_lane0[ROT_LATENCY-1].re);
  assign rot_z[0].im = zval_t'(rot_lane0[ROT_LATENCY-1].im);

  for (genvar lane = 1; lane < 4; lane++) begin : g_rotate
    tce_dft_rotate #(
        .IN_W (DATA_W),
        .OUT_W(Z_W)
    ) u_rotate (
        .clk    (clk),
        .in_re  (wr_word[ROT_AT][lane].re),
        .in_im  (wr_word[ROT_AT][lane].im),
        .twiddle(twiddle[lane]),
        .out_re (rot_z[lane].re),
        .out_im (rot_z[lane].im)
    );
  end

  // Add across lanes, one bit wider than the rotated lanes
  always_ff @(posedge clk) begin
    sum_02.re  <= yval_t'(rot_z[0].re) + yval_t'(rot_z[2].re);
    sum_02.im  <= yval_t'(rot_z[0].im) + yval_t'(rot_z[2].im);
    diff_02.re <= yval_t'(rot_z[0].re) - yval_t'(rot_z[2].re);
    diff_02.im <= yval_t'(rot_z[0].im) - yval_t'(rot_z[2].im);
    sum_13.re  <= yval_t'(rot_z[1].re) + yval_t'(rot_z[3].re);
    sum_13.im  <= yval_t'(rot_z[1].im) + yval_t'(rot_z[3].im);
    diff_13.re <= yval_t'(rot_z[1].re) - yval_t'(rot_z[3].re);
    diff_13.im <= yval_t'(rot_z[1].im) - yval_t'(rot_z[3].im);
  end

  // Finish the radix-4 across lanes
  always_ff @(posedge clk) begin
    logic signed [FINAL_W-1:0] a_re;
    logic signed [FINAL_W-1:0] a_im;
    logic signed [FINAL_W-1:0] b_re;
    logic signed [FINAL_W-1:0] b_im;
    logic signed [FINAL_W-1:0] c_re;
    logic signed [FINAL_W-1:0] c_im;
    logic signed [FINAL_W-1:0] d_re;
    logic signed [FINAL_W-1:0] d_im;
    a_re = FINAL_W'(sum_02.re);
    a_im = FINAL_W'(sum_02.im);
    b_re = FINAL_W'(diff_02.re);
    b_im = FINAL_W'(diff_02.im);
    c_re = FINAL_W'(sum_13.re);
    c_im = FINAL_W'(sum_13.im);
    d_re = FINAL_W'(diff_13.re);
    d_im = FINAL_W'(diff_13.im);
    lane_out[0].re <= a_re + c_re;
    lane_out[0].im <= a_im + c_im;
    lane_out[2].re <= a_re - c_re;
    lane_out[2].im <= a_im - c_im;
    if (wr_tag[ROT_AT+ROT_LATENCY].info.inverse) begin
      lane_out[1].re <= b_re - d_im;
      lane_out[1].im <= b_im + d_re;
      lane_out[3].re <= b_re + d_im;
      lane_out[3].im <= b_im - d_re;
    end else begin
      lane_out[1].re <= b_re + d_im;
      lane_out[1].im <= b_im - d_re;
      lane_out[3].re <= b_re - d_im;
      lane_out[3].im <= b_im + d_re;
    end
  end

  assign out_valid = wr_valid[LAST];
  assign out_sof   = wr_tag[LAST].sof;
  assign out_eof   = wr_tag[LAST].eof;
  assign out_info  = wr_tag[LAST].info;
  assign out_pos   = wr_tag[LAST].pos;
  assign out_lanes = lane_out;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  output_follows_input_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid_q |-> ##(WR_DEPTH) out_valid);
`endif

endmodule
