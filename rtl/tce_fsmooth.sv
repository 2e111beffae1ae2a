// DFT smoothing with delay-domain port separation
module tce_fsmooth
  import tce_pkg::*;
  import tce_fsmooth_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input logic clk,
    input logic rst_n,

    input ctx_cfg_t         [    NUM_CTX-1:0] ctx_cfg,
    input logic             [    NUM_CTX-1:0] ctx_flush,
    input port_timing_tab_t                   port_timing,
    input logic             [FS_WINDOW_W-1:0] window_len,

    input  logic      seq_valid,
    output logic      seq_ready,
    input  comb_seq_t seq,

    output logic       chan_est_valid,
    input  logic       chan_est_ready,
    output chan_pair_t chan_est,

    output logic              fallback_valid,
    output fsmooth_fallback_t fallback,

    output logic               sat_event,
    output logic [NUM_CTX-1:0] busy
);

  localparam int unsigned ENGINE_QUEUE = 16;
  localparam int unsigned RESULT_QUEUE = 4;
  localparam int unsigned XFORM_QUEUE = 16;
  localparam int unsigned FILL_W = $clog2(ENGINE_QUEUE + 1);
  localparam int unsigned OPEN_W = 8;
  localparam int unsigned OUT_BANKS = FS_HALVES * FS_BANKS;

  // Pass state
  logic                                                          pass_active;
  ctx_t                                                          pass_ctx;
  pidx_t                                                         pass_pidx;
  sym_t                                                          pass_sym;
  logic                                                          pass_abort;
  logic                                                          pass_done;
  fs_epoch_t                                                     epoch;
  logic                                                          input_complete;
  logic                                                          setup_idle;
  logic           [                    SC_W:0]                   in_position;
  fs_group_info_t [             FS_GROUPS-1:0]                   groups;
  pilot_idx_t     [             FS_GROUPS-1:0]                   received;
  logic           [              FS_SLOTS-1:0]                   holder_valid;
  fs_holder_t     [              FS_SLOTS-1:0]                   holder;

  // Pilot buffer reads
  logic           [              FS_BANKS-1:0]                   buf_rd_en;
  logic           [              FS_BANKS-1:0][ FS_IN_ROW_W-1:0] buf_rd_addr;
  cplx16_t        [              FS_BANKS-1:0][     MAX_ANT-1:0] buf_rd_data;

  // Delay buffers
  logic           [              FS_BANKS-1:0]                   dly_rd_en;
  dly_row_t       [              FS_BANKS-1:0]                   dly_rd_addr;
  cplx16_t        [            FS_ENGINES-1:0][    FS_BANKS-1:0] dly_rd_data;
  logic                                                          dly_wr_en;
  dly_row_t                                                      dly_wr_addr;
  cplx16_t        [            FS_ENGINES-1:0][    FS_BANKS-1:0] dly_wr_data;
  logic                                                          idft_done;
  dly_quarter_t                                                  idft_job;

  // Engines
  logic                                                          engine_push;
  dft_in_t        [            FS_ENGINES-1:0]                   engine_beat;
  logic           [                FILL_W-1:0]                   engine_count     [FS_ENGINES];
  logic           [                FILL_W-1:0]                   engine_fill;
  logic           [            FS_ENGINES-1:0]                   engine_room;
  logic                                                          xform_room;
  logic           [            FS_ENGINES-1:0]                   engine_in_valid;
  logic           [            FS_ENGINES-1:0]                   engine_in_ready;
  dft_in_t        [            FS_ENGINES-1:0]                   engine_in;
  logic           [            FS_ENGINES-1:0]                   engine_out_valid;
  logic           [            FS_ENGINES-1:0]                   engine_out_ready;
  dft_out_t       [            FS_ENGINES-1:0]                   engine_out;
  logic           [            FS_ENGINES-1:0]                   result_valid;
  dft_out_t       [            FS_ENGINES-1:0]                   result;
  logic                                                          result_pop;
  logic           [$clog2(RESULT_QUEUE+1)-1:0]                   result_count     [FS_ENGINES];
  logic           [            FS_ENGINES-1:0]                   engine_busy;
  logic           [                OPEN_W-1:0]                   open_count;
  logic                                                          engines_clear;

  // Transform descriptors
  logic                                                          xform_push;
  fs_xform_t                                                     xform_in;
  logic                                                          xform_valid;
  logic                                                          xform_pop;
  fs_xform_t                                                     xform_head;
  logic           [ $clog2(XFORM_QUEUE+1)-1:0]                   xform_count;

  // Output buffer
  logic           [             OUT_BANKS-1:0]                   out_wr_en;
  logic           [             OUT_BANKS-1:0][FS_OUT_ROW_W-1:0] out_wr_addr;
  cplx16_t        [             OUT_BANKS-1:0][  FS_ENGINES-1:0] out_wr_data;
  logic           [             OUT_BANKS-1:0]                   out_rd_en;
  logic           [             OUT_BANKS-1:0][FS_OUT_ROW_W-1:0] out_rd_addr;
  cplx16_t        [             OUT_BANKS-1:0][  FS_ENGINES-1:0] out_rd_data;
  logic                                                          done_valid;
  fs_done_t                                                      done;
  logic                                                          feed_busy;
  logic                                                          feed_sat;
  logic                                                          collect_sat;
  logic                                                          collect_busy;
  logic                                                          out_busy;

  // Capture the comb group sequences
  tce_fsmooth_in u_in (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_cfg       (ctx_cfg),
      .ctx_flush     (ctx_flush),
      .seq_valid     (seq_valid),
      .seq_ready     (seq_ready),
      .seq           (seq),
      .pass_done     (pass_done),
      .engines_clear (engines_clear),
      .pass_active   (pass_active),
      .pass_ctx      (pass_ctx),
      .pass_pidx     (pass_pidx),
      .pass_sym      (pass_sym),
      .pass_abort    (pass_abort),
      .epoch         (epoch),
      .input_complete(input_complete),
      .setup_idle    (setup_idle),
      .in_position   (in_position),
      .groups        (groups),
      .received      (received),
      .holder_valid  (holder_valid),
      .holder        (holder),
      .fallback_valid(fallback_valid),
      .fallback      (fallback),
      .buf_rd_addr   (buf_rd_addr),
      .buf_rd_en     (buf_rd_en),
      .buf_rd_data   (buf_rd_data)
  );

  // Feed the engines
  tce_fsmooth_feed #(
      .QUEUE_DEPTH(ENGINE_QUEUE)
  ) u_feed (
      .clk        (clk),
      .rst_n      (rst_n),
      .pass_active(pass_active),
      .pass_ctx   (pass_ctx),
      .pass_abort (pass_abort),
      .epoch      (epoch),
      .groups     (groups),
      .received   (received),
      .window_len (window_len),
      .port_timing(port_timing),
      .buf_rd_en  (buf_rd_en),
      .buf_rd_addr(buf_rd_addr),
      .buf_rd_data(buf_rd_data),
      .dly_rd_en  (dly_rd_en),
      .dly_rd_addr(dly_rd_addr),
      .dly_rd_data(dly_rd_data),
      .idft_done  (idft_done),
      .idft_job   (idft_job),
      .engine_fill(engine_fill),
      .engine_push(engine_push),
      .engine_beat(engine_beat),
      .xform_room (32'(xform_count) < XFORM_QUEUE - 1),
      .xform_push (xform_push),
      .xform      (xform_in),
      .busy       (feed_busy),
      .sat_event  (feed_sat)
  );

  assign sat_event = collect_sat || feed_sat;

  // Take the fullest engine queue for the credit check
  always_comb begin
    engine_fill = '0;
    for (int e = 0; e < FS_ENGINES; e++) begin
      if (engine_count[e] > engine_fill) begin
        engine_fill = engine_count[e];
      end
    end
  end

  // Count transforms from the feeder to the collector
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_count <= '0;
    end else begin
      open_count <= open_count + OPEN_W'(engine_push && engine_beat[0].first)
          - OPEN_W'(result_pop && result[0].last);
    end
  end

  // Hold a new pass until no transform of an older one is left. The epoch
  // in the tag is only three bits wide, so a stale transform could
  // otherwise match the epoch of the new pass after eight flushes.
  assign engines_clear = !feed_busy && (open_count == '0);

  // Run one engine for each antenna of a half
  for (genvar e = 0; e < FS_ENGINES; e++) begin : g_engine
    tce_fifo #(
        .T    (dft_in_t),
        .DEPTH(ENGINE_QUEUE)
    ) u_in_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (engine_push),
        .in_ready (engine_room[e]),
        .in_data  (engine_beat[e]),
        .out_valid(engine_in_valid[e]),
        .out_ready(engine_in_ready[e]),
        .out_data (engine_in[e]),
        .count    (engine_count[e])
    );

    tce_dft #(
        .CFG  (CFG),
        .in_t (dft_in_t),
        .out_t(dft_out_t)
    ) u_dft (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (engine_in_valid[e]),
        .in_ready (engine_in_ready[e]),
        .in_beat  (engine_in[e]),
        .out_valid(engine_out_valid[e]),
        .out_ready(engine_out_ready[e]),
        .out_beat (engine_out[e]),
        .busy     (engine_busy[e])
    );

    tce_fifo #(
        .T    (dft_out_t),
        .DEPTH(RESULT_QUEUE)
    ) u_out_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (engine_out_valid[e]),
        .in_ready (engine_out_ready[e]),
        .in_data  (engine_out[e]),
        .out_valid(result_valid[e]),
        .out_ready(result_pop),
        .out_data (result[e]),
        .count    (result_count[e])
    );

    // Keep the IDFT output of two antennas
    for (genvar b = 0; b < FS_BANKS; b++) begin : g_delay
      tce_ram_1r1w #(
          .WIDTH(32),
          .DEPTH(FS_DLY_ROWS)
      ) u_delay_ram (
          .clk    (clk),
          .wr_en  (dly_wr_en),
          .wr_addr(dly_wr_addr),
          .wr_data(dly_wr_data[e][b]),
          .rd_en  (dly_rd_en[b]),
          .rd_addr(dly_rd_addr[b]),
          .rd_data(dly_rd_data[e][b])
      );
    end
  end

  // Hold the descriptors of transforms in flight
  tce_fifo #(
      .T    (fs_xform_t),
      .DEPTH(XFORM_QUEUE)
  ) u_xform_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (pass_abort),
      .in_valid (xform_push && !pass_abort),
      .in_ready (xform_room),
      .in_data  (xform_in),
      .out_valid(xform_valid),
      .out_ready(xform_pop),
      .out_data (xform_head),
      .count    (xform_count)
  );

  // Collect the engine results
  tce_fsmooth_collect u_collect (
      .clk         (clk),
      .rst_n       (rst_n),
      .pass_abort  (pass_abort),
      .epoch       (epoch),
      .engine_valid(result_valid),
      .engine_pop  (result_pop),
      .engine_beat (result),
      .xform_valid (xform_valid),
      .xform_pop   (xform_pop),
      .xform       (xform_head),
      .dly_wr_en   (dly_wr_en),
      .dly_wr_addr (dly_wr_addr),
      .dly_wr_data (dly_wr_data),
      .idft_done   (idft_done),
      .idft_job    (idft_job),
      .out_wr_en   (out_wr_en),
      .out_wr_addr (out_wr_addr),
      .out_wr_data (out_wr_data),
      .done_valid  (done_valid),
      .done        (done),
      .sat_event   (collect_sat),
      .busy        (collect_busy)
  );

  // Hold the estimates of the pass, by output slot and subcarrier
  for (genvar b = 0; b < OUT_BANKS; b++) begin : g_out_bank
    tce_ram_1r1w #(
        .WIDTH(FS_ENGINES * 32),
        .DEPTH(FS_OUT_ROWS)
    ) u_out_ram (
        .clk    (clk),
        .wr_en  (out_wr_en[b]),
        .wr_addr(out_wr_addr[b]),
        .wr_data(out_wr_data[b]),
        .rd_en  (out_rd_en[b]),
        .rd_addr(out_rd_addr[b]),
        .rd_data(out_rd_data[b])
    );
  end

  // Send the estimates in subcarrier order
  tce_fsmooth_out u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .pass_active   (pass_active),
      .pass_ctx      (pass_ctx),
      .pass_pidx     (pass_pidx),
      .pass_sym      (pass_sym),
      .pass_abort    (pass_abort),
      .input_complete(input_complete),
      .setup_idle    (setup_idle),
      .in_position   (in_position),
      .groups        (groups),
      .holder_valid  (holder_valid),
      .holder        (holder),
      .done_valid    (done_valid),
      .done          (done),
      .out_rd_en     (out_rd_en),
      .out_rd_addr   (out_rd_addr),
      .out_rd_data   (out_rd_data),
      .chan_est_valid(chan_est_valid),
      .chan_est_ready(chan_est_ready),
      .chan_est      (chan_est),
      .pass_done     (pass_done),
      .busy          (out_busy)
  );

  // Hold busy for the context of the running pass
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = pass_active && (pass_ctx == ctx_t'(c));
    end
  end

  // Check the engine tag width
  if ($bits(fs_tag_t) != DFT_TAG_W) begin : g_tag_width
    $error("tce_fsmooth: fs_tag_t is %0d bits, DFT_TAG_W is %0d", $bits(fs_tag_t), DFT_TAG_W);
  end

  // Check invariants
`ifndef SYNTHESIS
  engine_queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) engine_push |-> (engine_room == '1));

  xform_queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) xform_push && !pass_abort |-> xform_room);

  result_in_step_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_pop |-> result_count[0] != '0 && result_count[1] != '0
      && result_count[2] != '0 && result_count[3] != '0);

  drained_at_pass_end_a :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done |-> !feed_busy && !collect_busy);

  open_count_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((open_count == '1) && engine_push && engine_beat[0].first)
      && !((open_count == '0) && result_pop && result[0].last));

  engines_idle_when_clear_a :
  assert property (@(posedge clk) disable iff (!rst_n) open_count == '0 |-> engine_busy == '0);

  no_stale_at_pass_start_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_valid && seq_ready && !pass_active |-> !feed_busy && open_count == '0);

  quiet_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pass_active |-> !chan_est_valid || out_busy);
`endif

endmodule
