// Statistics types and tables
package tce_stats_pkg;
  import tce_pkg::*;

  localparam int unsigned SUM_W = 48;
  localparam int unsigned MAG_W = 56;
  localparam int unsigned LOG_W = 15;

  // Ramp correlation sum of one measurement stream
  typedef struct packed {
    ctx_t                    ctx;
    user_t                   user;
    port_t                   port;
    pidx_t                   pidx;
    logic [2:0]              shift;
    logic                    last_port;
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
  } ramp_sum_t;

  // Second-difference sums of one measurement stream
  localparam int unsigned TRIPLE_COUNT_W = 12;

  typedef struct packed {
    ctx_t       ctx;
    user_t      user;
    port_t      port;
    pidx_t      pidx;
    logic [2:0] shift;
    logic       multi;
  } triple_tag_t;

  typedef struct packed {
    triple_tag_t               tag;
    logic [TRIPLE_COUNT_W-1:0] triples;
    logic [SUM_W-1:0]          p0;
    logic [SUM_W-1:0]          pw;
    logic signed [SUM_W-1:0]   b_re;
    logic signed [SUM_W-1:0]   b_im;
    logic signed [SUM_W-1:0]   c_re;
    logic signed [SUM_W-1:0]   c_im;
  } triple_sums_t;

  // SNR and delay spread of one stream
  typedef struct packed {
    ctx_t                    ctx;
    user_t                   user;
    port_t                   port;
    pidx_t                   pidx;
    meas_state_e             snr_state;
    logic signed [SNR_W-1:0] snr;
    meas_state_e             ds_state;
    logic [SPREAD_W-1:0]     delay_spread;
  } port_quality_t;

  // Time correlation of one user between consecutive pilot symbols
  localparam int unsigned RHO_W = 16;

  typedef struct packed {
    ctx_t             ctx;
    user_t            user;
    pidx_t            pidx;
    logic             rho_valid;
    logic [RHO_W-1:0] rho;
  } doppler_t;

  // round(256 log2(1 + f / 64))
  localparam logic [7:0] LOG_TABLE[64] = '{
      8'd0,
      8'd6,
      8'd11,
      8'd17,
      8'd22,
      8'd28,
      8'd33,
      8'd38,
      8'd44,
      8'd49,
      8'd54,
      8'd59,
      8'd63,
      8'd68,
      8'd73,
      8'd78,
      8'd82,
      8'd87,
      8'd92,
      8'd96,
      8'd100,
      8'd105,
      8'd109,
      8'd113,
      8'd118,
      8'd122,
      8'd126,
      8'd130,
      8'd134,
      8'd138,
      8'd142,
      8'd146,
      8'd150,
      8'd154,
      8'd157,
      8'd161,
      8'd165,
      8'd169,
      8'd172,
      8'd176,
      8'd179,
      8'd183,
      8'd186,
      8'd190,
      8'd193,
      8'd197,
      8'd200,
      8'd203,
      8'd207,
      8'd210,
      8'd213,
      8'd216,
      8'd220,
      8'd223,
      8'd226,
      8'd229,
      8'd232,
      8'd235,
      8'd238,
      8'd241,
      8'd244,
      8'd247,
      8'd250,
      8'd253
  };

  // round(2^15 2^(f / 64))
  localparam logic [15:0] EXP_TABLE[64] = '{
      16'd32768,
      16'd33125,
      16'd33486,
      16'd33850,
      16'd34219,
      16'd34591,
      16'd34968,
      16'd35349,
      16'd35734,
      16'd36123,
      16'd36516,
      16'd36914,
      16'd37316,
      16'd37722,
      16'd38133,
      16'd38548,
      16'd38968,
      16'd39392,
      16'd39821,
      16'd40255,
      16'd40693,
      16'd41136,
      16'd41584,
      16'd42037,
      16'd42495,
      16'd42958,
      16'd43425,
      16'd43898,
      16'd44376,
      16'd44859,
      16'd45348,
      16'd45842,
      16'd46341,
      16'd46846,
      16'd47356,
      16'd47871,
      16'd48393,
      16'd48920,
      16'd49452,
      16'd49991,
      16'd50535,
      16'd51085,
      16'd51642,
      16'd52204,
      16'd52773,
      16'd53347,
      16'd53928,
      16'd54515,
      16'd55109,
      16'd55709,
      16'd56316,
      16'd56929,
      16'd57549,
      16'd58176,
      16'd58809,
      16'd59449,
      16'd60097,
      16'd60751,
      16'd61413,
      16'd62081,
      16'd62757,
      16'd63441,
      16'd64132,
      16'd64830
  };

  // Position of the leading one plus one
  function automatic logic [6:0] bitlen_mag(input logic [MAG_W-1:0] value);
    logic [6:0] len;
    len = '0;
    for (int i = 0; i < MAG_W; i++) begin
      if (value[i]) len = 7'(i + 1);
    end
    return len;
  endfunction

  // Six bits below the leading one
  function automatic logic [5:0] log_index(input logic [MAG_W-1:0] value, input logic [6:0] len);
    if (len >= 7'd7) return 6'(value >> (len - 7'd7));
    else return 6'(value << (7'd7 - len));
  endfunction

  // Log2 in units of 1/256 of a value above zero
  function automatic logic [LOG_W-1:0] log2_fix(input logic [MAG_W-1:0] value);
    logic [6:0] len;
    len = bitlen_mag(value);
    return LOG_W'({len - 7'd1, 8'd0}) + LOG_W'(LOG_TABLE[log_index(value, len)]);
  endfunction

  // Bit length of an unsigned value
  function automatic logic [6:0] bitlen64(input logic [63:0] value);
    logic [6:0] len;
    len = '0;
    for (int i = 0; i < 64; i++) begin
      if (value[i]) len = 7'(i + 1);
    end
    return len;
  endfunction

  // One lane of the residual walk
  typedef struct packed {
    ctx_t                  ctx;
    user_t                 user;
    port_t                 port;
    sc_t                   sc;
    logic                  first;
    logic                  last;
    logic                  free;
    logic                  counted;
    logic                  seg_first;
    logic                  seg_last;
    cplx16_t               pilot;
    cplx16_t [MAX_ANT-1:0] y;
  } stats_lane_t;

endpackage
