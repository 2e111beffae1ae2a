// DFT lane stage and output reorder
module tce_dft_reorder
  import tce_dft_pkg::*;
  import tce_dft_rom_pkg::*;
#(
    parameter type out_t = tce_pkg::dft_out_t
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       in_valid,
    input  logic       in_sof,
    input  dft_info_t  in_info,
    input  dword_t     in_word,
    output buf_count_t free_words,
    output rec_count_t free_frames,
    output logic       out_valid,
    input  logic       out_ready,
    output out_t       out_beat
);

  localparam int unsigned TW_PROD_W = DATA_W + COEF_W;
  localparam int unsigned Z_W = DATA_W + 1;
  localparam int unsigned WR_DEPTH = 12;
  localparam int unsigned TW_AT = 3;
  localparam int unsigned ROT_AT = TW_AT + TW_LATENCY;
  localparam int unsigned NUM_RAMS = 16;
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned RD_DEPTH = 3;
  localparam int unsigned OUT_FRAC = 15;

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

  typedef struct packed {
    dft_info_t info;
    order_addr_t base;
    shift_t    shift;
  } record_t;

  typedef struct packed {
    logic            first;
    logic            last;
    dft_info_t       info;
    shift_t          shift;
    logic [3:0][3:0] select;
  } rd_tag_t;

  function automatic logic [FINAL_W-2:0] final_magnitude(fcplx_t value);
    logic [FINAL_W-2:0] re_mag;
    logic [FINAL_W-2:0] im_mag;
    re_mag = value.re[FINAL_W-1] ? ~value.re[FINAL_W-2:0] : value.re[FINAL_W-2:0];
    im_mag = value.im[FINAL_W-1] ? ~value.im[FINAL_W-2:0] : value.im[FINAL_W-2:0];
    return re_mag | im_mag;
  endfunction

  function automatic order_addr_t order_wrap(logic [ORDER_AW:0] sum);
    if (sum >= (ORDER_AW + 1)'(ORDER_WORDS)) begin
      return order_addr_t'(sum - (ORDER_AW + 1)'(ORDER_WORDS));
    end
    return order_addr_t'(sum);
  endfunction

  // Round half to even on a right shift, then saturate
  function automatic logic signed [15:0] to_output(logic signed [FINAL_W-1:0] value, shift_t shift);
    logic signed [FINAL_W+15:0] wide;
    logic        [ FINAL_W-1:0] rest;
    logic        [ FINAL_W-1:0] half;
    int                         amount;
    if (shift >= 0) begin
      wide = (FINAL_W + 16)'(value) <<< shift;
    end else begin
      amount = -int'(shift);
      wide   = (FINAL_W + 16)'(value) >>> amount;
      rest   = FINAL_W'(value) & ((FINAL_W'(1) << amount) - 1'b1);
      half   = FINAL_W'(1) << (amount - 1);
      if (rest > half || (rest == half && wide[0])) begin
        wide = wide + 1'b1;
      end
    end
    if (wide > (FINAL_W + 16)'(32767)) return 16'sh7fff;
    if (wide < -(FINAL_W + 16)'(32768)) return -16'sh8000;
    return 16'(wide);
  endfunction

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_sof_q   <= 1'b0;
    end else begin
      in_valid_q <= in_valid;
      in_sof_q   <= in_valid && in_sof;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      in_info_q <= in_info;
      in_word_q <= in_word;
    end
  end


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
      cur_radix     <= PLAN[in_info_q.plan].radix;
      cur_jump      <= PLAN[in_info_q.plan].jump;
      cur_jump_step <= PLAN[in_info_q.plan].jump_step;
    end
  end

  // --------------------------------------------------------------------------
  // Lane twiddles and the radix-4 across lanes
  // --------------------------------------------------------------------------
  logic        [ WR_DEPTH-1:0] wr_valid;
  wr_tag_t     [ WR_DEPTH-1:1] wr_tag;
  logic                        place_sof;
  logic                        place_eof;
  dft_info_t                   place_info;
  order_addr_t                 place_base;
  words_t                      place_index;
  dword_t      [     ROT_AT:1] wr_word;
  turn_t                       turn_1;
  turn_t                       turn_1_d;
  turn_t                       turn_2;
  turn_t                       turn_1_dd;
  turn_t                       turn_2_d;
  turn_t                       turn_3;
  ccoef_t      [          3:1] twiddle;
  logic signed [TW_PROD_W-1:0] rot_prod    [4][4];
  dcplx_t                      rot_lane0;
  zcplx_t      [          3:0] rot_z;
  ycplx_t                      sum_02;
  ycplx_t                      diff_02;
  ycplx_t                      sum_13;
  ycplx_t                      diff_13;
  fcplx_t      [          3:0] lane_out;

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

  // Rotate lanes 1 to 3
  always_ff @(posedge clk) begin
    rot_lane0 <= wr_word[ROT_AT][0];
    for (int lane = 1; lane < 4; lane++) begin
      rot_prod[lane][0] <= wr_word[ROT_AT][lane].re * twiddle[lane].re;
      rot_prod[lane][1] <= wr_word[ROT_AT][lane].im * twiddle[lane].im;
      rot_prod[lane][2] <= wr_word[ROT_AT][lane].re * twiddle[lane].im;
      rot_prod[lane][3] <= wr_word[ROT_AT][lane].im * twiddle[lane].re;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [TW_PROD_W:0] rot_re;
    logic signed [TW_PROD_W:0] rot_im;
    rot_z[0].re <= zval_t'(rot_lane0.re);
    rot_z[0].im <= zval_t'(rot_lane0.im);
    for (int lane = 1; lane < 4; lane++) begin
      rot_re = (TW_PROD_W + 1)'(rot_prod[lane][0]) - (TW_PROD_W + 1)'(rot_prod[lane][1]) +
          ((TW_PROD_W + 1)'(1) <<< (COEF_FRAC - 1));
      rot_im = (TW_PROD_W + 1)'(rot_prod[lane][2]) + (TW_PROD_W + 1)'(rot_prod[lane][3]) +
          ((TW_PROD_W + 1)'(1) <<< (COEF_FRAC - 1));
      rot_z[lane].re <= zval_t'(rot_re >>> COEF_FRAC);
      rot_z[lane].im <= zval_t'(rot_im >>> COEF_FRAC);
    end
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
    if (wr_tag[ROT_AT+2].info.inverse) begin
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

  // --------------------------------------------------------------------------
  // Reorder memory, one RAM a (quarter, position mod 4)
  // --------------------------------------------------------------------------
  localparam int unsigned LAST = WR_DEPTH - 1;

  logic       [ NUM_RAMS-1:0]                   ram_wr_en;
  logic       [ NUM_RAMS-1:0][ORDER_ROW_AW-1:0] ram_wr_row;
  fcplx_t     [ NUM_RAMS-1:0]                   ram_wr_data;
  logic       [ NUM_RAMS-1:0]                   ram_rd_en;
  logic       [ NUM_RAMS-1:0][ORDER_ROW_AW-1:0] ram_rd_row;
  fcplx_t     [ NUM_RAMS-1:0]                   ram_rd_data;
  logic                                         store_valid;
  wr_tag_t                                      store_tag;
  logic       [  FINAL_W-2:0]                   store_mag;
  logic       [  FINAL_W-2:0]                   store_mag_total;
  logic                                         store_any;
  logic                                         store_any_total;
  logic       [          4:0]                   store_len;
  shift_t                                       store_shift;
  record_t    [REC_DEPTH-1:0]                   records;
  logic       [   REC_AW-1:0]                   rec_wr_idx;
  rec_count_t                                   rec_alloc;
  rec_count_t                                   rec_done;
  rec_count_t                                   rec_read;
  buf_count_t                                   used;
  buf_count_t                                   used_next;
  logic                                         frame_free;
  words_t                                       frame_words;

  assign store_valid = wr_valid[LAST];
  assign store_tag = wr_tag[LAST];
  assign store_mag_total = (store_tag.sof ? '0 : store_mag) | final_magnitude(
      lane_out[0]
  ) | final_magnitude(
      lane_out[1]
  ) | final_magnitude(
      lane_out[2]
  ) | final_magnitude(
      lane_out[3]
  );
  assign store_len = bit_length(store_mag_total);
  assign store_any_total = (!store_tag.sof && store_any) || (lane_out != '0);
  assign store_shift = store_any_total ? shift_t'(OUT_FRAC) - shift_t'(store_len) : '0;

  always_comb begin
    ram_wr_en   = '0;
    ram_wr_row  = '0;
    ram_wr_data = '0;
    for (int quarter = 0; quarter < 4; quarter++) begin
      int ram;
      ram = 4 * quarter + int'(store_tag.pos[1:0]);
      ram_wr_en[ram] = store_valid;
      ram_wr_row[ram] = store_tag.pos[ORDER_AW-1:2];
      ram_wr_data[ram] = lane_out[quarter];
    end
  end

  for (genvar ram = 0; ram < NUM_RAMS; ram++) begin : g_ram
    tce_ram_1r1w #(
        .WIDTH($bits(fcplx_t)),
        .DEPTH(ORDER_ROWS)
    ) u_ram (
        .clk    (clk),
        .wr_en  (ram_wr_en[ram]),
        .wr_addr(ram_wr_row[ram]),
        .wr_data(ram_wr_data[ram]),
        .rd_en  (ram_rd_en[ram]),
        .rd_addr(ram_rd_row[ram]),
        .rd_data(ram_rd_data[ram])
    );
  end

  // Complete the frame record at its last word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_mag  <= '0;
      store_any  <= 1'b0;
      rec_wr_idx <= '0;
      rec_done   <= '0;
    end else if (store_valid) begin
      store_mag <= store_mag_total;
      store_any <= store_any_total;
      if (store_tag.eof) begin
        rec_wr_idx <= rec_wr_idx + 1'b1;
        rec_done   <= rec_done + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store_valid && store_tag.sof) begin
      records[rec_wr_idx].info <= store_tag.info;
      records[rec_wr_idx].base <= store_tag.pos;
    end
    if (store_valid && store_tag.eof) begin
      records[rec_wr_idx].shift <= store_shift;
      records[rec_wr_idx].info.exp <= (store_tag.sof ? store_tag.info.exp :
          records[rec_wr_idx].info.exp) - iexp_t'(store_shift);
    end
  end

  // Track memory and record space, with the free count in a register
  assign used_next = used + buf_count_t'(in_valid) - (frame_free ? buf_count_t'(frame_words) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used       <= '0;
      free_words <= buf_count_t'(ORDER_WORDS);
      rec_alloc  <= '0;
    end else begin
      used       <= used_next;
      free_words <= buf_count_t'(ORDER_WORDS) - used_next;
      if (in_valid && in_sof) begin
        rec_alloc <= rec_alloc + 1'b1;
      end
    end
  end

  assign free_frames = rec_count_t'(REC_DEPTH) - (rec_alloc - rec_read);

  // --------------------------------------------------------------------------
  // Read in natural order, four outputs a beat
  // --------------------------------------------------------------------------
  logic                                                     rd_active;
  logic                                                     rd_start;
  logic                                                     rd_issue;
  logic                                                     rd_last;
  logic                                                     head_ready;
  record_t                                                  head;
  record_t                                                  frame;
  words_t                                                   rd_beat;
  words_t                                                   rd_index;
  words_t                                                   rd_next_index;
  logic        [                     1:0]                   rd_next_quarter;
  logic        [                     1:0]                   rd_quarter;
  logic        [                     2:0]                   rd_in_flight;
  logic        [$clog2(FIFO_DEPTH+1)-1:0]                   fifo_count;
  logic                                                     fifo_in_ready;
  rd_tag_t                                                  lane_tag;
  words_t      [                     3:0]                   lane_index;
  logic        [                     3:0][             1:0] lane_quarter;
  logic                                                     lane_valid;
  rd_tag_t                                                  lane_tag_q;
  order_addr_t                                              lane_base_q;
  words_t      [                     3:0]                   lane_index_q;
  logic        [                     3:0][             1:0] lane_quarter_q;
  logic                                                     addr_valid;
  rd_tag_t                                                  addr_tag;
  logic        [                     3:0][ORDER_ROW_AW-1:0] addr_row;
  logic        [            RD_DEPTH-1:0]                   rd_valid;
  rd_tag_t     [            RD_DEPTH-1:0]                   rd_pipe;
  fcplx_t      [                     3:0]                   rd_lanes;
  out_t                                                     push_beat;
  logic                                                     push_valid;

  assign head_ready = rec_read != rec_done;
  assign head = records[rec_read[REC_AW-1:0]];
  assign rd_start = !rd_active && head_ready &&
      ({1'b0, fifo_count} + 5'(rd_in_flight) < 5'(FIFO_DEPTH));
  assign rd_issue = rd_start || (rd_active &&
      ({1'b0, fifo_count} + 5'(rd_in_flight) < 5'(FIFO_DEPTH)));
  assign rd_last = rd_start ? (head.info.words == words_t'(1)) :
      (rd_beat == frame.info.words - 1'b1);

  // Find the quarter and index of each output of the beat
  always_comb begin
    words_t       words;
    words_t       index;
    logic   [1:0] quarter;
    words           = rd_start ? head.info.words : frame.info.words;
    index           = rd_start ? '0 : rd_index;
    quarter         = rd_start ? '0 : rd_quarter;
    lane_tag.first  = rd_start;
    lane_tag.last   = rd_last;
    lane_tag.info   = rd_start ? head.info : frame.info;
    lane_tag.shift  = rd_start ? head.shift : frame.shift;
    lane_tag.select = '0;
    for (int lane = 0; lane < 4; lane++) begin
      logic [WORDS_W:0] sum;
      sum = {1'b0, index} + (WORDS_W + 1)'(lane);
      lane_quarter[lane] = quarter;
      if (words == words_t'(1)) begin
        sum                = '0;
        lane_quarter[lane] = quarter + 2'(lane);
      end else if (sum >= {1'b0, words}) begin
        sum                = sum - {1'b0, words};
        lane_quarter[lane] = quarter + 2'd1;
      end
      lane_index[lane] = words_t'(sum);
    end
  end

  // Step four outputs on, wrapping into the next quarter
  always_comb begin
    logic   [WORDS_W+1:0] next;
    words_t               words;
    logic   [        1:0] quarter;
    words   = rd_start ? head.info.words : frame.info.words;
    next    = (rd_start ? '0 : {2'b0, rd_index}) + (WORDS_W + 2)'(4);
    quarter = rd_start ? 2'd0 : rd_quarter;
    if (next >= {1'b0, words, 1'b0}) begin
      rd_next_index   = words_t'(next - {1'b0, words, 1'b0});
      rd_next_quarter = quarter + 2'd2;
    end else if (next >= {2'b0, words}) begin
      rd_next_index   = words_t'(next - {2'b0, words});
      rd_next_quarter = quarter + 2'd1;
    end else begin
      rd_next_index   = words_t'(next);
      rd_next_quarter = quarter;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active  <= 1'b0;
      rec_read   <= '0;
      rd_beat    <= '0;
      rd_index   <= '0;
      rd_quarter <= '0;
    end else begin
      if (rd_start) begin
        rec_read <= rec_read + 1'b1;
      end
      if (rd_issue) begin
        rd_active  <= !rd_last;
        rd_beat    <= rd_start ? words_t'(1) : rd_beat + 1'b1;
        rd_index   <= rd_next_index;
        rd_quarter <= rd_next_quarter;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_start) begin
      frame <= head;
    end
  end

  // Form the RAM and row of each output a cycle later, and read them the
  // cycle after, to keep the wrap arithmetic off the RAM address path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid  <= 1'b0;
      addr_valid  <= 1'b0;
      frame_free  <= 1'b0;
      frame_words <= '0;
    end else begin
      lane_valid <= rd_issue;
      addr_valid <= lane_valid;
      frame_free <= addr_valid && addr_tag.last;
      if (addr_valid && addr_tag.last) begin
        frame_words <= addr_tag.info.words;
      end
    end
  end

  always_ff @(posedge clk) begin
    lane_tag_q     <= lane_tag;
    lane_base_q    <= rd_start ? head.base : frame.base;
    lane_index_q   <= lane_index;
    lane_quarter_q <= lane_quarter;
    addr_tag       <= lane_tag_q;
    for (int lane = 0; lane < 4; lane++) begin
      order_addr_t pos;
      pos = order_wrap({1'b0, lane_base_q} + (ORDER_AW + 1)'(lane_index_q[lane]));
      addr_tag.select[lane] <= {lane_quarter_q[lane], pos[1:0]};
      addr_row[lane]        <= pos[ORDER_AW-1:2];
    end
  end

  always_comb begin
    ram_rd_en  = '0;
    ram_rd_row = '0;
    for (int lane = 0; lane < 4; lane++) begin
      ram_rd_en[addr_tag.select[lane]]  = addr_valid;
      ram_rd_row[addr_tag.select[lane]] = addr_row[lane];
    end
  end

  // Select, scale to 16 bits and queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid     <= '0;
      rd_in_flight <= '0;
    end else begin
      rd_valid     <= {rd_valid[RD_DEPTH-2:0], addr_valid};
      rd_in_flight <= rd_in_flight + 3'(rd_issue) - 3'(push_valid);
    end
  end

  always_ff @(posedge clk) begin
    rd_pipe[0] <= addr_tag;
    for (int i = 1; i < RD_DEPTH; i++) begin
      rd_pipe[i] <= rd_pipe[i-1];
    end
    for (int lane = 0; lane < 4; lane++) begin
      rd_lanes[lane] <= ram_rd_data[rd_pipe[0].select[lane]];
    end
    push_beat.tag         <= rd_pipe[1].info.tag;
    push_beat.first       <= rd_pipe[1].first;
    push_beat.last        <= rd_pipe[1].last;
    push_beat.unsupported <= rd_pipe[1].info.unsupported;
    push_beat.exp         <= tce_pkg::bfp_exp_t'(rd_pipe[1].info.exp);
    for (int lane = 0; lane < 4; lane++) begin
      push_beat.x[lane].re <= to_output(rd_lanes[lane].re, rd_pipe[1].shift);
      push_beat.x[lane].im <= to_output(rd_lanes[lane].im, rd_pipe[1].shift);
    end
  end

  assign push_valid = rd_valid[RD_DEPTH-1];

  tce_fifo #(
      .T    (out_t),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (push_valid),
      .in_ready (fifo_in_ready),
      .in_data  (push_beat),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_beat),
      .count    (fifo_count)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  push_accepted_a :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> fifo_in_ready);

  used_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      used <= buf_count_t'(ORDER_WORDS) && free_words == buf_count_t'(ORDER_WORDS) - used);

  records_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rec_alloc - rec_read) <= rec_count_t'(REC_DEPTH));

  exponent_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> (rd_pipe[RD_DEPTH-1].info.exp >= -iexp_t'(64)) &&
      (rd_pipe[RD_DEPTH-1].info.exp <= iexp_t'(63)));
`endif

endmodule
