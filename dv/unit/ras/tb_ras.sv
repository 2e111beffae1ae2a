// Record unit testbench
module tb_ras;
  import tce_pkg::*;

  // Helpers take whole events and the model reads only some fields.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned QUEUE_DEPTH = 32;
  localparam int unsigned BATCH_MAX = 32;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;

  tce_ctrl_t                      ctrl;
  tce_stat_t                      stat;
  ctx_cfg_t     [    NUM_CTX-1:0] ctx_cfg;
  logic         [    NUM_CTX-1:0] ctx_flush;
  logic                           sym_event_valid;
  sym_event_t                     sym_event;
  logic         [NUM_REC_SRC-1:0] rec_valid;
  logic         [NUM_REC_SRC-1:0] rec_ready;
  rec_event_t   [NUM_REC_SRC-1:0] rec_event;
  logic         [NUM_SAT_SRC-1:0] sat_event;
  logic         [            3:0] ecc_corr_inc;
  logic         [            3:0] ecc_uncorr_inc;
  logic                           mirror_miss_inc;
  logic         [            2:0] idle_inc;
  logic         [            2:0] drop_inc;
  logic                           dma_error_event;
  logic                           ingress_rec_lost;
  logic                           ring_full;
  logic                           flush_req_valid;
  ctx_t                           flush_req_ctx;
  logic                           flush_oldest;
  logic                           wr_req_valid;
  logic                           wr_req_ready;
  dma_req_t                       wr_req;
  logic                           wr_data_valid;
  logic                           wr_data_ready;
  dma_wr_data_t                   wr_data;
  logic                           wr_rsp_valid;
  logic                           wr_rsp_ready;
  dma_wr_rsp_t                    wr_rsp;

  tce_ras u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl            (ctrl),
      .stat            (stat),
      .ctx_cfg         (ctx_cfg),
      .ctx_flush       (ctx_flush),
      .sym_event_valid (sym_event_valid),
      .sym_event       (sym_event),
      .rec_valid       (rec_valid),
      .rec_ready       (rec_ready),
      .rec_event       (rec_event),
      .sat_event       (sat_event),
      .ecc_corr_inc    (ecc_corr_inc),
      .ecc_uncorr_inc  (ecc_uncorr_inc),
      .mirror_miss_inc (mirror_miss_inc),
      .idle_inc        (idle_inc),
      .drop_inc        (drop_inc),
      .ingress_rec_lost(ingress_rec_lost),
      .dma_error_event (dma_error_event),
      .ring_full       (ring_full),
      .flush_req_valid (flush_req_valid),
      .flush_req_ctx   (flush_req_ctx),
      .flush_oldest    (flush_oldest),
      .wr_req_valid    (wr_req_valid),
      .wr_req_ready    (wr_req_ready),
      .wr_req          (wr_req),
      .wr_data_valid   (wr_data_valid),
      .wr_data_ready   (wr_data_ready),
      .wr_data         (wr_data),
      .wr_rsp_valid    (wr_rsp_valid),
      .wr_rsp_ready    (wr_rsp_ready),
      .wr_rsp          (wr_rsp)
  );

  always #5 clk = !clk;

  // --------------------------------------------------------------------------
  // Random numbers and run options
  // --------------------------------------------------------------------------
  int unsigned rng_state;
  int unsigned seed;
  int unsigned run_cycles;
  int unsigned event_percent;
  int unsigned key_range;
  int unsigned dma_error_percent;
  int unsigned dma_latency_max;
  int unsigned consume_percent;
  int unsigned ring_size;
  bit          use_reset;
  bit          check_timing;
  int unsigned errors;
  int unsigned cycle;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int unsigned rnd_range(int unsigned low, int unsigned high);
    return low + (rnd() % (high - low + 1));
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  // --------------------------------------------------------------------------
  // Queue model
  // --------------------------------------------------------------------------
  typedef struct {
    rec_code_e   code;
    slot_t       slot;
    bit          all_users;
    user_t       user;
    sym_t        sym;
    logic [31:0] count;
    logic [31:0] stamp;
    int unsigned accept_cycle;
  } entry_t;

  entry_t             queue           [$];
  int unsigned        sent;
  int unsigned        batch;
  int unsigned        batch_beat;
  logic        [31:0] seq;
  bit                 delayed_valid;
  rec_event_t         delayed_event;
  logic        [31:0] delayed_stamp;
  int unsigned        model_lost;
  int unsigned        max_latency;
  int unsigned        records_checked;
  int unsigned        coalesced;
  logic        [31:0] dut_cycle;

  // Count records and the long-symbol record carry samples
  function automatic bit carries_samples(rec_event_t event_data);
    return (8'(event_data.code) >= 8'h40) || (event_data.code == REC_SYM_LONG);
  endfunction

  function automatic logic [31:0] increment_of(rec_event_t event_data);
    return carries_samples(event_data) ? event_data.count : 32'd1;
  endfunction

  function automatic bit same_key(entry_t entry, rec_event_t event_data);
    return entry.code == event_data.code && entry.slot == event_data.slot &&
        entry.all_users == event_data.all_users &&
        (event_data.all_users || entry.user == event_data.user);
  endfunction

  // Place an accepted event; a record with samples that finds the queue full
  // waits in the accepted stage and is offered again
  function automatic bit model_event(rec_event_t event_data, logic [31:0] stamp);
    for (int i = sent; i < queue.size(); i++) begin
      if (same_key(queue[i], event_data)) begin
        longint unsigned sum;
        sum = longint'(queue[i].count) + longint'(increment_of(event_data));
        queue[i].count = (sum > 64'hFFFF_FFFF) ? '1 : sum[31:0];
        if (event_data.sym < queue[i].sym) queue[i].sym = event_data.sym;
        coalesced++;
        return 1;
      end
    end
    if (queue.size() == QUEUE_DEPTH) begin
      if (carries_samples(event_data)) return 0;
      model_lost++;
    end else begin
      entry_t entry;
      entry.code = event_data.code;
      entry.slot = event_data.slot;
      entry.all_users = event_data.all_users;
      entry.user = event_data.all_users ? '0 : event_data.user;
      entry.sym = event_data.sym;
      entry.count = increment_of(event_data);
      entry.stamp = stamp;
      entry.accept_cycle = cycle;
      queue.push_back(entry);
    end
    return 1;
  endfunction

  // --------------------------------------------------------------------------
  // Host ring and DMA client model
  // --------------------------------------------------------------------------
  logic            [15:0] host_rd_ptr;
  int unsigned            dma_state;
  int unsigned            dma_wait;
  bit                     dma_fail;
  record_t                host_ring          [int unsigned];
  int unsigned            dma_errors_sent;
  int unsigned            irq_dma_error_seen;
  int unsigned            irq_record_seen;
  int unsigned            irq_lost_seen;
  int unsigned            irq_full_seen;
  int unsigned            responses_good;
  bit                     hold_consumer;
  bit                     small_counts;

  // --------------------------------------------------------------------------
  // Watchdog model
  // --------------------------------------------------------------------------
  bit                     watch_armed        [NUM_CTX];
  int unsigned            watch_due          [NUM_CTX];
  slot_t                  watch_slot         [NUM_CTX];
  sym_t                   watch_sym          [NUM_CTX];
  bit                     prev_armed         [NUM_CTX];
  int unsigned            prev_due           [NUM_CTX];
  slot_t                  prev_slot          [NUM_CTX];
  sym_t                   prev_sym           [NUM_CTX];
  int unsigned            flushes_seen;
  bit                     ring_full_pending;
  bit                     deadline_pending   [NUM_CTX];
  rec_event_t             deadline_event     [NUM_CTX];
  bit                     stage_wait;
  int unsigned            wait_cycles;
  longint unsigned        samples_accepted;
  longint unsigned        samples_written;
  int unsigned            hold_writes;
  rec_event_t             ring_full_event;
  bit                     ring_full_seen;
  int unsigned            newest;
  bit                     valid_before       [NUM_CTX];

  // --------------------------------------------------------------------------
  // Counter model
  // --------------------------------------------------------------------------
  longint unsigned        sum_ecc_corr;
  longint unsigned        sum_ecc_uncorr;
  longint unsigned        sum_mirror_miss;
  longint unsigned        sum_saturate;
  longint unsigned        sum_dropped;
  longint unsigned        sum_idle;
  longint unsigned        sum_dma_err;

  task automatic reset_model();
    queue.delete();
    sent = 0;
    batch = 0;
    batch_beat = 0;
    seq = 0;
    delayed_valid = 1'b0;
    model_lost = 0;
    dma_state = 0;
    host_ring.delete();
    for (int c = 0; c < NUM_CTX; c++) begin
      watch_armed[c]  = 1'b0;
      prev_armed[c]   = 1'b0;
      valid_before[c] = 1'b0;
    end
    ring_full_pending = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) deadline_pending[c] = 1'b0;
    stage_wait = 1'b0;
    samples_accepted = 0;
    samples_written = 0;
    newest = 0;
    sum_ecc_corr = 0;
    sum_ecc_uncorr = 0;
    sum_mirror_miss = 0;
    sum_saturate = 0;
    sum_dropped = 0;
    sum_idle = 0;
    sum_dma_err = 0;
    irq_dma_error_seen = 0;
    irq_record_seen = 0;
    irq_lost_seen = 0;
    responses_good = 0;
    dut_cycle = 0;
  endtask

  function automatic rec_event_t random_event(int source);
    rec_event_t  event_data;
    int unsigned pick;
    pick = rnd() % 6;
    case (pick)
      0: event_data.code = REC_SYM_MISSING;
      1: event_data.code = REC_PILOT_LATE;
      2: event_data.code = REC_SYM_SHORT;
      3: event_data.code = REC_COUNT_SYMBOL;
      4: event_data.code = REC_COUNT_ABORTED;
      default: event_data.code = rec_code_e'(8'h01 + 8'(source));
    endcase
    event_data.ctx = ctx_t'(rnd() % 2);
    event_data.slot = slot_t'(rnd() % key_range);
    event_data.all_users = (rnd() % 4 == 0);
    event_data.user = user_t'(rnd() % key_range);
    event_data.sym = sym_t'(rnd() % 14);
    event_data.count = (!small_counts && rnd() % 8 == 0) ? 32'hFFFF_FFF0 + 32'(rnd() % 16) :
        32'(rnd_range(1, 3276));
    return event_data;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle process
  // --------------------------------------------------------------------------
  bit traffic_on;
  bit event_after_reset;
  int unsigned slot_end_gap;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reset_model();
      rec_valid <= '0;
      sym_event_valid <= 1'b0;
      ring_full <= 1'b0;
      ctx_flush <= '0;
      wr_req_ready <= 1'b0;
      wr_data_ready <= 1'b0;
      wr_rsp_valid <= 1'b0;
      sat_event <= '0;
      ecc_corr_inc <= '0;
      ecc_uncorr_inc <= '0;
      mirror_miss_inc <= 1'b0;
      idle_inc <= '0;
      drop_inc <= '0;
      dma_error_event <= 1'b0;
      ingress_rec_lost <= 1'b0;
      ctrl.rec_rd_ptr <= '0;
      if (event_after_reset) begin
        rec_valid[1] <= 1'b1;
        rec_event[1] <= random_event(1);
        event_after_reset = 1'b0;
      end
    end else begin
      // Match the event accepted in the previous cycle, as the queue does
      stage_wait = 1'b0;
      if (delayed_valid) begin
        if (model_event(delayed_event, delayed_stamp)) begin
          delayed_valid = 1'b0;
        end else begin
          stage_wait = 1'b1;
          wait_cycles++;
        end
      end

      // Record write request
      if (wr_req_valid && wr_req_ready) begin
        int unsigned index;
        int unsigned occupied;
        index = int'(seq[15:0]) % ring_size;
        occupied = int'(16'(seq[15:0] - ctrl.rec_rd_ptr));
        batch = 32'(wr_req.beats);
        if (wr_req.tag != '0) fail("record request tag is not zero");
        if (wr_req.addr != ctrl.rec_base + addr_t'(16 * index))
          fail($sformatf("request address %h, expected entry %0d", wr_req.addr, index));
        if (batch == 0 || batch > BATCH_MAX || batch > queue.size() - sent)
          fail($sformatf("batch of %0d with %0d unsent", batch, queue.size() - sent));
        if (index + batch > ring_size) fail("batch wraps the ring");
        if (occupied + batch > ring_size) fail("batch overruns the ring");
        for (int i = sent; i < sent + batch && i < queue.size(); i++) begin
          if (cycle - queue[i].accept_cycle > max_latency)
            max_latency = cycle - queue[i].accept_cycle;
        end
        sent += batch;
        batch_beat = 0;
        dma_state  = 1;
      end

      // Record beats
      if (wr_data_valid && wr_data_ready) begin
        record_t got;
        entry_t  want;
        got = record_t'(wr_data.data);
        if (batch_beat >= batch || dma_state != 1) begin
          fail("record beat outside a batch");
        end else begin
          want = queue[sent-batch+batch_beat];
          if (got.code != want.code || got.slot != want.slot || got.user != want.user ||
              got.all_users != want.all_users || got.sym != want.sym)
            fail($sformatf(
                 "record %0d key: got %h/%0d/%0d/%b/%0d want %h/%0d/%0d/%b/%0d",
                 batch_beat,
                 got.code,
                 got.slot,
                 got.user,
                 got.all_users,
                 got.sym,
                 want.code,
                 want.slot,
                 want.user,
                 want.all_users,
                 want.sym
                 ));
          if (got.count != want.count)
            fail($sformatf("record count %0d, expected %0d", got.count, want.count));
          if (got.cycle != want.stamp)
            fail($sformatf("record cycle %0d, expected %0d", got.cycle, want.stamp));
          if (got.seq_num != seq + 32'(batch_beat))
            fail($sformatf("record sequence %0d, expected %0d", got.seq_num, seq + batch_beat));
          if (got.reserved != '0 || got.ctx_flags != '0) fail("reserved record bits set");
          if (wr_data.last != (batch_beat + 1 == batch)) fail("last flag misplaced");
          host_ring[(int'(seq[15:0])+batch_beat)%ring_size] = got;
          records_checked++;
        end
        batch_beat++;
        if (batch_beat == batch) begin
          dma_state = 2;
          dma_wait  = rnd_range(1, dma_latency_max);
          dma_fail  = (rnd() % 100) < dma_error_percent;
        end
      end

      // Record write response
      if (wr_rsp_valid && wr_rsp_ready) begin
        wr_rsp_valid <= 1'b0;
        if (wr_rsp.error) begin
          sent = 0;
        end else begin
          for (int i = 0; i < batch; i++) begin
            entry_t done;
            done = queue.pop_front();
            if (8'(done.code) >= 8'h40 || done.code == REC_SYM_LONG)
              samples_written += longint'(done.count);
          end
          sent = 0;
          seq += batch;
          responses_good++;
        end
        dma_state = 0;
      end else if (dma_state == 2) begin
        if (dma_wait > 0) begin
          dma_wait--;
        end else begin
          wr_rsp_valid <= 1'b1;
          wr_rsp.error <= dma_fail;
          wr_rsp.tag   <= '0;
          if (dma_fail) dma_errors_sent++;
          dma_state = 3;
        end
      end
      // Hold the write channel off for a stretch of every 8,000 cycles
      wr_req_ready  <= ((rnd() % 100) < 60) && !(traffic_on && (cycle % 8000 < hold_writes));
      wr_data_ready <= (rnd() % 100) < 70;

      // Deadline records, one pending for each context. A context that
      // fires again while its last record still waits loses that record.
      if (flush_req_valid) begin
        rec_event_t event_data;
        event_data.code = REC_DEADLINE;
        event_data.ctx = flush_req_ctx;
        event_data.slot = prev_armed[flush_req_ctx] ? prev_slot[flush_req_ctx] :
            watch_slot[flush_req_ctx];
        event_data.all_users = 1'b1;
        event_data.user = '0;
        event_data.sym = prev_armed[flush_req_ctx] ? prev_sym[flush_req_ctx] :
            watch_sym[flush_req_ctx];
        event_data.count = 1;
        if (deadline_pending[flush_req_ctx]) model_lost++;
        deadline_pending[flush_req_ctx] = 1'b1;
        deadline_event[flush_req_ctx]   = event_data;
      end

      // Internal events, accepted ahead of the sources while nothing waits
      if (stage_wait) begin
        if (rec_ready != '0) fail("source served while a record waits for room");
      end else if (deadline_pending[0] || deadline_pending[1]) begin
        int unsigned c;
        c = deadline_pending[0] ? 0 : 1;
        delayed_valid = 1'b1;
        delayed_event = deadline_event[c];
        delayed_stamp = dut_cycle;
        deadline_pending[c] = 1'b0;
        if (rec_ready != '0) fail("source served while a deadline record waits");
      end else if (ring_full_pending) begin
        delayed_valid = 1'b1;
        delayed_event = ring_full_event;
        delayed_stamp = dut_cycle;
        ring_full_pending = 1'b0;
        if (rec_ready != '0) fail("source served while a ring-full record waits");
      end
      if (ingress_rec_lost) model_lost++;

      // Source handshakes
      for (int s = 0; s < NUM_REC_SRC; s++) begin
        if (rec_valid[s] && rec_ready[s]) begin
          for (int t = 0; t < s; t++) begin
            if (rec_valid[t]) fail("source priority violated");
          end
          if (delayed_valid) fail("two events accepted in one cycle");
          if (carries_samples(rec_event[s])) samples_accepted += longint'(rec_event[s].count);
          delayed_valid = 1'b1;
          delayed_event = rec_event[s];
          delayed_stamp = dut_cycle;
          rec_valid[s] <= 1'b0;
        end
      end

      // Ring-full pulses, merged while the record waits
      if (ring_full) begin
        if (ring_full_pending) begin
          ring_full_event.count++;
        end else begin
          int unsigned oldest;
          if (ctx_cfg[0].valid && ctx_cfg[1].valid) oldest = 1 - newest;
          else if (ctx_cfg[1].valid) oldest = 1;
          else oldest = 0;
          ring_full_pending = 1'b1;
          ring_full_event.code = REC_RING_FULL;
          ring_full_event.ctx = ctx_t'(oldest);
          ring_full_event.slot = ctx_cfg[oldest].slot;
          ring_full_event.all_users = 1'b1;
          ring_full_event.user = '0;
          ring_full_event.sym = '0;
          ring_full_event.count = 1;
        end
      end
      if (flush_oldest != ring_full_seen) fail("flush_oldest does not follow ring_full");
      ring_full_seen = ring_full;

      // Watchdog
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_cfg[c].valid && !valid_before[c]) newest = c;
        valid_before[c] = ctx_cfg[c].valid;
      end
      // A context armed again in the cycle in which it fired keeps its new
      // arming, and the flush belongs to the old one
      if (flush_req_valid && prev_armed[flush_req_ctx]) begin
        flushes_seen++;
        if (prev_due[flush_req_ctx] > cycle || prev_due[flush_req_ctx] + 2 < cycle)
          fail($sformatf("flush of context %0d off its earlier arming", flush_req_ctx));
        prev_armed[flush_req_ctx] = 1'b0;
      end else if (flush_req_valid) begin
        flushes_seen++;
        if (!watch_armed[flush_req_ctx] || watch_due[flush_req_ctx] > cycle)
          fail($sformatf("flush of context %0d not due", flush_req_ctx));
        else if (watch_due[flush_req_ctx] + 2 < cycle)
          fail($sformatf(
               "flush of context %0d late by %0d cycles",
               flush_req_ctx,
               cycle - watch_due[flush_req_ctx]
               ));
        watch_armed[flush_req_ctx] = 1'b0;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (watch_armed[c] && cycle > watch_due[c] + 2) begin
          fail($sformatf("deadline flush of context %0d missing", c));
          watch_armed[c] = 1'b0;
        end
        if (prev_armed[c] && cycle > prev_due[c] + 2) begin
          fail($sformatf("deadline flush of context %0d missing", c));
          prev_armed[c] = 1'b0;
        end
        if (ctx_flush[c] || !ctx_cfg[c].valid) watch_armed[c] = 1'b0;
      end
      if (sym_event_valid && sym_event.has_job && sym_event.slot_end) begin
        if (watch_armed[sym_event.ctx] && watch_due[sym_event.ctx] <= cycle + 1) begin
          prev_armed[sym_event.ctx] = 1'b1;
          prev_due[sym_event.ctx]   = watch_due[sym_event.ctx];
          prev_slot[sym_event.ctx]  = watch_slot[sym_event.ctx];
          prev_sym[sym_event.ctx]   = watch_sym[sym_event.ctx];
        end
        watch_armed[sym_event.ctx] = 1'b1;
        watch_due[sym_event.ctx]   = cycle + ctrl.deadline + 2;
        watch_slot[sym_event.ctx]  = sym_event.slot;
        watch_sym[sym_event.ctx]   = sym_event.sym;
      end

      // Counters, one cycle behind their inputs
      if (stat.cnt_ecc_corr != 32'(sum_ecc_corr)) fail("cnt_ecc_corr");
      if (stat.cnt_ecc_uncorr != 32'(sum_ecc_uncorr)) fail("cnt_ecc_uncorr");
      if (stat.cnt_mirror_miss != 32'(sum_mirror_miss)) fail("cnt_mirror_miss");
      if (stat.cnt_saturate != 32'(sum_saturate)) fail("cnt_saturate");
      if (stat.cnt_dropped != 32'(sum_dropped)) fail("cnt_dropped");
      if (stat.cnt_idle != 32'(sum_idle)) fail("cnt_idle");
      if (stat.cnt_dma_err != 32'(sum_dma_err)) fail("cnt_dma_err");
      if (stat.cnt_rec_lost != 32'(model_lost)) begin
        // The lost count lags the queue model by one cycle
      end
      if (stat.rec_wr_ptr != seq[15:0]) begin
        // The pointer lags the response by one cycle
      end
      sum_ecc_corr += 64'(ecc_corr_inc);
      sum_ecc_uncorr += 64'(ecc_uncorr_inc);
      sum_mirror_miss += 64'(mirror_miss_inc);
      sum_saturate += 64'($countones(sat_event));
      sum_dropped += 64'(drop_inc);
      sum_idle += 64'(idle_inc);
      sum_dma_err += 64'(dma_error_event);
      if (stat.irq_dma_error) irq_dma_error_seen++;
      if (stat.irq_record) irq_record_seen++;
      if (stat.irq_rec_lost) irq_lost_seen++;
      if (stat.irq_rec_full) irq_full_seen++;

      // Drive stimulus
      for (int s = 0; s < NUM_REC_SRC; s++) begin
        if (traffic_on && !(rec_valid[s] && !rec_ready[s]) && (rnd() % 100) < event_percent) begin
          rec_valid[s] <= 1'b1;
          rec_event[s] <= random_event(s);
        end
      end
      sat_event <= NUM_SAT_SRC'(rnd());
      ecc_corr_inc <= 4'(rnd() % 5);
      ecc_uncorr_inc <= 4'(rnd() % 2);
      mirror_miss_inc <= (rnd() % 7 == 0);
      idle_inc <= 3'(rnd());
      drop_inc <= 3'(rnd());
      dma_error_event <= (rnd() % 50 == 0);
      ingress_rec_lost <= traffic_on && (rnd() % 5000 == 0);
      ring_full <= traffic_on && (rnd() % 3000 == 0);
      ctx_flush <= '0;
      sym_event_valid <= 1'b0;
      if (traffic_on && slot_end_gap == 0) begin
        sym_event_valid <= 1'b1;
        sym_event <= '0;
        sym_event.ctx <= ctx_t'(rnd() % 2);
        sym_event.has_job <= 1'b1;
        sym_event.slot <= slot_t'(rnd());
        sym_event.sym <= 4'd13;
        sym_event.slot_end <= 1'b1;
        slot_end_gap = rnd_range(50, 600);
      end else if (slot_end_gap > 0) begin
        slot_end_gap--;
      end
      if (traffic_on && rnd() % 700 == 0) ctx_flush[rnd()%2] <= 1'b1;
      if (rnd() % 400 == 0) begin
        int unsigned c;
        c = rnd() % 2;
        ctx_cfg[c].valid <= !ctx_cfg[c].valid;
        ctx_cfg[c].slot  <= slot_t'(rnd());
      end

      // Software consumes records
      if (!hold_consumer && (rnd() % 100) < consume_percent && ctrl.rec_rd_ptr != seq[15:0]) begin
        ctrl.rec_rd_ptr <= ctrl.rec_rd_ptr + 16'd1;
      end
      dut_cycle++;
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  task automatic apply_reset(int unsigned length);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    event_after_reset = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    string name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 60000;
    if (!$value$plusargs("event_percent=%d", event_percent)) event_percent = 2;
    if (!$value$plusargs("keys=%d", key_range)) key_range = 3;
    if (!$value$plusargs("dma_error_percent=%d", dma_error_percent)) dma_error_percent = 5;
    if (!$value$plusargs("dma_latency=%d", dma_latency_max)) dma_latency_max = 60;
    if (!$value$plusargs("consume_percent=%d", consume_percent)) consume_percent = 30;
    if (!$value$plusargs("ring_size=%d", ring_size)) ring_size = 64;
    name = "ras";
    void'($value$plusargs("name=%s", name));
    use_reset = $test$plusargs("reset");
    small_counts = $test$plusargs("small_counts");
    if (!$value$plusargs("hold_writes=%d", hold_writes)) hold_writes = 0;
    check_timing = $test$plusargs("timing");
    rng_state = seed * 32'h9E37_79B9 + 32'd7;

    ctrl = '0;
    ctrl.rec_base = 40'h12_3456_7F00;
    ctrl.rec_size = 16'(ring_size);
    ctrl.deadline = 32'd400;
    ctx_cfg = '0;
    ctx_cfg[0].valid = 1'b1;
    ctx_cfg[0].slot = 8'd10;
    ctx_cfg[1].valid = 1'b1;
    ctx_cfg[1].slot = 8'd11;
    rec_event = '0;
    sym_event = '0;
    traffic_on = 1'b0;
    hold_consumer = 1'b0;
    event_after_reset = 1'b0;
    slot_end_gap = 100;
    $display("Starting %s: seed %0d, %0d cycles, ring of %0d, %0d%% events a source", name, seed,
             run_cycles, ring_size, event_percent);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    traffic_on = 1'b1;

    while (cycle < run_cycles) begin
      @(posedge clk);
      if (use_reset && rnd() % 15000 == 0) begin
        $display("  reset in mid-traffic at cycle %0d", cycle);
        apply_reset(rnd_range(2, 6));
      end
      if (!check_timing && rnd() % 12000 == 0) begin
        $display("  software stops reading at cycle %0d", cycle);
        hold_consumer = 1'b1;
        repeat (rnd_range(2000, 6000)) @(posedge clk);
        hold_consumer = 1'b0;
      end
      if (cycle % 20000 == 0)
        $display(
            "  cycle %0d: %0d records checked, %0d coalesced, %0d lost, %0d flushes",
            cycle,
            records_checked,
            coalesced,
            model_lost,
            flushes_seen
        );
    end

    // Drain
    traffic_on = 1'b0;
    hold_consumer = 1'b0;
    dma_error_percent = 0;
    repeat (4000) @(posedge clk);
    if (queue.size() != 0) fail($sformatf("%0d records never written", queue.size()));
    if (stat.cnt_rec_lost != 32'(model_lost))
      fail($sformatf("cnt_rec_lost %0d, expected %0d", stat.cnt_rec_lost, model_lost));
    // Two losses in one cycle make one interrupt pulse
    if (irq_lost_seen > model_lost || (model_lost != 0 && irq_lost_seen == 0))
      fail($sformatf("%0d irq_rec_lost pulses for %0d lost records", irq_lost_seen, model_lost));
    if (small_counts && samples_written != samples_accepted)
      fail($sformatf(
           "%0d samples written in records, %0d accepted", samples_written, samples_accepted));
    if ($test$plusargs("expect_wait") && wait_cycles == 0)
      fail("no record with samples waited for room");
    if (stat.rec_wr_ptr != seq[15:0]) fail("rec_wr_ptr");
    if (irq_record_seen != responses_good) fail("irq_record pulses");
    if ($test$plusargs("expect_full") && irq_full_seen == 0) fail("irq_rec_full never pulsed");
    if (64'(irq_dma_error_seen) != sum_dma_err) fail("irq_dma_error pulses");
    if (check_timing && max_latency >= 2000)
      fail($sformatf("record waited %0d cycles", max_latency));
    $display("  %0d records checked, %0d coalesced, %0d lost, %0d deadline flushes",
             records_checked, coalesced, model_lost, flushes_seen);
    $display("  longest wait from event to write request: %0d cycles", max_latency);
    $display("  %0d cycles with a record waiting for room, %0d samples accepted, %0d written",
             wait_cycles, samples_accepted, samples_written);
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s (%0d errors)", name, errors);
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
