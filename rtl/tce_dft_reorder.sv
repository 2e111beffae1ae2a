// DFT output reorder
module tce_dft_reorder
  import tce_dft_pkg::*;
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

  localparam int unsigned NUM_RAMS = 16;
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned RD_DEPTH = 3;
  localparam int unsigned OUT_FRAC = 15;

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
  // Lane stage
  // --------------------------------------------------------------------------
  logic          store_valid;
  wr_tag_t       store_tag;
  fcplx_t  [3:0] lane_out;

  tce_dft_lane u_lane (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_sof   (in_sof),
      .in_info  (in_info),
      .in_word  (in_word),
      .out_valid(store_valid),
      .out_sof  (store_tag.sof),
      .out_eof  (store_tag.eof),
      .out_info (store_tag.info),
      .out_pos  (store_tag.pos),
      .out_lanes(lane_out)
  );

  // --------------------------------------------------------------------------
  // Reorder memory, one RAM a (quarter, position mod 4)
  // --------------------------------------------------------------------------
  logic       [ NUM_RAMS-1:0]                   ram_wr_en;
  logic       [ NUM_RAMS-1:0][ORDER_ROW_AW-1:0] ram_wr_row;
  fcplx_t     [ NUM_RAMS-1:0]                   ram_wr_data;
  logic       [ NUM_RAMS-1:0]                   ram_rd_en;
  logic       [ NUM_RAMS-1:0][ORDER_ROW_AW-1:0] ram_rd_row;
  fcplx_t     [ NUM_RAMS-1:0]                   ram_rd_data;
  logic       [  FINAL_W-2:0]                   store_mag;
  logic       [  FINAL_W-2:0]                   store_mag_total;
  logic                                         store_any;
  logic                                         store_any_total;
  logic       [          4:0]                   store_len;
  shift_t                                       store_shift;
  record_t    [REC_DEPTH-1:0]                   records;
  logic       [   REC_AW-1:0]                   rec_wr_idx;
  rec_count_t                                   rec_done;
  rec_count_t                                   rec_read;
  logic                                         frame_free;
  words_t                                       frame_words;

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

  // Track memory and record space
  tce_dft_space #(
      .WORDS(ORDER_WORDS)
  ) u_space (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_sof     (in_sof),
      .frame_free (frame_free),
      .frame_words(frame_words),
      .rec_done   (rec_done),
      .rec_read   (rec_read),
      .free_words (free_words),
      .free_frames(free_frames)
  );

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

  exponent_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid |-> (rd_pipe[RD_DEPTH-1].info.exp >= -iexp_t'(64)) &&
      (rd_pipe[RD_DEPTH-1].info.exp <= iexp_t'(63)));
`endif

endmodule
