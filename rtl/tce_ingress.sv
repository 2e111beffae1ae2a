// Sample ingress
module tce_ingress
  import tce_pkg::*;
  import tce_ingress_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         slot_tick,
    input  logic                                                         s_axis_iq_tvalid,
    output logic                                                         s_axis_iq_tready,
    input  logic       [       127:0]                                    s_axis_iq_tdata,
    input  logic       [        15:0]                                    s_axis_iq_tuser,
    input  logic                                                         s_axis_iq_tlast,
    // Only the timer and window fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tce_ctrl_t                                                    ctrl,
    input  ctx_cfg_t   [ NUM_CTX-1:0]                                    ctx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [ NUM_CTX-1:0]                                    ctx_flush,
    input  logic       [ NUM_CTX-1:0][     MAX_USERS-1:0]                user_abort,
    input  logic       [ NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] pilot_ready,
    output logic                                                         ring_wr_valid,
    output ring_wr_t                                                     ring_wr,
    input  logic       [MAX_RING-1:0]                                    rslot_release_ls,
    input  logic       [MAX_RING-1:0]                                    rslot_release_eq,
    output logic                                                         meas_valid,
    output meas_beat_t                                                   meas_beat,
    output logic                                                         sym_event_valid,
    output sym_event_t                                                   sym_event,
    output logic                                                         abort_valid,
    output abort_req_t                                                   abort_req,
    output logic                                                         rec_valid,
    input  logic                                                         rec_ready,
    output rec_event_t                                                   rec_event,
    output logic       [         2:0]                                    idle_inc,
    output logic       [         2:0]                                    drop_inc,
    output logic                                                         rec_lost,
    output logic                                                         ring_full,
    output logic       [ NUM_CTX-1:0]                                    busy
);

  localparam int unsigned RING = CFG.ring_symbols;
  localparam int unsigned JOB_DEPTH = 32;
  localparam int unsigned JOB_PORTS = TRACK_PORTS + 1 + EVENT_BANKS;
  localparam int unsigned JOB_RESERVE = 8;
  localparam int unsigned FREE_W = $clog2(JOB_DEPTH) + 1;

  // Input stage
  logic                                      beat_valid_q;
  logic        [  GROUP_ANT-1:0][      31:0] beat_data_q;
  // The reserved TUSER bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  iq_tuser_t                                 beat_user_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      beat_last_q;
  logic                                      tick_q;
  logic                                      timer_write_q;
  slot_t                                     timer_value_q;

  // Slot timer, binding and users
  slot_t                                     timer_slot_q;
  logic        [      CYC_W-1:0]             beat_time;
  logic        [      WIN_W-1:0]             open_window;
  slot_bind_t                                bind_q;
  logic                                      flushed_q;
  slot_bind_t                                new_bind;
  beats_t                                    new_expected;
  slot_t                                     new_slot;
  logic                                      next_loaded;
  logic        [  MAX_USERS-1:0]             late_users;
  logic        [  MAX_USERS-1:0]             sym_users;
  logic        [  MAX_USERS-1:0]             active_users;
  pidx_t                                     start_pidx;
  prb_t                                      pos_prb;
  logic                                      in_alloc;

  // Ring slots
  logic        [       RING-1:0]             free;
  logic        [    NUM_CTX-1:0]             ctx_valid;
  logic        [       RING-1:0]             alloc_hot;
  logic        [       RING-1:0]             self_free;
  ctx_t                                      alloc_ctx;
  rslot_t                                    alloc_index;
  logic                                      alloc_found;
  logic                                      last_free;

  // Tracker decisions
  sym_t                                      open_sym_d;
  logic                                      open_bank_d;
  logic                                      open_valid;
  logic                                      start_valid;
  logic                                      result_a_valid;
  sym_result_t                               result_a;
  logic                                      result_b_valid;
  sym_result_t                               result_b;
  logic                                      track_bank;
  logic        [TRACK_PORTS-1:0]             push_valid;
  rec_job_t    [TRACK_PORTS-1:0]             push_data;
  logic        [TRACK_PORTS-1:0]             push_valid_q;
  rec_job_t    [TRACK_PORTS-1:0]             push_data_q;
  logic                                      late_next;

  // Outputs of the sample path
  logic                                      late_valid_q;
  abort_req_t                                late_req_q;
  logic                                      lost_valid;
  logic                                      lost_ack;
  abort_req_t                                lost_req;
  logic        [            5:0]             job_free;
  logic                                      job_lost;
  logic        [  JOB_PORTS-1:0][FREE_W-1:0] job_reserve;
  logic        [  JOB_PORTS-1:0]             job_merge_ok;
  logic                                      job_out_valid;
  logic                                      job_out_ready;
  rec_job_t                                  job_out;
  logic                                      events_job_valid;
  rec_job_t                                  events_job;
  logic        [EVENT_BANKS-1:0]             flush_valid;
  rec_job_t    [EVENT_BANKS-1:0]             flush_job;
  logic        [    NUM_CTX-1:0]             events_busy;
  logic                                      rec_busy;

  // Take every beat while out of reset
  assign s_axis_iq_tready = rst_n;

  // Register the inputs and keep the symbol windows
  tce_ingress_timer u_timer (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot_tick       (slot_tick),
      .s_axis_iq_tvalid(s_axis_iq_tvalid),
      .s_axis_iq_tdata (s_axis_iq_tdata),
      .s_axis_iq_tuser (s_axis_iq_tuser),
      .s_axis_iq_tlast (s_axis_iq_tlast),
      .timer_slot_write(ctrl.timer_slot_write),
      .timer_slot      (ctrl.timer_slot),
      .symbol_period   (ctrl.symbol_period),
      .late_margin     (ctrl.late_margin),
      .beat_valid      (beat_valid_q),
      .beat_data       (beat_data_q),
      .beat_user       (beat_user_q),
      .beat_last       (beat_last_q),
      .tick            (tick_q),
      .timer_write     (timer_write_q),
      .timer_value     (timer_value_q),
      .beat_time       (beat_time),
      .window_sym      (open_sym_d),
      .window          (open_window)
  );

  // Bind slots and test users
  assign new_slot = timer_write_q ? timer_value_q : timer_slot_q + 1'b1;

  tce_ingress_users #(
      .CFG(CFG)
  ) u_users (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_cfg     (ctx_cfg),
      .user_abort  (user_abort),
      .pilot_ready (pilot_ready),
      .tick        (tick_q),
      .new_slot    (new_slot),
      .binding     (bind_q),
      .start_sym   (beat_user_q.sym),
      .active_users(active_users),
      .prb         (pos_prb),
      .new_bind    (new_bind),
      .new_expected(new_expected),
      .next_loaded (next_loaded),
      .start_pidx  (start_pidx),
      .late_users  (late_users),
      .sym_users   (sym_users),
      .in_alloc    (in_alloc)
  );


  // Keep the ring slots
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ctx_valid[ctx] = ctx_cfg[ctx].valid;
    end
  end

  tce_ingress_rslots #(
      .CFG(CFG)
  ) u_rslots (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctx_valid  (ctx_valid),
      .ctx_flush  (ctx_flush),
      .release_ls (rslot_release_ls),
      .release_eq (rslot_release_eq),
      .self_free  (self_free),
      .alloc_hot  (alloc_hot),
      .alloc_ctx  (alloc_ctx),
      .free       (free),
      .alloc_found(alloc_found),
      .alloc_index(alloc_index),
      .last_free  (last_free)
  );

  // Track symbols
  tce_ingress_track #(
      .CFG(CFG)
  ) u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_valid    (beat_valid_q),
      .beat_data     (beat_data_q),
      .beat_user     (beat_user_q),
      .beat_last     (beat_last_q),
      .tick          (tick_q),
      .timer_write   (timer_write_q),
      .timer_value   (timer_value_q),
      .beat_time     (beat_time),
      .open_window   (open_window),
      .ctx_flush     (ctx_flush),
      .new_slot      (new_slot),
      .new_bind      (new_bind),
      .new_expected  (new_expected),
      .next_loaded   (next_loaded),
      .start_pidx    (start_pidx),
      .late_users    (late_users),
      .sym_users     (sym_users),
      .in_alloc      (in_alloc),
      .alloc_found   (alloc_found),
      .alloc_index   (alloc_index),
      .last_free     (last_free),
      .free          (free),
      .track_bank    (track_bank),
      .timer_slot_q  (timer_slot_q),
      .bind_q        (bind_q),
      .flushed_q     (flushed_q),
      .open_sym_d    (open_sym_d),
      .active_users  (active_users),
      .pos_prb       (pos_prb),
      .open_valid    (open_valid),
      .start_valid   (start_valid),
      .open_bank_d   (open_bank_d),
      .result_a_valid(result_a_valid),
      .result_a      (result_a),
      .result_b_valid(result_b_valid),
      .result_b      (result_b),
      .push_valid    (push_valid),
      .push_data     (push_data),
      .alloc_hot     (alloc_hot),
      .self_free     (self_free),
      .alloc_ctx     (alloc_ctx),
      .late_next     (late_next),
      .ring_wr_valid (ring_wr_valid),
      .ring_wr       (ring_wr),
      .meas_valid    (meas_valid),
      .meas_beat     (meas_beat),
      .idle_inc      (idle_inc),
      .drop_inc      (drop_inc),
      .ring_full     (ring_full)
  );

  // Symbol events
  tce_ingress_events u_events (
      .clk            (clk),
      .rst_n          (rst_n),
      .open_valid     (open_valid),
      .open_bind      (new_bind),
      .start_valid    (start_valid),
      .start_bank     (open_bank_d),
      .start_sym      (beat_user_q.sym),
      .result_a_valid (result_a_valid),
      .result_a       (result_a),
      .result_b_valid (result_b_valid),
      .result_b       (result_b),
      .ctx_flush      (ctx_flush),
      .track_bank     (track_bank),
      .job_free       (job_free),
      .job_valid      (events_job_valid),
      .job            (events_job),
      .flush_valid    (flush_valid),
      .flush_job      (flush_job),
      .sym_event_valid(sym_event_valid),
      .sym_event      (sym_event),
      .busy           (events_busy)
  );

  // Register the tracker jobs. Their counts come from the context through an
  // add, and the queue's merge adds again, which is too much for one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid_q <= '0;
    end else begin
      push_valid_q <= push_valid;
    end
  end

  always_ff @(posedge clk) begin
    push_data_q <= push_data;
  end

  // Record jobs, emitter first. Tracker jobs cannot wait, because the input
  // is never stalled, so one that finds no room is merged into a queued job
  // of its key. Duplicate and wrong-slot jobs leave the last entries to the
  // jobs that carry counts or aborts.
  always_comb begin
    job_reserve  = '0;
    job_merge_ok = '0;
    for (int port = 0; port < TRACK_PORTS; port++) begin
      job_merge_ok[1+EVENT_BANKS+port] = 1'b1;
      if (push_data_q[port].kind inside {JOB_DUP, JOB_WRONG_SLOT}) begin
        job_reserve[1+EVENT_BANKS+port] = FREE_W'(JOB_RESERVE);
      end
    end
  end

  tce_ingress_jobq #(
      .DEPTH(JOB_DEPTH),
      .PUSH (JOB_PORTS)
  ) u_jobq (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_valid  ({push_valid_q, flush_valid, events_job_valid}),
      .push_data   ({push_data_q, flush_job, events_job}),
      .push_reserve(job_reserve),
      .push_merge  (job_merge_ok),
      .free        (job_free),
      .lost        (job_lost),
      .out_valid   (job_out_valid),
      .out_ready   (job_out_ready),
      .out_data    (job_out)
  );

  // Count a tracker job that found neither room nor a job to merge into
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_lost <= 1'b0;
    end else begin
      rec_lost <= job_lost;
    end
  end

  tce_ingress_rec #(
      .CFG(CFG)
  ) u_rec (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_valid (job_out_valid),
      .job_ready (job_out_ready),
      .job       (job_out),
      .ctx_cfg   (ctx_cfg),
      .user_abort(user_abort),
      .rec_valid (rec_valid),
      .rec_ready (rec_ready),
      .rec_event (rec_event),
      .lost_valid(lost_valid),
      .lost_ack  (lost_ack),
      .lost_req  (lost_req),
      .busy      (rec_busy)
  );

  // Send aborts, late pilots first
  assign lost_ack = lost_valid && !late_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid_q <= 1'b0;
      late_req_q   <= '0;
      abort_valid  <= 1'b0;
      abort_req    <= '0;
    end else begin
      if (late_next) begin
        late_valid_q <= 1'b1;
        late_req_q   <= '{ctx: alloc_ctx, users: late_users, code: REC_PILOT_LATE};
      end else if (late_valid_q || ctx_flush[late_req_q.ctx]) begin
        late_valid_q <= 1'b0;
      end
      abort_valid <= (late_valid_q && !ctx_flush[late_req_q.ctx]) || lost_valid;
      abort_req   <= late_valid_q ? late_req_q : lost_req;
    end
  end

  // Report the contexts still in use
  always_comb begin
    busy = events_busy;
    if (bind_q.has_job && !flushed_q) begin
      busy[bind_q.ctx] = 1'b1;
    end
    if (late_valid_q) begin
      busy[late_req_q.ctx] = 1'b1;
    end
    if (meas_valid) begin
      busy[meas_beat.ctx] = 1'b1;
    end
    if (abort_valid) begin
      busy[abort_req.ctx] = 1'b1;
    end
    if (job_out_valid || rec_busy || (push_valid_q != '0)) begin
      busy = '1;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  tready_in_reset_a :
  assert property (@(posedge clk) !rst_n |-> !s_axis_iq_tready);

  job_queue_keeps_events_a :
  assert property (@(posedge clk) disable iff (!rst_n) events_job_valid |-> (job_free != '0));

`endif

endmodule
