// Job control
module tce_job
  import tce_pkg::*;
#(
    parameter tce_cfg_t          CFG           = tce_pkg::TCE_CFG,
    parameter type               axil_req_t    = tce_pkg::axil_req_t,
    parameter type               axil_rsp_t    = tce_pkg::axil_rsp_t,
    parameter bit                IRC_SUPPORT   = 1'b1,
    parameter logic        [7:0] EST_SUPPORT   = 8'b0001_1111,
    parameter int unsigned       LAYER_SUPPORT = CFG.num_layers
) (
    input  logic                                                          clk,
    /* verilator lint_off SYNCASYNCNET */
    // The register slave gates its ready outputs with the reset.
    input  logic                                                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  axil_req_t                                                     s_axil_req,
    output axil_rsp_t                                                     s_axil_rsp,
    output logic                                                          irq,
    output tce_ctrl_t                                                     ctrl,
    input  tce_stat_t                                                     stat,
    output logic                                                          desc_req_valid,
    input  logic                                                          desc_req_ready,
    output dma_req_t                                                      desc_req,
    input  logic                                                          desc_rsp_valid,
    output logic                                                          desc_rsp_ready,
    input  dma_rd_rsp_t                                                   desc_rsp,
    output logic                                                          pilot_req_valid,
    input  logic                                                          pilot_req_ready,
    output dma_req_t                                                      pilot_req,
    input  logic                                                          pilot_done_valid,
    input  pilot_done_t                                                   pilot_done,
    output ctx_cfg_t    [ NUM_CTX-1:0]                                    ctx_cfg,
    output logic        [ NUM_CTX-1:0]                                    ctx_flush,
    output logic        [ NUM_CTX-1:0][     MAX_USERS-1:0]                user_abort,
    output logic        [ NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] pilot_ready,
    input  logic        [NUM_BUSY-1:0][       NUM_CTX-1:0]                unit_busy,
    input  logic                                                          slot_tick,
    input  logic                                                          sym_event_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the slot end is used here; the other fields serve the data path.
    input  sym_event_t                                                    sym_event,
    input  logic                                                          abort_ingress_valid,
    // The abort code is recorded by the sender, so it is not used here.
    input  abort_req_t                                                    abort_ingress,
    input  logic                                                          abort_ls_valid,
    input  abort_req_t                                                    abort_ls,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                          flush_req_valid,
    input  ctx_t                                                          flush_req_ctx,
    input  logic                                                          flush_oldest,
    input  logic                                                          seg_rd_a_valid,
    input  seg_rd_req_t                                                   seg_rd_a_req,
    output seg_entry_t                                                    seg_rd_a_entry,
    input  logic                                                          seg_rd_b_valid,
    input  seg_rd_req_t                                                   seg_rd_b_req,
    output seg_entry_t                                                    seg_rd_b_entry,
    output logic                                                          rec_valid,
    input  logic                                                          rec_ready,
    output rec_event_t                                                    rec_event,
    output logic                                                          dma_quiesce,
    input  logic                                                          dma_idle
);

  localparam int unsigned REC_DEPTH = 8;

  typedef enum logic [1:0] {
    SR_IDLE,
    SR_QUIESCE,
    SR_FLUSH,
    SR_WAIT
  } srst_state_e;

  // Context state
  ctx_cfg_t    [            NUM_CTX-1:0]                                         ctx_q;
  logic        [            NUM_CTX-1:0]                                         flushed_q;
  logic        [            NUM_CTX-1:0]                                         missed_q;
  logic        [            NUM_CTX-1:0]                                         flush_q;
  logic        [            NUM_CTX-1:0]                                         busy_low_q;
  logic        [            NUM_CTX-1:0][     MAX_USERS-1:0]                     abort_q;
  logic        [            NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][     MAX_USERS-1:0] ready_q;
  logic        [            NUM_CTX-1:0][     MAX_USERS-1:0][MAX_PILOT_SYMS-1:0] pidx_q;
  ctx_t                                                                          older_q;
  logic        [            NUM_CTX-1:0]                                         pilot_load_q;

  // Pending records
  logic        [            NUM_CTX-1:0]                                         late_pend_q;
  logic        [            NUM_CTX-1:0]                                         slot_pend_q;
  logic        [            NUM_CTX-1:0][     MAX_USERS-1:0]                     user_pend_q;
  slot_t       [            NUM_CTX-1:0]                                         pend_slot_q;

  srst_state_e                                                                   srst_q;

  // Register file signals
  logic                                                                          srst_start;
  logic                                                                          srst_active;
  logic                                                                          srst_done;
  logic                                                                          queue_clear;
  logic                                                                          queue_valid;
  addr_t                                                                         queue_addr;
  logic                                                                          queue_pop;
  logic                                                                          sw_abort_valid;
  slot_t                                                                         sw_abort_slot;
  logic                                                                          sw_abort_whole;
  logic        [          MAX_USERS-1:0]                                         sw_abort_users;
  logic                                                                          job_done;
  logic                                                                          job_reject;
  logic                                                                          status_load;
  logic        [                   31:0]                                         job_status;
  logic        [                    3:0]                                         reject_reason;
  logic        [            NUM_CTX-1:0]                                         ctx_valid;
  logic        [            NUM_CTX-1:0]                                         ctx_loaded;

  // Validation signals
  logic                                                                          check_idle;
  logic                                                                          check_owed;
  logic                                                                          check_commit;
  ctx_t                                                                          check_ctx;
  ctx_cfg_t                                                                      check_job;
  logic        [          MAX_USERS-1:0][MAX_PILOT_SYMS-1:0]                     check_pidx;
  logic                                                                          check_rec_valid;
  logic                                                                          check_rec_ready;
  rec_event_t                                                                    check_rec;
  logic                                                                          seg_start;
  logic                                                                          seg_done;
  logic        [                    8:0]                                         seg_count;

  // Pilot fetch signals
  logic        [            NUM_CTX-1:0]                                         pilot_drop;
  logic        [            NUM_CTX-1:0]                                         pilot_waiting;
  logic        [            NUM_CTX-1:0]                                         pilot_outstanding;

  // Record queue signals
  logic                                                                          fifo_in_valid;
  logic                                                                          fifo_in_ready;
  rec_event_t                                                                    fifo_in;
  logic        [$clog2(REC_DEPTH+1)-1:0]                                         fifo_count;

  logic                                                                          abandon;
  logic                                                                          srst_flush;
  logic                                                                          start_job;
  ctx_t                                                                          start_ctx;
  logic        [            NUM_CTX-1:0]                                         ctx_free;
  logic        [            NUM_CTX-1:0]                                         busy_now;
  logic        [            NUM_CTX-1:0]                                         release_now;
  logic        [            NUM_CTX-1:0]                                         flush_now;
  logic        [            NUM_CTX-1:0]                                         all_ready;
  logic        [            NUM_CTX-1:0]                                         sw_match;
  logic        [            NUM_CTX-1:0]                                         pend_any;
  logic                                                                          oldest_any;
  ctx_t                                                                          oldest_loaded;

  // Slot timer copy and the last slot that ended
  slot_t                                                                         timer_slot_q;
  slot_t                                                                         ended_slot_q;
  logic                                                                          ended_valid_q;
  slot_t                                                                         check_ahead;
  logic                                                                          check_passed;

  // Register file
  tce_job_regs #(
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t),
      .REPORTS   (CFG.en_sounding),
      .LMMSE     (CFG.en_lmmse)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_req       (s_axil_req),
      .s_axil_rsp       (s_axil_rsp),
      .irq              (irq),
      .ctrl             (ctrl),
      .stat             (stat),
      .ctx_valid        (ctx_valid),
      .ctx_loaded       (ctx_loaded),
      .dma_idle         (dma_idle),
      .srst_start       (srst_start),
      .srst_active      (srst_active),
      .srst_done        (srst_done),
      .queue_clear      (queue_clear),
      .queue_valid      (queue_valid),
      .queue_addr       (queue_addr),
      .queue_pop        (queue_pop),
      .abort_valid      (sw_abort_valid),
      .abort_slot       (sw_abort_slot),
      .abort_whole      (sw_abort_whole),
      .abort_users      (sw_abort_users),
      .job_done         (job_done),
      .job_reject       (job_reject),
      .job_status_load  (status_load),
      .job_status       (job_status),
      .job_reject_reason(reject_reason)
  );

  // Start the next job in a free context
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_valid[c]  = ctx_q[c].valid;
      ctx_loaded[c] = ctx_q[c].loaded;
      pend_any[c]   = late_pend_q[c] || slot_pend_q[c] || (user_pend_q[c] != '0);
      ctx_free[c]   = !ctx_q[c].valid && !pend_any[c];
    end
  end

  assign start_ctx = ctx_free[0] ? 1'b0 : 1'b1;
  assign start_job = ctrl.enable && !srst_active && (srst_q == SR_IDLE) && check_idle
      && queue_valid && (ctx_free != '0);
  assign queue_pop = start_job;
  assign abandon = (srst_q != SR_IDLE);

  // Descriptor fetch and validation
  tce_job_check #(
      .CFG          (CFG),
      .IRC_SUPPORT  (IRC_SUPPORT),
      .EST_SUPPORT  (EST_SUPPORT),
      .LAYER_SUPPORT(LAYER_SUPPORT)
  ) u_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start_job),
      .start_addr    (queue_addr),
      .start_ctx     (start_ctx),
      .abandon       (abandon),
      .forget        (srst_flush),
      .idle          (check_idle),
      .owed          (check_owed),
      .desc_req_valid(desc_req_valid),
      .desc_req_ready(desc_req_ready),
      .desc_req      (desc_req),
      .desc_rsp_valid(desc_rsp_valid),
      .desc_rsp_ready(desc_rsp_ready),
      .desc_rsp      (desc_rsp),
      .seg_start     (seg_start),
      .seg_done      (seg_done),
      .seg_count     (seg_count),
      .commit        (check_commit),
      .job_ctx       (check_ctx),
      .job           (check_job),
      .job_pidx      (check_pidx),
      .rec_valid     (check_rec_valid),
      .rec_ready     (check_rec_ready),
      .rec_event     (check_rec),
      .job_reject    (job_reject),
      .status_load   (status_load),
      .status        (job_status),
      .reject_reason (reject_reason)
  );

  // Segment tables
  tce_job_seg u_seg (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (seg_start),
      .abandon   (abandon),
      .walk_ctx  (check_ctx),
      .job       (check_job),
      .done      (seg_done),
      .count     (seg_count),
      .rd_a_valid(seg_rd_a_valid),
      .rd_a_req  (seg_rd_a_req),
      .rd_a_entry(seg_rd_a_entry),
      .rd_b_valid(seg_rd_b_valid),
      .rd_b_req  (seg_rd_b_req),
      .rd_b_entry(seg_rd_b_entry)
  );

  // Pilot fetch requests
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      pilot_drop[c] = !ctx_q[c].valid || flushed_q[c] || missed_q[c] || ctx_q[c].slot_ended;
    end
  end

  tce_job_pilot u_pilot (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctx_cfg    (ctx_q),
      .ctx_pidx   (pidx_q),
      .load       (pilot_load_q),
      .drop       (pilot_drop),
      .older      (older_q),
      .hold       (abandon),
      .done_valid (pilot_done_valid),
      .done_ctx   (pilot_done.ctx),
      .req_valid  (pilot_req_valid),
      .req_ready  (pilot_req_ready),
      .req        (pilot_req),
      .waiting    (pilot_waiting),
      .outstanding(pilot_outstanding)
  );

  // Loaded once every accepted user has its first pilot symbol or is aborted
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      all_ready[c] = 1'b1;
      for (int u = 0; u < MAX_USERS; u++) begin
        logic first_ready;
        logic found;
        first_ready = 1'b0;
        found       = 1'b0;
        for (int p = 0; p < MAX_PILOT_SYMS; p++) begin
          if (pidx_q[c][u][p] && !found) begin
            first_ready = ready_q[c][p][u];
            found       = 1'b1;
          end
        end
        if (ctx_q[c].users[u].valid && !abort_q[c][u] && !first_ready) begin
          all_ready[c] = 1'b0;
        end
      end
    end
  end

  // Release when the slot is over and every unit is idle for two cycles
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy_now[c] = 1'b0;
      for (int b = 0; b < NUM_BUSY; b++) begin
        busy_now[c] = busy_now[c] || unit_busy[b][c];
      end
      release_now[c] = ctx_q[c].valid && (ctx_q[c].slot_ended || missed_q[c] || flushed_q[c])
          && !pilot_waiting[c] && !pilot_outstanding[c] && busy_low_q[c]
          && !busy_now[c] && !pend_any[c] && !flush_q[c];
    end
  end

  // Keep the timer's slot as tce_ingress does, and the last slot whose end
  // event went by. The end event of a slot can come before the tick that
  // starts the next one, so a job of the timer's own slot may have passed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_slot_q  <= '1;
      ended_slot_q  <= '0;
      ended_valid_q <= 1'b0;
    end else begin
      if (slot_tick) begin
        timer_slot_q <= ctrl.timer_slot_write ? ctrl.timer_slot : timer_slot_q + slot_t'(1);
      end else if (ctrl.timer_slot_write) begin
        timer_slot_q <= ctrl.timer_slot;
      end

      if (ctrl.timer_slot_write) begin
        ended_valid_q <= 1'b0;
      end else if (sym_event_valid && sym_event.slot_end) begin
        ended_slot_q  <= sym_event.slot;
        ended_valid_q <= 1'b1;
      end
    end
  end

  // Decide at load whether the job's slot has passed, with the window of the
  // slot-order check
  assign check_ahead = check_job.slot - timer_slot_q;
  assign check_passed = (check_ahead > slot_t'(127)) || ((check_ahead == '0)
      && ((ended_valid_q && (ended_slot_q == check_job.slot))
          || (sym_event_valid && sym_event.slot_end && (sym_event.slot == check_job.slot))));

  // Oldest loaded context for the ring-full flush
  always_comb begin
    oldest_any    = ctx_q[0].loaded || ctx_q[1].loaded;
    oldest_loaded = older_q;
    if (!ctx_q[0].loaded) begin
      oldest_loaded = 1'b1;
    end else if (!ctx_q[1].loaded) begin
      oldest_loaded = 1'b0;
    end
  end

  // Software abort match and flush requests
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      sw_match[c] = sw_abort_valid && ctx_q[c].valid && !flushed_q[c] && !release_now[c]
          && (ctx_q[c].slot == sw_abort_slot);
      flush_now[c] = srst_flush || (ctx_q[c].valid && !flushed_q[c] && !release_now[c]
          && ((sw_match[c] && sw_abort_whole) || (flush_req_valid && (flush_req_ctx == ctx_t'(c)))
              || (flush_oldest && oldest_any && (oldest_loaded == ctx_t'(c)))));
    end
  end

  // Context registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q        <= '0;
      flushed_q    <= '0;
      missed_q     <= '0;
      flush_q      <= '0;
      busy_low_q   <= '0;
      older_q      <= '0;
      pilot_load_q <= '0;
    end else begin
      flush_q      <= flush_now;
      pilot_load_q <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        busy_low_q[c] <= !busy_now[c];

        if (check_commit && (check_ctx == ctx_t'(c))) begin
          ctx_q[c]            <= check_job;
          ctx_q[c].valid      <= 1'b1;
          ctx_q[c].loaded     <= 1'b0;
          ctx_q[c].slot_ended <= 1'b0;
          ctx_q[c].epoch      <= ctx_q[c].epoch + epoch_t'(1);
          flushed_q[c]        <= 1'b0;
          missed_q[c]         <= check_passed;
          pilot_load_q[c]     <= 1'b1;
        end else if (release_now[c]) begin
          ctx_q[c].valid      <= 1'b0;
          ctx_q[c].loaded     <= 1'b0;
          ctx_q[c].slot_ended <= 1'b0;
          flushed_q[c]        <= 1'b0;
          missed_q[c]         <= 1'b0;
        end else if (ctx_q[c].valid) begin
          if (flush_now[c]) begin
            flushed_q[c]    <= 1'b1;
            ctx_q[c].loaded <= 1'b0;
          end else if (!flushed_q[c] && !missed_q[c] && all_ready[c] && !pilot_load_q[c]) begin
            ctx_q[c].loaded <= 1'b1;
          end

          // Slot end, bound or missed
          if (sym_event_valid && sym_event.slot_end) begin
            if (sym_event.has_job && (sym_event.ctx == ctx_t'(c))) begin
              ctx_q[c].slot_ended <= 1'b1;
            end else if (!sym_event.has_job && !ctx_q[c].slot_ended && !missed_q[c]
                         && !flushed_q[c] && !flush_now[c]
                         && (ctx_q[c].slot == sym_event.slot)) begin
              missed_q[c]     <= 1'b1;
              ctx_q[c].loaded <= 1'b0;
            end
          end
        end
      end

      // Track which valid context started first
      if (check_commit) begin
        older_q <= (ctx_q[!check_ctx].valid && !release_now[!check_ctx]) ? !check_ctx : check_ctx;
      end else if (release_now[older_q]) begin
        older_q <= !older_q;
      end
    end
  end

  // Per-user abort and ready bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= '0;
      ready_q <= '0;
      pidx_q  <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (check_commit && (check_ctx == ctx_t'(c))) begin
          abort_q[c] <= '0;
          ready_q[c] <= '0;
          pidx_q[c]  <= check_pidx;
        end else if (release_now[c]) begin
          abort_q[c] <= '0;
          ready_q[c] <= '0;
        end else if (ctx_q[c].valid) begin
          logic [MAX_USERS-1:0] set;
          set = '0;
          if (abort_ingress_valid && (abort_ingress.ctx == ctx_t'(c))) begin
            set = set | abort_ingress.users;
          end
          if (abort_ls_valid && (abort_ls.ctx == ctx_t'(c))) begin
            set = set | abort_ls.users;
          end
          if (pilot_done_valid && pilot_done.error && (pilot_done.ctx == ctx_t'(c))) begin
            set[pilot_done.user] = 1'b1;
          end
          if (sw_match[c] && !sw_abort_whole) begin
            for (int u = 0; u < MAX_USERS; u++) begin
              if (ctx_q[c].users[u].valid && sw_abort_users[u]) begin
                set[u] = 1'b1;
              end
            end
          end
          abort_q[c] <= abort_q[c] | set;
          if (pilot_done_valid && !pilot_done.error && (pilot_done.ctx == ctx_t'(c))) begin
            ready_q[c][pilot_done.pidx][pilot_done.user] <= 1'b1;
          end
        end
      end
    end
  end

  assign ctx_cfg     = ctx_q;
  assign ctx_flush   = flush_q;
  assign user_abort  = abort_q;
  assign pilot_ready = ready_q;

  // Job done count
  always_comb begin
    job_done = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (release_now[c] && ctx_q[c].slot_ended && !flushed_q[c] && !missed_q[c]) begin
        job_done = 1'b1;
      end
    end
  end

  // Soft reset sequence
  assign srst_flush  = (srst_q == SR_FLUSH);
  assign queue_clear = srst_flush;
  assign srst_done   = (srst_q == SR_WAIT) && !ctx_q[0].valid && !ctx_q[1].valid;
  assign dma_quiesce = abandon;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srst_q <= SR_IDLE;
    end else begin
      case (srst_q)
        SR_IDLE: begin
          if (srst_start) begin
            srst_q <= SR_QUIESCE;
          end
        end
        SR_QUIESCE: begin
          if (dma_idle && !check_owed) begin
            srst_q <= SR_FLUSH;
          end
        end
        SR_FLUSH: srst_q <= SR_WAIT;
        SR_WAIT: begin
          if (srst_done) begin
            srst_q <= SR_IDLE;
          end
        end
        default:  srst_q <= SR_IDLE;
      endcase
    end
  end

  // Pick one record a cycle: validation first, then missed slots, slot aborts
  // and user aborts, lower context first
  logic                               late_any;
  logic                               slot_any;
  logic                               user_any;
  ctx_t                               late_ctx;
  ctx_t                               slot_ctx;
  ctx_t                               user_ctx;
  user_t                              user_pick;
  logic  [NUM_CTX-1:0]                take_late;
  logic  [NUM_CTX-1:0]                take_slot;
  logic  [NUM_CTX-1:0][MAX_USERS-1:0] take_user;

  always_comb begin
    late_any  = (late_pend_q != '0);
    slot_any  = (slot_pend_q != '0);
    user_any  = (user_pend_q != '0);
    late_ctx  = late_pend_q[0] ? 1'b0 : 1'b1;
    slot_ctx  = slot_pend_q[0] ? 1'b0 : 1'b1;
    user_ctx  = (user_pend_q[0] != '0) ? 1'b0 : 1'b1;
    user_pick = '0;
    for (int u = MAX_USERS - 1; u >= 0; u--) begin
      if (user_pend_q[user_ctx][u]) begin
        user_pick = user_t'(u);
      end
    end

    fifo_in       = '0;
    fifo_in.count = 32'd1;
    take_late     = '0;
    take_slot     = '0;
    take_user     = '0;
    if (check_rec_valid) begin
      fifo_in = check_rec;
    end else if (late_any) begin
      fifo_in.code        = REC_JOB_LATE;
      fifo_in.ctx         = late_ctx;
      fifo_in.slot        = pend_slot_q[late_ctx];
      fifo_in.all_users   = 1'b1;
      take_late[late_ctx] = fifo_in_ready;
    end else if (slot_any) begin
      fifo_in.code        = REC_SW_ABORT_SLOT;
      fifo_in.ctx         = slot_ctx;
      fifo_in.slot        = pend_slot_q[slot_ctx];
      fifo_in.all_users   = 1'b1;
      take_slot[slot_ctx] = fifo_in_ready;
    end else if (user_any) begin
      fifo_in.code                   = REC_SW_ABORT_USER;
      fifo_in.ctx                    = user_ctx;
      fifo_in.slot                   = pend_slot_q[user_ctx];
      fifo_in.user                   = user_pick;
      take_user[user_ctx][user_pick] = fifo_in_ready;
    end
    fifo_in_valid = check_rec_valid || late_any || slot_any || user_any;
  end

  assign check_rec_ready = fifo_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_pend_q <= '0;
      slot_pend_q <= '0;
      user_pend_q <= '0;
      pend_slot_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic [MAX_USERS-1:0] fresh;
        logic                 late;
        fresh = '0;
        if (sw_match[c] && !sw_abort_whole) begin
          for (int u = 0; u < MAX_USERS; u++) begin
            fresh[u] = ctx_q[c].users[u].valid && sw_abort_users[u] && !abort_q[c][u];
          end
        end
        late = ctx_q[c].valid && sym_event_valid && sym_event.slot_end && !sym_event.has_job
            && !ctx_q[c].slot_ended && !missed_q[c] && !flushed_q[c] && !flush_now[c]
            && !release_now[c] && (ctx_q[c].slot == sym_event.slot);

        late = late || (check_commit && (check_ctx == ctx_t'(c)) && check_passed);

        user_pend_q[c] <= (user_pend_q[c] & ~take_user[c]) | fresh;
        slot_pend_q[c] <= (slot_pend_q[c] && !take_slot[c])
            || (sw_match[c] && sw_abort_whole && flush_now[c]);
        late_pend_q[c] <= (late_pend_q[c] && !take_late[c]) || late;

        if (ctx_q[c].valid) begin
          pend_slot_q[c] <= ctx_q[c].slot;
        end else if (check_commit && (check_ctx == ctx_t'(c))) begin
          pend_slot_q[c] <= check_job.slot;
        end
      end
    end
  end

  // Record queue
  tce_fifo #(
      .T    (rec_event_t),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(rec_valid),
      .out_ready(rec_ready),
      .out_data (rec_event),
      .count    (fifo_count)
  );

  // Assertions
`ifndef SYNTHESIS
  rec_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_event
  ));

  flush_of_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (flush_now != '0) && !srst_flush |-> ((flush_now & ~ctx_valid) == '0));

  loaded_implies_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ctx_q[0].loaded -> ctx_q[0].valid) && (ctx_q[1].loaded -> ctx_q[1].valid));

  commit_into_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) check_commit |-> !ctx_q[check_ctx].valid);

  rec_count_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= ($clog2(
      REC_DEPTH + 1
  ))'(REC_DEPTH));

  released_clean_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ctx_q[0].valid || ((abort_q[0] == '0) && (ready_q[0] == '0)))
    && (ctx_q[1].valid || ((abort_q[1] == '0) && (ready_q[1] == '0))));
`endif

endmodule
