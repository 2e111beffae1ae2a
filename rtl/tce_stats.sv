// Channel statistics
module tce_stats
  import tce_pkg::*;
  import tce_stats_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  ctx_cfg_t         [NUM_CTX-1:0] ctx_cfg,
    input  logic             [NUM_CTX-1:0] ctx_flush,
    input  logic                           meas_est_valid,
    input  meas_est_t                      meas_est,
    input  logic                           sym_event_valid,
    input  sym_event_t                     sym_event,
    input  logic                           stats_re_valid,
    output logic                           stats_re_ready,
    input  stats_re_t                      stats_re,
    input  logic                           chan_est_valid,
    output logic                           chan_est_ready,
    input  chan_pair_t                     chan_est,
    output logic                           seg_rd_valid,
    output seg_rd_req_t                    seg_rd_req,
    input  seg_entry_t                     seg_rd_entry,
    output port_timing_tab_t               port_timing,
    output est_meas_tab_t                  est_meas,
    output logic                           port_quality_valid,
    output port_quality_t                  port_quality,
    output logic                           doppler_valid,
    output doppler_t                       doppler,
    output logic                           seg_rec_valid,
    input  logic                           seg_rec_ready,
    output seg_rec_t                       seg_rec,
    output logic                           sat_event,
    output logic             [NUM_CTX-1:0] busy
);

  localparam int unsigned CHAN_WORD_W = MAX_ANT * 2 * 21 + 40;
  localparam int unsigned RESULT_DEPTH = 256;
  localparam int unsigned RECORD_DEPTH = 64;
  localparam int unsigned GEN_W = 2;

  typedef logic [GEN_W-1:0] gen_t;

  typedef struct packed {
    cplx24_t [35:0] cov;
    bfp_exp_t       cov_exp;
  } cov_rec_t;

  typedef struct packed {
    gen_t                  gen;
    ctx_t                  ctx;
    pidx_t                 pidx;
    sym_t                  sym;
    seg_t                  seg;
    seg_entry_t            entry;
    logic                  pass_end;
    logic                  first;
    logic [47:0]           energy_port;
    logic [47:0]           energy_free;
    logic [4:0]            port_res;
    logic [4:0]            free_res;
    logic [MAX_LAYERS-1:0] present;
    logic [MAX_LAYERS-1:0] fault;
  } result_t;

  // Symbol events carry nothing the statistics need in this release.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_event;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_event = ^{sym_event_valid, sym_event};

  // --------------------------------------------------------------------------
  // Measurement stream sums
  // --------------------------------------------------------------------------
  logic                       meas_sums_valid;
  triple_sums_t               meas_sums;
  ramp_sum_t                  meas_ramp;
  logic         [NUM_CTX-1:0] meas_busy;

  tce_stats_meas #(
      .CFG(CFG)
  ) u_meas (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_cfg       (ctx_cfg),
      .ctx_flush     (ctx_flush),
      .meas_est_valid(meas_est_valid),
      .meas_est      (meas_est),
      .sums_valid    (meas_sums_valid),
      .sums          (meas_sums),
      .ramp          (meas_ramp),
      .busy          (meas_busy)
  );

  // --------------------------------------------------------------------------
  // Timing ramps
  // --------------------------------------------------------------------------
  logic [NUM_CTX-1:0] timing_busy;

  tce_stats_timing u_timing (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctx_cfg    (ctx_cfg),
      .ctx_flush  (ctx_flush),
      .ramp_valid (meas_sums_valid),
      .ramp       (meas_ramp),
      .port_timing(port_timing),
      .busy       (timing_busy)
  );

  // --------------------------------------------------------------------------
  // SNR and delay spread
  // --------------------------------------------------------------------------
  logic [NUM_CTX-1:0] quality_busy;

  tce_stats_quality u_quality (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctx_cfg    (ctx_cfg),
      .ctx_flush  (ctx_flush),
      .sums_valid (meas_sums_valid),
      .sums       (meas_sums),
      .port_valid (port_quality_valid),
      .port_result(port_quality),
      .est_meas   (est_meas),
      .busy       (quality_busy)
  );

  // --------------------------------------------------------------------------
  // Segment table port, the channel path first
  // --------------------------------------------------------------------------
  logic        resid_req_valid;
  seg_rd_req_t resid_req;
  logic        chan_req_valid;
  seg_rd_req_t chan_req;

  assign seg_rd_valid = resid_req_valid || chan_req_valid;
  assign seg_rd_req   = chan_req_valid ? chan_req : resid_req;

  // --------------------------------------------------------------------------
  // Residual path
  // --------------------------------------------------------------------------
  result_t               res_in;
  logic                  res_in_valid;
  logic                  res_in_ready;
  logic                  resid_sat;
  logic    [NUM_CTX-1:0] resid_busy;
  gen_t    [NUM_CTX-1:0] gen_q;

  localparam int unsigned RES_W = 20;

  logic                    res_open;
  logic                    cov_re_valid;
  logic                    cov_re_first;
  logic                    cov_re_last;
  logic                    cov_re_counted;
  logic signed [RES_W-1:0] cov_re_real    [MAX_ANT];
  logic signed [RES_W-1:0] cov_re_imag    [MAX_ANT];
  logic                    resid_valid;
  logic                    resid_ready;
  logic                    cov_done;

  tce_stats_resid #(
      .CFG  (CFG),
      .RES_W(RES_W)
  ) u_resid (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_cfg        (ctx_cfg),
      .ctx_flush      (ctx_flush),
      .port_timing    (port_timing),
      .stats_re_valid (stats_re_valid),
      .stats_re_ready (stats_re_ready),
      .stats_re       (stats_re),
      .seg_req_valid  (resid_req_valid),
      .seg_req        (resid_req),
      .seg_req_grant  (!chan_req_valid),
      .seg_entry      (seg_rd_entry),
      .res_valid      (resid_valid),
      .res_ready      (resid_ready),
      .res_ctx        (res_in.ctx),
      .res_pidx       (res_in.pidx),
      .res_sym        (res_in.sym),
      .res_seg        (res_in.seg),
      .res_entry      (res_in.entry),
      .res_pass_end   (res_in.pass_end),
      .res_energy_port(res_in.energy_port),
      .res_energy_free(res_in.energy_free),
      .res_port_res   (res_in.port_res),
      .res_free_res   (res_in.free_res),
      .res_present    (res_in.present),
      .res_fault      (res_in.fault),
      .res_open       (res_open),
      .cov_re_valid   (cov_re_valid),
      .cov_re_first   (cov_re_first),
      .cov_re_last    (cov_re_last),
      .cov_re_counted (cov_re_counted),
      .cov_re_real    (cov_re_real),
      .cov_re_imag    (cov_re_imag),
      .sat_event      (resid_sat),
      .busy           (resid_busy)
  );

  // A result is queued once its covariance is done
  assign res_in_valid = resid_valid && cov_done;
  assign resid_ready  = res_in_ready && cov_done;

  // Restart the slot sums on the first pass of a segment that runs in the job
  logic seg_seen;

  tce_stats_seen u_seen (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctx_cfg  (ctx_cfg),
      .ctx_flush(ctx_flush),
      .rd_ctx   (res_in.ctx),
      .rd_seg   (res_in.seg),
      .seen     (seg_seen),
      .set      (resid_valid && resid_ready && (res_in.present != '0)),
      .set_ctx  (res_in.ctx),
      .set_seg  (res_in.seg)
  );

  assign res_in.first = !seg_seen;

  assign res_in.gen   = gen_q[res_in.ctx];

  // Count flushes, so that queued results of a flushed context are dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_flush[c]) gen_q[c] <= gen_q[c] + gen_t'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Covariance and the result queue
  // --------------------------------------------------------------------------
  logic    res_out_valid;
  logic    res_out_ready;
  result_t res_out;
  logic    res_stale;
  logic    res_pop;
  logic [$clog2(RESULT_DEPTH+1)-1:0] res_count;
  cov_rec_t cov_out;

  if (CFG.en_irc) begin : g_cov
    typedef struct packed {
      result_t  result;
      cov_rec_t cov;
    } queued_t;

    cov_rec_t cov_in;
    queued_t  queue_in;
    queued_t  queue_out;

    tce_stats_cov #(
        .CFG  (CFG),
        .RES_W(RES_W)
    ) u_cov (
        .clk           (clk),
        .rst_n         (rst_n),
        .ctx_flush     (ctx_flush),
        .re_valid      (cov_re_valid),
        .re_first      (cov_re_first),
        .re_last       (cov_re_last),
        .re_counted    (cov_re_counted),
        .re_real       (cov_re_real),
        .re_imag       (cov_re_imag),
        .close_valid   (res_open),
        .close_take    (resid_valid && resid_ready),
        .close_ctx     (res_in.ctx),
        .close_seg     (res_in.seg),
        .close_first   (res_in.first),
        .close_port_res(res_in.port_res),
        .close_free_res(res_in.free_res),
        .close_present (res_in.present),
        .close_done    (cov_done),
        .cov           (cov_in.cov),
        .cov_exp       (cov_in.cov_exp)
    );

    // Queue each result with its covariance
    assign queue_in.result = res_in;
    assign queue_in.cov    = cov_in;

    tce_fifo #(
        .T    (queued_t),
        .DEPTH(RESULT_DEPTH)
    ) u_results (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (res_in_valid),
        .in_ready (res_in_ready),
        .in_data  (queue_in),
        .out_valid(res_out_valid),
        .out_ready(res_out_ready),
        .out_data (queue_out),
        .count    (res_count)
    );

    assign res_out = queue_out.result;
    assign cov_out = queue_out.cov;
  end else begin : g_no_cov
    // Without the covariance its residual taps are left open
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_cov;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      unused_cov = res_open ^ cov_re_valid ^ cov_re_first ^ cov_re_last ^ cov_re_counted;
      for (int a = 0; a < MAX_ANT; a++)
      unused_cov = unused_cov ^ (^cov_re_real[a]) ^ (^cov_re_imag[a]);
    end
    assign cov_done = 1'b1;

    tce_fifo #(
        .T    (result_t),
        .DEPTH(RESULT_DEPTH)
    ) u_results (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (res_in_valid),
        .in_ready (res_in_ready),
        .in_data  (res_in),
        .out_valid(res_out_valid),
        .out_ready(res_out_ready),
        .out_data (res_out),
        .count    (res_count)
    );

    assign cov_out = '0;
  end

  assign res_stale     = res_out_valid && (res_out.gen != gen_q[res_out.ctx]);
  assign res_out_ready = res_stale || res_pop;

  // Results of each context still queued
  logic [NUM_CTX-1:0][$clog2(RESULT_DEPTH+1)-1:0] queued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        queued_q[c] <= queued_q[c] +
            ($clog2(RESULT_DEPTH + 1))'(res_in_valid && res_in_ready && res_in.ctx == ctx_t'(c)) -
            ($clog2(RESULT_DEPTH + 1))'(res_out_valid && res_out_ready && res_out.ctx == ctx_t'(c));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Channel path
  // --------------------------------------------------------------------------
  logic                         head_valid;
  ctx_t                         head_ctx;
  pidx_t                        head_pidx;
  seg_t                         head_seg;
  logic  [ MAX_LAYERS-1:0][4:0] head_count;
  logic  [ MAX_LAYERS-1:0]      head_fault;
  logic                         head_release;
  logic                         pass_done;
  logic                         fin_rd_en;
  logic  [            1:0]      fin_rd_layer;
  logic  [CHAN_WORD_W-1:0]      fin_rd_data;
  logic  [    NUM_CTX-1:0]      chan_busy;

  tce_stats_chan #(
      .CFG        (CFG),
      .CHAN_WORD_W(CHAN_WORD_W)
  ) u_chan (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_cfg       (ctx_cfg),
      .ctx_flush     (ctx_flush),
      .pass_done     (pass_done),
      .fin_waiting   (res_out_valid && !res_stale && (res_out.present != '0)),
      .chan_est_valid(chan_est_valid),
      .chan_est_ready(chan_est_ready),
      .chan_est      (chan_est),
      .seg_req_valid (chan_req_valid),
      .seg_req       (chan_req),
      .seg_req_grant (1'b1),
      .seg_entry     (seg_rd_entry),
      .head_valid    (head_valid),
      .head_ctx      (head_ctx),
      .head_pidx     (head_pidx),
      .head_seg      (head_seg),
      .head_count    (head_count),
      .head_fault    (head_fault),
      .head_release  (head_release),
      .fin_rd_en     (fin_rd_en),
      .fin_rd_layer  (fin_rd_layer),
      .fin_rd_data   (fin_rd_data),
      .busy          (chan_busy)
  );

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  logic                   fin_rec_valid;
  logic                   fin_rec_ready;
  seg_rec_t               fin_rec;
  logic                   finish_sat;
  logic     [NUM_CTX-1:0] finish_busy;

  tce_stats_finish #(
      .CFG        (CFG),
      .CHAN_WORD_W(CHAN_WORD_W)
  ) u_finish (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_flush      (ctx_flush),
      .port_timing    (port_timing),
      .res_valid      (res_out_valid && !res_stale),
      .res_pop        (res_pop),
      .res_ctx        (res_out.ctx),
      .res_pidx       (res_out.pidx),
      .res_sym        (res_out.sym),
      .res_seg        (res_out.seg),
      .res_entry      (res_out.entry),
      .res_pass_end   (res_out.pass_end),
      .res_first      (res_out.first),
      .res_energy_port(res_out.energy_port),
      .res_energy_free(res_out.energy_free),
      .res_port_res   (res_out.port_res),
      .res_free_res   (res_out.free_res),
      .res_present    (res_out.present),
      .res_fault      (res_out.fault),
      .res_cov        (cov_out.cov),
      .res_cov_exp    (cov_out.cov_exp),
      .head_valid     (head_valid),
      .head_ctx       (head_ctx),
      .head_pidx      (head_pidx),
      .head_seg       (head_seg),
      .head_count     (head_count),
      .head_fault     (head_fault),
      .head_release   (head_release),
      .chan_taken     (chan_est_valid && chan_est_ready),
      .pass_done      (pass_done),
      .fin_rd_en      (fin_rd_en),
      .fin_rd_layer   (fin_rd_layer),
      .fin_rd_data    (fin_rd_data),
      .seg_rec_valid  (fin_rec_valid),
      .seg_rec_ready  (fin_rec_ready),
      .seg_rec        (fin_rec),
      .sat_event      (finish_sat),
      .busy           (finish_busy)
  );

  // --------------------------------------------------------------------------
  // Record queue
  // --------------------------------------------------------------------------
  // Queue finished records ahead of the solver, so that its 64 cycles a
  // segment do not hold the channel window and, through it, the estimates.
  // Records of a flushed context are dropped at the head by their generation.
  typedef struct packed {
    gen_t                                  gen;
    ctx_t                                  ctx;
    pidx_t                                 pidx;
    sym_t                                  sym;
    seg_t                                  seg;
    seg_entry_t                            entry;
    cplx16_t [MAX_LAYERS-1:0][MAX_ANT-1:0] h_mean;
    bfp_exp_t                              h_exp;
    mant_t                                 noise_mant;
    bfp_exp_t                              noise_exp;
    phase_t [MAX_LAYERS-1:0]               phase_step;
    logic [MAX_LAYERS-1:0]                 layer_fault;
    logic                                  last;
  } rec_main_t;

  rec_main_t                                                          rec_in;
  cov_rec_t                                                           rec_cov_in;
  logic                                                               rec_head_valid;
  rec_main_t                                                          rec_head;
  cov_rec_t                                                           rec_cov_head;
  logic                                                               rec_stale;
  logic                                                               rec_take;
  logic                                                               doppler_ready;
  logic      [$clog2(RECORD_DEPTH+1)-1:0]                             rec_count;
  logic      [               NUM_CTX-1:0][$clog2(RECORD_DEPTH+1)-1:0] rec_queued_q;

  // Tag the record with the generation of its context
  assign rec_in.gen         = gen_q[fin_rec.ctx];
  assign rec_in.ctx         = fin_rec.ctx;
  assign rec_in.pidx        = fin_rec.pidx;
  assign rec_in.sym         = fin_rec.sym;
  assign rec_in.seg         = fin_rec.seg;
  assign rec_in.entry       = fin_rec.entry;
  assign rec_in.h_mean      = fin_rec.h_mean;
  assign rec_in.h_exp       = fin_rec.h_exp;
  assign rec_in.noise_mant  = fin_rec.noise_mant;
  assign rec_in.noise_exp   = fin_rec.noise_exp;
  assign rec_in.phase_step  = fin_rec.phase_step;
  assign rec_in.layer_fault = fin_rec.layer_fault;
  assign rec_in.last        = fin_rec.last;
  assign rec_cov_in.cov     = fin_rec.cov;
  assign rec_cov_in.cov_exp = fin_rec.cov_exp;

  if (CFG.en_irc) begin : g_record_cov
    typedef struct packed {
      rec_main_t main;
      cov_rec_t  cov;
    } record_t;

    record_t record_in;
    record_t record_head;

    assign record_in.main = rec_in;
    assign record_in.cov  = rec_cov_in;

    tce_fifo #(
        .T    (record_t),
        .DEPTH(RECORD_DEPTH)
    ) u_records (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (fin_rec_valid),
        .in_ready (fin_rec_ready),
        .in_data  (record_in),
        .out_valid(rec_head_valid),
        .out_ready(rec_take),
        .out_data (record_head),
        .count    (rec_count)
    );

    assign rec_head     = record_head.main;
    assign rec_cov_head = record_head.cov;
  end else begin : g_no_record_cov
    // Without the covariance the record carries zeros there
    /* verilator lint_off UNUSEDSIGNAL */
    cov_rec_t unused_cov_in;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_cov_in = rec_cov_in;

    tce_fifo #(
        .T    (rec_main_t),
        .DEPTH(RECORD_DEPTH)
    ) u_records (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (fin_rec_valid),
        .in_ready (fin_rec_ready),
        .in_data  (rec_in),
        .out_valid(rec_head_valid),
        .out_ready(rec_take),
        .out_data (rec_head),
        .count    (rec_count)
    );

    assign rec_cov_head = '0;
  end

  // Present the head
  assign seg_rec.ctx = rec_head.ctx;
  assign seg_rec.pidx = rec_head.pidx;
  assign seg_rec.sym = rec_head.sym;
  assign seg_rec.seg = rec_head.seg;
  assign seg_rec.entry = rec_head.entry;
  assign seg_rec.h_mean = rec_head.h_mean;
  assign seg_rec.h_exp = rec_head.h_exp;
  assign seg_rec.noise_mant = rec_head.noise_mant;
  assign seg_rec.noise_exp = rec_head.noise_exp;
  assign seg_rec.cov = rec_cov_head.cov;
  assign seg_rec.cov_exp = rec_cov_head.cov_exp;
  assign seg_rec.phase_step = rec_head.phase_step;
  assign seg_rec.layer_fault = rec_head.layer_fault;
  assign seg_rec.last = rec_head.last;

  assign rec_stale = rec_head_valid && ((rec_head.gen != gen_q[rec_head.ctx])
                                        || ctx_flush[rec_head.ctx]);
  // Send a record only while the Doppler path can take it
  assign seg_rec_valid = rec_head_valid && !rec_stale && doppler_ready;
  assign rec_take = rec_head_valid && (rec_stale || (seg_rec_ready && doppler_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_queued_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        rec_queued_q[c] <= rec_queued_q[c] + ($clog2(RECORD_DEPTH + 1))
            '(fin_rec_valid && fin_rec_ready && fin_rec.ctx == ctx_t'(c)) -
            ($clog2(RECORD_DEPTH + 1))'(rec_take && rec_head.ctx == ctx_t'(c));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Saturation and busy
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sat_event <= 1'b0;
    else sat_event <= resid_sat || finish_sat;
  end

  // --------------------------------------------------------------------------
  // Doppler
  // --------------------------------------------------------------------------
  logic [NUM_CTX-1:0] doppler_busy;

  tce_stats_doppler #(
      .CFG(CFG)
  ) u_doppler (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx_cfg      (ctx_cfg),
      .ctx_flush    (ctx_flush),
      .rec_ready    (doppler_ready),
      .rec_valid    (seg_rec_valid && seg_rec_ready),
      .rec          (seg_rec),
      .doppler_valid(doppler_valid),
      .doppler      (doppler),
      .busy         (doppler_busy)
  );

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = meas_busy[c] || timing_busy[c] || quality_busy[c] || doppler_busy[c] || resid_busy[c] || chan_busy[c] || finish_busy[c]
             || (queued_q[c] != '0) || (rec_queued_q[c] != '0);
    end
  end

`ifndef SYNTHESIS
  // Assertions
  seg_rd_one_owner_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_rd_valid |-> 32'(seg_rd_req.seg) < 32'(ctx_cfg[seg_rd_req.ctx].num_seg));

  records_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rec_count) <= RECORD_DEPTH);

  results_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(res_count) <= RESULT_DEPTH);
`endif

endmodule
