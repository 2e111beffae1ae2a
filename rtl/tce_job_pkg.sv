// Job validation types
package tce_job_pkg;
  import tce_pkg::*;

  localparam int unsigned END_W = PRB_W + 1;
  localparam int unsigned LOAD_W = 7;

  // Fields of one user used by the checks
  typedef struct packed {
    prb_t             prb_start;
    prb_t             prb_count;
    logic [END_W-1:0] prb_end;
    sym_t             sym_first;
    sym_t             sym_last;
    logic [2:0]       layers;
    comb_e            comb;
    logic [2:0]       comb_offset;
    logic [3:0]       cover_code;
    logic [3:0][3:0]  cshift;
    rx_mode_e         rx_mode;
    est_policy_e      est_policy;
  } check_user_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Addresses and derived fields are not checked
  function automatic check_user_t user_fields(user_cfg_t entry, logic [END_W-1:0] prb_end);
    check_user_t result;
    result.prb_start   = entry.prb_start;
    result.prb_count   = entry.prb_count;
    result.prb_end     = prb_end;
    result.sym_first   = entry.sym_first;
    result.sym_last    = entry.sym_last;
    result.layers      = entry.layers;
    result.comb        = entry.comb;
    result.comb_offset = entry.comb_offset;
    result.cover_code  = entry.cover_code;
    result.cshift      = entry.cshift;
    result.rx_mode     = entry.rx_mode;
    result.est_policy  = entry.est_policy;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [2:0] effective_shift(logic cover_bit, logic [2:0] cshift);
    return cshift + {cover_bit, 2'b00};
  endfunction

  // Shifts are orthogonal over four pilots when they differ by an even amount
  function automatic logic shifts_orthogonal(logic [2:0] shift_a, logic [2:0] shift_b);
    return (shift_a[0] == shift_b[0]) && (shift_a != shift_b);
  endfunction

endpackage
