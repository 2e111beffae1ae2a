// Solver front end: channel normalization, noise floor and covariance loading
module tce_solve_front
  import tce_pkg::*;
  import tce_solve_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                                      clk,
    input  logic                                      start,
    input  cplx16_t    [ MAX_LAYERS-1:0][MAX_ANT-1:0] h_mean,
    input  bfp_exp_t                                  h_exp,
    input  mant_t                                     noise_mant,
    input  bfp_exp_t                                  noise_exp,
    input  cplx24_t    [COV_ENTRIES-1:0]              cov,
    input  bfp_exp_t                                  cov_exp,
    input  logic       [ MAX_LAYERS-1:0]              layer_valid,
    input  logic                                      irc,
    output thread_in_t [            2:0]              thread,
    output sexp_t      [            1:0]              cov_frame,
    output logic       [            1:0]              no_diag
);

  localparam int unsigned NA = CFG.num_antennas;
  localparam logic [LOAD_W-1:0] LOAD_MAX = LOAD_W'(1) << 40;

  // Hold the IRC loading at one LSB of the input squared, because a covariance
  // measured from rounding alone is small and often rank deficient
  localparam int IRC_FLOOR_EXP = -30;

  typedef struct packed {
    cplx16_t [MAX_LAYERS-1:0][MAX_ANT-1:0] h_mean;
    bfp_exp_t                              h_exp;
    mant_t                                 noise_mant;
    bfp_exp_t                              noise_exp;
    cplx24_t [COV_ENTRIES-1:0]             cov;
    bfp_exp_t                              cov_exp;
    logic [MAX_LAYERS-1:0]                 layer_valid;
    logic                                  irc;
  } raw_in_t;

  raw_in_t           raw_q;
  logic       [15:0] largest_q;
  logic       [23:0] cov_diag_q;
  logic              cov_any_q;
  thread_in_t        base_q;

  // Round the 16-bit noise by n bits, or shift it left, and limit it to 2^40
  function automatic logic [LOAD_W-1:0] load_of(input mant_t value, input int n);
    logic [63:0] wide;
    if (value == '0) return '0;
    if (n >= 1) begin
      if (n > 20) return '0;
      wide = ((64'(value) >> (n - 1)) + 64'd1) >> 1;
    end else begin
      if (-n > 40) return LOAD_MAX;
      wide = 64'(value) << (-n);
    end
    return (wide > 64'(LOAD_MAX)) ? LOAD_MAX : LOAD_W'(wide);
  endfunction

  // Take the segment inputs
  always_ff @(posedge clk) begin
    if (start) begin
      raw_q.h_mean      <= h_mean;
      raw_q.h_exp       <= h_exp;
      raw_q.noise_mant  <= noise_mant;
      raw_q.noise_exp   <= noise_exp;
      raw_q.cov         <= CFG.en_irc ? cov : '0;
      raw_q.cov_exp     <= cov_exp;
      raw_q.layer_valid <= layer_valid;
      raw_q.irc         <= CFG.en_irc && irc;
    end
  end

  // Find the leading bits of the channel and the largest covariance diagonal
  // Only the bit length of the largest channel component is used, and the
  // OR of the magnitudes has the same bit length, so no compare chain is built.
  always_ff @(posedge clk) begin
    logic [15:0] largest;
    logic [15:0] mag_re;
    logic [15:0] mag_im;
    logic [23:0] diag;
    logic [23:0] level[8];
    largest = '0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      for (int a = 0; a < NA; a++) begin
        mag_re = raw_q.h_mean[l][a].re[15] ? 16'(-raw_q.h_mean[l][a].re) : 16'(raw_q.h_mean[l][a].re);
        mag_im = raw_q.h_mean[l][a].im[15] ? 16'(-raw_q.h_mean[l][a].im) : 16'(raw_q.h_mean[l][a].im);
        if (raw_q.layer_valid[l]) largest = largest | mag_re | mag_im;
      end
    end

    // Reduce the diagonal in a tree of compares
    for (int i = 0; i < 8; i++) begin
      logic signed [23:0] value;
      value = (i < NA) ? raw_q.cov[8*i-(i*(i-1))/2].re : '0;
      level[i] = value[23] ? '0 : 24'(value);
    end
    for (int width = 4; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        level[i] = (level[2*i] > level[2*i+1]) ? level[2*i] : level[2*i+1];
      end
    end
    diag = level[0];
    largest_q  <= largest;
    cov_diag_q <= diag;

    // Note a nonzero covariance component of the used antennas
    cov_any_q  <= 1'b0;
    for (int i = 0; i < NA; i++) begin
      for (int k = i; k < NA; k++) begin
        if (raw_q.cov[8*i-(i*(i-1))/2+(k-i)] != '0) cov_any_q <= 1'b1;
      end
    end
  end

  // Scale the channel and replace a noise below 2^-40 of its full scale
  always_ff @(posedge clk) begin
    int len;
    int shift;
    int chan_exp;
    int floor_exp;
    thread_in_t value;
    value = '0;
    len = int'(bitlen(64'(largest_q)));
    shift = (largest_q != '0 && len < 15) ? 15 - len : 0;
    chan_exp = int'(raw_q.h_exp) - shift;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      for (int a = 0; a < NA; a++) begin
        if (raw_q.layer_valid[l]) begin
          value.hn[l][a].re = MAN_W'(raw_q.h_mean[l][a].re) <<< shift;
          value.hn[l][a].im = MAN_W'(raw_q.h_mean[l][a].im) <<< shift;
        end
      end
    end
    value.cov = raw_q.cov;
    value.irc = raw_q.irc;
    value.chan_exp = sexp_t'(chan_exp);
    floor_exp = 2 * chan_exp - 10;
    if (raw_q.noise_mant == '0 || (floor_exp - int'(raw_q.noise_exp) > 0 && int'(bitlen(
            64'(raw_q.noise_mant)
        )) <= floor_exp - int'(raw_q.noise_exp))) begin
      value.noise_mant = mant_t'(1);
      value.noise_exp  = sexp_t'(floor_exp);
    end else begin
      value.noise_mant = raw_q.noise_mant;
      value.noise_exp  = sexp_t'(raw_q.noise_exp);
    end
    base_q <= value;
  end

  // Load the diagonal of each pass and find the shift of the loaded matrix
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic [LOAD_W-1:0] load;
      logic [LOAD_W-1:0] floor;
      logic [  LOAD_W:0] diag;
      int                frame;
      int                q;
      int                kr;
      if (base_q.irc) begin
        // Give a zero covariance the frame of the noise, because its record
        // exponent would round the loading of the noise floor away
        frame = !cov_any_q ? int'(base_q.noise_exp) - 4 : int'(raw_q.cov_exp);
        load  = load_of(base_q.noise_mant, frame - int'(base_q.noise_exp) + ((p == 0) ? 4 : -3));
        floor = load_of(mant_t'(1), frame - IRC_FLOOR_EXP - ((p == 0) ? 0 : 7));
        if (floor > load) load = floor;
        diag = (LOAD_W + 1)'(cov_diag_q) + (LOAD_W + 1)'(load);
      end else begin
        frame = int'(base_q.noise_exp);
        load  = (p == 0) ? '0 : LOAD_W'(base_q.noise_mant) << 3;
        floor = '0;
        diag  = (LOAD_W + 1)'(base_q.noise_mant) + (LOAD_W + 1)'(load);
      end
      q = int'(bitlen(64'(diag)));
      kr = ((frame + q) % 2 == 0) ? q - 32 : q - 31;
      thread[p] = base_q;
      thread[p].load = load;
      thread[p].kr = sexp_t'(kr);
      cov_frame[p] = sexp_t'(frame + kr);
      no_diag[p] = (q == 0);
    end
    thread[CAND_MRC] = base_q;
  end

endmodule
