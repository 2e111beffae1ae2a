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
    output logic                              res_open,
    output logic                              cov_re_valid,
    output logic                              cov_re_first,
    output logic                              cov_re_last,
    output logic                              cov_re_counted,
    output logic signed      [     RES_W-1:0] cov_re_real    [MAX_ANT],
    output logic signed      [     RES_W-1:0] cov_re_imag    [MAX_ANT],
    output logic                              sat_event,
    output logic             [   NUM_CTX-1:0] busy
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned SUM_W = 21;
  localparam int unsigned RE_W = 5;
  localparam int unsigned BUF_SLOTS = 4;
  localparam int unsigned BUF_DEPTH = BUF_SLOTS * 32;
  localparam int unsigned RECIP_FRAC = 22;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [RE_W-1:0] re_count_t;
  typedef logic [$clog2(BUF_SLOTS)-1:0] buf_slot_t;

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
  logic       wait_next_q;
  seg_entry_t entry_q;
  logic       next_valid_q;
  seg_entry_t next_entry_q;
  re_count_t  re_count_q;
  buf_slot_t  in_slot_q;

  logic       start_pass;
  logic       beat_ok;
  logic       accept;
  logic       seg_close;
  logic       close_now;
  logic       s_free;
  logic       more_seg;
  re_count_t  seg_len;
  logic       flush_pass;

  assign flush_pass = pass_q && ctx_flush[pass_ctx_q];
  assign start_pass = !pass_q && stats_re_valid && !ctx_flush[stats_re.ctx];
  assign seg_len = re_count_t'(12 * int'(entry_q.prb_count));
  assign seg_close = re_count_q == seg_len - re_count_t'(1);
  assign beat_ok = pass_q && entry_valid_q && !flush_pass && (!seg_close || s_free);
  assign stats_re_ready = beat_ok;
  assign accept = stats_re_valid && beat_ok;
  assign close_now = accept && seg_close;
  assign more_seg = 9'(seg_idx_q) + 9'd1 < ctx_cfg[pass_ctx_q].num_seg;

  // Fetch the entry of the segment, then the one after it
  assign seg_req_valid = pass_q && !entry_wait_q && !flush_pass
                      && (!entry_valid_q || (!next_valid_q && more_seg));
  assign seg_req.ctx = pass_ctx_q;
  assign seg_req.seg = entry_valid_q ? seg_idx_q + seg_t'(1) : seg_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q        <= 1'b0;
      pass_ctx_q    <= '0;
      pass_pidx_q   <= '0;
      pass_sym_q    <= '0;
      seg_idx_q     <= '0;
      entry_valid_q <= 1'b0;
      entry_wait_q  <= 1'b0;
      wait_next_q   <= 1'b0;
      next_valid_q  <= 1'b0;
      re_count_q    <= '0;
      in_slot_q     <= '0;
    end else if (flush_pass) begin
      pass_q        <= 1'b0;
      entry_valid_q <= 1'b0;
      entry_wait_q  <= 1'b0;
      next_valid_q  <= 1'b0;
    end else begin
      if (start_pass) begin
        pass_q       <= 1'b1;
        pass_ctx_q   <= stats_re.ctx;
        pass_pidx_q  <= stats_re.pidx;
        pass_sym_q   <= stats_re.sym;
        seg_idx_q    <= '0;
        re_count_q   <= '0;
        next_valid_q <= 1'b0;
      end
      if (seg_req_valid && seg_req_grant) begin
        entry_wait_q <= 1'b1;
        wait_next_q  <= entry_valid_q && !close_now;
      end
      if (entry_wait_q) begin
        entry_wait_q <= 1'b0;
        if (!wait_next_q) entry_valid_q <= 1'b1;
        else if (!close_now) next_valid_q <= 1'b1;
      end
      if (accept) begin
        re_count_q <= re_count_q + re_count_t'(1);
        if (seg_close) begin
          re_count_q    <= '0;
          entry_valid_q <= next_valid_q || (entry_wait_q && wait_next_q);
          next_valid_q  <= 1'b0;
          in_slot_q     <= in_slot_q + buf_slot_t'(1);
          seg_idx_q     <= seg_idx_q + seg_t'(1);
          if (!more_seg) pass_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (entry_wait_q && (!wait_next_q || close_now)) entry_q <= seg_entry;
    else if (close_now) entry_q <= next_entry_q;
    if (entry_wait_q && wait_next_q && !close_now) next_entry_q <= seg_entry;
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

  // Buffer the RE for the residual pass, one slot a segment
  buf_word_t                         buf_wr;
  buf_word_t                         buf_rd;
  logic                              buf_rd_en;
  logic      [$clog2(BUF_DEPTH)-1:0] buf_rd_addr;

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
      .wr_addr({in_slot_q, re_count_q}),
      .wr_data(buf_wr),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_rd)
  );

  // --------------------------------------------------------------------------
  // Closed segments: reference, walk and result stages
  // --------------------------------------------------------------------------
  typedef struct packed {
    ctx_t                  ctx;
    pidx_t                 pidx;
    sym_t                  sym;
    seg_t                  seg;
    seg_entry_t            entry;
    logic                  pass_end;
    buf_slot_t             slot;
    logic                  bank;
    re_count_t             len;
    logic [MAX_LAYERS-1:0] present;
    logic [MAX_LAYERS-1:0] fault;
    re_count_t             port_res;
    re_count_t             free_res;
  } seg_tag_t;

  // Reference stage, one closed segment
  logic                                   s_valid_q;
  seg_tag_t                               s_tag_q;
  sum_t     [MAX_LAYERS-1:0][MAX_ANT-1:0] s_sum_re_q;
  sum_t     [MAX_LAYERS-1:0][MAX_ANT-1:0] s_sum_im_q;
  logic     [MAX_LAYERS-1:0][   RE_W-1:0] s_lanes_q;
  logic                                   s_bank_q;
  logic                                   s_flush;
  logic                                   s_ready_q;
  logic                                   s_move;

  // Walk stage
  logic                                   w_valid_q;
  seg_tag_t                               w_tag_q;
  logic                                   w_flush;
  logic                                   w_end;

  // Result stage
  logic                                   r_valid_q;
  logic                                   r_full_q;
  // The buffer slot, bank and length of a result are not read
  /* verilator lint_off UNUSEDSIGNAL */
  seg_tag_t                               r_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   r_flush;
  logic                                   r_free;

  assign s_flush = s_valid_q && ctx_flush[s_tag_q.ctx];
  assign w_flush = w_valid_q && ctx_flush[w_tag_q.ctx];
  assign r_flush = r_valid_q && ctx_flush[r_tag_q.ctx];
  assign s_free  = !s_valid_q || s_flush;
  assign r_free  = !r_valid_q || r_flush || (res_valid && res_ready);

  // Hand the closed segment over, including the closing RE
  always_ff @(posedge clk) begin
    if (close_now) begin
      s_tag_q.ctx      <= pass_ctx_q;
      s_tag_q.pidx     <= pass_pidx_q;
      s_tag_q.sym      <= pass_sym_q;
      s_tag_q.seg      <= seg_idx_q;
      s_tag_q.entry    <= entry_q;
      s_tag_q.pass_end <= !more_seg;
      s_tag_q.slot     <= in_slot_q;
      s_tag_q.bank     <= s_bank_q;
      s_tag_q.len      <= seg_len;
      for (int l = 0; l < MAX_LAYERS; l++) begin
        s_lanes_q[l]       <= lanes_q[l] + RE_W'(layer_hit[l]);
        s_tag_q.present[l] <= (lanes_q[l] + RE_W'(layer_hit[l])) != '0;
        s_tag_q.fault[l]   <= fault_a_q[l] || (layer_hit[l] && stats_re.fault);
        for (int a = 0; a < MAX_ANT; a++) begin
          s_sum_re_q[l][a] <= sum_re_q[l][a]
                            + (layer_hit[l] ? SUM_W'(stats_re.h_ls[layer_lane[l]][a].re) : '0);
          s_sum_im_q[l][a] <= sum_im_q[l][a]
                            + (layer_hit[l] ? SUM_W'(stats_re.h_ls[layer_lane[l]][a].im) : '0);
        end
      end
      s_tag_q.port_res <= port_res_q + re_count_t'(stats_re.port_valid != '0);
      s_tag_q.free_res <= free_res_q + re_count_t'(stats_re.port_valid == '0);
    end
  end

  // Reference of each layer, one layer a cycle, into the bank of the segment.
  // Two banks let the next segment's reference be formed during a walk.
  // Each product is taken in four parts of at most 12 by 13 bits, which are
  // added in the next stage.
  logic        [        1:0]                                    ref_layer_q;
  logic                                                         ref_run_q;
  logic                                                         ref_part_valid_q;
  logic        [        1:0]                                    ref_part_layer_q;
  logic                                                         ref_part_last_q;
  logic signed [MAX_ANT-1:0][           1:0][        3:0][24:0] ref_part_q;
  logic                                                         ref_prod_valid_q;
  logic        [        1:0]                                    ref_prod_layer_q;
  logic                                                         ref_prod_last_q;
  logic signed [ SUM_W+23:0]                                    ref_prod_re_q    [MAX_ANT];
  logic signed [ SUM_W+23:0]                                    ref_prod_im_q    [MAX_ANT];
  cplx16_t     [        1:0][MAX_LAYERS-1:0][MAX_ANT-1:0]       ref_q;
  logic                                                         ref_sat_q;

  always_ff @(posedge clk) begin
    logic        [22:0] scale;
    logic signed [12:0] scale_high;
    logic signed [12:0] scale_low;
    scale      = RECIP[7'(s_lanes_q[ref_layer_q])];
    scale_high = $signed({2'b0, scale[22:12]});
    scale_low  = $signed({1'b0, scale[11:0]});
    for (int a = 0; a < MAX_ANT; a++) begin
      for (int c = 0; c < 2; c++) begin
        sum_t               value;
        logic signed [10:0] value_high;
        logic signed [10:0] value_low;
        value      = (c == 0) ? s_sum_re_q[ref_layer_q][a] : s_sum_im_q[ref_layer_q][a];
        value_high = value[SUM_W-1:10];
        value_low  = $signed({1'b0, value[9:0]});
        ref_part_q[a][c][0] <= 25'(value_high * scale_high);
        ref_part_q[a][c][1] <= 25'(value_high * scale_low);
        ref_part_q[a][c][2] <= 25'(value_low * scale_high);
        ref_part_q[a][c][3] <= 25'(value_low * scale_low);
      end
    end
    ref_part_layer_q <= ref_layer_q;
    ref_part_last_q  <= ref_layer_q == 2'(MAX_LAYERS - 1);
  end

  // Add the parts
  always_ff @(posedge clk) begin
    for (int a = 0; a < MAX_ANT; a++) begin
      for (int c = 0; c < 2; c++) begin
        logic signed [SUM_W+23:0] product;
        product = ((SUM_W + 24)'($signed(ref_part_q[a][c][0])) <<< 22) +
            ((SUM_W + 24)'($signed(ref_part_q[a][c][1])) <<< 10) +
            ((SUM_W + 24)'($signed(ref_part_q[a][c][2])) <<< 12) +
            (SUM_W + 24)'($signed(ref_part_q[a][c][3]));
        if (c == 0) ref_prod_re_q[a] <= product;
        else ref_prod_im_q[a] <= product;
      end
    end
    ref_prod_layer_q <= ref_part_layer_q;
    ref_prod_last_q  <= ref_part_last_q;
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
        ref_q[s_tag_q.bank][ref_prod_layer_q][a].re <= re[15:0];
        ref_q[s_tag_q.bank][ref_prod_layer_q][a].im <= im[15:0];
        if ((re[16] || im[16]) && a < NUM_ANT) ref_sat_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_valid_q        <= 1'b0;
      s_bank_q         <= 1'b0;
      s_ready_q        <= 1'b0;
      ref_run_q        <= 1'b0;
      ref_layer_q      <= '0;
      ref_part_valid_q <= 1'b0;
      ref_prod_valid_q <= 1'b0;
    end else begin
      ref_part_valid_q <= ref_run_q && !s_flush;
      ref_prod_valid_q <= ref_part_valid_q && !s_flush;
      if (ref_run_q) begin
        ref_layer_q <= ref_layer_q + 2'd1;
        if (ref_layer_q == 2'(MAX_LAYERS - 1)) ref_run_q <= 1'b0;
      end
      if (ref_prod_valid_q && ref_prod_last_q && !s_flush) s_ready_q <= 1'b1;
      if (close_now) begin
        s_valid_q   <= 1'b1;
        s_bank_q    <= !s_bank_q;
        s_ready_q   <= 1'b0;
        ref_run_q   <= 1'b1;
        ref_layer_q <= '0;
      end else if (s_move || s_flush) begin
        s_valid_q <= 1'b0;
        s_ready_q <= 1'b0;
        ref_run_q <= 1'b0;
      end
    end
  end

  // Walk the buffered REs, one lane a cycle. A word is read while the last
  // lane of the word before it issues, so the walk has no gap between REs.
  re_count_t                  w_re_q;
  logic                       w_fresh_q;
  logic                       w_have_q;
  buf_word_t                  w_word_q;
  logic      [MAX_LAYERS-1:0] w_left_q;
  buf_word_t                  cur_word;
  logic      [MAX_LAYERS-1:0] cur_left;
  logic      [           1:0] cur_layer;
  logic                       cur_last_term;
  logic                       cur_last_re;
  logic                       walk_issue;

  assign cur_word = w_fresh_q ? buf_rd : w_word_q;
  assign cur_left = w_fresh_q ? buf_rd.mask : w_left_q;

  always_comb begin
    cur_layer = '0;
    for (int l = MAX_LAYERS - 1; l >= 0; l--) begin
      if (cur_left[l]) cur_layer = 2'(l);
    end
  end

  assign cur_last_term = (cur_left & ~(MAX_LAYERS'(1) << cur_layer)) == '0;
  assign cur_last_re = w_re_q == w_tag_q.len - re_count_t'(1);

  // The last lane of a segment waits for the result stage
  assign walk_issue = w_valid_q && !w_flush && (w_fresh_q || w_have_q)
                   && !(cur_last_term && cur_last_re && !r_free);
  assign w_end = walk_issue && cur_last_term && cur_last_re;
  assign s_move = s_valid_q && s_ready_q && !s_flush && (!w_valid_q || w_flush || w_end);

  assign buf_rd_en = s_move || (walk_issue && cur_last_term && !cur_last_re);
  assign buf_rd_addr = s_move ? {s_tag_q.slot, re_count_t'(0)}
                              : {w_tag_q.slot, w_re_q + re_count_t'(1)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_re_q    <= '0;
      w_fresh_q <= 1'b0;
      w_have_q  <= 1'b0;
      w_left_q  <= '0;
    end else begin
      w_fresh_q <= buf_rd_en;
      if (s_move) begin
        w_valid_q <= 1'b1;
        w_re_q    <= '0;
        w_have_q  <= 1'b0;
      end else if (w_flush || w_end) begin
        w_valid_q <= 1'b0;
        w_have_q  <= 1'b0;
      end else if (walk_issue) begin
        w_have_q <= !cur_last_term;
        w_left_q <= cur_left & ~(MAX_LAYERS'(1) << cur_layer);
        if (cur_last_term) w_re_q <= w_re_q + re_count_t'(1);
      end else if (w_fresh_q) begin
        w_have_q <= 1'b1;
        w_left_q <= cur_left;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_move) w_tag_q <= s_tag_q;
    if (w_fresh_q) w_word_q <= buf_rd;
  end

  // Count the port REs of the walked segment only where its fit leaves degrees of freedom
  logic w_port_counted;

  assign w_port_counted = 6'(w_tag_q.port_res) > 6'($countones(w_tag_q.present));

  // Walk stage 0: the lane's tags and samples
  logic                             t0_valid_q;
  tce_stats_pkg::stats_lane_t       t0_q;
  logic                             t0_bank_q;
  logic                       [1:0] t0_layer_q;

  always_ff @(posedge clk) begin
    t0_q.ctx       <= w_tag_q.ctx;
    t0_bank_q      <= w_tag_q.bank;
    t0_layer_q     <= cur_layer;
    t0_q.user      <= w_tag_q.entry.layer_user[cur_layer];
    t0_q.port      <= w_tag_q.entry.layer_port[cur_layer];
    t0_q.sc        <= sc_t'(12 * int'(w_tag_q.entry.prb_first)) + sc_t'(w_re_q);
    t0_q.first     <= cur_left == cur_word.mask;
    t0_q.last      <= cur_last_term;
    t0_q.free      <= cur_word.mask == '0;
    t0_q.counted   <= (cur_word.mask == '0) || w_port_counted;
    t0_q.seg_first <= w_re_q == '0;
    t0_q.seg_last  <= cur_last_re;
    t0_q.pilot     <= cur_word.pilot[cur_layer];
    t0_q.y         <= cur_word.y;
  end

  // Turn, term, residual and energy stages of each lane
  logic                    resid_valid_q;
  ctx_t                    resid_ctx_q;
  logic                    resid_counted_q;
  logic                    resid_seg_first_q;
  logic                    resid_seg_last_q;
  logic signed [RES_W-1:0] resid_re_q        [MAX_ANT];
  logic signed [RES_W-1:0] resid_im_q        [MAX_ANT];
  logic                    sq_valid_q;
  ctx_t                    sq_ctx_q;
  logic                    sq_seg_last_q;
  logic        [     47:0] r_energy_port_q;
  logic        [     47:0] r_energy_free_q;
  logic                    ramp_sat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) t0_valid_q <= 1'b0;
    else t0_valid_q <= walk_issue;
  end

  tce_stats_lane #(
      .CFG  (CFG),
      .RES_W(RES_W)
  ) u_lane (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_flush      (ctx_flush),
      .port_timing    (port_timing),
      .lane_valid     (t0_valid_q),
      .lane           (t0_q),
      .lane_ref       (ref_q[t0_bank_q][t0_layer_q]),
      .resid_valid    (resid_valid_q),
      .resid_ctx      (resid_ctx_q),
      .resid_counted  (resid_counted_q),
      .resid_seg_first(resid_seg_first_q),
      .resid_seg_last (resid_seg_last_q),
      .resid_re       (resid_re_q),
      .resid_im       (resid_im_q),
      .sq_valid       (sq_valid_q),
      .sq_ctx         (sq_ctx_q),
      .sq_seg_last    (sq_seg_last_q),
      .energy_port    (r_energy_port_q),
      .energy_free    (r_energy_free_q),
      .ramp_sat       (ramp_sat_q)
  );

  // Result stage: tags from the end of the walk, sums from the energy stage
  logic sq_live;

  assign sq_live = sq_valid_q && !ctx_flush[sq_ctx_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_full_q  <= 1'b0;
    end else begin
      if (w_end) begin
        r_valid_q <= 1'b1;
        r_full_q  <= 1'b0;
      end else if (r_flush || (res_valid && res_ready)) begin
        r_valid_q <= 1'b0;
        r_full_q  <= 1'b0;
      end else if (sq_live && sq_seg_last_q && r_valid_q) begin
        r_full_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_end) r_tag_q <= w_tag_q;
  end

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------
  assign res_valid       = r_full_q && !r_flush;
  assign res_open        = r_valid_q && !r_flush;
  assign cov_re_valid    = resid_valid_q && !ctx_flush[resid_ctx_q];
  assign cov_re_first    = resid_seg_first_q;
  assign cov_re_last     = resid_seg_last_q;
  assign cov_re_counted  = resid_counted_q;
  assign cov_re_real     = resid_re_q;
  assign cov_re_imag     = resid_im_q;
  assign res_ctx         = r_tag_q.ctx;
  assign res_pidx        = r_tag_q.pidx;
  assign res_sym         = r_tag_q.sym;
  assign res_seg         = r_tag_q.seg;
  assign res_entry       = r_tag_q.entry;
  assign res_pass_end    = r_tag_q.pass_end;
  assign res_energy_port = r_energy_port_q;
  assign res_energy_free = r_energy_free_q;
  assign res_port_res    = r_tag_q.port_res;
  assign res_free_res    = r_tag_q.free_res;
  assign res_present     = r_tag_q.present;
  assign res_fault       = r_tag_q.fault;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sat_event <= 1'b0;
    else sat_event <= ref_sat_q || ramp_sat_q;
  end

  // A context is busy while any stage holds one of its segments
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = (pass_q && pass_ctx_q == ctx_t'(c))
             || (s_valid_q && s_tag_q.ctx == ctx_t'(c))
             || (w_valid_q && w_tag_q.ctx == ctx_t'(c))
             || (r_valid_q && r_tag_q.ctx == ctx_t'(c));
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
    accept |-> stats_re.last == (seg_close && !more_seg));

  pass_tags_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> stats_re.ctx == pass_ctx_q && stats_re.pidx == pass_pidx_q);

  input_slot_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> !(s_valid_q && s_tag_q.slot == in_slot_q) && !(w_valid_q && w_tag_q.slot == in_slot_q));

  result_sums_in_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_live && sq_seg_last_q |-> r_valid_q && !r_full_q);

  walk_word_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(w_fresh_q && w_have_q));
`endif

endmodule
