// Equalizer internal types
package tce_eq_pkg;

  import tce_pkg::*;

  localparam int unsigned NUM_SLOTS = 4;
  localparam int unsigned SLOT_IDX_W = 2;
  localparam int unsigned NRE_W = 5;
  localparam int unsigned CODE_W = 8;
  localparam int unsigned ACC_W = 36;
  localparam int unsigned PRE_W = 18;
  localparam int unsigned CREDITS = 24;
  localparam int unsigned SYMQ_DEPTH = 32;
  localparam int unsigned SAMPLE_W = 15;
  localparam int unsigned HALF_ANT = MAX_ANT / 2;
  localparam int unsigned LAYER_W = $clog2(MAX_LAYERS);

  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;
  typedef logic [CODE_W-1:0] code_t;
  typedef cplx16_t [MAX_LAYERS-1:0][MAX_ANT-1:0] wmat_t;

  // Stored weight record
  typedef struct packed {
    wmat_t                     w;
    bfp_exp_t [MAX_LAYERS-1:0] w_exp;
    mant_t [MAX_LAYERS-1:0]    nv_mant;
    bfp_exp_t [MAX_LAYERS-1:0] nv_exp;
    phase_t [MAX_LAYERS-1:0]   phase_step;
    logic                      fallback;
    logic                      layer_missing;
  } wt_word_t;

  // Queued data symbol
  typedef struct packed {
    ctx_t   ctx;
    epoch_t epoch;
    sym_t   sym;
    rslot_t rslot;
    sc_t    num_sc;
  } symq_t;

  // Time interpolation job
  typedef struct packed {
    slot_idx_t   slot;
    ctx_t        ctx;
    pidx_t       pidx0;
    pidx_t       pidx1;
    seg_t        seg;
    logic [15:0] alpha;
  } prep_job_t;

  // Read job, a segment or the end of a data symbol
  typedef struct packed {
    logic             is_end;
    slot_idx_t        slot;
    ctx_t             ctx;
    epoch_t           epoch;
    rslot_t           rslot;
    sym_t             sym;
    sc_t              sc_first;
    logic [NRE_W-1:0] num_re;
  } read_job_t;

  // Tag of one ring read or end marker
  typedef struct packed {
    logic      is_end;
    slot_idx_t slot;
    ctx_t      ctx;
    epoch_t    epoch;
    rslot_t    rslot;
    sym_t      sym;
    sc_t       sc;
    logic      last;
  } re_tag_t;

  // Equalized RE on its way to the packers
  typedef struct packed {
    re_tag_t                  tag;
    logic                     erasure;
    cplx16_t [MAX_LAYERS-1:0] x;
  } re_result_t;

  // Segment fields set by the scheduler
  typedef struct packed {
    ctx_t                                       ctx;
    epoch_t                                     epoch;
    slot_t                                      slot_num;
    sym_t                                       sym;
    logic [MAX_LAYERS-1:0]                      out_mask;
    logic [MAX_LAYERS-1:0]                      leader;
    logic [MAX_LAYERS-1:0][2:0]                 lane_count;
    logic [MAX_LAYERS-1:0][MAX_LAYERS-1:0][1:0] lane_sel;
    user_t                                      owner;
    user_t [MAX_LAYERS-1:0]                     layer_user;
    sc_t [MAX_LAYERS-1:0]                       user_last_sc;
  } seg_info_t;

  // Segment fields set by the time interpolator
  typedef struct packed {
    bfp_exp_t [MAX_LAYERS-1:0] w_exp;
    phase_t [MAX_LAYERS-1:0]   phase_step;
    code_t [MAX_LAYERS-1:0]    code;
    logic                      fallback;
    logic                      layer_missing;
  } seg_wt_t;

  // Output beat
  typedef struct packed {
    ctx_t         ctx;
    logic [127:0] data;
    logic [15:0]  keep;
    user_t        id;
    eq_tuser_t    tuser;
    logic         last;
  } out_beat_t;

endpackage
