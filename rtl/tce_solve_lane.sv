// Solver lane: one segment, three candidates side by side
module tce_solve_lane
  import tce_pkg::*;
  import tce_solve_pkg::*;
#(
    parameter tce_cfg_t CFG   = TCE_CFG,
    parameter type      res_t = cand_res_t
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    start,
    input  logic                                    cancel,
    input  cplx16_t  [ MAX_LAYERS-1:0][MAX_ANT-1:0] h_mean,
    input  bfp_exp_t                                h_exp,
    input  mant_t                                   noise_mant,
    input  bfp_exp_t                                noise_exp,
    input  cplx24_t  [COV_ENTRIES-1:0]              cov,
    input  bfp_exp_t                                cov_exp,
    input  logic     [ MAX_LAYERS-1:0]              layer_valid,
    input  rx_mode_e                                mode,
    output logic                                    done,
    output res_t                                    res,
    output logic     [ MAX_LAYERS-1:0]              fallback
);

  // Keep every instance a class of its own in Verilator
  /* verilator no_inline_module */

  localparam int unsigned NA = CFG.num_antennas;

  typedef enum logic [2:0] {
    LANE_IDLE,
    LANE_PEAK,
    LANE_SCALE,
    LANE_NORM,
    LANE_RUN,
    LANE_DONE
  } lane_state_e;

  // Segment inputs as taken at the start
  typedef struct packed {
    cplx16_t [MAX_LAYERS-1:0][MAX_ANT-1:0] h_mean;
    bfp_exp_t                              h_exp;
    mant_t                                 noise_mant;
    bfp_exp_t                              noise_exp;
    cplx24_t [COV_ENTRIES-1:0]             cov;
    bfp_exp_t                              cov_exp;
    logic [MAX_LAYERS-1:0]                 layer_valid;
    logic                                  irc;
  } lane_raw_t;

  lane_state_e state_q;
  lane_raw_t raw_q;
  lane_in_t seg_q;
  logic mrc_only_q;
  logic empty_q;
  logic [15:0] largest_q;

  always_ff @(posedge clk) begin
    if (start) begin
      raw_q.h_mean      <= h_mean;
      raw_q.h_exp       <= h_exp;
      raw_q.noise_mant  <= noise_mant;
      raw_q.noise_exp   <= noise_exp;
      raw_q.cov         <= CFG.en_irc ? cov : '0;
      raw_q.cov_exp     <= cov_exp;
      raw_q.layer_valid <= layer_valid;
      raw_q.irc         <= CFG.en_irc && (mode == RX_MMSE_IRC);
      mrc_only_q        <= (mode != RX_MMSE) && (mode != RX_MMSE_IRC);
      empty_q           <= (layer_valid == '0);
    end
  end

  // --------------------------------------------------------------------------
  // Channel normalization and noise floor
  // --------------------------------------------------------------------------
  // Find the largest channel component
  always_ff @(posedge clk) begin
    logic [15:0] largest;
    logic [15:0] mag_re;
    logic [15:0] mag_im;
    largest = '0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      for (int a = 0; a < NA; a++) begin
        mag_re = raw_q.h_mean[l][a].re[15] ? 16'(-raw_q.h_mean[l][a].re) : 16'(raw_q.h_mean[l][a].re);
        mag_im = raw_q.h_mean[l][a].im[15] ? 16'(-raw_q.h_mean[l][a].im) : 16'(raw_q.h_mean[l][a].im);
        if (raw_q.layer_valid[l] && mag_re > largest) largest = mag_re;
        if (raw_q.layer_valid[l] && mag_im > largest) largest = mag_im;
      end
    end
    if (state_q == LANE_PEAK) largest_q <= largest;
  end

  // Scale the channel and replace a noise below 2^-40 of its full scale
  always_ff @(posedge clk) begin
    if (state_q == LANE_SCALE) begin
      int len;
      int shift;
      int chan_exp;
      int floor_exp;
      int noise_exp_int;

      len = int'(bitlen(128'(largest_q)));
      shift = (largest_q != '0 && len < 15) ? 15 - len : 0;
      chan_exp = int'(raw_q.h_exp) - shift;

      seg_q.hn <= '0;
      for (int a = 0; a < MAX_ANT; a++) begin
        for (int l = 0; l < MAX_LAYERS; l++) begin
          if (a < NA && raw_q.layer_valid[l]) begin
            seg_q.hn[a][l].re <= HN_W'(raw_q.h_mean[l][a].re) <<< shift;
            seg_q.hn[a][l].im <= HN_W'(raw_q.h_mean[l][a].im) <<< shift;
          end
        end
      end
      seg_q.valid <= raw_q.layer_valid;
      seg_q.irc <= raw_q.irc;
      seg_q.chan_exp <= sexp_t'(chan_exp);
      seg_q.cov_exp <= sexp_t'(raw_q.cov_exp);
      seg_q.cov <= raw_q.cov;

      floor_exp = 2 * chan_exp - 10;
      noise_exp_int = int'(raw_q.noise_exp);
      if (raw_q.noise_mant == '0 || (floor_exp - noise_exp_int > 0 && int'(bitlen(
              128'(raw_q.noise_mant)
          )) <= floor_exp - noise_exp_int)) begin
        seg_q.noise_mant <= mant_t'(1);
        seg_q.noise_exp  <= sexp_t'(floor_exp);
      end else begin
        seg_q.noise_mant <= raw_q.noise_mant;
        seg_q.noise_exp  <= sexp_t'(noise_exp_int);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Candidates
  // --------------------------------------------------------------------------
  logic     [NUM_THREADS-1:0] thread_start;
  logic     [NUM_THREADS-1:0] thread_done;
  logic     [NUM_THREADS-1:0] thread_req_valid;
  logic     [NUM_THREADS-1:0] thread_grant;
  dot_req_t                   thread_req       [NUM_THREADS];
  res_t                       thread_res       [NUM_THREADS];
  logic                       dot_rsp_valid;
  dot_rsp_t                   dot_rsp;

  for (genvar c = 0; c < NUM_THREADS; c++) begin : g_cand
    tce_solve_pass #(
        .CFG  (CFG),
        .req_t(dot_req_t),
        .rsp_t(dot_rsp_t),
        .in_t (lane_in_t),
        .res_t(res_t),
        .CAND (c)
    ) u_pass (
        .clk      (clk),
        .rst_n    (rst_n),
        .start    (thread_start[c]),
        .cancel   (cancel),
        .seg_in   (seg_q),
        .req_valid(thread_req_valid[c]),
        .req_ready(thread_grant[c]),
        .req      (thread_req[c]),
        .rsp_valid(dot_rsp_valid),
        .rsp      (dot_rsp),
        .done     (thread_done[c]),
        .res      (thread_res[c])
    );
  end

  // Grant the dot product pipeline by fixed priority
  logic     dot_req_valid;
  dot_req_t dot_req;

  always_comb begin
    thread_grant  = '0;
    dot_req_valid = 1'b0;
    dot_req       = thread_req[0];
    for (int c = NUM_THREADS - 1; c >= 0; c--) begin
      if (thread_req_valid[c]) begin
        thread_grant    = '0;
        thread_grant[c] = 1'b1;
        dot_req_valid   = 1'b1;
        dot_req         = thread_req[c];
      end
    end
  end

  tce_solve_dot #(
      .CFG  (CFG),
      .req_t(dot_req_t),
      .rsp_t(dot_rsp_t)
  ) u_dot (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(dot_req_valid),
      .req      (dot_req),
      .rsp_valid(dot_rsp_valid),
      .rsp      (dot_rsp)
  );

  // --------------------------------------------------------------------------
  // Sequencing
  // --------------------------------------------------------------------------
  logic all_done;

  assign thread_start = (state_q == LANE_NORM && !empty_q)
                      ? (mrc_only_q ? NUM_THREADS'(1 << CAND_MRC) : '1) : '0;
  assign all_done = mrc_only_q ? thread_done[CAND_MRC] : (thread_done == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LANE_IDLE;
    end else begin
      unique case (state_q)
        LANE_IDLE:  if (start) state_q <= LANE_PEAK;
        LANE_PEAK:  state_q <= LANE_SCALE;
        LANE_SCALE: state_q <= LANE_NORM;
        LANE_NORM:  state_q <= empty_q ? LANE_DONE : LANE_RUN;
        LANE_RUN:   if (all_done) state_q <= LANE_DONE;
        LANE_DONE:  if (start) state_q <= LANE_PEAK;
        default:    state_q <= LANE_IDLE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Selection
  // --------------------------------------------------------------------------
  assign done = (state_q == LANE_DONE);

  always_comb begin
    res = '0;
    fallback = '0;
    if (empty_q) begin
      res = '0;
    end else if (mrc_only_q) begin
      res = thread_res[CAND_MRC];
      fallback = thread_res[CAND_MRC].dead & seg_q.valid;
    end else if (!thread_res[CAND_PASS0].fail) begin
      res = thread_res[CAND_PASS0];
    end else if (!thread_res[CAND_PASS1].fail) begin
      res = thread_res[CAND_PASS1];
    end else begin
      res = thread_res[CAND_MRC];
      fallback = seg_q.valid;
    end
  end

`ifndef SYNTHESIS
  start_when_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> state_q == LANE_IDLE || state_q == LANE_DONE);

  one_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(thread_grant));
`endif

endmodule
