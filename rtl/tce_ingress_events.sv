// Ingress symbol event table and emitter
module tce_ingress_events
  import tce_pkg::*;
  import tce_ingress_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          open_valid,
    input  slot_bind_t                    open_bind,
    input  logic                          start_valid,
    input  logic                          start_bank,
    input  sym_t                          start_sym,
    input  logic                          result_a_valid,
    input  sym_result_t                   result_a,
    input  logic                          result_b_valid,
    input  sym_result_t                   result_b,
    input  logic        [    NUM_CTX-1:0] ctx_flush,
    output logic                          track_bank,
    input  logic        [            5:0] job_free,
    output logic                          job_valid,
    output rec_job_t                      job,
    output logic        [EVENT_BANKS-1:0] flush_valid,
    output rec_job_t    [EVENT_BANKS-1:0] flush_job,
    output logic                          sym_event_valid,
    output sym_event_t                    sym_event,
    output logic        [    NUM_CTX-1:0] busy
);

  localparam int unsigned NUM_BANKS = EVENT_BANKS;
  localparam int unsigned SYMS = SYMS_PER_SLOT;
  localparam int unsigned RES_W = 4;
  localparam int unsigned JOB_ROOM = 4;

  slot_bind_t  [NUM_BANKS-1:0]            bind_q;
  logic        [NUM_BANKS-1:0]            flushed_q;
  logic        [NUM_BANKS-1:0]            done_q;
  logic        [NUM_BANKS-1:0][RES_W-1:0] resolved_q;
  logic        [NUM_BANKS-1:0][ SYMS-1:0] known_q;
  sym_status_e                            status_q         [NUM_BANKS][SYMS];
  rslot_t                                 rslot_q          [NUM_BANKS][SYMS];
  logic                                   in_ring_q        [NUM_BANKS][SYMS];
  beats_t                                 beats_q          [NUM_BANKS][SYMS];
  logic                                   track_bank_q;
  logic                                   emit_bank_q;
  sym_t                                   emit_sym_q;
  logic        [NUM_BANKS-1:0][RES_W-1:0] resolved_next;
  logic                                   emit;
  slot_bind_t                             emit_bind;
  logic                                   emit_live;
  sym_status_e                            emit_status;
  logic                                   emit_in_ring;
  logic        [     SYMS-1:0]            below_mask;
  logic        [     SYMS-1:0]            pilots_below;
  logic                                   emit_pilot;
  logic                                   emit_last;
  logic        [NUM_BANKS-1:0]            flush_new;
  rec_job_t    [NUM_BANKS-1:0]            flush_new_job;
  logic        [NUM_BANKS-1:0]            flush_taken;
  logic        [NUM_BANKS-1:0]            flush_wait_q;
  rec_job_t    [NUM_BANKS-1:0]            flush_wait_job_q;

  assign track_bank = track_bank_q;

  // Move the resolved mark of each bank
  function automatic logic [RES_W-1:0] bump(logic [RES_W-1:0] mark, logic hit, sym_t sym);
    if (hit && (RES_W'(sym) + RES_W'(1) > mark)) begin
      return RES_W'(sym) + RES_W'(1);
    end
    return mark;
  endfunction

  always_comb begin
    resolved_next = resolved_q;
    if (open_valid) begin
      resolved_next[track_bank_q]  = RES_W'(SYMS);
      resolved_next[!track_bank_q] = '0;
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (start_valid && (start_bank == 1'(bank)) && (RES_W'(start_sym) > resolved_next[bank])) begin
        resolved_next[bank] = RES_W'(start_sym);
      end
      resolved_next[bank] =
          bump(resolved_next[bank], result_a_valid && (result_a.bank == 1'(bank)), result_a.sym);
      resolved_next[bank] =
          bump(resolved_next[bank], result_b_valid && (result_b.bank == 1'(bank)), result_b.sym);
    end
  end

  // Hold the binding and marks of each slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_q         <= '0;
      flushed_q      <= '0;
      resolved_q     <= '0;
      known_q        <= '0;
      track_bank_q   <= 1'b0;
      done_q         <= 2'b10;
      bind_q[0].slot <= '1;
    end else begin
      resolved_q <= resolved_next;
      if (open_valid) begin
        track_bank_q <= !track_bank_q;
        bind_q[!track_bank_q] <= open_bind;
        flushed_q[!track_bank_q] <= 1'b0;
        done_q[!track_bank_q] <= 1'b0;
        known_q[!track_bank_q] <= '0;
      end
      // Skip the bank reopened in this cycle, because its old binding's flush
      // must not mark the new slot.
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (!(open_valid && (bank == int'(!track_bank_q)))
            && bind_q[bank].has_job && ctx_flush[bind_q[bank].ctx]) begin
          flushed_q[bank] <= 1'b1;
        end
      end
      if (emit && emit_last) begin
        done_q[emit_bank_q] <= 1'b1;
      end
      if (result_a_valid) begin
        known_q[result_a.bank][result_a.sym] <= 1'b1;
      end
      if (result_b_valid) begin
        known_q[result_b.bank][result_b.sym] <= 1'b1;
      end
    end
  end

  // Store symbol results
  always_ff @(posedge clk) begin
    if (result_a_valid) begin
      status_q[result_a.bank][result_a.sym]  <= result_a.status;
      rslot_q[result_a.bank][result_a.sym]   <= result_a.rslot;
      in_ring_q[result_a.bank][result_a.sym] <= result_a.in_ring;
      beats_q[result_a.bank][result_a.sym]   <= result_a.beats;
    end
    if (result_b_valid) begin
      status_q[result_b.bank][result_b.sym]  <= result_b.status;
      rslot_q[result_b.bank][result_b.sym]   <= result_b.rslot;
      in_ring_q[result_b.bank][result_b.sym] <= result_b.in_ring;
      beats_q[result_b.bank][result_b.sym]   <= result_b.beats;
    end
  end

  // Emit resolved symbols in order
  assign emit = !done_q[emit_bank_q] && (RES_W'(emit_sym_q) < resolved_q[emit_bank_q]) &&
      (32'(job_free) >= JOB_ROOM);
  assign emit_bind = bind_q[emit_bank_q];
  assign emit_live = emit_bind.has_job && !flushed_q[emit_bank_q] && !ctx_flush[emit_bind.ctx];
  assign emit_last = (emit_sym_q == sym_t'(SYMS - 1));

  always_comb begin
    if (!known_q[emit_bank_q][emit_sym_q]) begin
      emit_status  = SYM_MISSING;
      emit_in_ring = 1'b0;
    end else begin
      emit_status  = status_q[emit_bank_q][emit_sym_q];
      emit_in_ring = in_ring_q[emit_bank_q][emit_sym_q];
    end
    if (emit_bind.has_job && !emit_live) begin
      emit_status  = SYM_FLUSHED;
      emit_in_ring = 1'b0;
    end
  end

  // Count the pilot symbols before this one
  assign below_mask   = (SYMS'(1) << emit_sym_q) - SYMS'(1);
  assign pilots_below = emit_bind.pilot_mask & below_mask;
  assign emit_pilot   = emit_bind.pilot_mask[emit_sym_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_bank_q     <= 1'b0;
      emit_sym_q      <= '0;
      sym_event_valid <= 1'b0;
      sym_event       <= '0;
      job_valid       <= 1'b0;
      job             <= '0;
    end else begin
      sym_event_valid <= emit;
      job_valid <= emit && emit_live && !(emit_status inside {SYM_OK, SYM_LONG});
      if (emit) begin
        sym_event.ctx <= emit_bind.ctx;
        sym_event.has_job <= emit_live;
        sym_event.slot <= emit_bind.slot;
        sym_event.sym <= emit_sym_q;
        sym_event.rslot <= known_q[emit_bank_q][emit_sym_q] ? rslot_q[emit_bank_q][emit_sym_q] : '0;
        sym_event.in_ring <= emit_in_ring;
        sym_event.is_pilot <= emit_live && emit_pilot;
        sym_event.pidx <= pilots_before(pilots_below);
        sym_event.status <= emit_status;
        sym_event.beats <= known_q[emit_bank_q][emit_sym_q] ? beats_q[emit_bank_q][emit_sym_q] : '0;
        sym_event.slot_end <= emit_last;
        job.kind <= JOB_SYMBOL;
        job.ctx <= emit_bind.ctx;
        job.epoch <= emit_bind.epoch;
        job.slot <= emit_bind.slot;
        job.sym <= emit_sym_q;
        job.status <= emit_status;
        job.is_pilot <= emit_pilot;
        job.first <= 1'b0;
        job.beats <= known_q[emit_bank_q][emit_sym_q] ? JOB_BEATS_W'(beats_q[emit_bank_q][emit_sym_q]) : '0;
        job.users <= '0;
        if (emit_last) begin
          emit_bank_q <= !emit_bank_q;
          emit_sym_q  <= '0;
        end else begin
          emit_sym_q <= emit_sym_q + 1'b1;
        end
      end
    end
  end

  // Count the data symbols whose events have not left when their context is
  // flushed, because they will leave FLUSHED and form no record of their own.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic [SYMS-1:0] waiting;
      waiting = '1;
      if (emit_bank_q == 1'(bank)) begin
        waiting = ~((SYMS'(1) << emit_sym_q) - SYMS'(1));
      end
      flush_new_job[bank] = '0;
      flush_new_job[bank].kind = JOB_FLUSH;
      flush_new_job[bank].ctx = bind_q[bank].ctx;
      flush_new_job[bank].epoch = bind_q[bank].epoch;
      flush_new_job[bank].slot = bind_q[bank].slot;
      flush_new_job[bank].syms = waiting & ~bind_q[bank].pilot_mask;
      flush_new[bank] = bind_q[bank].has_job && !flushed_q[bank] && !done_q[bank] &&
          ctx_flush[bind_q[bank].ctx] && (flush_new_job[bank].syms != '0);
    end
  end

  // Offer each flush job until the record job queue takes it. The queue
  // places the emitter's job first and the banks in order, so the room left
  // for a bank is known here.
  always_comb begin
    logic [6:0] ahead;
    ahead = 7'(job_valid);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      flush_valid[bank] = flush_wait_q[bank] || flush_new[bank];
      flush_job[bank] = flush_wait_q[bank] ? flush_wait_job_q[bank] : flush_new_job[bank];
      flush_taken[bank] = flush_valid[bank] && (ahead < 7'(job_free));
      ahead = ahead + 7'(flush_valid[bank]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_wait_q     <= '0;
      flush_wait_job_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (flush_valid[bank] && !flush_taken[bank]) begin
          flush_wait_q[bank]     <= 1'b1;
          flush_wait_job_q[bank] <= flush_job[bank];
        end else begin
          flush_wait_q[bank] <= 1'b0;
        end
      end
    end
  end

  // Report contexts with events still to send
  always_comb begin
    busy = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (bind_q[bank].has_job && !flushed_q[bank] && !done_q[bank]) begin
        busy[bind_q[bank].ctx] = 1'b1;
      end
    end
    if (sym_event_valid && sym_event.has_job) begin
      busy[sym_event.ctx] = 1'b1;
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (flush_wait_q[bank]) begin
        busy[flush_wait_job_q[bank].ctx] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  reopen_after_emitted_a :
  assert property (@(posedge clk) disable iff (!rst_n) open_valid |-> done_q[!track_bank_q]);

  results_in_track_or_closing_bank_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_a_valid |-> (RES_W'(result_a.sym) < RES_W'(SYMS)));

  flush_wait_not_overrun_a :
  assert property (@(posedge clk) disable iff (!rst_n) (flush_wait_q & flush_new) == '0);

  events_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sym_event_valid && !sym_event.slot_end |=> !sym_event_valid || (sym_event.sym != '0));
`endif

endmodule
