// Streaming mixed-radix DFT engine
module tce_dft
  import tce_pkg::*;
  import tce_dft_pkg::*;
  import tce_dft_rom_pkg::*;
#(
    // The engine is the same in every build, so CFG is unused
    /* verilator lint_off UNUSEDPARAM */
    parameter tce_cfg_t CFG = TCE_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter type in_t = tce_pkg::dft_in_t,
    parameter type out_t = tce_pkg::dft_out_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  in_t  in_beat,
    output logic out_valid,
    input  logic out_ready,
    output out_t out_beat,
    output logic busy
);

  localparam int unsigned OPEN_W = 10;

  logic                        ready_en;
  logic                        in_frame;
  logic                        dropping;
  words_t                      beat_count;
  dft_info_t                   frame_info;
  logic                        accept;
  logic                        supported;
  plan_idx_t                   lookup;
  dft_info_t                   first_info;
  dword_t                      beat_word;
  logic       [    OPEN_W-1:0] frames_open;

  logic       [  DFT_STAGES:0] chain_valid;
  logic       [  DFT_STAGES:0] chain_sof;
  dft_info_t  [  DFT_STAGES:0] chain_info;
  dword_t     [  DFT_STAGES:0] chain_word;
  buf_count_t [DFT_STAGES+1:1] chain_free_words;
  rec_count_t [DFT_STAGES+1:1] chain_free_frames;

  // Find the plan of the first beat's size
  always_comb begin
    supported = 1'b0;
    lookup    = plan_idx_t'(NUM_PLANS);
    for (int plan = 0; plan < NUM_PLANS; plan++) begin
      if (in_beat.points == PLAN_POINTS[plan]) begin
        supported = 1'b1;
        lookup    = plan_idx_t'(plan);
      end
    end
    first_info.plan        = lookup;
    first_info.inverse     = in_beat.inverse;
    first_info.unsupported = !supported;
    first_info.tag         = in_beat.tag;
    first_info.exp         = '0;
    first_info.words       = supported ? PLAN_WORDS[lookup] : words_t'(1);
  end

  // Widen the four points, or zero them for an unsupported size
  always_comb begin
    for (int lane = 0; lane < WORD_LANES; lane++) begin
      beat_word[lane].re = dval_t'(in_beat.x[lane].re);
      beat_word[lane].im = dval_t'(in_beat.x[lane].im);
    end
    if (!in_frame && !supported) begin
      beat_word = '0;
    end
  end

  // Accept a beat only with room for it and its frame in the first stage
  assign in_ready = ready_en && (chain_free_words[1] > buf_count_t'(1)) &&
      (in_frame || dropping || (chain_free_frames[1] > rec_count_t'(1)));
  assign accept = in_valid && in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_en    <= 1'b0;
      in_frame    <= 1'b0;
      dropping    <= 1'b0;
      beat_count  <= '0;
      chain_valid[0] <= 1'b0;
      chain_sof[0]   <= 1'b0;
    end else begin
      ready_en       <= 1'b1;
      chain_valid[0] <= accept && !dropping;
      chain_sof[0]   <= accept && !dropping && !in_frame;
      if (accept) begin
        if (dropping) begin
          dropping <= !in_beat.last;
        end else if (!in_frame) begin
          beat_count <= words_t'(1);
          in_frame   <= supported && (first_info.words != words_t'(1));
          dropping   <= !supported && !in_beat.last;
        end else begin
          beat_count <= beat_count + 1'b1;
          in_frame   <= beat_count != frame_info.words - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept && !in_frame && !dropping) begin
      frame_info <= first_info;
    end
    if (accept && !dropping) begin
      chain_info[0] <= in_frame ? frame_info : first_info;
      chain_word[0] <= beat_word;
    end
  end

  // Radix stages
  for (genvar stage = 0; stage < DFT_STAGES; stage++) begin : g_stage
    tce_dft_stage #(
        .STAGE      (stage),
        .WHOLE_FRAME(stage == DFT_STAGES - 1)
    ) u_stage (
        .clk            (clk),
        .rst_n          (rst_n),
        .in_valid       (chain_valid[stage]),
        .in_sof         (chain_sof[stage]),
        .in_info        (chain_info[stage]),
        .in_word        (chain_word[stage]),
        .free_words     (chain_free_words[stage+1]),
        .free_frames    (chain_free_frames[stage+1]),
        .out_valid      (chain_valid[stage+1]),
        .out_sof        (chain_sof[stage+1]),
        .out_info       (chain_info[stage+1]),
        .out_word       (chain_word[stage+1]),
        .out_free_words (chain_free_words[stage+2]),
        .out_free_frames(chain_free_frames[stage+2])
    );
  end

  // Lane stage and natural-order output
  tce_dft_reorder #(
      .out_t(out_t)
  ) u_reorder (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (chain_valid[DFT_STAGES]),
      .in_sof     (chain_sof[DFT_STAGES]),
      .in_info    (chain_info[DFT_STAGES]),
      .in_word    (chain_word[DFT_STAGES]),
      .free_words (chain_free_words[DFT_STAGES+1]),
      .free_frames(chain_free_frames[DFT_STAGES+1]),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_beat   (out_beat)
  );

  // Count transforms between their first input beat and last output beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_open <= '0;
    end else begin
      frames_open <= frames_open + OPEN_W'(accept && !in_frame && !dropping) -
          OPEN_W'(out_valid && out_ready && out_beat.last);
    end
  end

  assign busy = (frames_open != '0) || in_frame || dropping;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  input_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_beat
  ));

  output_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_beat
  ));

  last_matches_size_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && !dropping && (in_frame || supported) |->
      in_beat.last == (in_frame ? (beat_count == frame_info.words - 1'b1) :
      (first_info.words == words_t'(1))));

  no_output_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> frames_open != '0);
`endif

endmodule
