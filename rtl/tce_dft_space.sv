// DFT buffer space
module tce_dft_space
  import tce_dft_pkg::*;
#(
    parameter int unsigned WORDS = BUF_WORDS
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       in_valid,
    input  logic       in_sof,
    input  logic       frame_free,
    input  words_t     frame_words,
    input  rec_count_t rec_done,
    input  rec_count_t rec_read,
    output buf_count_t free_words,
    output rec_count_t free_frames
);

  buf_count_t used;
  buf_count_t used_next;
  rec_count_t rec_alloc;
  rec_count_t rec_alloc_next;

  // Track word and record space, with the free counts in registers
  assign used_next = used + buf_count_t'(in_valid) - (frame_free ? buf_count_t'(frame_words) : '0);
  assign rec_alloc_next = rec_alloc + rec_count_t'(in_valid && in_sof);

  // The free record count takes the read count of the last cycle, so a
  // record shows as free one cycle late. This keeps the read count, which
  // selects the stage's record, off the credit path of the stage before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used        <= '0;
      free_words  <= buf_count_t'(WORDS);
      rec_alloc   <= '0;
      free_frames <= rec_count_t'(REC_DEPTH);
    end else begin
      used        <= used_next;
      free_words  <= buf_count_t'(WORDS) - used_next;
      rec_alloc   <= rec_alloc_next;
      free_frames <= rec_count_t'(REC_DEPTH) - (rec_alloc_next - rec_read);
    end
  end

`ifndef SYNTHESIS
  used_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      used <= buf_count_t'(WORDS) && free_words == buf_count_t'(WORDS) - used);

  records_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rec_alloc - rec_read) <= rec_count_t'(REC_DEPTH));

  free_frames_safe_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_frames <= rec_count_t'(REC_DEPTH) - (rec_alloc - rec_read));

  first_word_starts_record_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_sof |=> (rec_alloc - rec_done) != '0);
`endif

endmodule
