// Slot and user transactions

typedef enum int {
  CHAN_FLAT,
  CHAN_LINEAR,
  CHAN_TAPS,
  CHAN_FADED
} tb_chan_kind_e;

typedef enum int {
  SYMF_NONE,
  SYMF_MISSING,
  SYMF_DUPLICATE,
  SYMF_SHORT,
  SYMF_LONG,
  SYMF_LATE,
  SYMF_GROUP
} tb_sym_fault_e;

// Channel tap of one user, per port and antenna
typedef struct {
  real   delay;
  cplx_t gain[MAX_LAYERS][MAX_ANT];
} tb_tap_t;

localparam real SC_SPACING = 30.0e3;
localparam real TB_PI = 3.14159265358979323846;

class tb_user;
  rand int unsigned comb;
  rand int unsigned comb_offset;
  rand int unsigned sym_first;
  rand int unsigned sym_last;
  rand int unsigned cshift0;
  rand bit          cover0;
  rand int unsigned modulation;

  constraint c_fields {
    comb inside {[0 : 2]};
    comb_offset < (2 << comb);
    cshift0 < 8;
    modulation inside {2, 4, 6, 8};
    sym_first == 0;
    sym_last == 13;
  }

  int unsigned              index;
  int unsigned              prb_start;
  int unsigned              prb_count;
  int unsigned              layers                                     = 1;
  int unsigned              rx_mode                                    = RX_MRC;
  int unsigned              est_policy                                 = EST_LINEAR;
  logic          [3:0]      cover_code;
  logic          [3:0][3:0] cshift;
  addr_t                    pilot_addr;
  addr_t                    report_addr;


  // Channel
  tb_chan_kind_e            chan_kind                                  = CHAN_FLAT;
  tb_tap_t                  taps           [             $];
  real                      timing_offset;
  cplx_t                    slope          [    MAX_LAYERS] [MAX_ANT];
  tb_tap_t                  faded_taps     [ SYMS_PER_SLOT] [      $];
  int                       realization                                = -1;

  // Expected outcome of validation, set by the model
  bit                       accepted;
  reject_e                  reject;
  int unsigned              pilot_count;
  int unsigned              pilot_base;
  int unsigned              sequence_count;

  // Timing ramp of each port measured at the user's first pilot symbol, and
  // whether its comb group has several ports, both set by the model
  int                       phase_step     [    MAX_LAYERS];
  bit                       group_multi;

  // Pilot data missing, so the user takes part in no pass, and the user's
  // index in the slot it was copied from
  bit                       absent;
  int                       origin                                     = -1;

  // Data symbols sent, subcarrier-major then layer
  cplx_t                    data           [ SYMS_PER_SLOT] [      $];

  // Host pilot sequences, one block per pilot index of the user
  cplx16_t                  pilots         [MAX_PILOT_SYMS] [      $];

  function void post_randomize();
    cover_code = {3'b000, cover0};
    cshift     = '0;
    cshift[0]  = 4'(cshift0);
  endfunction

  function int unsigned comb_factor();
    return 2 << comb;
  endfunction

  function int unsigned first_sc();
    return 12 * prb_start;
  endfunction

  function int unsigned end_sc();
    return 12 * (prb_start + prb_count);
  endfunction

  function int unsigned shift(int unsigned port);
    return (int'(cshift[port]) + 4 * int'(cover_code[port])) % 8;
  endfunction

  // Frequency response of one port and antenna at a carrier subcarrier
  function cplx_t response(int unsigned port, int unsigned ant, int unsigned sc);
    cplx_t value = c_make(0.0, 0.0);
    real   ramp = -2.0 * TB_PI * SC_SPACING * real'(sc) * timing_offset;
    case (chan_kind)
      CHAN_LINEAR: begin
        value = c_add(taps[0].gain[port][ant], c_scale(slope[port][ant], real'(sc - first_sc())));
      end
      default: begin
        foreach (taps[t]) begin
          real angle = -2.0 * TB_PI * SC_SPACING * real'(sc) * taps[t].delay;
          value = c_add(value, c_mul(taps[t].gain[port][ant], c_expj(angle)));
        end
      end
    endcase
    return c_mul(value, c_expj(ramp));
  endfunction

  // Frequency response in one symbol, which only a faded channel changes
  function cplx_t response_at(int unsigned port, int unsigned sym, int unsigned ant,
                              int unsigned sc);
    cplx_t value = c_make(0.0, 0.0);
    if (chan_kind != CHAN_FADED) return response(port, ant, sc);
    foreach (faded_taps[sym][t]) begin
      real angle = -2.0 * TB_PI * SC_SPACING * real'(sc) * (faded_taps[sym][t].delay + timing_offset);
      value = c_add(value, c_mul(faded_taps[sym][t].gain[port][ant], c_expj(angle)));
    end
    return value;
  endfunction

  // First pilot subcarrier and the pilot index of a subcarrier, -1 off the comb
  function int unsigned first_pilot_sc();
    int unsigned d = comb_factor();
    return first_sc() + ((comb_offset + d - (first_sc() % d)) % d);
  endfunction

  function int pilot_at(int unsigned sc);
    int unsigned d = comb_factor();
    int unsigned f = first_pilot_sc();
    if (sc < f || sc >= end_sc() || (sc - f) % d != 0) return -1;
    if ((sc - f) / d >= pilot_count) return -1;
    return int'((sc - f) / d);
  endfunction

  function bit covers(int unsigned sc);
    return sc >= first_sc() && sc < end_sc();
  endfunction

  function logic [127:0] entry_a();
    desc_user_a_t entry = '0;
    entry.prb_start   = 9'(prb_start);
    entry.prb_count   = 9'(prb_count);
    entry.sym_first   = 4'(sym_first);
    entry.sym_last    = 4'(sym_last);
    entry.layers      = 3'(layers);
    entry.comb        = 2'(comb);
    entry.comb_offset = 3'(comb_offset);
    entry.rx_mode     = 2'(rx_mode);
    entry.est_policy  = 3'(est_policy);
    entry.cover_code  = cover_code;
    entry.cshift      = cshift;
    return entry;
  endfunction

  function logic [127:0] entry_b();
    desc_user_b_t entry = '0;
    entry.pilot_addr  = 64'(pilot_addr);
    entry.report_addr = 64'(report_addr);
    return entry;
  endfunction
endclass

class tb_slot;
  int unsigned          slot;
  int unsigned          carrier_prb;
  logic          [13:0] pilot_mask;
  bit                   causal;
  bit                   causal_used;
  int unsigned          job_id;
  tb_user               users               [            $];
  addr_t                desc_addr;
  int unsigned          num_users_field;

  // Stimulus parameters
  real                  amplitude                                = 0.125;
  real                  noise_sigma                              = 0.0;
  int unsigned          qam_bits                                 = 8;

  // In pilot symbols, leave the noise off the REs that carry a pilot and put
  // the noise of each free RE on antenna 0 alone, at noise_sigma with a
  // random phase. The estimates are then exact, and the covariance of the
  // free REs is zero but for antenna 0, which holds eight times the noise.
  bit                   shaped_pilot_noise                       = 1'b0;

  // Unscheduled interferer on every RE of the carrier, QPSK at this amplitude
  real                  interferer_amplitude                     = 0.0;
  cplx_t                interferer_gain     [      MAX_ANT];

  // Per-symbol faults and timing
  tb_sym_fault_e        sym_fault           [SYMS_PER_SLOT];
  int                   fault_arg           [SYMS_PER_SLOT];
  bit                   wrong_slot          [SYMS_PER_SLOT];

  // Symbols sent without TLAST, so that the next symbol's first beat ends them
  bit                   open_end            [SYMS_PER_SLOT];

  // Received samples
  cplx16_t              rx                  [SYMS_PER_SLOT] [$];

  // Outcome decided by the model
  bit                   job_valid;
  int unsigned          job_reject;
  bit                   has_job;
  int                   record_slot                              = -1;

  // Pilot RE whose antenna 0 sample the estimation pass reads as zero, after
  // a two-bit error in both of its copies
  int                   erased_sym                               = -1;
  int                   erased_sc                                = -1;

  // Sample accounting: whether the slot is checked and whether a flush ends it
  bit                   accounted                                = 1'b1;
  bit                   flushed;

  function new();
    foreach (sym_fault[s]) begin
      sym_fault[s]  = SYMF_NONE;
      fault_arg[s]  = 0;
      wrong_slot[s] = 1'b0;
      open_end[s]   = 1'b0;
    end
  endfunction

  function int unsigned num_sc();
    return 12 * carrier_prb;
  endfunction

  function bit is_pilot_symbol(int unsigned sym);
    return pilot_mask[sym];
  endfunction

  // Global pilot index of a pilot symbol
  function int unsigned pilot_index(int unsigned sym);
    int unsigned count = 0;
    for (int s = 0; s < int'(sym); s++) if (pilot_mask[s]) count++;
    return count;
  endfunction

  function int unsigned first_pilot_index(tb_user user);
    for (int s = int'(user.sym_first); s <= int'(user.sym_last) && s < 14; s++) begin
      if (pilot_mask[s]) return pilot_index(s);
    end
    return 0;
  endfunction

  function logic [127:0] header();
    desc_hdr_t hdr = '0;
    hdr.slot        = slot_t'(slot);
    hdr.num_users   = 5'(num_users_field);
    hdr.carrier_prb = 9'(carrier_prb);
    hdr.causal      = causal;
    hdr.pilot_mask  = pilot_mask;
    return hdr;
  endfunction

  function logic [127:0] header2();
    desc_hdr2_t hdr = '0;
    hdr.job_id = job_id;
    return hdr;
  endfunction
endclass
