// Segment residual noise from the pilot REs
module tce_stats_resid
  import tce_pkg::*;
#(
    parameter tce_cfg_t    CFG   = TCE_CFG,
    parameter int unsigned RES_W = 20
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  ctx_cfg_t         [   NUM_CTX-1:0] ctx_cfg,
    input  logic             [   NUM_CTX-1:0] ctx_flush,
    input  port_timing_tab_t                  port_timing,
    input  logic                              stats_re_valid,
    output logic                              stats_re_ready,
    input  stats_re_t                         stats_re,
    output logic                              seg_req_valid,
    output seg_rd_req_t                       seg_req,
    input  logic                              seg_req_grant,
    input  seg_entry_t                        seg_entry,
    output logic                              res_valid,
    input  logic                              res_ready,
    output ctx_t                              res_ctx,
    output pidx_t                             res_pidx,
    output sym_t                              res_sym,
    output seg_t                              res_seg,
    output seg_entry_t                        res_entry,
    output logic                              res_pass_end,
    output logic             [          47:0] res_energy_port,
    output logic             [          47:0] res_energy_free,
    output logic             [           4:0] res_port_res,
    output logic             [           4:0] res_free_res,
    output logic             [MAX_LAYERS-1:0] res_present,
    output logic             [MAX_LAYERS-1:0] res_fault,
    output logic                              cov_seg_start,
    output logic                              cov_re_valid,
    output logic                              cov_re_free,
    output logic signed      [     RES_W-1:0] cov_re_real    [MAX_ANT],
    output logic signed      [     RES_W-1:0] cov_re_imag    [MAX_ANT],
    output logic                              sat_event,
    output logic             [   NUM_CTX-1:0] busy
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned SUM_W = 21;
  localparam int unsigned RE_W = 5;
  localparam int unsigned BUF_DEPTH = 64;
  localparam int unsigned RECIP_FRAC = 22;
  localparam int unsigned ENERGY_W = 48;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [RE_W-1:0] re_count_t;

  typedef struct packed {
    logic [MAX_LAYERS-1:0]    mask;
    cplx16_t [MAX_LAYERS-1:0] pilot;
    cplx16_t [MAX_ANT-1:0]    y;
  } buf_word_t;

  // Reciprocal table, RECIP[n] = 2^22 / n rounded half up
  typedef logic [22:0] recip_table_t[128];

  function automatic recip_table_t make_recip_table();
    recip_table_t table_value;
    table_value[0] = '0;
    for (int n = 1; n < 128; n++) begin
      table_value[n] = 23'(((1 << 23) + n) / (2 * n));
    end
    return table_value;
  endfunction

  localparam recip_table_t RECIP = make_recip_table();

  // --------------------------------------------------------------------------
  // Segment cursor
  // --------------------------------------------------------------------------
  logic       pass_q;
  ctx_t       pass_ctx_q;
  pidx_t      pass_pidx_q;
  sym_t       pass_sym_q;
  seg_t       seg_idx_q;
  logic       entry_valid_q;
  logic       entry_wait_q;
  seg_entry_t entry_q;
  re_count_t  re_count_q;
  logic       half_q;

  logic       start_pass;
  logic       beat_ok;
  logic       accept;
  logic       seg_close;
  logic       b_free;
  re_count_t  seg_len;
  logic       flush_pass;

  assign flush_pass = pass_q && ctx_flush[pass_ctx_q];
  assign start_pass = !pass_q && stats_re_valid && !ctx_flush[stats_re.ctx];
  assign seg_len    = re_count_t'(12 * int'(entry_q.prb_count));
  assign seg_close  = re_count_q == seg_len - re_count_t'(1);
  assign beat_ok    = pass_q && entry_valid_q && !flush_pass && (!seg_close || b_free);
  assign stats_re_ready = beat_ok;
  assign accept = stats_re_valid && beat_ok;

  // Request the next table entry
  assign seg_req_valid = pass_q && !entry_valid_q && !entry_wait_q && !flush_pass;
  assign seg_req.ctx   = pass_ctx_q;
  assign seg_req.seg   = seg_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q        <= 1'b0;
      pass_ctx_q    <= '0;
      pass_pidx_q   <= '0;
      pass_sym_q    <= '0;
      seg_idx_q     <= '0;
      entry_valid_q <= 1'b0;
      entry_wait_q  <= 1'b0;
      re_count_q    <= '0;
      half_q        <= 1'b0;
    end else if (flush_pass) begin
      pass_q        <= 1'b0;
      entry_valid_q <= 1'b0;
      entry_wait_q  <= 1'b0;
    end else begin
      if (start_pass) begin
        pass_q      <= 1'b1;
        pass_ctx_q  <= stats_re.ctx;
        pass_pidx_q <= stats_re.pidx;
        pass_sym_q  <= stats_re.sym;
        seg_idx_q   <= '0;
        re_count_q  <= '0;
      end
      if (seg_req_valid && seg_req_grant) entry_wait_q <= 1'b1;
      if (entry_wait_q) begin
        entry_wait_q  <= 1'b0;
        entry_valid_q <= 1'b1;
      end
      if (accept) begin
        re_count_q <= re_count_q + re_count_t'(1);
        if (seg_close) begin
          re_count_q    <= '0;
          entry_valid_q <= 1'b0;
          half_q        <= !half_q;
          seg_idx_q     <= seg_idx_q + seg_t'(1);
          if (9'(seg_idx_q) + 9'd1 == ctx_cfg[pass_ctx_q].num_seg) pass_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (entry_wait_q) entry_q <= seg_entry;
  end

  // --------------------------------------------------------------------------
  // Lane sums of the segment being received
  // --------------------------------------------------------------------------
  sum_t      [MAX_LAYERS-1:0][MAX_ANT-1:0] sum_re_q;
  sum_t      [MAX_LAYERS-1:0][MAX_ANT-1:0] sum_im_q;
  logic      [MAX_LAYERS-1:0][   RE_W-1:0] lanes_q;
  logic      [MAX_LAYERS-1:0]              fault_a_q;
  re_count_t                               port_res_q;
  re_count_t                               free_res_q;

  // Match every lane to a layer of the segment
  logic      [MAX_LAYERS-1:0]              layer_hit;
  logic      [MAX_LAYERS-1:0][        1:0] layer_lane;

  always_comb begin
    layer_hit  = '0;
    layer_lane = '0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      for (int j = MAX_PORTS - 1; j >= 0; j--) begin
        if (entry_q.layer_valid[l] && stats_re.port_valid[j]
            && stats_re.port_user[j] == entry_q.layer_user[l]
            && stats_re.port_idx[j] == entry_q.layer_port[l]) begin
          layer_hit[l]  = 1'b1;
          layer_lane[l] = 2'(j);
        end
      end
    end
  end

  // Counts restart with the first RE of every segment
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_q    <= '0;
      fault_a_q  <= '0;
      port_res_q <= '0;
      free_res_q <= '0;
    end else if (accept) begin
      for (int l = 0; l < MAX_LAYERS; l++) begin
        lanes_q[l]   <= ((re_count_q == '0) ? '0 : lanes_q[l]) + RE_W'(layer_hit[l]);
        fault_a_q[l] <= ((re_count_q != '0) && fault_a_q[l]) || (layer_hit[l] && stats_re.fault);
      end
      port_res_q <= ((re_count_q == '0) ? '0 : port_res_q) + re_count_t'(stats_re.port_valid != '0);
      free_res_q <= ((re_count_q == '0) ? '0 : free_res_q) + re_count_t'(stats_re.port_valid == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      for (int l = 0; l < MAX_LAYERS; l++) begin
        for (int a = 0; a < MAX_ANT; a++) begin
          sum_t base_re;
          sum_t base_im;
          base_re = (re_count_q == '0) ? '0 : sum_re_q[l][a];
          base_im = (re_count_q == '0) ? '0 : sum_im_q[l][a];
          if (layer_hit[l]) begin
            sum_re_q[l][a] <= base_re + SUM_W'(stats_re.h_ls[layer_lane[l]][a].re);
            sum_im_q[l][a] <= base_im + SUM_W'(stats_re.h_ls[layer_lane[l]][a].im);
          end else begin
            sum_re_q[l][a] <= base_re;
            sum_im_q[l][a] <= base_im;
          end
        end
      end
    end
  end

  // Buffer the RE for the residual pass
  buf_word_t       buf_wr;
  buf_word_t       buf_rd;
  logic            buf_rd_en;
  logic      [5:0] buf_rd_addr;

  always_comb begin
    buf_wr.y = stats_re.y;
    buf_wr.mask = layer_hit;
    for (int l = 0; l < MAX_LAYERS; l++) buf_wr.pilot[l] = stats_re.pilot[layer_lane[l]];
  end

  tce_ram_1r1w #(
      .WIDTH($bits(buf_word_t)),
      .DEPTH(BUF_DEPTH)
  ) u_buf (
      .clk    (clk),
      .wr_en  (accept),
      .wr_addr({half_q, re_count_q}),
      .wr_data(buf_wr),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd)
  );

  // --------------------------------------------------------------------------
  // Residual pass over the closed segment
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    B_IDLE,
    B_REF,
    B_WALK,
    B_DRAIN,
    B_PUSH
  } b_state_e;

  b_state_e                                 b_state_q;
  ctx_t                                     b_ctx_q;
  pidx_t                                    b_pidx_q;
  sym_t                                     b_sym_q;
  seg_t                                     b_seg_q;
  seg_entry_t                               b_entry_q;
  logic                                     b_pass_end_q;
  logic                                     b_half_q;
  re_count_t                                b_len_q;
  sum_t       [MAX_LAYERS-1:0][MAX_ANT-1:0] b_sum_re_q;
  sum_t       [MAX_LAYERS-1:0][MAX_ANT-1:0] b_sum_im_q;
  logic       [MAX_LAYERS-1:0][   RE_W-1:0] b_lanes_q;
  logic       [MAX_LAYERS-1:0]              b_fault_q;
  re_count_t                                b_port_res_q;
  re_count_t                                b_free_res_q;
  logic                                     b_flush;

  assign b_free  = b_state_q == B_IDLE;
  assign b_flush = (b_state_q != B_IDLE) && ctx_flush[b_ctx_q];

  // Hand the closed segment over, including the closing RE
  always_ff @(posedge clk) begin
    if (accept && seg_close) begin
      b_ctx_q      <= pass_ctx_q;
      b_pidx_q     <= pass_pidx_q;
      b_sym_q      <= pass_sym_q;
      b_seg_q      <= seg_idx_q;
      b_entry_q    <= entry_q;
      b_pass_end_q <= 9'(seg_idx_q) + 9'd1 == ctx_cfg[pass_ctx_q].num_seg;
      b_half_q     <= half_q;
      b_len_q      <= seg_len;
      for (int l = 0; l < MAX_LAYERS; l++) begin
        b_lanes_q[l] <= lanes_q[l] + RE_W'(layer_hit[l]);
        b_fault_q[l] <= fault_a_q[l] || (layer_hit[l] && stats_re.fault);
        for (int a = 0; a < MAX_ANT; a++) begin
          b_sum_re_q[l][a] <= sum_re_q[l][a]
                            + (layer_hit[l] ? SUM_W'(stats_re.h_ls[layer_lane[l]][a].re) : '0);
          b_sum_im_q[l][a] <= sum_im_q[l][a]
                            + (layer_hit[l] ? SUM_W'(stats_re.h_ls[layer_lane[l]][a].im) : '0);
        end
      end
      b_port_res_q <= port_res_q + re_count_t'(stats_re.port_valid != '0);
      b_free_res_q <= free_res_q + re_count_t'(stats_re.port_valid == '0);
    end
  end

  // Reference of each layer, one layer a cycle
  logic        [           1:0]              ref_layer_q;
  logic                                      ref_prod_valid_q;
  logic        [           1:0]              ref_prod_layer_q;
  logic signed [    SUM_W+23:0]              ref_prod_re_q    [MAX_ANT];
  logic signed [    SUM_W+23:0]              ref_prod_im_q    [MAX_ANT];
  cplx16_t     [MAX_LAYERS-1:0][MAX_ANT-1:0] ref_q;
  logic                                      ref_sat_q;

  always_ff @(posedge clk) begin
    logic [22:0] scale;
    scale = RECIP[7'(b_lanes_q[ref_layer_q])];
    for (int a = 0; a < MAX_ANT; a++) begin
      ref_prod_re_q[a] <= (SUM_W + 24)'(b_sum_re_q[ref_layer_q][a]) * $signed({1'b0, scale});
      ref_prod_im_q[a] <= (SUM_W + 24)'(b_sum_im_q[ref_layer_q][a]) * $signed({1'b0, scale});
    end
    ref_prod_layer_q <= ref_layer_q;
  end

  function automatic logic [16:0] round_sat(input logic signed [SUM_W+23:0] value, input int n);
    logic signed [SUM_W+23:0] r;
    r = (value + ((SUM_W + 24)'(1) <<< (n - 1))) >>> n;
    if (r > 32767) return {1'b1, 16'h7FFF};
    if (r < -32768) return {1'b1, 16'h8000};
    return {1'b0, r[15:0]};
  endfunction

  always_ff @(posedge clk) begin
    ref_sat_q <= 1'b0;
    if (ref_prod_valid_q) begin
      for (int a = 0; a < MAX_ANT; a++) begin
        logic [16:0] re;
        logic [16:0] im;
        re = round_sat(ref_prod_re_q[a], RECIP_FRAC);
        im = round_sat(ref_prod_im_q[a], RECIP_FRAC);
        ref_q[ref_prod_layer_q][a].re <= re[15:0];
        ref_q[ref_prod_layer_q][a].im <= im[15:0];
        if ((re[16] || im[16]) && a < NUM_ANT) ref_sat_q <= 1'b1;
      end
    end
  end

  // Walk the buffered REs, one lane a cycle
  re_count_t                  walk_re_q;
  logic                       walk_have_q;
  logic                       walk_rd_q;
  logic      [MAX_LAYERS-1:0] walk_left_q;
  buf_word_t                  walk_word_q;
  logic                       walk_issue;
  logic      [           1:0] walk_layer;
  logic                       walk_last_term;
  logic                       walk_done_q;

  always_comb begin
    walk_layer = '0;
    for (int l = MAX_LAYERS - 1; l >= 0; l--) begin
      if (walk_left_q[l]) walk_layer = 2'(l);
    end
  end

  assign walk_issue     = (b_state_q == B_WALK) && walk_have_q;
  assign walk_last_term = (walk_left_q & ~(MAX_LAYERS'(1) << walk_layer)) == '0;
  assign buf_rd_en      = (b_state_q == B_WALK) && !walk_have_q && !walk_rd_q && !walk_done_q;
  assign buf_rd_addr    = {b_half_q, walk_re_q};

  // Ramp stage 1: angle of the lane's port at the RE's subcarrier
  localparam int unsigned RAMP_STAGES = 4;

  typedef struct packed {
    logic                  first;
    logic                  last;
    logic                  free;
    cplx16_t               pilot;
    cplx16_t [MAX_ANT-1:0] y;
  } ramp_t;

  logic         [RAMP_STAGES-1:0] ramp_valid_q;
  ramp_t        [RAMP_STAGES-1:0] ramp_q;
  cplx16_t      [    MAX_ANT-1:0] ref1_q;
  logic         [           15:0] theta_q;
  sc_t                            walk_sc;
  port_timing_t                   walk_timing;
  phase_t                         walk_step;

  assign walk_sc = sc_t'(12 * int'(b_entry_q.prb_first)) + sc_t'(walk_re_q);
  assign walk_timing = port_timing[b_ctx_q][b_entry_q.layer_user[walk_layer]]
                                  [b_entry_q.layer_port[walk_layer]];
  assign walk_step = walk_timing.valid ? walk_timing.phase_step : '0;

  always_ff @(posedge clk) begin
    theta_q         <= 16'(walk_step * $signed({1'b0, walk_sc}));
    ramp_q[0].first <= walk_left_q == walk_word_q.mask;
    ramp_q[0].last  <= walk_last_term;
    ramp_q[0].free  <= walk_word_q.mask == '0;
    ramp_q[0].pilot <= walk_word_q.pilot[walk_layer];
    ramp_q[0].y     <= walk_word_q.y;
    ref1_q          <= ref_q[walk_layer];
    for (int s = 1; s < RAMP_STAGES; s++) ramp_q[s] <= ramp_q[s-1];
  end

  // Ramp stages 2 to 4: turn the reference forward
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
  logic                      term_first_q;
  logic                      term_last_q;
  logic                      term_free_q;
  cplx16_t     [MAX_ANT-1:0] term_y_q;
  logic signed [       32:0] term_re_q    [MAX_ANT];
  logic signed [       32:0] term_im_q    [MAX_ANT];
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
    term_first_q <= ramp_out.first;
    term_last_q  <= ramp_out.last;
    term_free_q  <= ramp_out.free;
    term_y_q     <= ramp_out.y;
  end

  // Residual stage: subtract the rounded terms
  logic                    resid_valid_q;
  logic                    resid_free_q;
  logic signed [RES_W-1:0] resid_re_q    [MAX_ANT];
  logic signed [RES_W-1:0] resid_im_q    [MAX_ANT];
  logic signed [RES_W-1:0] acc_re_q      [MAX_ANT];
  logic signed [RES_W-1:0] acc_im_q      [MAX_ANT];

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
    resid_free_q <= term_free_q;
  end

  // Energy stage
  logic                sq_valid_q;
  logic                sq_free_q;
  logic [        39:0] sq_q          [MAX_ANT];
  logic [ENERGY_W-1:0] energy_port_q;
  logic [ENERGY_W-1:0] energy_free_q;

  always_ff @(posedge clk) begin
    for (int a = 0; a < MAX_ANT; a++) begin
      sq_q[a] <= 40'($signed(resid_re_q[a]) * $signed(resid_re_q[a])) +
          40'($signed(resid_im_q[a]) * $signed(resid_im_q[a]));
    end
    sq_free_q <= resid_free_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ramp_valid_q  <= '0;
      term_valid_q  <= 1'b0;
      resid_valid_q <= 1'b0;
      sq_valid_q    <= 1'b0;
    end else begin
      ramp_valid_q  <= {ramp_valid_q[RAMP_STAGES-2:0], walk_issue} & {RAMP_STAGES{!b_flush}};
      term_valid_q  <= ramp_valid_q[RAMP_STAGES-1] && !b_flush;
      resid_valid_q <= term_valid_q && term_last_q && !b_flush;
      sq_valid_q    <= resid_valid_q && !b_flush;
    end
  end

  always_ff @(posedge clk) begin
    logic [ENERGY_W-1:0] total;
    total = '0;
    for (int a = 0; a < MAX_ANT; a++) total = total + ENERGY_W'(sq_q[a]);
    if (b_state_q == B_REF) begin
      energy_port_q <= '0;
      energy_free_q <= '0;
    end else if (sq_valid_q) begin
      if (sq_free_q) energy_free_q <= energy_free_q + total;
      else energy_port_q <= energy_port_q + total;
    end
  end

  // Residual pass sequencer
  logic [3:0] drain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_state_q        <= B_IDLE;
      ref_layer_q      <= '0;
      ref_prod_valid_q <= 1'b0;
      walk_re_q        <= '0;
      walk_have_q      <= 1'b0;
      walk_rd_q        <= 1'b0;
      walk_left_q      <= '0;
      walk_done_q      <= 1'b0;
      drain_q          <= '0;
    end else if (b_flush) begin
      b_state_q        <= B_IDLE;
      ref_prod_valid_q <= 1'b0;
      walk_have_q      <= 1'b0;
      walk_rd_q        <= 1'b0;
    end else begin
      ref_prod_valid_q <= b_state_q == B_REF;
      walk_rd_q        <= buf_rd_en;
      case (b_state_q)
        B_IDLE: begin
          if (accept && seg_close) begin
            b_state_q   <= B_REF;
            ref_layer_q <= '0;
          end
        end
        B_REF: begin
          ref_layer_q <= ref_layer_q + 2'd1;
          if (ref_layer_q == 2'(MAX_LAYERS - 1)) begin
            b_state_q   <= B_WALK;
            walk_re_q   <= '0;
            walk_have_q <= 1'b0;
            walk_done_q <= 1'b0;
          end
        end
        B_WALK: begin
          if (walk_rd_q) begin
            walk_have_q <= 1'b1;
            walk_left_q <= buf_rd.mask;
          end
          if (walk_issue) begin
            walk_left_q <= walk_left_q & ~(MAX_LAYERS'(1) << walk_layer);
            if (walk_last_term) begin
              walk_have_q <= 1'b0;
              walk_re_q   <= walk_re_q + re_count_t'(1);
              if (walk_re_q == b_len_q - re_count_t'(1)) begin
                walk_done_q <= 1'b1;
                b_state_q   <= B_DRAIN;
                drain_q     <= '0;
              end
            end
          end
        end
        B_DRAIN: begin
          drain_q <= drain_q + 4'd1;
          if (drain_q == 4'(RAMP_STAGES + 6)) b_state_q <= B_PUSH;
        end
        B_PUSH: begin
          if (res_ready) b_state_q <= B_IDLE;
        end
        default: b_state_q <= B_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (walk_rd_q) walk_word_q <= buf_rd;
  end

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------
  assign res_valid       = (b_state_q == B_PUSH) && !b_flush;
  assign cov_seg_start   = b_state_q == B_REF;
  assign cov_re_valid    = resid_valid_q;
  assign cov_re_free     = resid_free_q;
  assign cov_re_real     = resid_re_q;
  assign cov_re_imag     = resid_im_q;
  assign res_ctx         = b_ctx_q;
  assign res_pidx        = b_pidx_q;
  assign res_sym         = b_sym_q;
  assign res_seg         = b_seg_q;
  assign res_entry       = b_entry_q;
  assign res_pass_end    = b_pass_end_q;
  assign res_energy_port = energy_port_q;
  assign res_energy_free = energy_free_q;
  assign res_port_res    = b_port_res_q;
  assign res_free_res    = b_free_res_q;
  assign res_fault       = b_fault_q;

  always_comb begin
    for (int l = 0; l < MAX_LAYERS; l++) res_present[l] = b_lanes_q[l] != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sat_event <= 1'b0;
    else sat_event <= ref_sat_q || ramp_sat_q;
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = (pass_q && pass_ctx_q == ctx_t'(c)) || (!b_free && b_ctx_q == ctx_t'(c));
    end
  end

`ifndef SYNTHESIS
  // Assertions
  stats_re_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    stats_re_valid && !stats_re_ready && !ctx_flush[stats_re.ctx]
    |=> stats_re_valid || ctx_flush != '0);

  re_in_segment_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> (stats_re.sc == sc_t'(12 * int'(entry_q.prb_first) + int'(re_count_q))));

  pass_end_on_last_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> stats_re.last == (seg_close
                                 && (9'(seg_idx_q) + 9'd1 == ctx_cfg[pass_ctx_q].num_seg)));

  pass_tags_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> stats_re.ctx == pass_ctx_q && stats_re.pidx == pass_pidx_q);
`endif

endmodule
