// Sounding report writer
module tce_report
  import tce_pkg::*;
  import tce_stats_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  ctx_cfg_t         [NUM_CTX-1:0]                ctx_cfg,
    input  logic             [NUM_CTX-1:0]                ctx_flush,
    input  logic             [NUM_CTX-1:0][MAX_USERS-1:0] user_abort,
    input  logic                                          report_enable,
    input  port_timing_tab_t                              port_timing,
    input  est_choice_tab_t                               est_choice,
    input  logic                                          quality_valid,
    input  port_quality_t                                 quality,
    input  logic                                          doppler_valid,
    input  doppler_t                                      doppler,
    input  logic                                          wt_valid,
    output logic                                          wt_ready,
    input  wt_rec_t                                       wt_rec,
    output logic                                          wr_req_valid,
    input  logic                                          wr_req_ready,
    output dma_req_t                                      wr_req,
    output logic                                          wr_data_valid,
    input  logic                                          wr_data_ready,
    output dma_wr_data_t                                  wr_data,
    input  logic                                          wr_rsp_valid,
    output logic                                          wr_rsp_ready,
    input  dma_wr_rsp_t                                   wr_rsp,
    output logic                                          rec_valid,
    input  logic                                          rec_ready,
    output rec_event_t                                    rec_event,
    output logic             [       31:0]                cnt_reports,
    output logic             [       31:0]                cnt_report_drop,
    output logic             [NUM_CTX-1:0]                busy
);

  localparam int unsigned ENTRY_DEPTH = 32;
  localparam int unsigned SIDE_DEPTH = 16;
  localparam int unsigned BURST_MAX = 16;
  localparam int unsigned OUT_W = 7;
  localparam int unsigned MEAS_BEAT = 2;
  localparam int unsigned DOPPLER_BEAT = 18;
  localparam int unsigned SINR_BEAT = 22;

  typedef logic [OUT_W-1:0] out_count_t;

  typedef struct packed {
    ctx_t         ctx;
    epoch_t       epoch;
    user_t        user;
    addr_t        addr;
    logic [127:0] data;
  } entry_t;

  typedef struct packed {
    logic  header;
    ctx_t  ctx;
    user_t user;
  } tag_t;

  // Slot pilot index of a user's first pilot symbol
  function automatic pidx_t first_pidx(input logic [13:0] mask, input sym_t first);
    logic [13:0] below;
    logic [ 3:0] count;
    below = mask & ((14'd1 << first) - 14'd1);
    count = '0;
    for (int i = 0; i < 14; i++) count = count + 4'(below[i]);
    return pidx_t'(count);
  endfunction

  // Pilot symbols of a user
  function automatic logic [2:0] pilot_total(input logic [13:0] mask, input sym_t first,
                                             input sym_t last);
    logic [2:0] count;
    count = '0;
    for (int i = 0; i < 14; i++) begin
      if (mask[i] && (4'(i) >= first) && (4'(i) <= last)) count = count + 3'd1;
    end
    return count;
  endfunction

  function automatic logic [2:0] mask_total(input logic [13:0] mask);
    logic [2:0] count;
    count = '0;
    for (int i = 0; i < 14; i++) count = count + 3'(mask[i]);
    return count;
  endfunction

  // Address of a report beat
  function automatic addr_t beat_addr(input logic [ADDR_W-5:0] base, input logic [11:0] beat);
    return {base, 4'd0} + (addr_t'(beat) << 4);
  endfunction

  // --------------------------------------------------------------------------
  // Context state
  // --------------------------------------------------------------------------
  logic   [NUM_CTX-1:0]                enabled_q;
  epoch_t [NUM_CTX-1:0]                epoch_q;
  logic   [NUM_CTX-1:0]                fresh_q;
  slot_t  [NUM_CTX-1:0]                slot_q;
  logic   [NUM_CTX-1:0][          2:0] passes_q;
  logic   [NUM_CTX-1:0][MAX_USERS-1:0] dropped_q;
  logic   [NUM_CTX-1:0][MAX_USERS-1:0] need_record_q;
  logic   [NUM_CTX-1:0]                done_q;
  logic   [NUM_CTX-1:0]                ended_q;
  logic   [NUM_CTX-1:0]                bound_q;
  logic   [NUM_CTX-1:0]                owned;
  logic   [NUM_CTX-1:0]                live;
  logic   [NUM_CTX-1:0][         13:0] user_syms;
  logic   [NUM_CTX-1:0][MAX_USERS-1:0] wanted;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      owned[c] = ctx_cfg[c].valid && enabled_q[c] && !fresh_q[c] && (epoch_q[c] == ctx_cfg[c].epoch);
      live[c] = owned[c] && !ctx_flush[c] && !ended_q[c];
      for (int u = 0; u < MAX_USERS; u++) begin
        wanted[c][u] = live[c] && ctx_cfg[c].users[u].valid
                     && (ctx_cfg[c].users[u].reject == REJ_NONE)
                     && (ctx_cfg[c].users[u].report_addr != '0) && !dropped_q[c][u];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Measurement and Doppler beats
  // --------------------------------------------------------------------------
  logic                                     quality_out_valid;
  logic                                     quality_out_ready;
  port_quality_t                            quality_out;
  logic                                     doppler_out_valid;
  logic                                     doppler_out_ready;
  doppler_t                                 doppler_out;

  // Drop results nobody reports, and never stall the statistics
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                     quality_in_ready;
  logic                                     doppler_in_ready;
  logic          [$clog2(SIDE_DEPTH+1)-1:0] quality_count;
  logic          [$clog2(SIDE_DEPTH+1)-1:0] doppler_count;
  /* verilator lint_on UNUSEDSIGNAL */

  tce_fifo #(
      .T    (port_quality_t),
      .DEPTH(SIDE_DEPTH)
  ) u_quality_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (quality_valid && wanted[quality.ctx][quality.user]),
      .in_ready (quality_in_ready),
      .in_data  (quality),
      .out_valid(quality_out_valid),
      .out_ready(quality_out_ready),
      .out_data (quality_out),
      .count    (quality_count)
  );

  tce_fifo #(
      .T    (doppler_t),
      .DEPTH(SIDE_DEPTH)
  ) u_doppler_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (doppler_valid && wanted[doppler.ctx][doppler.user]),
      .in_ready (doppler_in_ready),
      .in_data  (doppler),
      .out_valid(doppler_out_valid),
      .out_ready(doppler_out_ready),
      .out_data (doppler_out),
      .count    (doppler_count)
  );

  // --------------------------------------------------------------------------
  // SINR entries of a weight record, one user a cycle and PRB
  // --------------------------------------------------------------------------
  logic          hold_q;
  // The weights of a held record are not reported
  /* verilator lint_off UNUSEDSIGNAL */
  wt_rec_t       hold_rec_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [1:0] hold_layer_q;
  logic          hold_prb_q;
  logic          owner;
  user_t         hold_user;
  logic          hold_step;
  logic          hold_last_step;

  assign hold_user = hold_rec_q.entry.layer_user[hold_layer_q];

  always_comb begin
    owner = hold_rec_q.entry.layer_valid[hold_layer_q] && wanted[hold_rec_q.ctx][hold_user];
    for (int l = 0; l < MAX_LAYERS; l++) begin
      if ((l < int'(hold_layer_q)) && hold_rec_q.entry.layer_valid[l]
          && (hold_rec_q.entry.layer_user[l] == hold_user)) begin
        owner = 1'b0;
      end
    end
  end

  // Build one SINR entry
  entry_t sinr_entry;

  always_comb begin
    // Only some fields of the context are read here
    /* verilator lint_off UNUSEDSIGNAL */
    ctx_cfg_t        cfg;
    /* verilator lint_on UNUSEDSIGNAL */
    pidx_t           ordinal;
    prb_t            prb;
    logic     [11:0] beat;
    cfg = ctx_cfg[hold_rec_q.ctx];
    ordinal = hold_rec_q.pidx - first_pidx(cfg.pilot_mask, cfg.users[hold_user].sym_first);
    prb = hold_rec_q.entry.prb_first + prb_t'(hold_prb_q);
    beat = 12'(SINR_BEAT) + 12'(ordinal) * 12'(cfg.users[hold_user].prb_count)
         + 12'(prb - cfg.users[hold_user].prb_start);
    sinr_entry = '0;
    sinr_entry.ctx = hold_rec_q.ctx;
    sinr_entry.epoch = cfg.epoch;
    sinr_entry.user = hold_user;
    sinr_entry.addr = beat_addr(cfg.users[hold_user].report_addr[ADDR_W-1:4], beat);
    for (int l = 0; l < MAX_LAYERS; l++) begin
      int q;
      q = int'(hold_rec_q.entry.layer_port[l]);
      if (hold_rec_q.entry.layer_valid[l] && (hold_rec_q.entry.layer_user[l] == hold_user)) begin
        sinr_entry.data[24*q+:16]   = hold_rec_q.nv_mant[l];
        sinr_entry.data[24*q+16+:7] = hold_rec_q.nv_exp[l];
        sinr_entry.data[24*q+23]    = 1'b1;
        sinr_entry.data[104+q]      = hold_rec_q.layer_fault[l];
      end
    end
    sinr_entry.data[103:96] = hold_rec_q.seg;
    sinr_entry.data[108]    = hold_rec_q.fallback;
    sinr_entry.data[109]    = 1'b1;
  end

  // Build one measurement entry
  entry_t quality_entry;

  always_comb begin
    // Only some fields of the context are read here
    /* verilator lint_off UNUSEDSIGNAL */
    ctx_cfg_t cfg;
    /* verilator lint_on UNUSEDSIGNAL */
    pidx_t    ordinal;
    cfg = ctx_cfg[quality_out.ctx];
    ordinal = quality_out.pidx - first_pidx(cfg.pilot_mask, cfg.users[quality_out.user].sym_first);
    quality_entry = '0;
    quality_entry.ctx = quality_out.ctx;
    quality_entry.epoch = cfg.epoch;
    quality_entry.user = quality_out.user;
    quality_entry.addr = beat_addr(
      cfg.users[quality_out.user].report_addr[ADDR_W-1:4],
      12'(MEAS_BEAT) + {8'd0, ordinal, quality_out.port}
    );
    quality_entry.data[11:0] = quality_out.snr;
    quality_entry.data[13:12] = quality_out.snr_state;
    quality_entry.data[27:16] = quality_out.delay_spread;
    quality_entry.data[29:28] = quality_out.ds_state;
    quality_entry.data[32] = 1'b1;
  end

  // Build one Doppler entry
  entry_t doppler_entry;

  always_comb begin
    // Only some fields of the context are read here
    /* verilator lint_off UNUSEDSIGNAL */
    ctx_cfg_t    cfg;
    /* verilator lint_on UNUSEDSIGNAL */
    pidx_t       ordinal;
    // The class and bank are not reported
    /* verilator lint_off UNUSEDSIGNAL */
    est_choice_t choice;
    /* verilator lint_on UNUSEDSIGNAL */
    cfg = ctx_cfg[doppler_out.ctx];
    ordinal = doppler_out.pidx - first_pidx(cfg.pilot_mask, cfg.users[doppler_out.user].sym_first);
    choice = est_choice[doppler_out.ctx][doppler_out.user][doppler_out.pidx];
    doppler_entry = '0;
    doppler_entry.ctx = doppler_out.ctx;
    doppler_entry.epoch = cfg.epoch;
    doppler_entry.user = doppler_out.user;
    doppler_entry.addr = beat_addr(cfg.users[doppler_out.user].report_addr[ADDR_W-1:4],
                                   12'(DOPPLER_BEAT) + 12'(ordinal));
    doppler_entry.data[15:0] = (ordinal == '0) ? '0 : doppler_out.rho;
    doppler_entry.data[19] = (ordinal != '0) && doppler_out.rho_valid;
    if (choice.valid) begin
      doppler_entry.data[18:16] = choice.est;
      doppler_entry.data[22:20] = choice.reason;
      doppler_entry.data[23] = 1'b1;
    end
    doppler_entry.data[32] = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Entry queue, fed by one source a cycle
  // --------------------------------------------------------------------------
  logic entry_in_valid;
  logic entry_in_ready;
  entry_t entry_in;
  logic entry_out_valid;
  logic entry_out_ready;
  entry_t entry_out;
  logic [$clog2(ENTRY_DEPTH+1)-1:0] entry_count;

  logic doppler_fits;
  logic side_busy;

  // A Doppler beat of a pilot symbol the user does not have is dropped
  always_comb begin
    // Only some fields of the context are read here
    /* verilator lint_off UNUSEDSIGNAL */
    ctx_cfg_t cfg;
    /* verilator lint_on UNUSEDSIGNAL */
    pidx_t    first;
    cfg = ctx_cfg[doppler_out.ctx];
    first = first_pidx(cfg.pilot_mask, cfg.users[doppler_out.user].sym_first);
    doppler_fits = (doppler_out.pidx >= first) &&
        (3'(doppler_out.pidx - first) <
         pilot_total(cfg.pilot_mask, cfg.users[doppler_out.user].sym_first,
                     cfg.users[doppler_out.user].sym_last));
  end

  assign hold_step = hold_q && !side_busy && (!owner || entry_in_ready);
  assign hold_last_step = hold_step && (hold_layer_q == 2'd3)
      && (!owner || hold_prb_q || (hold_rec_q.entry.prb_count != 2'd2));

  always_comb begin
    entry_in_valid    = 1'b0;
    entry_in          = sinr_entry;
    quality_out_ready = 1'b0;
    doppler_out_ready = 1'b0;
    side_busy         = 1'b1;
    if (quality_out_valid) begin
      entry_in_valid    = wanted[quality_out.ctx][quality_out.user];
      entry_in          = quality_entry;
      quality_out_ready = entry_in_ready || !wanted[quality_out.ctx][quality_out.user];
    end else if (doppler_out_valid) begin
      entry_in_valid    = wanted[doppler_out.ctx][doppler_out.user] && doppler_fits;
      entry_in          = doppler_entry;
      doppler_out_ready = entry_in_ready || !entry_in_valid;
    end else begin
      side_busy      = 1'b0;
      entry_in_valid = hold_q && owner;
    end
  end

  tce_fifo #(
      .T    (entry_t),
      .DEPTH(ENTRY_DEPTH)
  ) u_entry_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (entry_in_valid),
      .in_ready (entry_in_ready),
      .in_data  (entry_in),
      .out_valid(entry_out_valid),
      .out_ready(entry_out_ready),
      .out_data (entry_out),
      .count    (entry_count)
  );

  // Take a weight record of a reporting context, and pass the others at once
  assign wt_ready = !hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q       <= 1'b0;
      hold_layer_q <= '0;
      hold_prb_q   <= 1'b0;
    end else if (wt_valid && wt_ready) begin
      hold_q       <= live[wt_rec.ctx] && (wt_rec.entry.layer_valid != '0);
      hold_layer_q <= '0;
      hold_prb_q   <= 1'b0;
    end else if (hold_step) begin
      if (hold_last_step) begin
        hold_q <= 1'b0;
      end else if (owner && !hold_prb_q && (hold_rec_q.entry.prb_count == 2'd2)) begin
        hold_prb_q <= 1'b1;
      end else begin
        hold_prb_q   <= 1'b0;
        hold_layer_q <= hold_layer_q + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wt_valid && wt_ready) hold_rec_q <= wt_rec;
  end

  // Count the finished estimation passes of each context. A flush, or a
  // missed slot that clears loaded, ends the context's reporting until it is
  // loaded again, because the context stays valid with the same epoch until
  // it is released.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes_q  <= '0;
      slot_q    <= '0;
      enabled_q <= '0;
      epoch_q   <= '0;
      fresh_q   <= '0;
      ended_q   <= '0;
      bound_q   <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        epoch_q[c] <= ctx_cfg[c].epoch;
        fresh_q[c] <= 1'b0;
        if (!ctx_cfg[c].valid || (epoch_q[c] != ctx_cfg[c].epoch)) begin
          slot_q[c]    <= ctx_cfg[c].slot;
          passes_q[c]  <= '0;
          enabled_q[c] <= report_enable && CFG.en_sounding;
          fresh_q[c]   <= 1'b1;
          ended_q[c]   <= 1'b0;
          bound_q[c]   <= 1'b0;
        end else begin
          if (ctx_cfg[c].loaded) bound_q[c] <= 1'b1;
          if (ctx_flush[c] || (bound_q[c] && !ctx_cfg[c].loaded)) ended_q[c] <= 1'b1;
          if (wt_valid && wt_ready && wt_rec.last && (wt_rec.ctx == ctx_t'(c))) begin
            passes_q[c] <= passes_q[c] + 3'd1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Bursts
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SEND_IDLE,
    SEND_REQ,
    SEND_DATA
  } send_state_e;

  send_state_e                                send_q;
  logic                                       pend_q;
  // The head entry of a burst keeps its address and owner, its data goes to the buffer
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                                     pend_head_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  $clog2(BURST_MAX):0]        pend_count_q;
  logic        [        BURST_MAX-1:0][127:0] pend_data_q;
  logic        [$clog2(BURST_MAX)-1:0]        data_index_q;
  logic                                       header_q;
  logic                                       entry_stale;
  logic                                       entry_joins;
  logic                                       beat_take;

  assign entry_stale = !wanted[entry_out.ctx][entry_out.user]
                     || (entry_out.epoch != ctx_cfg[entry_out.ctx].epoch);
  assign entry_joins = pend_q && (pend_head_q.ctx == entry_out.ctx)
      && (pend_head_q.user == entry_out.user)
      && (entry_out.addr == pend_head_q.addr + (addr_t'(pend_count_q) << 4))
      && (32'(pend_count_q) < BURST_MAX);

  // Header burst selection
  logic                                    header_start;
  ctx_t                                    header_ctx;
  user_t                                   header_user;
  logic       [NUM_CTX-1:0]                header_phase;
  logic       [NUM_CTX-1:0][MAX_USERS-1:0] header_sent_q;
  out_count_t [NUM_CTX-1:0][MAX_USERS-1:0] outstanding_q;
  logic       [NUM_CTX-1:0]                ctx_quiet;

  // Pilot symbols that an accepted user holds. Only these get an estimation
  // pass, so a mask bit outside every user's range is not waited for.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      user_syms[c] = '0;
      for (int u = 0; u < MAX_USERS; u++) begin
        for (int i = 0; i < 14; i++) begin
          if (ctx_cfg[c].users[u].valid && (4'(i) >= ctx_cfg[c].users[u].sym_first)
              && (4'(i) <= ctx_cfg[c].users[u].sym_last)) begin
            user_syms[c][i] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_quiet[c] = 1'b1;
      for (int u = 0; u < MAX_USERS; u++) begin
        if (outstanding_q[c][u] != '0) ctx_quiet[c] = 1'b0;
      end
      header_phase[c] = live[c] && !done_q[c] &&
          (passes_q[c] == mask_total(ctx_cfg[c].pilot_mask & user_syms[c])) && ctx_quiet[c] &&
          !entry_out_valid && !hold_q && !quality_out_valid && !doppler_out_valid && !pend_q &&
          (send_q == SEND_IDLE);
    end
    header_start = 1'b0;
    header_ctx   = '0;
    header_user  = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      for (int u = MAX_USERS - 1; u >= 0; u--) begin
        if (header_phase[c] && wanted[c][u] && !header_sent_q[c][u] && !user_abort[c][u]) begin
          header_start = 1'b1;
          header_ctx   = ctx_t'(c);
          header_user  = user_t'(u);
        end
      end
    end
  end

  // Header beats
  logic [1:0][127:0] header_data;

  always_comb begin
    // Only some fields of the context are read here
    /* verilator lint_off UNUSEDSIGNAL */
    ctx_cfg_t cfg;
    /* verilator lint_on UNUSEDSIGNAL */
    cfg = ctx_cfg[pend_head_q.ctx];
    header_data = '0;
    header_data[0][7:0] = cfg.slot;
    header_data[0][11:8] = pend_head_q.user;
    header_data[0][14:12] = cfg.users[pend_head_q.user].layers;
    header_data[0][15] = 1'b1;
    header_data[0][18:16] = pilot_total(cfg.pilot_mask, cfg.users[pend_head_q.user].sym_first,
                                        cfg.users[pend_head_q.user].sym_last);
    header_data[0][40:32] = cfg.users[pend_head_q.user].prb_start;
    header_data[0][56:48] = cfg.users[pend_head_q.user].prb_count;
    header_data[0][95:64] = cfg.job_id;
    for (int q = 0; q < MAX_PORTS; q++) begin
      header_data[1][16*q+:16] = port_timing[pend_head_q.ctx][pend_head_q.user][q].phase_step;
      header_data[1][64+q] = port_timing[pend_head_q.ctx][pend_head_q.user][q].valid;
    end
  end

  // Gather entries into bursts and send them
  assign entry_out_ready = (send_q == SEND_IDLE) && entry_out_valid
                         && (entry_stale || !pend_q || entry_joins);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_q        <= SEND_IDLE;
      pend_q        <= 1'b0;
      pend_count_q  <= '0;
      data_index_q  <= '0;
      header_q      <= 1'b0;
      header_sent_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!live[c]) header_sent_q[c] <= '0;
      end
      case (send_q)
        SEND_IDLE: begin
          if (pend_q && !header_q && !wanted[pend_head_q.ctx][pend_head_q.user]) begin
            pend_q <= 1'b0;
          end else if (entry_out_valid && !entry_stale && entry_out_ready) begin
            if (!pend_q) begin
              pend_q       <= 1'b1;
              pend_head_q  <= entry_out;
              pend_count_q <= 1;
            end else begin
              pend_count_q <= pend_count_q + 1'b1;
            end
          end else if (pend_q && (!entry_out_valid || !entry_out_ready)) begin
            send_q   <= SEND_REQ;
            header_q <= 1'b0;
          end else if (!pend_q && header_start) begin
            pend_q <= 1'b1;
            pend_head_q.ctx <= header_ctx;
            pend_head_q.user <= header_user;
            pend_head_q.epoch <= ctx_cfg[header_ctx].epoch;
            pend_head_q.addr <= beat_addr(
                ctx_cfg[header_ctx].users[header_user].report_addr[ADDR_W-1:4], '0
            );
            pend_count_q <= 2;
            header_q <= 1'b1;
            header_sent_q[header_ctx][header_user] <= 1'b1;
            send_q <= SEND_REQ;
          end
        end
        SEND_REQ: begin
          if (wr_req_ready) begin
            send_q       <= SEND_DATA;
            data_index_q <= '0;
          end
        end
        default: begin
          if (beat_take) begin
            data_index_q <= data_index_q + 1'b1;
            if (32'(data_index_q) + 1 == 32'(pend_count_q)) begin
              send_q <= SEND_IDLE;
              pend_q <= 1'b0;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((send_q == SEND_IDLE) && entry_out_valid && !entry_stale && entry_out_ready) begin
      pend_data_q[pend_q?pend_count_q[$clog2(BURST_MAX)-1:0] : '0] <= entry_out.data;
    end
  end

  assign wr_req_valid = (send_q == SEND_REQ);
  assign wr_req.addr  = pend_head_q.addr;
  assign wr_req.beats = DMA_LEN_W'(pend_count_q);
  assign wr_req.tag   = DMA_TAG_W'({header_q, pend_head_q.ctx, pend_head_q.user});

  // Register the write data. The header beats are formed from ctx_cfg, and
  // the port budgets leave no room for that logic between ctx_cfg and wr_data.
  dma_wr_data_t beat;
  dma_wr_data_t out_q;
  logic         out_valid_q;

  assign beat.data = header_q ? header_data[data_index_q[0]] : pend_data_q[data_index_q];
  assign beat.last = 32'(data_index_q) + 1 == 32'(pend_count_q);
  assign beat_take = (send_q == SEND_DATA) && (!out_valid_q || wr_data_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (beat_take) begin
      out_valid_q <= 1'b1;
    end else if (wr_data_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) out_q <= beat;
  end

  assign wr_data_valid = out_valid_q;
  assign wr_data       = out_q;

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------
  tag_t rsp_tag;
  logic req_fire;
  logic rsp_fire;
  logic report_done;
  logic report_drop;

  assign report_drop = rsp_fire && owned[rsp_tag.ctx] && wr_rsp.error
                     && !dropped_q[rsp_tag.ctx][rsp_tag.user];
  assign report_done = rsp_fire && owned[rsp_tag.ctx] && !wr_rsp.error && rsp_tag.header;

  assign rsp_tag = tag_t'(wr_rsp.tag);
  assign wr_rsp_ready = 1'b1;
  assign req_fire = wr_req_valid && wr_req_ready;
  assign rsp_fire = wr_rsp_valid && wr_rsp_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      dropped_q     <= '0;
      need_record_q <= '0;
      done_q        <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        for (int u = 0; u < MAX_USERS; u++) begin
          logic up;
          logic down;
          up   = req_fire && (pend_head_q.ctx == ctx_t'(c)) && (pend_head_q.user == user_t'(u));
          down = rsp_fire && (rsp_tag.ctx == ctx_t'(c)) && (rsp_tag.user == user_t'(u));
          outstanding_q[c][u] <= outstanding_q[c][u] + out_count_t'(up) - out_count_t'(down);
        end
        if (!owned[c]) dropped_q[c] <= '0;
        if (!live[c]) begin
          done_q[c] <= 1'b0;
        end else if (header_phase[c] && !header_start) begin
          done_q[c] <= 1'b1;
        end
      end
      if (report_drop) begin
        dropped_q[rsp_tag.ctx][rsp_tag.user]     <= 1'b1;
        need_record_q[rsp_tag.ctx][rsp_tag.user] <= 1'b1;
      end
      if (rec_valid && rec_ready) need_record_q[rec_event.ctx][rec_event.user] <= 1'b0;
    end
  end

  // Count finished and dropped reports, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_reports     <= '0;
      cnt_report_drop <= '0;
    end else begin
      if (report_done && (cnt_reports != '1)) cnt_reports <= cnt_reports + 32'd1;
      if (report_drop && (cnt_report_drop != '1)) cnt_report_drop <= cnt_report_drop + 32'd1;
    end
  end

  // One report error record at a time
  always_comb begin
    rec_valid = 1'b0;
    rec_event = '0;
    rec_event.code = REC_REPORT_ERROR;
    rec_event.count = 32'd1;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      for (int u = MAX_USERS - 1; u >= 0; u--) begin
        if (need_record_q[c][u]) begin
          rec_valid = 1'b1;
          rec_event.ctx = ctx_t'(c);
          rec_event.user = user_t'(u);
          rec_event.slot = slot_q[c];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Busy
  // --------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = (live[c] && bound_q[c] && !done_q[c]) || !ctx_quiet[c] || (pend_q && pend_head_q.ctx == ctx_t'(c))
              || (hold_q && hold_rec_q.ctx == ctx_t'(c))
              || (entry_out_valid && entry_out.ctx == ctx_t'(c)) || (entry_count > 1)
              || (need_record_q[c] != '0);
    end
  end

`ifndef SYNTHESIS
  // Assertions
  req_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req
  ));

  data_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_data_valid && !wr_data_ready |=> wr_data_valid && $stable(
      wr_data
  ));

  quality_queue_never_overflows_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    quality_valid && wanted[quality.ctx][quality.user] |-> quality_in_ready);

  doppler_queue_never_overflows_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    doppler_valid && wanted[doppler.ctx][doppler.user] |-> doppler_in_ready);

  no_response_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_fire |-> outstanding_q[rsp_tag.ctx][rsp_tag.user] != '0);
`endif

endmodule
