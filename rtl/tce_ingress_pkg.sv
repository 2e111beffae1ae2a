// Ingress internal types
package tce_ingress_pkg;
  import tce_pkg::*;

  localparam int unsigned WIN_W = 40;
  localparam int unsigned CYC_W = 32;
  localparam int unsigned TRACK_PORTS = 3;
  localparam int unsigned EVENT_BANKS = 2;

  typedef enum logic [2:0] {
    JOB_SYMBOL     = 3'd0,
    JOB_DUP        = 3'd1,
    JOB_WRONG_SLOT = 3'd2,
    JOB_NO_JOB     = 3'd3,
    JOB_PILOT_LATE = 3'd4,
    JOB_FLUSH      = 3'd5,
    JOB_LONG       = 3'd6
  } job_kind_e;

  localparam int unsigned JOB_BEATS_W = 18;
  localparam int unsigned JOB_EVENTS_W = 16;

  // Work for the record writer
  typedef struct packed {
    job_kind_e                kind;
    ctx_t                     ctx;
    epoch_t                   epoch;
    slot_t                    slot;
    sym_t                     sym;
    sym_status_e              status;
    logic                     is_pilot;
    logic                     first;
    logic [JOB_BEATS_W-1:0]   beats;
    logic [JOB_EVENTS_W-1:0]  events;
    logic [MAX_USERS-1:0]     users;
    logic [SYMS_PER_SLOT-1:0] syms;
  } rec_job_t;

  // User fields that the sample counters need for a whole slot
  typedef struct packed {
    logic valid;
    prb_t prb_start;
    prb_t prb_count;
    sym_t sym_first;
    sym_t sym_last;
  } user_range_t;

  // Result of one symbol for the event table
  typedef struct packed {
    logic        bank;
    sym_t        sym;
    sym_status_e status;
    rslot_t      rslot;
    logic        in_ring;
    beats_t      beats;
  } sym_result_t;

  // Slot binding, captured at the tick
  typedef struct packed {
    logic        has_job;
    ctx_t        ctx;
    epoch_t      epoch;
    slot_t       slot;
    logic [13:0] pilot_mask;
  } slot_bind_t;

  // Tracker jobs merge into a queued job of the same kind and slot, and for
  // the fault kinds also of the same symbol. Only the key and count fields
  // are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic job_matches(rec_job_t queued, rec_job_t job);
    logic same_slot;
    same_slot = (queued.kind == job.kind) && (queued.ctx == job.ctx) &&
        (queued.epoch == job.epoch) && (queued.slot == job.slot);
    if ((job.kind == JOB_NO_JOB) || (job.kind == JOB_LONG)) begin
      return same_slot;
    end
    return same_slot && (queued.sym == job.sym);
  endfunction

  function automatic rec_job_t job_merge(rec_job_t queued, rec_job_t job);
    rec_job_t                  merged;
    logic     [ JOB_BEATS_W:0] beats;
    logic     [JOB_EVENTS_W:0] events;
    merged = queued;
    beats = {1'b0, queued.beats} + {1'b0, job.beats};
    events = {1'b0, queued.events} + {1'b0, job.events};
    merged.beats = beats[JOB_BEATS_W] ? '1 : beats[JOB_BEATS_W-1:0];
    merged.events = events[JOB_EVENTS_W] ? '1 : events[JOB_EVENTS_W-1:0];
    merged.first = queued.first || job.first;
    merged.users = queued.users | job.users;
    if (job.sym < queued.sym) begin
      merged.sym = job.sym;
    end
    return merged;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Number of pilot symbols in a mask, at most four
  function automatic pidx_t pilots_before(logic [SYMS_PER_SLOT-1:0] mask);
    logic [2:0] count;
    count = '0;
    for (int sym = 0; sym < SYMS_PER_SLOT; sym++) begin
      count = count + 3'(mask[sym]);
    end
    return pidx_t'(count);
  endfunction

endpackage
