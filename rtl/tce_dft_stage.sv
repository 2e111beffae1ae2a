// DFT radix stage
module tce_dft_stage
  import tce_dft_pkg::*;
  import tce_dft_rom_pkg::*;
#(
    parameter int unsigned STAGE = 0,
    parameter bit WHOLE_FRAME = 1'b0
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
    output logic       out_sof,
    output dft_info_t  out_info,
    output dword_t     out_word,
    input  buf_count_t out_free_words,
    input  rec_count_t out_free_frames
);

  // Frame record, written at the first word and completed at the last
  typedef struct packed {
    dft_info_t info;
    buf_addr_t base;
    radix_t    radix;
    words_t    stride;
    words_t    groups;
    turn_t     step;
    shift_t    shift;
  } record_t;

  // Read token, one a word read
  typedef struct packed {
    logic       sof;
    logic       group_end;
    logic [2:0] index;
    radix_t     radix;
    turn_t      base_turn;
    dft_info_t  info;
  } token_t;

  // --------------------------------------------------------------------------
  // Write side
  // --------------------------------------------------------------------------
  logic                       wr_valid;
  logic                       wr_sof;
  dft_info_t                  wr_info;
  dword_t                     wr_word;
  buf_addr_t                  wr_ptr;
  words_t                     wr_count;
  logic       [   DATA_W-2:0] wr_mag;
  logic       [   DATA_W-2:0] wr_mag_total;
  logic                       wr_any;
  logic                       wr_any_total;
  logic                       wr_open;
  logic                       wr_eof;
  record_t    [REC_DEPTH-1:0] records;
  logic       [   REC_AW-1:0] rec_wr_idx;
  rec_count_t                 rec_done;
  rec_count_t                 rec_read;
  logic                       frame_free;
  words_t                     frame_words;
  radix_t                     wr_radix;
  shift_t                     wr_shift;
  logic       [          4:0] wr_len;

  // Register the incoming word
  tce_dft_input u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_sof   (in_sof),
      .in_info  (in_info),
      .in_word  (in_word),
      .out_valid(wr_valid),
      .out_sof  (wr_sof),
      .out_info (wr_info),
      .out_word (wr_word)
  );

  assign wr_radix = PLAN_RADIX[STAGE][wr_info.plan];
  assign wr_mag_total = (wr_sof ? '0 : wr_mag) | word_magnitude(wr_word);
  assign wr_any_total = (!wr_sof && wr_any) || (wr_word != '0);
  assign wr_eof = wr_valid && ((wr_sof ? '0 : wr_count) == wr_info.words - 1'b1);
  assign wr_len = bit_length((FINAL_W - 1)'(wr_mag_total));

  // Pick the shift that leaves the butterfly its guard bits. A radix-1 stage
  // passes words through unshifted, so that it can start before the frame is
  // complete.
  always_comb begin
    logic   [4:0] target;
    radix_t       radix;
    radix  = wr_sof ? wr_radix : records[rec_wr_idx].radix;
    target = 5'(DATA_W - 1) - 5'(guard_bits(radix));
    // A frame of only 0 and -1 has length 0 and still takes the full shift
    if (!wr_any_total || radix == 3'd1) begin
      wr_shift = '0;
    end else begin
      wr_shift = shift_t'(target) - shift_t'(wr_len);
    end
  end

  // Count the frame's words and collect its magnitude
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr     <= '0;
      wr_count   <= '0;
      wr_mag     <= '0;
      wr_any     <= 1'b0;
      wr_open    <= 1'b0;
      rec_wr_idx <= '0;
      rec_done   <= '0;
    end else if (wr_valid) begin
      wr_ptr   <= (wr_ptr == buf_addr_t'(BUF_WORDS - 1)) ? '0 : wr_ptr + 1'b1;
      wr_count <= (wr_sof ? '0 : wr_count) + 1'b1;
      wr_mag   <= wr_mag_total;
      wr_any   <= wr_any_total;
      wr_open  <= !wr_eof;
      if (wr_eof) begin
        rec_wr_idx <= rec_wr_idx + 1'b1;
        rec_done   <= rec_done + 1'b1;
      end
    end
  end

  // Fill the record
  always_ff @(posedge clk) begin
    if (wr_valid && wr_sof) begin
      records[rec_wr_idx].info   <= wr_info;
      records[rec_wr_idx].base   <= wr_ptr;
      records[rec_wr_idx].radix  <= wr_radix;
      records[rec_wr_idx].stride <= PLAN_STRIDE[STAGE][wr_info.plan];
      records[rec_wr_idx].groups <= PLAN_GROUPS[STAGE][wr_info.plan];
      records[rec_wr_idx].step   <= PLAN_STEP[STAGE][wr_info.plan];
      records[rec_wr_idx].shift  <= '0;
    end
    if (wr_eof) begin
      records[rec_wr_idx].shift <= wr_shift;
      records[rec_wr_idx].info.exp <= (wr_sof ? wr_info.exp : records[rec_wr_idx].info.exp) -
          iexp_t'(wr_shift);
    end
  end

  // Track buffer and record space
  tce_dft_space #(
      .WORDS(BUF_WORDS)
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
  // Read side
  // --------------------------------------------------------------------------
  logic                  rd_issue;
  buf_addr_t             rd_addr;
  dword_t                rd_data;
  logic                  rd_active;
  logic                  rd_start;
  logic                  head_ready;
  logic                  head_complete;
  logic                  head_open;
  logic                  rd_frame_open;
  logic                  word_written;
  record_t               head;
  dft_info_t             frame_info;
  radix_t                frame_radix;
  words_t                frame_stride;
  words_t                frame_groups;
  turn_t                 frame_step;
  shift_t                frame_shift;
  words_t                rd_group;
  logic       [     2:0] rd_index;
  words_t                rd_group_in_turn;
  buf_addr_t             rd_group_addr;
  logic       [BUF_AW:0] rd_offset;
  turn_t                 rd_turn;
  logic                  rd_last;
  logic                  rd_group_end;
  logic       [     2:0] rd_idle;
  radix_t                rd_prev_radix;
  buf_count_t            words_in_flight;
  rec_count_t            frames_in_flight;
  logic                  word_credit;
  logic                  frame_credit;
  logic                  spacing_ok;
  token_t                issue_token;
  shift_t                issue_shift;

  // A radix-1 frame is read while it is written, one word behind the writer
  assign head_complete = rec_read != rec_done;
  assign head_open = !head_complete && wr_open && (head.radix == 3'd1);
  assign head_ready = head_complete || head_open;
  assign word_written = !rd_frame_open || (rd_group < wr_count);
  assign head = records[rec_read[REC_AW-1:0]];
  // A frame that the next stage writes out of order reserves all its words
  // before its first read, because its words land anywhere in its region.
  assign word_credit = WHOLE_FRAME ? (rd_active ||
      (words_in_flight + buf_count_t'(head.info.words) <= out_free_words)) :
      (words_in_flight < out_free_words);
  assign frame_credit = frames_in_flight < out_free_frames;
  assign spacing_ok = (rd_prev_radix <= head.radix) ||
      ({1'b0, rd_idle} >= {1'b0, rd_prev_radix} - {1'b0, head.radix});
  assign rd_start = !rd_active && head_ready && word_credit && frame_credit && spacing_ok;
  assign rd_issue = rd_start || (rd_active && word_credit && word_written);

  // Address the next word, base + group + index x stride
  always_comb begin
    logic [BUF_AW+1:0] sum;
    sum = {2'b0, rd_group_addr} + {1'b0, rd_offset};
    if (rd_start) begin
      rd_addr = head.base;
    end else begin
      rd_addr = (sum >= (BUF_AW + 2)'(BUF_WORDS)) ? buf_addr_t'(sum - (BUF_AW + 2)'(BUF_WORDS)) :
          buf_addr_t'(sum);
    end
  end

  tce_ram_1r1w #(
      .WIDTH($bits(dword_t)),
      .DEPTH(BUF_WORDS)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (wr_valid),
      .wr_addr(wr_ptr),
      .wr_data(wr_word),
      .rd_en  (rd_issue),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  assign rd_group_end = rd_start ? (head.radix == 3'd1) : (rd_index == frame_radix - 1'b1);
  assign rd_last = rd_group_end && (rd_start ? (head.stride == words_t'(1)) :
      (rd_group == frame_stride - 1'b1));

  // Walk the frame group by group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active        <= 1'b0;
      rec_read         <= '0;
      rd_index         <= '0;
      rd_group         <= '0;
      rd_group_in_turn <= '0;
      rd_group_addr    <= '0;
      rd_offset        <= '0;
      rd_turn          <= '0;
      rd_idle          <= '0;
      rd_prev_radix    <= 3'd1;
      frame_free       <= 1'b0;
      frame_words      <= '0;
      rd_frame_open    <= 1'b0;
    end else begin
      frame_free <= rd_issue && rd_last;
      if (rd_start) begin
        rd_frame_open <= head_open && !wr_eof;
      end else if (wr_eof) begin
        rd_frame_open <= 1'b0;
      end
      if (rd_issue && rd_last) begin
        frame_words <= rd_start ? head.info.words : frame_info.words;
      end
      if (rd_issue) begin
        rd_idle       <= '0;
        rd_prev_radix <= rd_start ? head.radix : frame_radix;
      end else if (rd_idle != 3'd7) begin
        rd_idle <= rd_idle + 1'b1;
      end
      if (rd_start) begin
        rec_read <= rec_read + 1'b1;
      end
      if (rd_issue) begin
        rd_active <= !rd_last;
        if (rd_group_end) begin
          rd_index  <= '0;
          rd_offset <= '0;
          if (rd_start) begin
            rd_group      <= words_t'(1);
            rd_group_addr <= (head.base == buf_addr_t'(BUF_WORDS - 1)) ? '0 : head.base + 1'b1;
            if (head.groups == words_t'(1)) begin
              rd_group_in_turn <= '0;
              rd_turn          <= head.step;
            end else begin
              rd_group_in_turn <= words_t'(1);
              rd_turn          <= '0;
            end
          end else begin
            rd_group <= rd_group + 1'b1;
            rd_group_addr <= (rd_group_addr == buf_addr_t'(BUF_WORDS - 1)) ? '0 :
                rd_group_addr + 1'b1;
            if (rd_group_in_turn == frame_groups - 1'b1) begin
              rd_group_in_turn <= '0;
              rd_turn          <= turn_add(rd_turn, frame_step);
            end else begin
              rd_group_in_turn <= rd_group_in_turn + 1'b1;
            end
          end
        end else begin
          rd_index  <= rd_index + 1'b1;
          rd_offset <= rd_start ? {2'b0, head.stride} : rd_offset + {2'b0, frame_stride};
          if (rd_start) begin
            rd_group         <= '0;
            rd_group_addr    <= head.base;
            rd_group_in_turn <= '0;
            rd_turn          <= '0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_start) begin
      frame_info   <= head.info;
      frame_radix  <= head.radix;
      frame_stride <= head.stride;
      frame_groups <= head.groups;
      frame_step   <= head.step;
      frame_shift  <= head.shift;
    end
  end

  // Count words and frames owed to the next stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_in_flight  <= '0;
      frames_in_flight <= '0;
    end else begin
      words_in_flight <= words_in_flight + buf_count_t'(rd_issue) - buf_count_t'(out_valid);
      frames_in_flight <= frames_in_flight + rec_count_t'(rd_start) -
          rec_count_t'(out_valid && out_sof);
    end
  end

  always_comb begin
    issue_token.sof       = rd_start || (rd_group == '0);
    issue_token.group_end = rd_group_end;
    issue_token.index     = rd_start ? 3'd0 : rd_index;
    issue_token.radix     = rd_start ? head.radix : frame_radix;
    issue_token.base_turn = rd_start ? '0 : rd_turn;
    issue_token.info      = rd_start ? head.info : frame_info;
    issue_shift           = rd_start ? head.shift : frame_shift;
  end

  // --------------------------------------------------------------------------
  // Normalize and collect
  // --------------------------------------------------------------------------
  logic         read_valid;
  token_t       read_token;
  shift_t       read_shift;
  logic         norm_valid;
  token_t       norm_token;
  dword_t       norm_word;
  dword_t [3:0] collect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      norm_valid <= 1'b0;
    end else begin
      read_valid <= rd_issue;
      norm_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_token <= issue_token;
    read_shift <= issue_shift;
    norm_token <= read_token;
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      norm_word[lane].re <= scale(rd_data[lane].re, read_shift);
      norm_word[lane].im <= scale(rd_data[lane].im, read_shift);
    end
    if (norm_valid && !norm_token.group_end) begin
      collect[norm_token.index[1:0]] <= norm_word;
    end
  end

  // --------------------------------------------------------------------------
  // Serialize the butterfly outputs
  // --------------------------------------------------------------------------
  logic      ser_busy;
  radix_t    ser_k;
  radix_t    ser_radix;
  logic      ser_sof;
  dft_info_t ser_info;
  turn_t     ser_base_turn;
  turn_t     ser_turn;
  dword_t    ser_x0;
  dword_t    ser_mid;
  pword_t    ser_sum1;
  pword_t    ser_diff1;
  pword_t    ser_sum2;
  pword_t    ser_diff2;
  logic      ser_load;

  assign ser_load = norm_valid && norm_token.group_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ser_busy <= 1'b0;
      ser_k    <= '0;
    end else if (ser_load) begin
      ser_busy <= 1'b1;
      ser_k    <= '0;
    end else if (ser_busy) begin
      ser_busy <= ser_k != ser_radix - 1'b1;
      ser_k    <= ser_k + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ser_load) begin
      ser_radix <= norm_token.radix;
      ser_sof <= norm_token.sof;
      ser_info <= norm_token.info;
      ser_base_turn <= norm_token.base_turn;
      ser_turn <= '0;
      ser_x0 <= (norm_token.radix == 3'd1) ? norm_word : collect[0];
      ser_mid       <= (norm_token.radix == 3'd2) ? norm_word :
          (norm_token.radix == 3'd4) ? collect[2] : '0;
      for (int lane = 0; lane < WORD_LANES; lane++) begin
        // Pair x1 with x(r-1), the word arriving now, and x2 with x(r-2)
        if (norm_token.radix >= 3'd3) begin
          ser_sum1[lane].re  <= pair_t'(collect[1][lane].re) + pair_t'(norm_word[lane].re);
          ser_sum1[lane].im  <= pair_t'(collect[1][lane].im) + pair_t'(norm_word[lane].im);
          ser_diff1[lane].re <= pair_t'(collect[1][lane].re) - pair_t'(norm_word[lane].re);
          ser_diff1[lane].im <= pair_t'(collect[1][lane].im) - pair_t'(norm_word[lane].im);
        end else begin
          ser_sum1[lane]  <= '0;
          ser_diff1[lane] <= '0;
        end
        if (norm_token.radix == 3'd5) begin
          ser_sum2[lane].re  <= pair_t'(collect[2][lane].re) + pair_t'(collect[3][lane].re);
          ser_sum2[lane].im  <= pair_t'(collect[2][lane].im) + pair_t'(collect[3][lane].im);
          ser_diff2[lane].re <= pair_t'(collect[2][lane].re) - pair_t'(collect[3][lane].re);
          ser_diff2[lane].im <= pair_t'(collect[2][lane].im) - pair_t'(collect[3][lane].im);
        end else begin
          ser_sum2[lane]  <= '0;
          ser_diff2[lane] <= '0;
        end
      end
    end else if (ser_busy) begin
      ser_turn <= turn_add(ser_turn, ser_base_turn);
      ser_sof  <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Butterfly arithmetic and twiddle
  // --------------------------------------------------------------------------
  tce_dft_butterfly #(
      .RADIX5(STAGE_RADIX5[STAGE]),
      .ROTATE(STAGE_ROTATES[STAGE])
  ) u_butterfly (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ser_busy),
      .in_k     (ser_k),
      .in_radix (ser_radix),
      .in_sof   (ser_sof),
      .in_info  (ser_info),
      .in_turn  (ser_turn),
      .in_x0    (ser_x0),
      .in_mid   (ser_mid),
      .in_sum1  (ser_sum1),
      .in_diff1 (ser_diff1),
      .in_sum2  (ser_sum2),
      .in_diff2 (ser_diff2),
      .out_valid(out_valid),
      .out_sof  (out_sof),
      .out_info (out_info),
      .out_word (out_word)
  );

  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  serializer_free_at_load_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ser_load |-> !ser_busy || (ser_k == ser_radix - 1'b1));

  // A radix of 3 or more must leave every word within +-2^18, or the pairs
  // overflow
  pair_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      norm_valid && norm_token.radix >= 3'd3 |-> word_in_pair_range(
      norm_word
  ));

  credit_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      words_in_flight <= out_free_words + buf_count_t'(out_valid));
`endif

endmodule
