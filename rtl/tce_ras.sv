// Record queue, event counters and deadline watchdog
module tce_ras
  import tce_pkg::*;
#(
    // The record unit has no build-dependent sizing.
    /* verilator lint_off UNUSEDPARAM */
    parameter tce_cfg_t CFG = TCE_CFG
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    // Only the record ring and deadline fields of ctrl, valid and slot of
    // each context, and the slot end fields of the symbol event are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  tce_ctrl_t ctrl,
    output tce_stat_t stat,

    input ctx_cfg_t [NUM_CTX-1:0] ctx_cfg,
    input logic     [NUM_CTX-1:0] ctx_flush,

    input logic       sym_event_valid,
    input sym_event_t sym_event,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic       [NUM_REC_SRC-1:0] rec_valid,
    output logic       [NUM_REC_SRC-1:0] rec_ready,
    input  rec_event_t [NUM_REC_SRC-1:0] rec_event,

    input logic [NUM_SAT_SRC-1:0] sat_event,
    input logic [            3:0] ecc_corr_inc,
    input logic [            3:0] ecc_uncorr_inc,
    input logic                   mirror_miss_inc,
    input logic [            2:0] idle_inc,
    input logic [            2:0] drop_inc,
    input logic                   ingress_rec_lost,
    input logic                   dma_error_event,

    input logic ring_full,

    output logic flush_req_valid,
    output ctx_t flush_req_ctx,
    output logic flush_oldest,

    output logic         wr_req_valid,
    input  logic         wr_req_ready,
    output dma_req_t     wr_req,
    output logic         wr_data_valid,
    input  logic         wr_data_ready,
    output dma_wr_data_t wr_data,
    input  logic         wr_rsp_valid,
    output logic         wr_rsp_ready,
    input  dma_wr_rsp_t  wr_rsp
);

  localparam int unsigned QUEUE_DEPTH = 32;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned SAT_COUNT_W = $clog2(NUM_SAT_SRC + 1);

  logic                               live_q;
  logic       [           31:0]       cycle_q;

  // Internal record events
  logic       [    NUM_CTX-1:0]       deadline_pending_q;
  rec_event_t [    NUM_CTX-1:0]       deadline_event_q;
  logic                               deadline_overrun;
  ctx_t                               deadline_ctx;
  logic                               ring_full_pending_q;
  rec_event_t                         ring_full_event_q;
  logic                               take_deadline;
  logic                               take_ring_full;

  // Accepted event
  logic                               accepted_valid_q;
  rec_event_t                         accepted_q;
  logic       [           31:0]       accepted_cycle_q;
  logic                               external_found;
  rec_event_t                         external_event;

  // Watchdog
  logic       [    NUM_CTX-1:0]       armed_q;
  logic       [    NUM_CTX-1:0][31:0] elapsed_q;
  slot_t      [    NUM_CTX-1:0]       watch_slot_q;
  sym_t       [    NUM_CTX-1:0]       watch_sym_q;
  logic       [    NUM_CTX-1:0]       arm;
  logic       [    NUM_CTX-1:0]       expired;
  logic                               fire;
  ctx_t                               fire_ctx;
  logic                               flush_req_valid_q;
  ctx_t                               flush_req_ctx_q;
  logic                               flush_oldest_q;
  logic       [    NUM_CTX-1:0]       valid_before_q;
  ctx_t                               newest_q;
  ctx_t                               oldest;

  // Counters
  logic       [  COUNTER_W-1:0]       cnt_ecc_corr_q;
  logic       [  COUNTER_W-1:0]       cnt_ecc_uncorr_q;
  logic       [  COUNTER_W-1:0]       cnt_mirror_miss_q;
  logic       [  COUNTER_W-1:0]       cnt_saturate_q;
  logic       [  COUNTER_W-1:0]       cnt_dropped_q;
  logic       [  COUNTER_W-1:0]       cnt_idle_q;
  logic       [  COUNTER_W-1:0]       cnt_rec_lost_q;
  logic       [  COUNTER_W-1:0]       cnt_dma_err_q;
  logic       [SAT_COUNT_W-1:0]       sat_count;
  logic                               irq_record_q;
  logic                               irq_rec_full_q;
  logic                               irq_rec_lost_q;
  logic                               irq_dma_error_q;

  // Queue status
  logic       [           15:0]       wr_ptr;
  logic                               event_wait;
  logic                               record_lost;
  logic                               records_written;
  logic                               ring_blocked;

  function automatic logic [COUNTER_W-1:0] saturating_add(logic [COUNTER_W-1:0] value,
                                                          logic [COUNTER_W-1:0] step);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, value} + {1'b0, step};
    return sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
  endfunction

  // Hold sources off until the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q  <= 1'b0;
      cycle_q <= '0;
    end else begin
      live_q  <= 1'b1;
      cycle_q <= cycle_q + 32'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Event arbitration
  // --------------------------------------------------------------------------
  // A record that waits for room in the queue holds the accepted stage, and
  // every source waits behind it
  assign take_deadline = live_q && (deadline_pending_q != '0) && !event_wait;
  assign take_ring_full = live_q && ring_full_pending_q && (deadline_pending_q == '0) &&
      !event_wait;
  assign deadline_ctx = deadline_pending_q[0] ? ctx_t'(0) : ctx_t'(1);

  always_comb begin
    rec_ready = '0;
    external_found = 1'b0;
    external_event = rec_event[0];
    for (int s = 0; s < NUM_REC_SRC; s++) begin
      if (live_q && (deadline_pending_q == '0) && !ring_full_pending_q && !event_wait &&
          !external_found) begin
        rec_ready[s] = 1'b1;
        if (rec_valid[s]) begin
          external_found = 1'b1;
          external_event = rec_event[s];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_valid_q <= 1'b0;
      accepted_q       <= '0;
      accepted_cycle_q <= '0;
    end else if (!event_wait) begin
      accepted_valid_q <= take_deadline || take_ring_full || external_found;
      accepted_cycle_q <= cycle_q;
      if (take_deadline) begin
        accepted_q <= deadline_event_q[deadline_ctx];
      end else if (take_ring_full) begin
        accepted_q <= ring_full_event_q;
      end else if (external_found) begin
        accepted_q <= external_event;
      end
    end
  end

  tce_ras_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .event_valid    (accepted_valid_q),
      .event_data     (accepted_q),
      .event_cycle    (accepted_cycle_q),
      .rec_base       (ctrl.rec_base),
      .rec_size       (ctrl.rec_size),
      .rec_rd_ptr     (ctrl.rec_rd_ptr),
      .wr_req_valid   (wr_req_valid),
      .wr_req_ready   (wr_req_ready),
      .wr_req         (wr_req),
      .wr_data_valid  (wr_data_valid),
      .wr_data_ready  (wr_data_ready),
      .wr_data        (wr_data),
      .wr_rsp_valid   (wr_rsp_valid),
      .wr_rsp_ready   (wr_rsp_ready),
      .wr_rsp         (wr_rsp),
      .wr_ptr         (wr_ptr),
      .event_wait     (event_wait),
      .record_lost    (record_lost),
      .records_written(records_written),
      .ring_blocked   (ring_blocked)
  );

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_watch
    assign arm[c] = sym_event_valid && sym_event.has_job && sym_event.slot_end &&
                    (sym_event.ctx == ctx_t'(c));
    assign expired[c] = armed_q[c] && ctx_cfg[c].valid && !ctx_flush[c] &&
                        (elapsed_q[c] >= ctrl.deadline);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        armed_q[c]      <= 1'b0;
        elapsed_q[c]    <= '0;
        watch_slot_q[c] <= '0;
        watch_sym_q[c]  <= '0;
      end else if (arm[c]) begin
        armed_q[c]      <= 1'b1;
        elapsed_q[c]    <= '0;
        watch_slot_q[c] <= sym_event.slot;
        watch_sym_q[c]  <= sym_event.sym;
      end else begin
        if (!ctx_cfg[c].valid || ctx_flush[c] || (fire && (fire_ctx == ctx_t'(c)))) begin
          armed_q[c] <= 1'b0;
        end
        if (armed_q[c] && (elapsed_q[c] != '1)) begin
          elapsed_q[c] <= elapsed_q[c] + 32'd1;
        end
      end
    end
  end

  // Fire one context every other cycle, context 0 first. The flush does not
  // wait for the deadline record, so a context that fires again while its
  // last record still waits for the queue loses that record.
  assign fire = (|expired) && !flush_req_valid_q;
  assign fire_ctx = expired[0] ? ctx_t'(0) : ctx_t'(1);
  assign deadline_overrun = fire && deadline_pending_q[fire_ctx] &&
      !(take_deadline && (deadline_ctx == fire_ctx));

  // Track which context was loaded first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_before_q <= '0;
      newest_q       <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        valid_before_q[c] <= ctx_cfg[c].valid;
        if (ctx_cfg[c].valid && !valid_before_q[c]) begin
          newest_q <= ctx_t'(c);
        end
      end
    end
  end

  always_comb begin
    if (ctx_cfg[0].valid && ctx_cfg[1].valid) begin
      oldest = !newest_q;
    end else if (ctx_cfg[1].valid) begin
      oldest = 1'b1;
    end else begin
      oldest = 1'b0;
    end
  end

  // Raise flush requests and their records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_req_valid_q   <= 1'b0;
      flush_req_ctx_q     <= '0;
      flush_oldest_q      <= 1'b0;
      deadline_pending_q  <= '0;
      deadline_event_q    <= '0;
      ring_full_pending_q <= 1'b0;
      ring_full_event_q   <= '0;
    end else begin
      flush_req_valid_q <= fire;
      flush_oldest_q    <= ring_full;
      if (take_deadline) begin
        deadline_pending_q[deadline_ctx] <= 1'b0;
      end
      if (fire) begin
        flush_req_ctx_q <= fire_ctx;
        deadline_pending_q[fire_ctx] <= 1'b1;
        deadline_event_q[fire_ctx] <= '{
            code: REC_DEADLINE,
            ctx: fire_ctx,
            slot: watch_slot_q[fire_ctx],
            all_users: 1'b1,
            user: '0,
            sym: watch_sym_q[fire_ctx],
            count: 32'd1
        };
      end

      if (ring_full) begin
        if (ring_full_pending_q && !take_ring_full) begin
          if (ring_full_event_q.count != '1) begin
            ring_full_event_q.count <= ring_full_event_q.count + 32'd1;
          end
        end else begin
          ring_full_pending_q <= 1'b1;
          ring_full_event_q <= '{
              code: REC_RING_FULL,
              ctx: oldest,
              slot: ctx_cfg[oldest].slot,
              all_users: 1'b1,
              user: '0,
              sym: '0,
              count: 32'd1
          };
        end
      end else if (take_ring_full) begin
        ring_full_pending_q <= 1'b0;
      end
    end
  end

  assign flush_req_valid = flush_req_valid_q;
  assign flush_req_ctx   = flush_req_ctx_q;
  assign flush_oldest    = flush_oldest_q;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  always_comb begin
    sat_count = '0;
    for (int s = 0; s < NUM_SAT_SRC; s++) begin
      sat_count = sat_count + SAT_COUNT_W'(sat_event[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_ecc_corr_q    <= '0;
      cnt_ecc_uncorr_q  <= '0;
      cnt_mirror_miss_q <= '0;
      cnt_saturate_q    <= '0;
      cnt_dropped_q     <= '0;
      cnt_idle_q        <= '0;
      cnt_rec_lost_q    <= '0;
      cnt_dma_err_q     <= '0;
      irq_record_q      <= 1'b0;
      irq_rec_full_q    <= 1'b0;
      irq_rec_lost_q    <= 1'b0;
      irq_dma_error_q   <= 1'b0;
    end else begin
      cnt_ecc_corr_q <= saturating_add(cnt_ecc_corr_q, COUNTER_W'(ecc_corr_inc));
      cnt_ecc_uncorr_q <= saturating_add(cnt_ecc_uncorr_q, COUNTER_W'(ecc_uncorr_inc));
      cnt_mirror_miss_q <= saturating_add(cnt_mirror_miss_q, COUNTER_W'(mirror_miss_inc));
      cnt_saturate_q <= saturating_add(cnt_saturate_q, COUNTER_W'(sat_count));
      cnt_dropped_q <= saturating_add(cnt_dropped_q, COUNTER_W'(drop_inc));
      cnt_idle_q <= saturating_add(cnt_idle_q, COUNTER_W'(idle_inc));
      cnt_rec_lost_q <= saturating_add(
          cnt_rec_lost_q,
          COUNTER_W'(record_lost) + COUNTER_W'(deadline_overrun) + COUNTER_W'(ingress_rec_lost)
      );
      cnt_dma_err_q <= saturating_add(cnt_dma_err_q, COUNTER_W'(dma_error_event));
      irq_record_q <= records_written;
      irq_rec_full_q <= ring_blocked;
      irq_rec_lost_q <= record_lost || deadline_overrun || ingress_rec_lost;
      irq_dma_error_q <= dma_error_event;
    end
  end

  always_comb begin
    stat                 = '0;
    stat                 = '0;
    stat.rec_wr_ptr      = wr_ptr;
    stat.cnt_ecc_corr    = cnt_ecc_corr_q;
    stat.cnt_ecc_uncorr  = cnt_ecc_uncorr_q;
    stat.cnt_mirror_miss = cnt_mirror_miss_q;
    stat.cnt_saturate    = cnt_saturate_q;
    stat.cnt_dropped     = cnt_dropped_q;
    stat.cnt_idle        = cnt_idle_q;
    stat.cnt_rec_lost    = cnt_rec_lost_q;
    stat.cnt_dma_err     = cnt_dma_err_q;
    stat.irq_record      = irq_record_q;
    stat.irq_rec_full    = irq_rec_full_q;
    stat.irq_rec_lost    = irq_rec_lost_q;
    stat.irq_dma_error   = irq_dma_error_q;
  end

`ifndef SYNTHESIS
  // Assertions
  one_source_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rec_valid & rec_ready));

  flush_is_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) flush_req_valid |=> !flush_req_valid);

  deadline_taken_unless_waiting_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (deadline_pending_q != '0) && !event_wait |-> take_deadline);

  waiting_stage_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) event_wait |=> accepted_valid_q && $stable(
      accepted_q
  ));

  ready_needs_live_a :
  assert property (@(posedge clk) disable iff (!rst_n) |rec_ready |-> live_q);
`endif

`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_REC_SRC; s++) begin : g_source_checks
    rec_held_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid[s] && !rec_ready[s] |=> rec_valid[s] && $stable(
        rec_event[s]
    ));
  end
`endif

endmodule
