// Tornio-CE shared definitions
package tce_pkg;

  // --------------------------------------------------------------------------
  // Build configuration
  // --------------------------------------------------------------------------
  typedef struct packed {
    int unsigned num_antennas;
    int unsigned num_layers;
    int unsigned max_prb;
    int unsigned ring_symbols;
    int unsigned max_users;
    bit          en_irc;
    bit          en_lmmse;
    bit          en_sounding;
  } tce_cfg_t;

  localparam tce_cfg_t TCE_CFG_DEFAULT = '{
      num_antennas: 8,
      num_layers: 4,
      max_prb: 273,
      ring_symbols: 20,
      max_users: 16,
      en_irc: 1'b1,
      en_lmmse: 1'b1,
      en_sounding: 1'b1
  };

  localparam tce_cfg_t TCE_CFG_REDUCED = '{
      num_antennas: 8,
      num_layers: 4,
      max_prb: 273,
      ring_symbols: 20,
      max_users: 16,
      en_irc: 1'b0,
      en_lmmse: 1'b0,
      en_sounding: 1'b0
  };

  localparam tce_cfg_t TCE_CFG_LAYOUT = '{
      num_antennas: 2,
      num_layers: 2,
      max_prb: 52,
      ring_symbols: 8,
      max_users: 16,
      en_irc: 1'b1,
      en_lmmse: 1'b1,
      en_sounding: 1'b1
  };

  // Build selected by the file list of each build
`ifdef TCE_BUILD_REDUCED
  localparam tce_cfg_t TCE_CFG = TCE_CFG_REDUCED;
`elsif TCE_BUILD_LAYOUT
  localparam tce_cfg_t TCE_CFG = TCE_CFG_LAYOUT;
`else
  localparam tce_cfg_t TCE_CFG = TCE_CFG_DEFAULT;
`endif

  // --------------------------------------------------------------------------
  // Fixed limits (stream fields are sized for these in every build)
  // --------------------------------------------------------------------------
  localparam int unsigned MAX_ANT = 8;
  localparam int unsigned MAX_LAYERS = 4;
  localparam int unsigned MAX_PORTS = 4;
  localparam int unsigned MAX_PRB = 273;
  localparam int unsigned SC_PER_PRB = 12;
  localparam int unsigned MAX_SC = MAX_PRB * SC_PER_PRB;
  localparam int unsigned MAX_USERS = 16;
  localparam int unsigned MAX_RING = 20;
  localparam int unsigned SYMS_PER_SLOT = 14;
  localparam int unsigned MAX_PILOT_SYMS = 4;
  localparam int unsigned NUM_CTX = 2;
  localparam int unsigned MAX_SEG = 169;
  localparam int unsigned LANES = 4;
  localparam int unsigned GROUP_ANT = 4;
  localparam int unsigned MAX_GROUPS = MAX_ANT / GROUP_ANT;
  localparam int unsigned PILOT_STORE_WORDS = 4096;
  localparam int unsigned DOORBELL_DEPTH = 4;
  localparam int unsigned DESC_BEATS = 2 + 2 * MAX_USERS;
  localparam int unsigned DESC_BYTES = DESC_BEATS * 16;
  localparam int unsigned RECORD_BYTES = 16;
  localparam int unsigned SEG_CYCLES = 64;

  // Field widths
  localparam int unsigned SC_W = 12;
  localparam int unsigned PRB_W = 9;
  localparam int unsigned SLOT_W = 8;
  localparam int unsigned SYM_W = 4;
  localparam int unsigned USER_W = 4;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned PIDX_W = 2;
  localparam int unsigned RSLOT_W = 5;
  localparam int unsigned SEG_W = 8;
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned EPOCH_W = 3;
  localparam int unsigned BEATS_W = 13;
  localparam int unsigned PHASE_W = 16;
  localparam int unsigned EXP_W = 7;
  localparam int unsigned MANT_W = 16;
  localparam int unsigned DMA_TAG_W = 12;
  localparam int unsigned DMA_LEN_W = 10;

  typedef logic [SC_W-1:0] sc_t;
  typedef logic [PRB_W-1:0] prb_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SYM_W-1:0] sym_t;
  typedef logic [USER_W-1:0] user_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [PIDX_W-1:0] pidx_t;
  typedef logic ctx_t;
  typedef logic [RSLOT_W-1:0] rslot_t;
  typedef logic [SEG_W-1:0] seg_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [BEATS_W-1:0] beats_t;
  typedef logic signed [PHASE_W-1:0] phase_t;
  typedef logic signed [EXP_W-1:0] bfp_exp_t;
  typedef logic [MANT_W-1:0] mant_t;

  // Complex sample, I in the low half as on the streams
  typedef struct packed {
    logic signed [15:0] im;
    logic signed [15:0] re;
  } cplx16_t;

  // Wide complex value for accumulators and covariance entries
  typedef struct packed {
    logic signed [23:0] im;
    logic signed [23:0] re;
  } cplx24_t;

  // --------------------------------------------------------------------------
  // Enumerations
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    COMB_2 = 2'd0,
    COMB_4 = 2'd1,
    COMB_8 = 2'd2
  } comb_e;

  typedef enum logic [1:0] {
    RX_MRC      = 2'd0,
    RX_MMSE     = 2'd1,
    RX_MMSE_IRC = 2'd2
  } rx_mode_e;

  typedef enum logic [2:0] {
    EST_ADAPTIVE  = 3'd0,
    EST_LINEAR    = 3'd1,
    EST_AVERAGING = 3'd2,
    EST_DFT       = 3'd3,
    EST_LMMSE     = 3'd4
  } est_policy_e;

  typedef enum logic [2:0] {
    SYM_OK      = 3'd0,
    SYM_SHORT   = 3'd1,
    SYM_LONG    = 3'd2,
    SYM_MISSING = 3'd3,
    SYM_DUP     = 3'd4,
    SYM_LATE    = 3'd5,
    SYM_NO_JOB  = 3'd6,
    SYM_FLUSHED = 3'd7
  } sym_status_e;

  typedef enum logic [1:0] {
    USER_IDLE    = 2'd0,
    USER_ACTIVE  = 2'd1,
    USER_DONE    = 2'd2,
    USER_ABORTED = 2'd3
  } user_state_e;

  // Record codes (fault records below 0x40, count records from 0x40)
  typedef enum logic [7:0] {
    REC_NONE           = 8'h00,
    REC_NO_JOB         = 8'h01,
    REC_JOB_INVALID    = 8'h02,
    REC_USER_INVALID   = 8'h03,
    REC_SYM_MISSING    = 8'h04,
    REC_SYM_SHORT      = 8'h05,
    REC_SYM_LONG       = 8'h06,
    REC_SYM_DUP        = 8'h07,
    REC_SYM_LATE       = 8'h08,
    REC_PILOT_LATE     = 8'h09,
    REC_PILOT_LOST     = 8'h0A,
    REC_DESC_ERROR     = 8'h0B,
    REC_PILOT_ERROR    = 8'h0C,
    REC_BANK_ERROR     = 8'h0D,
    REC_REPORT_ERROR   = 8'h0E,
    REC_ECC_PILOT      = 8'h0F,
    REC_ECC_DATA       = 8'h10,
    REC_DEADLINE       = 8'h11,
    REC_RING_FULL      = 8'h12,
    REC_SW_ABORT_USER  = 8'h13,
    REC_SW_ABORT_SLOT  = 8'h14,
    REC_FALLBACK       = 8'h15,
    REC_SHARED_FLAGGED = 8'h16,
    REC_JOB_LATE       = 8'h17,
    REC_COUNT_NO_JOB   = 8'h40,
    REC_COUNT_SYMBOL   = 8'h41,
    REC_COUNT_ABORTED  = 8'h42,
    REC_COUNT_FLUSHED  = 8'h43
  } rec_code_e;

  // User rejection reasons (descriptor validation)
  typedef enum logic [3:0] {
    REJ_NONE         = 4'd0,
    REJ_PRB_RANGE    = 4'd1,
    REJ_ZERO_PRB     = 4'd2,
    REJ_LAYERS       = 4'd3,
    REJ_PORT_COLLIDE = 4'd4,
    REJ_NOT_ORTHO    = 4'd5,
    REJ_SYM_RANGE    = 4'd6,
    REJ_NO_PILOT     = 4'd7,
    REJ_UNSUPPORTED  = 4'd8,
    REJ_PILOT_COUNT  = 4'd9
  } reject_e;

  // --------------------------------------------------------------------------
  // Memory formats (little endian, bit 0 of a 128-bit beat is bit 0 of byte 0)
  // --------------------------------------------------------------------------

  // Descriptor beat 0
  typedef struct packed {
    logic [63:0] reserved;
    logic [1:0]  reserved_a;
    logic [13:0] pilot_mask;
    logic [14:0] reserved_b;
    logic        causal;
    logic [6:0]  reserved_c;
    logic [8:0]  carrier_prb;
    logic [2:0]  reserved_d;
    logic [4:0]  num_users;
    slot_t       slot;
  } desc_hdr_t;

  // Descriptor beat 1
  typedef struct packed {
    logic [63:0] reserved;
    logic [31:0] deadline;
    logic [31:0] job_id;
  } desc_hdr2_t;

  // User entry, first beat
  typedef struct packed {
    logic [47:0]     reserved;
    logic [3:0][3:0] cshift;
    logic [3:0]      cover_code;
    logic            reserved_a;
    logic [2:0]      est_policy;
    logic [1:0]      reserved_b;
    logic [1:0]      rx_mode;
    logic            reserved_c;
    logic [2:0]      comb_offset;
    logic [1:0]      reserved_d;
    logic [1:0]      comb;
    logic            reserved_e;
    logic [2:0]      layers;
    logic [3:0]      sym_last;
    logic [3:0]      sym_first;
    logic [6:0]      reserved_f;
    logic [8:0]      prb_count;
    logic [6:0]      reserved_g;
    logic [8:0]      prb_start;
  } desc_user_a_t;

  // User entry, second beat
  typedef struct packed {
    logic [63:0] report_addr;
    logic [63:0] pilot_addr;
  } desc_user_b_t;

  // Error record, one 16-byte entry of the record ring
  typedef struct packed {
    logic [31:0] seq_num;
    logic [31:0] cycle;
    logic [31:0] count;
    logic [3:0]  reserved;
    logic        all_users;
    logic [2:0]  ctx_flags;
    sym_t        sym;
    user_t       user;
    slot_t       slot;
    rec_code_e   code;
  } record_t;

  // --------------------------------------------------------------------------
  // Job context, held by tce_job and read by every unit
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic            valid;
    reject_e         reject;
    prb_t            prb_start;
    prb_t            prb_count;
    sym_t            sym_first;
    sym_t            sym_last;
    logic [2:0]      layers;
    comb_e           comb;
    logic [2:0]      comb_offset;
    logic [3:0]      cover_code;
    logic [3:0][3:0] cshift;
    rx_mode_e        rx_mode;
    est_policy_e     est_policy;
    addr_t           pilot_addr;
    addr_t           report_addr;
    logic [SC_W:0]   pilot_count;
    logic [SC_W-1:0] pilot_base;
    logic            group_multi;
  } user_cfg_t;

  typedef struct packed {
    logic                      valid;
    logic                      loaded;
    logic                      slot_ended;
    epoch_t                    epoch;
    slot_t                     slot;
    logic [31:0]               job_id;
    logic [31:0]               deadline;
    prb_t                      carrier_prb;
    logic [13:0]               pilot_mask;
    logic                      causal;
    logic [4:0]                num_users;
    logic [8:0]                num_seg;
    user_cfg_t [MAX_USERS-1:0] users;
  } ctx_cfg_t;

  // Segment table entry, one per segment of a context in ascending PRB order
  typedef struct packed {
    prb_t                   prb_first;
    logic [1:0]             prb_count;
    sym_t                   sym_first;
    sym_t                   sym_last;
    logic [MAX_LAYERS-1:0]  layer_valid;
    user_t [MAX_LAYERS-1:0] layer_user;
    port_t [MAX_LAYERS-1:0] layer_port;
  } seg_entry_t;

  typedef struct packed {
    ctx_t ctx;
    seg_t seg;
  } seg_rd_req_t;

  // --------------------------------------------------------------------------
  // Internal streams
  // --------------------------------------------------------------------------

  // Ingress to ring, one beat a cycle, never stalled
  typedef struct packed {
    rslot_t                          rslot;
    sc_t                             sc;
    logic                            group;
    logic                            first;
    cplx16_t [GROUP_ANT-1:0] sample;
  } ring_wr_t;

  // Ring read request and response (est and eq ports), responses in order
  typedef struct packed {
    rslot_t rslot;
    sc_t    sc;
  } ring_rd_req_t;

  typedef struct packed {
    logic [MAX_ANT-1:0]    uncorrectable;
    logic [MAX_ANT-1:0]    corrected;
    cplx16_t [MAX_ANT-1:0] sample;
  } ring_rd_rsp_t;

  // Pilot symbol beats forwarded by ingress for the measurement pass
  typedef struct packed {
    ctx_t                            ctx;
    sym_t                            sym;
    pidx_t                           pidx;
    sc_t                             sc;
    logic                            group;
    logic                            first;
    logic                            last;
    cplx16_t [GROUP_ANT-1:0] sample;
  } meas_beat_t;

  // One event per symbol of every slot, in order, from ingress
  typedef struct packed {
    ctx_t        ctx;
    logic        has_job;
    slot_t       slot;
    sym_t        sym;
    rslot_t      rslot;
    logic        in_ring;
    logic        is_pilot;
    pidx_t       pidx;
    sym_status_e status;
    beats_t      beats;
    logic        slot_end;
  } sym_event_t;

  // Per-port LS estimate at its input position (measurement pass, 4 antennas)
  typedef struct packed {
    ctx_t                    ctx;
    user_t                   user;
    port_t                   port;
    pidx_t                   pidx;
    sc_t                     sc;
    logic                    group;
    logic                    first;
    logic                    last;
    cplx16_t [GROUP_ANT-1:0] h;
  } meas_est_t;

  // Per-port LS estimate from the estimation pass (8 antennas)
  typedef struct packed {
    ctx_t                  ctx;
    user_t                 user;
    port_t                 port;
    pidx_t                 pidx;
    sym_t                  sym;
    sc_t                   sc;
    logic                  first;
    logic                  last;
    logic                  fault;
    cplx16_t [MAX_ANT-1:0] h;
  } ls_est_t;

  // Pilot RE for the statistics: received sample and every port on the RE
  typedef struct packed {
    ctx_t                                 ctx;
    pidx_t                                pidx;
    sym_t                                 sym;
    sc_t                                  sc;
    logic                                 last;
    logic                                 fault;
    cplx16_t [MAX_ANT-1:0]                y;
    logic [MAX_PORTS-1:0]                 port_valid;
    user_t [MAX_PORTS-1:0]                port_user;
    port_t [MAX_PORTS-1:0]                port_idx;
    cplx16_t [MAX_PORTS-1:0]              pilot;
    cplx16_t [MAX_PORTS-1:0][MAX_ANT-1:0] h_ls;
  } stats_re_t;

  // Channel estimate, one subcarrier of every antenna for one port
  typedef struct packed {
    ctx_t                  ctx;
    user_t                 user;
    port_t                 port;
    pidx_t                 pidx;
    sym_t                  sym;
    sc_t                   sc;
    logic                  first;
    logic                  last;
    logic                  fault;
    cplx16_t [MAX_ANT-1:0] h;
  } chan_est_t;

  // Two estimates of one stream at consecutive subcarriers of one PRB, est[0]
  // the lower. est[1] is valid only when two is set.
  typedef struct packed {
    logic            two;
    chan_est_t [1:0] est;
  } chan_pair_t;

  // Comb group pilot sequence for DFT smoothing, one pilot RE of every
  // antenna a beat in increasing sc. The ports of the group are still mixed.
  typedef struct packed {
    ctx_t                  ctx;
    pidx_t                 pidx;
    sym_t                  sym;
    logic [MAX_USERS-1:0]  users;
    sc_t                   sc;
    logic                  first;
    logic                  last;
    logic                  pass_last;
    logic                  fault;
    cplx16_t [MAX_ANT-1:0] z;
  } comb_seq_t;

  // Comb group that DFT smoothing leaves to linear interpolation
  typedef struct packed {
    ctx_t                 ctx;
    pidx_t                pidx;
    sym_t                 sym;
    logic [MAX_USERS-1:0] users;
  } fsmooth_fallback_t;

  // Users of one estimation pass for the estimate merge: every user taking
  // part, the DFT-smoothed ones and every user of a smoothed comb group
  typedef struct packed {
    ctx_t                 ctx;
    pidx_t                pidx;
    logic [MAX_USERS-1:0] users;
    logic [MAX_USERS-1:0] dft;
    logic [MAX_USERS-1:0] smoothed;
  } fs_pass_t;

  // Reset value of the DFT smoothing window, in samples of 1/4096 symbol
  localparam logic [11:0] FSMOOTH_WINDOW_RESET = 12'd512;

  // Per-port timing ramp, fixed at the first pilot symbol of the slot
  typedef struct packed {
    ctx_t   ctx;
    user_t  user;
    port_t  port;
    phase_t phase_step;
  } timing_t;

  // Segment record from the statistics to the solver
  typedef struct packed {
    ctx_t                                  ctx;
    pidx_t                                 pidx;
    sym_t                                  sym;
    seg_t                                  seg;
    seg_entry_t                            entry;
    cplx16_t [MAX_LAYERS-1:0][MAX_ANT-1:0] h_mean;
    bfp_exp_t                              h_exp;
    mant_t                                 noise_mant;
    bfp_exp_t                              noise_exp;
    cplx24_t [35:0]                        cov;
    bfp_exp_t                              cov_exp;
    phase_t [MAX_LAYERS-1:0]               phase_step;
    logic [MAX_LAYERS-1:0]                 layer_fault;
    logic                                  last;
  } seg_rec_t;

  // Weight record from the solver to the weight store
  typedef struct packed {
    ctx_t                                  ctx;
    pidx_t                                 pidx;
    sym_t                                  sym;
    seg_t                                  seg;
    seg_entry_t                            entry;
    cplx16_t [MAX_LAYERS-1:0][MAX_ANT-1:0] w;
    bfp_exp_t [MAX_LAYERS-1:0]             w_exp;
    mant_t [MAX_LAYERS-1:0]                nv_mant;
    bfp_exp_t [MAX_LAYERS-1:0]             nv_exp;
    phase_t [MAX_LAYERS-1:0]               phase_step;
    logic [MAX_LAYERS-1:0]                 layer_fault;
    logic                                  fallback;
    logic                                  last;
  } wt_rec_t;

  // Per-port timing ramp table, valid once fixed at the first pilot symbol
  typedef struct packed {
    logic   valid;
    phase_t phase_step;
  } port_timing_t;

  typedef port_timing_t [NUM_CTX-1:0][MAX_USERS-1:0][MAX_PORTS-1:0] port_timing_tab_t;

  // Per-user measurements of the latest pilot symbol, for estimator selection
  localparam int unsigned SNR_W = 12;
  localparam int unsigned SPREAD_W = 12;

  // State of a measurement, and the field value of each state that is not valid
  typedef enum logic [1:0] {
    MEAS_VALID = 2'd0,
    MEAS_NONE  = 2'd1,
    MEAS_LOW   = 2'd2,
    MEAS_HIGH  = 2'd3
  } meas_state_e;

  localparam logic signed [SNR_W-1:0] SNR_LOW_LIMIT = -12'sd320;
  localparam logic signed [SNR_W-1:0] SNR_HIGH_LIMIT = 12'sd800;

  typedef struct packed {
    logic                    valid;
    pidx_t                   pidx;
    meas_state_e             snr_state;
    logic signed [SNR_W-1:0] snr;
    meas_state_e             ds_state;
    logic [SPREAD_W-1:0]     delay_spread;
  } est_meas_t;

  typedef est_meas_t [NUM_CTX-1:0][MAX_USERS-1:0] est_meas_tab_t;

  // Estimator choice per context, user and pilot index
  typedef enum logic [2:0] {
    EST_WHY_FORCED     = 3'd0,
    EST_WHY_PREDICTED  = 3'd1,
    EST_WHY_NO_DFT     = 3'd2,
    EST_WHY_NO_LMMSE   = 3'd3,
    EST_WHY_DESPREAD   = 3'd4,
    EST_WHY_NO_BANK    = 3'd5,
    EST_WHY_SMALL      = 3'd6,
    EST_WHY_UNMEASURED = 3'd7
  } est_reason_e;

  localparam int unsigned EST_CLASS_W = 3;
  localparam int unsigned LMMSE_BANKS = 8;

  // Bias table of the estimator choice, one word of four bytes per index
  localparam int unsigned EST_BIAS_WORDS = 96;
  localparam int unsigned EST_GAIN_WORDS = 6;

  typedef struct packed {
    logic                   valid;
    est_policy_e            est;
    est_reason_e            reason;
    logic [EST_CLASS_W-1:0] bank;
    logic [1:0]             spread_class;
    logic [1:0]             snr_band;
  } est_choice_t;

  typedef est_choice_t [NUM_CTX-1:0][MAX_USERS-1:0][MAX_PILOT_SYMS-1:0] est_choice_tab_t;

  // LMMSE bank store, one matrix row of 24 coefficients a word
  localparam int unsigned BANK_ROWS = 576;
  localparam int unsigned BANK_ROW_W = 384;
  localparam int unsigned BANK_ADDR_W = 10;
  localparam int unsigned BANK_IMAGE_BEATS = 1728;

  // LMMSE bank load status, BANK_STATUS bits 3:0
  typedef struct packed {
    logic ignored;
    logic failed;
    logic loaded;
    logic busy;
  } bank_status_t;

  // DFT engine beats, four consecutive points in natural order. Size and
  // direction are taken from the first beat of each transform.
  localparam int unsigned NUM_DFT = 4;
  localparam int unsigned DFT_LANES = 4;
  localparam int unsigned DFT_MAX_POINTS = 3072;
  localparam int unsigned DFT_SIZE_W = 12;
  localparam int unsigned DFT_TAG_W = 16;

  typedef struct packed {
    logic                    inverse;
    logic [DFT_SIZE_W-1:0]   points;
    logic [DFT_TAG_W-1:0]    tag;
    logic                    first;
    logic                    last;
    cplx16_t [DFT_LANES-1:0] x;
  } dft_in_t;

  // An unsupported size leaves as one beat with unsupported set and zero
  // mantissas.
  typedef struct packed {
    logic [DFT_TAG_W-1:0]    tag;
    logic                    first;
    logic                    last;
    logic                    unsupported;
    bfp_exp_t                exp;
    cplx16_t [DFT_LANES-1:0] x;
  } dft_out_t;

  // Fault or count event to the record queue
  typedef struct packed {
    rec_code_e   code;
    ctx_t        ctx;
    slot_t       slot;
    logic        all_users;
    user_t       user;
    sym_t        sym;
    logic [31:0] count;
  } rec_event_t;

  // Abort request to tce_job
  typedef struct packed {
    ctx_t                 ctx;
    logic [MAX_USERS-1:0] users;
    rec_code_e            code;
  } abort_req_t;

  // Pilot fetch completion from tce_ls to tce_job
  typedef struct packed {
    ctx_t  ctx;
    user_t user;
    pidx_t pidx;
    logic  error;
  } pilot_done_t;

  // --------------------------------------------------------------------------
  // DMA client interfaces
  // --------------------------------------------------------------------------
  typedef struct packed {
    addr_t                addr;
    logic [DMA_LEN_W-1:0] beats;
    logic [DMA_TAG_W-1:0] tag;
  } dma_req_t;

  typedef struct packed {
    logic [127:0]         data;
    logic [DMA_TAG_W-1:0] tag;
    logic                 last;
    logic                 error;
  } dma_rd_rsp_t;

  typedef struct packed {
    logic [127:0] data;
    logic         last;
  } dma_wr_data_t;

  typedef struct packed {
    logic [DMA_TAG_W-1:0] tag;
    logic                 error;
  } dma_wr_rsp_t;

  // Pilot fetch tag layout
  typedef struct packed {
    logic [1:0] reserved;
    epoch_t     epoch;
    ctx_t       ctx;
    user_t      user;
    pidx_t      pidx;
  } pilot_tag_t;

  // --------------------------------------------------------------------------
  // AXI4 (128-bit data) and AXI4-Lite (32-bit data) structs
  // --------------------------------------------------------------------------
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXIL_ADDR_W = 12;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    addr_t               addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic [3:0]          cache;
    logic [2:0]          prot;
  } axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0]   data;
    logic [AXI_DATA_W/8-1:0] strb;
    logic                    last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

  typedef struct packed {
    logic [AXIL_ADDR_W-1:0] aw_addr;
    logic [2:0]             aw_prot;
    logic                   aw_valid;
    logic [31:0]            w_data;
    logic [3:0]             w_strb;
    logic                   w_valid;
    logic                   b_ready;
    logic [AXIL_ADDR_W-1:0] ar_addr;
    logic [2:0]             ar_prot;
    logic                   ar_valid;
    logic                   r_ready;
  } axil_req_t;

  typedef struct packed {
    logic        aw_ready;
    logic        w_ready;
    logic [1:0]  b_resp;
    logic        b_valid;
    logic        ar_ready;
    logic [31:0] r_data;
    logic [1:0]  r_resp;
    logic        r_valid;
  } axil_rsp_t;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // --------------------------------------------------------------------------
  // Output stream sideband
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [3:0]      reserved;
    logic            layer_missing;
    logic            aborted;
    logic            erasure;
    logic            fallback;
    logic [3:0][7:0] noise_scale;
    sc_t             first_sc;
    sym_t            sym;
    slot_t           slot;
  } eq_tuser_t;

  typedef struct packed {
    logic [2:0] reserved;
    logic       group;
    sym_t       sym;
    slot_t      slot;
  } iq_tuser_t;

  localparam logic [7:0] NOISE_SCALE_ERASURE = 8'hFF;

  // --------------------------------------------------------------------------
  // Register map (byte addresses on s_axil)
  // --------------------------------------------------------------------------
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_DOORBELL_LO = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_DOORBELL_HI = 12'h018;
  localparam logic [AXIL_ADDR_W-1:0] REG_QUEUE_STATUS = 12'h01C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ABORT = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_SLOT_TIMER = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_SYMBOL_PERIOD = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_LATE_MARGIN = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_DEADLINE = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_RETRY_LIMIT = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_JOB_STATUS = 12'h038;
  localparam logic [AXIL_ADDR_W-1:0] REG_REJECT = 12'h03C;
  localparam logic [AXIL_ADDR_W-1:0] REG_REC_BASE_LO = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_REC_BASE_HI = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_REC_SIZE = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_REC_WR_PTR = 12'h04C;
  localparam logic [AXIL_ADDR_W-1:0] REG_REC_RD_PTR = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_ECC_CORR = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_ECC_UNCORR = 12'h064;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_SATURATE = 12'h068;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_DROPPED = 12'h06C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_IDLE = 12'h070;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_REC_LOST = 12'h074;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_JOBS_DONE = 12'h078;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_JOBS_REJ = 12'h07C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_DMA_ERR = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_MIRROR_MISS = 12'h084;
  localparam logic [AXIL_ADDR_W-1:0] REG_FSMOOTH_WINDOW = 12'h0A0;
  localparam logic [AXIL_ADDR_W-1:0] REG_EST_RULE = 12'h0B0;
  localparam logic [AXIL_ADDR_W-1:0] REG_EST_LMMSE_GAIN = 12'h0E0;
  localparam logic [AXIL_ADDR_W-1:0] REG_EST_BIAS = 12'h400;
  localparam logic [AXIL_ADDR_W-1:0] REG_BANK_ADDR_LO = 12'h0C0;
  localparam logic [AXIL_ADDR_W-1:0] REG_BANK_ADDR_HI = 12'h0C4;
  localparam logic [AXIL_ADDR_W-1:0] REG_BANK_CTRL = 12'h0C8;
  localparam logic [AXIL_ADDR_W-1:0] REG_BANK_STATUS = 12'h0CC;
  localparam logic [AXIL_ADDR_W-1:0] REG_REPORT_CTRL = 12'h0D0;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_REPORTS = 12'h0D4;
  localparam logic [AXIL_ADDR_W-1:0] REG_CNT_REPORT_DROP = 12'h0D8;

  localparam logic [31:0] TCE_ID_VALUE = 32'h5443_4501;

  // Interrupt status bits
  localparam int unsigned IRQ_RECORD = 0;
  localparam int unsigned IRQ_REC_FULL = 1;
  localparam int unsigned IRQ_REC_LOST = 2;
  localparam int unsigned IRQ_JOB_DONE = 3;
  localparam int unsigned IRQ_JOB_REJECT = 4;
  localparam int unsigned IRQ_QUEUE_OVF = 5;
  localparam int unsigned IRQ_SOFT_RESET = 6;
  localparam int unsigned IRQ_DMA_ERROR = 7;

  // Reset values of the timing registers
  localparam logic [31:0] SYMBOL_PERIOD_RESET = 32'd13166;
  localparam logic [31:0] LATE_MARGIN_RESET = 32'd2048;
  localparam logic [31:0] DEADLINE_RESET = 32'd53000;
  localparam logic [31:0] RETRY_LIMIT_RESET = 32'd2;
  localparam logic [31:0] EST_RULE_RESET = 32'd2;


  // --------------------------------------------------------------------------
  // Register fields seen by the units, and status returned to the registers
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                            enable;
    logic [31:0]                     symbol_period;
    logic [31:0]                     late_margin;
    logic [31:0]                     deadline;
    logic [3:0]                      retry_limit;
    slot_t                           timer_slot;
    logic                            timer_slot_write;
    addr_t                           rec_base;
    logic [15:0]                     rec_size;
    logic [15:0]                     rec_rd_ptr;
    logic [1:0]                      ecc_inject_mode;
    logic [1:0]                      ecc_inject_copy;
    sc_t                             ecc_inject_sc;
    logic                            ecc_inject_arm;
    logic [11:0]                     fsmooth_window;
    est_policy_e                     est_default;
    logic [EST_GAIN_WORDS-1:0][31:0] est_lmmse_gain;
    logic [EST_BIAS_WORDS-1:0][31:0] est_bias;
    addr_t                           bank_addr;
    logic                            bank_load;
    logic                            bank_ignored_clear;
    logic                            report_enable;
  } tce_ctrl_t;

  // ECC_INJECT copy codes
  localparam logic [1:0] ECC_COPY_MAIN = 2'd0;
  localparam logic [1:0] ECC_COPY_MIRROR = 2'd1;
  localparam logic [1:0] ECC_COPY_BOTH = 2'd2;

  typedef struct packed {
    logic [15:0]  rec_wr_ptr;
    logic [31:0]  cnt_ecc_corr;
    logic [31:0]  cnt_ecc_uncorr;
    logic [31:0]  cnt_saturate;
    logic [31:0]  cnt_dropped;
    logic [31:0]  cnt_idle;
    logic [31:0]  cnt_rec_lost;
    logic [31:0]  cnt_dma_err;
    logic [31:0]  cnt_mirror_miss;
    logic         irq_record;
    logic         irq_rec_full;
    logic         irq_rec_lost;
    logic         irq_dma_error;
    bank_status_t bank_status;
    logic [31:0]  cnt_reports;
    logic [31:0]  cnt_report_drop;
  } tce_stat_t;

  // Record event sources, in fixed priority order at tce_ras
  localparam int unsigned REC_SRC_JOB = 0;
  localparam int unsigned REC_SRC_INGRESS = 1;
  localparam int unsigned REC_SRC_LS = 2;
  localparam int unsigned REC_SRC_SOLVE = 3;
  localparam int unsigned REC_SRC_EQ = 4;
  localparam int unsigned REC_SRC_FINTERP = 5;
  localparam int unsigned REC_SRC_REPORT = 6;
  localparam int unsigned NUM_REC_SRC = 7;

  // Saturation event sources
  localparam int unsigned SAT_SRC_LS = 0;
  localparam int unsigned SAT_SRC_FINTERP = 1;
  localparam int unsigned SAT_SRC_STATS = 2;
  localparam int unsigned SAT_SRC_SOLVE = 3;
  localparam int unsigned SAT_SRC_EQ = 4;
  localparam int unsigned SAT_SRC_FSMOOTH = 5;
  localparam int unsigned NUM_SAT_SRC = 6;

  // Busy sources collected for context release
  localparam int unsigned BUSY_INGRESS = 0;
  localparam int unsigned BUSY_LS = 1;
  localparam int unsigned BUSY_FINTERP = 2;
  localparam int unsigned BUSY_STATS = 3;
  localparam int unsigned BUSY_SOLVE = 4;
  localparam int unsigned BUSY_EQ = 5;
  localparam int unsigned BUSY_DMA = 6;
  localparam int unsigned BUSY_FSMOOTH = 7;
  localparam int unsigned BUSY_REPORT = 8;
  localparam int unsigned NUM_BUSY = 9;

  // DMA clients
  localparam int unsigned DMA_RD_DESC = 0;
  localparam int unsigned DMA_RD_PILOT = 1;
  localparam int unsigned DMA_RD_BANK = 2;
  localparam int unsigned DMA_NUM_RD = 3;
  localparam int unsigned DMA_WR_RECORD = 0;
  localparam int unsigned DMA_WR_REPORT = 1;
  localparam int unsigned DMA_NUM_WR = 2;

  localparam logic [AXIL_ADDR_W-1:0] REG_ECC_INJECT = 12'h090;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic logic [2:0] comb_log2(comb_e comb);
    case (comb)
      COMB_2:  return 3'd1;
      COMB_4:  return 3'd2;
      default: return 3'd3;
    endcase
  endfunction

  // CORDIC angle of atan(2^-i) in units of 2^-20 turn
  function automatic int unsigned cordic_atan(input int i);
    case (i)
      0: return 131072;
      1: return 77376;
      2: return 40884;
      3: return 20753;
      4: return 10417;
      5: return 5213;
      6: return 2607;
      7: return 1304;
      8: return 652;
      9: return 326;
      10: return 163;
      11: return 81;
      12: return 41;
      13: return 20;
      14: return 10;
      default: return 5;
    endcase
  endfunction

  function automatic logic [3:0] comb_factor(comb_e comb);
    return 4'd1 << comb_log2(comb);
  endfunction

  // First subcarrier of a PRB, 12 x prb
  function automatic sc_t alloc_base(prb_t prb);
    return sc_t'({prb, 3'b000}) + sc_t'({prb, 2'b00});
  endfunction

  // User v precedes user u: lower start, then higher end, then lower number
  function automatic logic user_precedes(prb_t v_start, prb_t v_count, user_t v, prb_t u_start,
                                         prb_t u_count, user_t u);
    logic [PRB_W:0] v_end;
    logic [PRB_W:0] u_end;
    v_end = {1'b0, v_start} + {1'b0, v_count};
    u_end = {1'b0, u_start} + {1'b0, u_count};
    if (v_start != u_start) begin
      return v_start < u_start;
    end
    if (v_end != u_end) begin
      return v_end > u_end;
    end
    return v < u;
  endfunction

  // End of user v where it precedes user u, else the start of u
  function automatic logic [PRB_W:0] own_bound(logic v_valid, prb_t v_start, prb_t v_count,
                                               user_t v, prb_t u_start, prb_t u_count, user_t u);
    if (v_valid && (v != u) && user_precedes(v_start, v_count, v, u_start, u_count, u)) begin
      return {1'b0, v_start} + {1'b0, v_count};
    end
    return {1'b0, u_start};
  endfunction

  // Largest bound, the first PRB that a user owns
  function automatic logic [PRB_W:0] bound_max(logic [MAX_USERS-1:0][PRB_W:0] bounds);
    logic [PRB_W:0] level[MAX_USERS];
    for (int v = 0; v < MAX_USERS; v++) begin
      level[v] = bounds[v];
    end
    for (int width = MAX_USERS / 2; width >= 1; width = width / 2) begin
      for (int v = 0; v < width; v++) begin
        level[v] = (level[2*v] > level[2*v+1]) ? level[2*v] : level[2*v+1];
      end
    end
    return level[0];
  endfunction

`ifndef SYNTHESIS
  // Owner checks for assertions
  typedef logic [MAX_USERS-1:0][15:0] run_bounds_t;

  // Return low when two owned runs overlap
  function automatic logic owned_disjoint(logic [MAX_USERS-1:0] owned, run_bounds_t first,
                                          run_bounds_t stop);
    for (int u = 0; u < MAX_USERS; u++) begin
      for (int v = u + 1; v < MAX_USERS; v++) begin
        if (owned[u] && owned[v] && (first[u] < stop[v]) && (first[v] < stop[u])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Return low when an owned run leaves its allocation or an allocated unit
  // has no owner. A gap in the owned runs can open only at the start of an
  // allocation or at the stop of an owned run, so only those points are probed.
  function automatic logic owned_cover(logic [MAX_USERS-1:0] valid, run_bounds_t start,
                                       run_bounds_t finish, logic [MAX_USERS-1:0] owned,
                                       run_bounds_t first, run_bounds_t stop);
    logic [2*MAX_USERS-1:0]       probe_valid;
    logic [2*MAX_USERS-1:0][15:0] probe;
    for (int u = 0; u < MAX_USERS; u++) begin
      if (owned[u] && !(valid[u] && (start[u] <= first[u]) && (first[u] < stop[u])
          && (stop[u] <= finish[u]))) begin
        return 1'b0;
      end
      probe_valid[u] = valid[u] && (start[u] < finish[u]);
      probe[u] = start[u];
      probe_valid[MAX_USERS+u] = owned[u];
      probe[MAX_USERS+u] = stop[u];
    end

    for (int p = 0; p < 2 * MAX_USERS; p++) begin
      logic allocated;
      logic covered;
      allocated = 1'b0;
      covered   = 1'b0;
      for (int u = 0; u < MAX_USERS; u++) begin
        allocated |= valid[u] && (start[u] <= probe[p]) && (probe[p] < finish[u]);
        covered |= owned[u] && (first[u] <= probe[p]) && (probe[p] < stop[u]);
      end
      if (probe_valid[p] && allocated && !covered) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction
`endif

endpackage
