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
    JOB_FLUSH      = 3'd5
  } job_kind_e;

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
    logic [15:0]              beats;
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
