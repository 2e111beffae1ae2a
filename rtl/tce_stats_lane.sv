// Residual lane datapath
module tce_stats_lane
  import tce_pkg::*;
  import tce_stats_pkg::*;
#(
    parameter tce_cfg_t    CFG   = TCE_CFG,
    parameter int unsigned RES_W = 20
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic             [NUM_CTX-1:0] ctx_flush,
    input  port_timing_tab_t               port_timing,
    input  logic                           lane_valid,
    input  stats_lane_t                    lane,
    input  cplx16_t          [MAX_ANT-1:0] lane_ref,
    output logic                           resid_valid,
    output ctx_t                           resid_ctx,
    output logic                           resid_counted,
    output logic                           resid_seg_first,
    output logic                           resid_seg_last,
    output logic signed      [  RES_W-1:0] resid_re       [MAX_ANT],
    output logic signed      [  RES_W-1:0] resid_im       [MAX_ANT],
    output logic                           sq_valid,
    output ctx_t                           sq_ctx,
    output logic                           sq_seg_last,
    output logic             [       47:0] energy_port,
    output logic             [       47:0] energy_free,
    output logic                           ramp_sat
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned ENERGY_W = 48;

  // Walk stage 1: angle of the lane's port at the RE's subcarrier
  localparam int unsigned RAMP_STAGES = 4;

  typedef struct packed {
    ctx_t                  ctx;
    logic                  first;
    logic                  last;
    logic                  free;
    logic                  counted;
    logic                  seg_first;
    logic                  seg_last;
    cplx16_t               pilot;
    cplx16_t [MAX_ANT-1:0] y;
  } ramp_t;

  logic         [RAMP_STAGES-1:0] ramp_valid_q;
  ramp_t        [RAMP_STAGES-1:0] ramp_q;
  cplx16_t      [    MAX_ANT-1:0] ref1_q;
  logic         [           15:0] theta_q;
  port_timing_t                   walk_timing;
  phase_t                         walk_step;

  assign walk_timing = port_timing[lane.ctx][lane.user][lane.port];
  assign walk_step   = walk_timing.valid ? walk_timing.phase_step : '0;

  always_ff @(posedge clk) begin
    theta_q             <= 16'(walk_step * $signed({1'b0, lane.sc}));
    ramp_q[0].ctx       <= lane.ctx;
    ramp_q[0].first     <= lane.first;
    ramp_q[0].last      <= lane.last;
    ramp_q[0].free      <= lane.free;
    ramp_q[0].counted   <= lane.counted;
    ramp_q[0].seg_first <= lane.seg_first;
    ramp_q[0].seg_last  <= lane.seg_last;
    ramp_q[0].pilot     <= lane.pilot;
    ramp_q[0].y         <= lane.y;
    ref1_q              <= lane_ref;
    for (int s = 1; s < RAMP_STAGES; s++) ramp_q[s] <= ramp_q[s-1];
  end

  // Walk stages 2 to 4: turn the reference forward
  cplx16_t [MAX_ANT-1:0] turned_q;
  logic                  turn_sat;
  logic                  ramp_sat_q;

  tce_stats_turn #(
      .CFG(CFG)
  ) u_turn (
      .clk      (clk),
      .theta    (theta_q),
      .ref_value(ref1_q),
      .turned   (turned_q),
      .sat      (turn_sat)
  );

  assign ramp_sat_q = turn_sat && ramp_valid_q[RAMP_STAGES-1] && !ramp_q[RAMP_STAGES-1].free;

  // Term stage: one lane's turned reference times its pilot
  logic                      term_valid_q;
  ctx_t                      term_ctx_q;
  logic                      term_first_q;
  logic                      term_last_q;
  logic                      term_free_q;
  logic                      term_counted_q;
  logic                      term_seg_first_q;
  logic                      term_seg_last_q;
  cplx16_t     [MAX_ANT-1:0] term_y_q;
  logic signed [       32:0] term_re_q        [MAX_ANT];
  logic signed [       32:0] term_im_q        [MAX_ANT];
  ramp_t                     ramp_out;

  assign ramp_out = ramp_q[RAMP_STAGES-1];

  always_ff @(posedge clk) begin
    for (int a = 0; a < MAX_ANT; a++) begin
      cplx16_t r;
      cplx16_t p;
      r = turned_q[a];
      p = ramp_out.pilot;
      if (ramp_out.free) begin
        term_re_q[a] <= '0;
        term_im_q[a] <= '0;
      end else begin
        term_re_q[a] <= 33'($signed(r.re) * $signed(p.re)) - 33'($signed(r.im) * $signed(p.im));
        term_im_q[a] <= 33'($signed(r.re) * $signed(p.im)) + 33'($signed(r.im) * $signed(p.re));
      end
    end
    term_ctx_q       <= ramp_out.ctx;
    term_first_q     <= ramp_out.first;
    term_last_q      <= ramp_out.last;
    term_free_q      <= ramp_out.free;
    term_counted_q   <= ramp_out.counted;
    term_seg_first_q <= ramp_out.seg_first;
    term_seg_last_q  <= ramp_out.seg_last;
    term_y_q         <= ramp_out.y;
  end

  // Residual stage: subtract the rounded terms
  logic                    resid_valid_q;
  ctx_t                    resid_ctx_q;
  logic                    resid_free_q;
  logic                    resid_counted_q;
  logic                    resid_seg_first_q;
  logic                    resid_seg_last_q;
  logic signed [RES_W-1:0] resid_re_q        [MAX_ANT];
  logic signed [RES_W-1:0] resid_im_q        [MAX_ANT];
  logic signed [RES_W-1:0] acc_re_q          [MAX_ANT];
  logic signed [RES_W-1:0] acc_im_q          [MAX_ANT];

  always_ff @(posedge clk) begin
    for (int a = 0; a < MAX_ANT; a++) begin
      logic signed [RES_W-1:0] base_re;
      logic signed [RES_W-1:0] base_im;
      logic signed [RES_W-1:0] next_re;
      logic signed [RES_W-1:0] next_im;
      base_re = term_first_q ? RES_W'($signed(term_y_q[a].re)) : acc_re_q[a];
      base_im = term_first_q ? RES_W'($signed(term_y_q[a].im)) : acc_im_q[a];
      next_re = base_re - RES_W'((term_re_q[a] + 33'sd16384) >>> 15);
      next_im = base_im - RES_W'((term_im_q[a] + 33'sd16384) >>> 15);
      if (term_valid_q) begin
        acc_re_q[a] <= next_re;
        acc_im_q[a] <= next_im;
      end
      if (a < NUM_ANT) begin
        resid_re_q[a] <= next_re;
        resid_im_q[a] <= next_im;
      end else begin
        resid_re_q[a] <= '0;
        resid_im_q[a] <= '0;
      end
    end
    resid_ctx_q       <= term_ctx_q;
    resid_free_q      <= term_free_q;
    resid_counted_q   <= term_counted_q;
    resid_seg_first_q <= term_seg_first_q;
    resid_seg_last_q  <= term_seg_last_q;
  end

  // Energy stage
  logic                                    sq_valid_q;
  ctx_t                                    sq_ctx_q;
  logic                                    sq_free_q;
  logic                                    sq_seg_first_q;
  logic                                    sq_seg_last_q;
  logic        [ MAX_ANT-1:0][RES_W*2-4:0] sq_high_q;
  logic signed [ MAX_ANT-1:0][  RES_W+5:0] sq_low_q;
  logic        [ENERGY_W-1:0]              energy_port_q;
  logic        [ENERGY_W-1:0]              energy_free_q;
  logic        [ENERGY_W-1:0]              r_energy_port_q;
  logic        [ENERGY_W-1:0]              r_energy_free_q;

  always_ff @(posedge clk) begin
    // Square in parts, x^2 = 16 xh^2 + 8 xh xl + xl^2 with x = 4 xh + xl
    for (int a = 0; a < MAX_ANT; a++) begin
      logic signed [RES_W-3:0] re_high;
      logic signed [RES_W-3:0] im_high;
      logic signed [      2:0] re_low;
      logic signed [      2:0] im_low;
      re_high = resid_re_q[a][RES_W-1:2];
      im_high = resid_im_q[a][RES_W-1:2];
      re_low  = $signed({1'b0, resid_re_q[a][1:0]});
      im_low  = $signed({1'b0, resid_im_q[a][1:0]});
      sq_high_q[a] <= (RES_W * 2 - 3)'(re_high * re_high) + (RES_W * 2 - 3)'(im_high * im_high);
      sq_low_q[a]  <= (RES_W + 6)'(re_high * re_low) * 8 + (RES_W + 6)'(im_high * im_low) * 8
                    + (RES_W + 6)'(re_low * re_low) + (RES_W + 6)'(im_low * im_low);
    end
    sq_ctx_q       <= resid_ctx_q;
    sq_free_q      <= resid_free_q;
    sq_seg_first_q <= resid_seg_first_q;
    sq_seg_last_q  <= resid_seg_last_q;
  end

  // Stages in flight of a flushed context are dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramp_valid_q  <= '0;
      term_valid_q  <= 1'b0;
      resid_valid_q <= 1'b0;
      sq_valid_q    <= 1'b0;
    end else begin
      ramp_valid_q[0] <= lane_valid && !ctx_flush[lane.ctx];
      for (int s = 1; s < RAMP_STAGES; s++) begin
        ramp_valid_q[s] <= ramp_valid_q[s-1] && !ctx_flush[ramp_q[s-1].ctx];
      end
      term_valid_q  <= ramp_valid_q[RAMP_STAGES-1] && !ctx_flush[ramp_out.ctx];
      resid_valid_q <= term_valid_q && term_last_q && !ctx_flush[term_ctx_q];
      sq_valid_q    <= resid_valid_q && !ctx_flush[resid_ctx_q];
    end
  end

  always_ff @(posedge clk) begin
    logic [ENERGY_W-1:0] total;
    logic [ENERGY_W-1:0] port_next;
    logic [ENERGY_W-1:0] free_next;
    total = '0;
    for (int a = 0; a < MAX_ANT; a++) begin
      total = total + (ENERGY_W'(sq_high_q[a]) << 4) + ENERGY_W'($signed(sq_low_q[a]));
    end
    port_next = (sq_seg_first_q ? '0 : energy_port_q) + (sq_free_q ? '0 : total);
    free_next = (sq_seg_first_q ? '0 : energy_free_q) + (sq_free_q ? total : '0);
    if (sq_valid_q) begin
      energy_port_q <= port_next;
      energy_free_q <= free_next;
      if (sq_seg_last_q) begin
        r_energy_port_q <= port_next;
        r_energy_free_q <= free_next;
      end
    end
  end

  assign resid_valid     = resid_valid_q;
  assign resid_ctx       = resid_ctx_q;
  assign resid_counted   = resid_counted_q;
  assign resid_seg_first = resid_seg_first_q;
  assign resid_seg_last  = resid_seg_last_q;
  assign resid_re        = resid_re_q;
  assign resid_im        = resid_im_q;
  assign sq_valid        = sq_valid_q;
  assign sq_ctx          = sq_ctx_q;
  assign sq_seg_last     = sq_seg_last_q;
  assign energy_port     = r_energy_port_q;
  assign energy_free     = r_energy_free_q;
  assign ramp_sat        = ramp_sat_q;

endmodule
