// Equalizer
module tce_eq
  import tce_pkg::*;
  import tce_eq_pkg::*;
#(
    parameter tce_cfg_t CFG = tce_pkg::TCE_CFG
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  ctx_cfg_t     [ NUM_CTX-1:0]                ctx_cfg,
    input  logic         [ NUM_CTX-1:0]                ctx_flush,
    input  logic         [ NUM_CTX-1:0][MAX_USERS-1:0] user_abort,
    input  logic                                       sym_event_valid,
    // Only data symbols of a loaded context are used, so the slot, pilot
    // index and slot end fields are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sym_event_t                                 sym_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       wt_rec_valid,
    output logic                                       wt_rec_ready,
    input  wt_rec_t                                    wt_rec,
    output logic                                       seg_rd_valid,
    output seg_rd_req_t                                seg_rd_req,
    // Ports matter to the estimation only, so layer_port is not read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  seg_entry_t                                 seg_rd_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                       rd_req_valid,
    input  logic                                       rd_req_ready,
    output ring_rd_req_t                               rd_req,
    input  logic                                       rd_rsp_valid,
    output logic                                       rd_rsp_ready,
    input  ring_rd_rsp_t                               rd_rsp,
    output logic         [MAX_RING-1:0]                rslot_release,
    output logic                                       m_axis_eq_tvalid,
    input  logic                                       m_axis_eq_tready,
    output logic         [       127:0]                m_axis_eq_tdata,
    output logic         [        15:0]                m_axis_eq_tkeep,
    output logic         [         3:0]                m_axis_eq_tid,
    output logic         [        63:0]                m_axis_eq_tuser,
    output logic                                       m_axis_eq_tlast,
    output logic                                       rec_valid,
    input  logic                                       rec_ready,
    output rec_event_t                                 rec_event,
    output logic                                       sat_event,
    output logic         [ NUM_CTX-1:0]                busy
);

  localparam int unsigned ANT_SHIFT = $clog2(CFG.num_antennas);
  localparam int unsigned GROUP_SHIFT = (CFG.num_antennas > GROUP_ANT) ? 1 : 0;
  localparam int unsigned SYMQ_COUNT_W = $clog2(SYMQ_DEPTH + 1);
  localparam int unsigned SYMCNT_W = 6;
  localparam int unsigned SAMPLE_W = 15;
  localparam int unsigned FIFO_COUNT_W = $clog2(4 + 1);
  localparam int unsigned CREDIT_COUNT_W = $clog2(CREDITS + 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,
    ST_EVAL,
    ST_PREP,
    ST_CHECK,
    ST_END,
    ST_RECORD
  } state_e;

  // --------------------------------------------------------------------------
  // Context state
  // --------------------------------------------------------------------------
  logic   [NUM_CTX-1:0] flushed_q;
  logic   [NUM_CTX-1:0] ctx_dead;
  epoch_t [NUM_CTX-1:0] ctx_epoch;

  // Mark a flushed context until it is released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_flush[c]) begin
          flushed_q[c] <= 1'b1;
        end else if (!ctx_cfg[c].valid) begin
          flushed_q[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_dead[c]  = !ctx_cfg[c].valid || flushed_q[c] || ctx_flush[c];
      ctx_epoch[c] = ctx_cfg[c].epoch;
    end
  end

  function automatic logic is_live(ctx_t ctx, epoch_t epoch, logic [NUM_CTX-1:0] dead,
                                   epoch_t [NUM_CTX-1:0] current);
    return !dead[ctx] && (current[ctx] == epoch);
  endfunction

  // --------------------------------------------------------------------------
  // Symbol queue
  // --------------------------------------------------------------------------
  logic                                   symq_push;
  logic                                   symq_in_ready;
  symq_t                                  symq_in;
  logic                                   symq_valid;
  logic                                   symq_pop;
  symq_t                                  symq_head;
  logic  [SYMQ_COUNT_W-1:0]               symq_count;
  logic  [     NUM_CTX-1:0][SYMCNT_W-1:0] symcnt_q;
  logic                                   end_done;
  ctx_t                                   end_done_ctx;

  // Queue data symbols that sit in the ring
  assign symq_push = sym_event_valid && sym_event.has_job && sym_event.in_ring
      && !sym_event.is_pilot && !ctx_dead[sym_event.ctx];

  always_comb begin
    symq_in.ctx   = sym_event.ctx;
    symq_in.epoch = ctx_cfg[sym_event.ctx].epoch;
    symq_in.sym   = sym_event.sym;
    symq_in.rslot = sym_event.rslot;
    if (sym_event.status == SYM_SHORT) begin
      symq_in.num_sc = sc_t'(sym_event.beats >> GROUP_SHIFT);
    end else begin
      symq_in.num_sc = sc_t'(ctx_cfg[sym_event.ctx].carrier_prb) * sc_t'(SC_PER_PRB);
    end
  end

  tce_fifo #(
      .T    (symq_t),
      .DEPTH(SYMQ_DEPTH)
  ) u_symq (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (symq_push),
      .in_ready (symq_in_ready),
      .in_data  (symq_in),
      .out_valid(symq_valid),
      .out_ready(symq_pop),
      .out_data (symq_head),
      .count    (symq_count)
  );

  // Count each context's data symbols until their end markers are packed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symcnt_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_dead[c]) begin
          symcnt_q[c] <= '0;
        end else begin
          symcnt_q[c] <= symcnt_q[c]
              + SYMCNT_W'(symq_push && (sym_event.ctx == ctx_t'(c)))
              - SYMCNT_W'(end_done && (end_done_ctx == ctx_t'(c)));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Segment scheduler
  // --------------------------------------------------------------------------
  state_e                                                       state_q;
  symq_t                                                        cur_q;
  slot_t                                                        cur_slot_num_q;
  seg_t                                                         seg_q;
  logic       [    MAX_LAYERS-1:0]                              layer_valid_q;
  user_t      [    MAX_LAYERS-1:0]                              layer_user_q;
  logic                                                         covered_q;
  logic                                                         received_q;
  logic       [         NRE_W-1:0]                              num_re_q;
  sc_t                                                          sc_first_q;
  sym_t                                                         t0_q;
  sym_t                                                         t1_q;
  sym_t                                                         step_q;
  sym_t                                                         span_q;
  logic                                                         cur_live;
  logic       [     MAX_USERS-1:0][      SAMPLE_W-1:0]          count_q;

  // Evaluation of the entry in ST_EVAL
  sc_t                                                          eval_sc_first;
  sc_t                                                          eval_sc_count;
  logic       [              13:0]                              eval_pilots;
  logic                                                         eval_has_below;
  logic                                                         eval_has_above;
  sym_t                                                         eval_below;
  sym_t                                                         eval_above;
  sym_t                                                         eval_first;
  sym_t                                                         eval_last;
  sym_t                                                         eval_t0;
  sym_t                                                         eval_t1;

  // Decision in ST_CHECK
  logic       [    MAX_LAYERS-1:0]                              out_mask;
  pidx_t                                                        pidx0;
  pidx_t                                                        pidx1;
  logic       [              15:0]                              alpha;
  logic                                                         present;
  sc_t        [    MAX_LAYERS-1:0]                              user_last_sc;
  user_t                                                        lead_user;
  pidx_t                                                        pidx0_q;
  pidx_t                                                        pidx1_q;
  logic       [              15:0]                              alpha_q;
  sc_t        [    MAX_LAYERS-1:0]                              user_last_sc_q;
  user_t                                                        lead_user_q;
  logic       [    MAX_LAYERS-1:0]                              leader;
  logic       [    MAX_LAYERS-1:0][               2:0]          lane_count;
  logic       [    MAX_LAYERS-1:0]                              leader_q;
  logic       [    MAX_LAYERS-1:0][               2:0]          lane_count_q;
  logic                                                         slot_free_any;
  slot_idx_t                                                    alloc_idx;
  logic                                                         prep_ready;
  logic                                                         job_in_ready;
  logic                                                         accept_seg;
  logic                                                         skip_seg;
  logic                                                         count_seg;

  // Record serializer
  logic                                                         rec_busy_q;
  logic       [     MAX_USERS-1:0][      SAMPLE_W-1:0]          rec_count_q;
  user_t                                                        rec_user_q;
  ctx_t                                                         rec_ctx_q;
  slot_t                                                        rec_slot_q;
  sym_t                                                         rec_sym_q;

  logic       [     NUM_SLOTS-1:0]                              slot_free_q;
  logic       [     NUM_SLOTS-1:0]                              slot_ready_q;
  seg_info_t  [     NUM_SLOTS-1:0]                              slot_info_q;
  logic       [     NUM_SLOTS-1:0][    MAX_LAYERS-1:0]          slot_out_mask;
  wmat_t      [     NUM_SLOTS-1:0]                              slot_w_q;
  seg_wt_t    [     NUM_SLOTS-1:0]                              slot_wt_q;
  seg_info_t                                                    new_info;
  logic                                                         interp_done;
  slot_idx_t                                                    interp_slot;
  wmat_t                                                        interp_w;
  seg_wt_t                                                      interp_info;
  logic                                                         pack_slot_free;
  slot_idx_t                                                    pack_slot_idx;

  logic                                                         prep_push;
  prep_job_t                                                    prep_in;
  logic                                                         prep_valid;
  logic                                                         prep_pop;
  prep_job_t                                                    prep_head;
  logic       [  FIFO_COUNT_W-1:0]                              prep_count;
  logic                                                         wrd_valid;
  logic                                                         wrd_ready;
  ctx_t                                                         wrd_ctx;
  pidx_t                                                        wrd_pidx;
  seg_t                                                         wrd_seg;
  wt_word_t                                                     wrd_data;
  logic       [       NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][SEG_W:0] seg_count;
  logic       [       NUM_CTX-1:0]                              write_busy;

  logic                                                         job_push;
  read_job_t                                                    job_in;
  logic                                                         job_valid;
  logic                                                         job_pop;
  read_job_t                                                    job_head;
  logic       [  FIFO_COUNT_W-1:0]                              job_count;
  logic                                                         tag_push;
  re_tag_t                                                      tag_in;
  logic                                                         tag_in_ready;
  logic                                                         tag_valid;
  logic                                                         tag_pop;
  re_tag_t                                                      tag_head;
  logic       [CREDIT_COUNT_W-1:0]                              tag_count;
  logic                                                         res_valid;
  re_result_t                                                   res;
  logic                                                         res_in_ready;
  logic                                                         res_out_valid;
  logic                                                         res_out_ready;
  re_result_t                                                   res_head;
  logic                                                         pack_valid;
  logic                                                         pack_ready;
  re_result_t                                                   pack_res;
  logic       [CREDIT_COUNT_W-1:0]                              res_count;
  logic                                                         end_valid;
  // Only the context, epoch and ring slot of an end marker are needed
  /* verilator lint_off UNUSEDSIGNAL */
  re_tag_t                                                      end_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  logic       [       NUM_CTX-1:0]                              pack_busy;

  assign cur_live = is_live(cur_q.ctx, cur_q.epoch, ctx_dead, ctx_epoch);

  // Reciprocal table, RECIP[d] = floor(65536 / d + 1/2)
  function automatic logic [15:0] recip(sym_t d);
    case (d)
      4'd2:    return 16'd32768;
      4'd3:    return 16'd21845;
      4'd4:    return 16'd16384;
      4'd5:    return 16'd13107;
      4'd6:    return 16'd10923;
      4'd7:    return 16'd9362;
      4'd8:    return 16'd8192;
      4'd9:    return 16'd7282;
      4'd10:   return 16'd6554;
      4'd11:   return 16'd5958;
      4'd12:   return 16'd5461;
      4'd13:   return 16'd5041;
      default: return 16'd0;
    endcase
  endfunction

  // Pilot index of a pilot symbol
  function automatic pidx_t pilot_order(logic [13:0] mask, sym_t sym);
    int count;
    count = 0;
    for (int s = 0; s < SYMS_PER_SLOT; s++) begin
      if (mask[s] && (s < int'(sym))) begin
        count++;
      end
    end
    return pidx_t'(count);
  endfunction

  // Place the segment and bracket the data symbol
  always_comb begin
    eval_sc_first = sc_t'(seg_rd_entry.prb_first) * sc_t'(SC_PER_PRB);
    eval_sc_count = sc_t'(seg_rd_entry.prb_count) * sc_t'(SC_PER_PRB);
    eval_pilots   = '0;
    for (int s = 0; s < SYMS_PER_SLOT; s++) begin
      eval_pilots[s] = ctx_cfg[cur_q.ctx].pilot_mask[s] && (s >= int'(seg_rd_entry.sym_first))
          && (s <= int'(seg_rd_entry.sym_last));
    end
    eval_has_below = 1'b0;
    eval_has_above = 1'b0;
    eval_below     = '0;
    eval_above     = '0;
    eval_first     = '0;
    eval_last      = '0;
    for (int s = 0; s < SYMS_PER_SLOT; s++) begin
      if (eval_pilots[s]) begin
        eval_last = sym_t'(s);
        if (s < int'(cur_q.sym)) begin
          eval_has_below = 1'b1;
          eval_below     = sym_t'(s);
        end
      end
    end
    for (int s = SYMS_PER_SLOT - 1; s >= 0; s--) begin
      if (eval_pilots[s]) begin
        eval_first = sym_t'(s);
        if (s > int'(cur_q.sym)) begin
          eval_has_above = 1'b1;
          eval_above     = sym_t'(s);
        end
      end
    end
    if (ctx_cfg[cur_q.ctx].causal) begin
      eval_t0 = eval_has_below ? eval_below : eval_first;
      eval_t1 = eval_t0;
    end else if (eval_has_below && eval_has_above) begin
      eval_t0 = eval_below;
      eval_t1 = eval_above;
    end else if (eval_has_below) begin
      eval_t0 = eval_last;
      eval_t1 = eval_last;
    end else begin
      eval_t0 = eval_first;
      eval_t1 = eval_first;
    end
  end

  // Decide on the evaluated segment, over ST_PREP and ST_CHECK
  always_comb begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      out_mask[l] = layer_valid_q[l] && !user_abort[cur_q.ctx][layer_user_q[l]];
      user_last_sc[l] = min_sc(
        (sc_t'(ctx_cfg[cur_q.ctx].users[layer_user_q[l]].prb_start)
           + sc_t'(ctx_cfg[cur_q.ctx].users[layer_user_q[l]].prb_count))
          * sc_t'(SC_PER_PRB),
        cur_q.num_sc
      ) - sc_t'(1);
    end
    for (int j = 0; j < MAX_LAYERS; j++) begin
      leader[j]     = layer_valid_q[j] && ((j == 0) || (layer_user_q[j] != layer_user_q[j-1]));
      lane_count[j] = '0;
      for (int l = j; l < MAX_LAYERS; l++) begin
        if (layer_valid_q[l] && (layer_user_q[l] == layer_user_q[j])) begin
          lane_count[j] = lane_count[j] + 3'd1;
        end
      end
    end
    lead_user = '0;
    for (int l = MAX_LAYERS - 1; l >= 0; l--) begin
      if (layer_valid_q[l]) begin
        lead_user = layer_user_q[l];
      end
    end
    pidx0 = pilot_order(ctx_cfg[cur_q.ctx].pilot_mask, t0_q);
    pidx1 = pilot_order(ctx_cfg[cur_q.ctx].pilot_mask, t1_q);
    alpha = 16'(32'(step_q) * 32'(recip(span_q)));
    present = (seg_count[cur_q.ctx][pidx0_q] > (SEG_W + 1)'(seg_q))
        && (seg_count[cur_q.ctx][pidx1_q] > (SEG_W + 1)'(seg_q));
    alloc_idx = '0;
    for (int i = NUM_SLOTS - 1; i >= 0; i--) begin
      if (slot_free_q[i]) begin
        alloc_idx = slot_idx_t'(i);
      end
    end
    slot_free_any = (slot_free_q != '0);
    skip_seg = !covered_q || !received_q;
    count_seg = (out_mask == '0);
    accept_seg = !count_seg && present && slot_free_any && prep_ready && job_in_ready;
  end

  function automatic sc_t min_sc(sc_t a, sc_t b);
    return (a < b) ? a : b;
  endfunction

  // Walk the segments of each data symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      cur_q          <= '0;
      cur_slot_num_q <= '0;
      seg_q          <= '0;
      layer_valid_q  <= '0;
      layer_user_q   <= '0;
      covered_q      <= 1'b0;
      received_q     <= 1'b0;
      num_re_q       <= '0;
      sc_first_q     <= '0;
      t0_q           <= '0;
      t1_q           <= '0;
      step_q         <= '0;
      span_q         <= '0;
      count_q        <= '0;
      pidx0_q        <= '0;
      pidx1_q        <= '0;
      alpha_q        <= '0;
      user_last_sc_q <= '0;
      lead_user_q    <= '0;
      leader_q       <= '0;
      lane_count_q   <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (symq_valid && is_live(symq_head.ctx, symq_head.epoch, ctx_dead, ctx_epoch)) begin
            cur_q          <= symq_head;
            cur_slot_num_q <= ctx_cfg[symq_head.ctx].slot;
            seg_q          <= '0;
            count_q        <= '0;
            state_q        <= ST_READ;
          end
        end
        ST_READ: begin
          if (!cur_live) begin
            state_q <= ST_IDLE;
          end else if ((SEG_W + 1)'(seg_q) >= ctx_cfg[cur_q.ctx].num_seg) begin
            state_q <= ST_END;
          end else begin
            state_q <= ST_EVAL;
          end
        end
        ST_EVAL: begin
          layer_valid_q <= seg_rd_entry.layer_valid;
          layer_user_q <= seg_rd_entry.layer_user;
          covered_q  <= (cur_q.sym >= seg_rd_entry.sym_first) && (cur_q.sym <= seg_rd_entry.sym_last);
          received_q <= (eval_sc_first < cur_q.num_sc);
          sc_first_q <= eval_sc_first;
          num_re_q <= NRE_W'(min_sc(eval_sc_count, cur_q.num_sc - eval_sc_first));
          t0_q <= eval_t0;
          t1_q <= eval_t1;
          step_q <= cur_q.sym - eval_t0;
          span_q <= eval_t1 - eval_t0;
          state_q <= cur_live ? ST_PREP : ST_IDLE;
        end
        ST_PREP: begin
          pidx0_q        <= pidx0;
          pidx1_q        <= pidx1;
          alpha_q        <= alpha;
          user_last_sc_q <= user_last_sc;
          lead_user_q    <= lead_user;
          leader_q       <= leader;
          lane_count_q   <= lane_count;
          if (!cur_live) begin
            state_q <= ST_IDLE;
          end else if (skip_seg) begin
            seg_q   <= seg_q + seg_t'(1);
            state_q <= ST_READ;
          end else begin
            state_q <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          if (!cur_live) begin
            state_q <= ST_IDLE;
          end else if (count_seg || accept_seg) begin
            if (count_seg) begin
              count_q[lead_user_q] <= count_q[lead_user_q] + (SAMPLE_W'(num_re_q) << ANT_SHIFT);
            end
            seg_q   <= seg_q + seg_t'(1);
            state_q <= ST_READ;
          end
        end
        ST_END: begin
          if (!cur_live) begin
            state_q <= ST_IDLE;
          end else if (job_in_ready) begin
            state_q <= ST_RECORD;
          end
        end
        ST_RECORD: begin
          if (!rec_busy_q) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign symq_pop = (state_q == ST_IDLE) && symq_valid;

  assign seg_rd_valid   = (state_q == ST_READ) && cur_live
      && ((SEG_W + 1)'(seg_q) < ctx_cfg[cur_q.ctx].num_seg);
  assign seg_rd_req.ctx = cur_q.ctx;
  assign seg_rd_req.seg = seg_q;

  // --------------------------------------------------------------------------
  // Segment slots
  // --------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      slot_out_mask[i] = slot_info_q[i].out_mask;
    end
  end

  always_comb begin
    new_info              = '0;
    new_info.ctx          = cur_q.ctx;
    new_info.epoch        = cur_q.epoch;
    new_info.slot_num     = cur_slot_num_q;
    new_info.sym          = cur_q.sym;
    new_info.out_mask     = out_mask;
    new_info.leader       = leader_q & out_mask;
    new_info.lane_count   = lane_count_q;
    new_info.layer_user   = layer_user_q;
    new_info.user_last_sc = user_last_sc_q;
  end

  // Allocate at the scheduler, fill at the interpolator, free at the packers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_q  <= '1;
      slot_ready_q <= '0;
      slot_info_q  <= '0;
    end else begin
      if (state_q == ST_CHECK && cur_live && accept_seg) begin
        slot_free_q[alloc_idx]  <= 1'b0;
        slot_ready_q[alloc_idx] <= 1'b0;
        slot_info_q[alloc_idx]  <= new_info;
      end
      if (interp_done) begin
        slot_ready_q[interp_slot] <= 1'b1;
      end
      if (pack_slot_free) begin
        slot_free_q[pack_slot_idx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (interp_done) begin
      slot_w_q[interp_slot]  <= interp_w;
      slot_wt_q[interp_slot] <= interp_info;
    end
  end

  // --------------------------------------------------------------------------
  // Weight store and time interpolation
  // --------------------------------------------------------------------------
  assign prep_push     = (state_q == ST_CHECK) && cur_live && accept_seg;
  assign prep_in.slot  = alloc_idx;
  assign prep_in.ctx   = cur_q.ctx;
  assign prep_in.pidx0 = pidx0_q;
  assign prep_in.pidx1 = pidx1_q;
  assign prep_in.seg   = seg_q;
  assign prep_in.alpha = alpha_q;

  tce_fifo #(
      .T    (prep_job_t),
      .DEPTH(4)
  ) u_prep_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (prep_push),
      .in_ready (prep_ready),
      .in_data  (prep_in),
      .out_valid(prep_valid),
      .out_ready(prep_pop),
      .out_data (prep_head),
      .count    (prep_count)
  );

  tce_eq_wstore #(
      .CFG(CFG)
  ) u_wstore (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_cfg     (ctx_cfg),
      .ctx_dead    (ctx_dead),
      .wt_rec_valid(wt_rec_valid),
      .wt_rec_ready(wt_rec_ready),
      .wt_rec      (wt_rec),
      .rd_valid    (wrd_valid),
      .rd_ready    (wrd_ready),
      .rd_ctx      (wrd_ctx),
      .rd_pidx     (wrd_pidx),
      .rd_seg      (wrd_seg),
      .rd_data     (wrd_data),
      .seg_count   (seg_count),
      .write_busy  (write_busy)
  );

  tce_eq_interp u_interp (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_valid (prep_valid),
      .job_ready (prep_pop),
      .job       (prep_head),
      .rd_valid  (wrd_valid),
      .rd_ready  (wrd_ready),
      .rd_ctx    (wrd_ctx),
      .rd_pidx   (wrd_pidx),
      .rd_seg    (wrd_seg),
      .rd_data   (wrd_data),
      .done_valid(interp_done),
      .done_slot (interp_slot),
      .done_w    (interp_w),
      .done_info (interp_info)
  );

  // --------------------------------------------------------------------------
  // Ring reads
  // --------------------------------------------------------------------------
  assign job_push = ((state_q == ST_CHECK) && cur_live && accept_seg)
      || ((state_q == ST_END) && cur_live && job_in_ready);

  always_comb begin
    job_in          = '0;
    job_in.is_end   = (state_q == ST_END);
    job_in.slot     = alloc_idx;
    job_in.ctx      = cur_q.ctx;
    job_in.epoch    = cur_q.epoch;
    job_in.rslot    = cur_q.rslot;
    job_in.sym      = cur_q.sym;
    job_in.sc_first = sc_first_q;
    job_in.num_re   = num_re_q;
  end

  tce_fifo #(
      .T    (read_job_t),
      .DEPTH(4)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (job_push),
      .in_ready (job_in_ready),
      .in_data  (job_in),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job_head),
      .count    (job_count)
  );

  tce_eq_issue u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_pop      (job_pop),
      .job          (job_head),
      .slot_ready   (slot_ready_q),
      .credit_return(pack_valid && pack_ready),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req       (rd_req),
      .tag_push     (tag_push),
      .tag          (tag_in)
  );

  tce_fifo #(
      .T    (re_tag_t),
      .DEPTH(CREDITS)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (tag_push),
      .in_ready (tag_in_ready),
      .in_data  (tag_in),
      .out_valid(tag_valid),
      .out_ready(tag_pop),
      .out_data (tag_head),
      .count    (tag_count)
  );

  tce_eq_mac #(
      .CFG(CFG)
  ) u_mac (
      .clk          (clk),
      .rst_n        (rst_n),
      .tag_valid    (tag_valid),
      .tag_pop      (tag_pop),
      .tag          (tag_head),
      .rd_rsp_valid (rd_rsp_valid),
      .rd_rsp_ready (rd_rsp_ready),
      .rd_rsp       (rd_rsp),
      .slot_w       (slot_w_q),
      .slot_wt      (slot_wt_q),
      .slot_out_mask(slot_out_mask),
      .end_valid    (end_valid),
      .end_tag      (end_tag),
      .res_valid    (res_valid),
      .res          (res),
      .sat_event    (sat_event)
  );

  tce_fifo #(
      .T    (re_result_t),
      .DEPTH(CREDITS)
  ) u_res_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (res_valid),
      .in_ready (res_in_ready),
      .in_data  (res),
      .out_valid(res_out_valid),
      .out_ready(res_out_ready),
      .out_data (res_head),
      .count    (res_count)
  );

  // Register the FIFO head ahead of the packers
  tce_skid #(
      .T(re_result_t)
  ) u_res_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (res_out_valid),
      .in_ready (res_out_ready),
      .in_data  (res_head),
      .out_valid(pack_valid),
      .out_ready(pack_ready),
      .out_data (pack_res)
  );

  // Release a data symbol's ring slot behind its last response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rslot_release <= '0;
    end else begin
      rslot_release <= '0;
      if (end_valid && is_live(end_tag.ctx, end_tag.epoch, ctx_dead, ctx_epoch)) begin
        rslot_release[end_tag.rslot] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Packers
  // --------------------------------------------------------------------------
  tce_eq_pack u_pack (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_flush       (ctx_flush),
      .ctx_dead        (ctx_dead),
      .ctx_epoch       (ctx_epoch),
      .res_valid       (pack_valid),
      .res_ready       (pack_ready),
      .res             (pack_res),
      .slot_info       (slot_info_q),
      .slot_wt         (slot_wt_q),
      .slot_free       (pack_slot_free),
      .slot_free_idx   (pack_slot_idx),
      .end_done        (end_done),
      .end_done_ctx    (end_done_ctx),
      .out_busy        (pack_busy),
      .m_axis_eq_tvalid(m_axis_eq_tvalid),
      .m_axis_eq_tready(m_axis_eq_tready),
      .m_axis_eq_tdata (m_axis_eq_tdata),
      .m_axis_eq_tkeep (m_axis_eq_tkeep),
      .m_axis_eq_tid   (m_axis_eq_tid),
      .m_axis_eq_tuser (m_axis_eq_tuser),
      .m_axis_eq_tlast (m_axis_eq_tlast)
  );

  // --------------------------------------------------------------------------
  // Count records
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_busy_q  <= 1'b0;
      rec_count_q <= '0;
      rec_user_q  <= '0;
      rec_ctx_q   <= '0;
      rec_slot_q  <= '0;
      rec_sym_q   <= '0;
    end else if (!rec_busy_q) begin
      if (state_q == ST_RECORD) begin
        rec_busy_q  <= (count_q != '0);
        rec_count_q <= count_q;
        rec_user_q  <= '0;
        rec_ctx_q   <= cur_q.ctx;
        rec_slot_q  <= cur_slot_num_q;
        rec_sym_q   <= cur_q.sym;
      end
    end else if (!rec_valid || rec_ready) begin
      rec_user_q <= rec_user_q + user_t'(1);
      if (rec_user_q == user_t'(MAX_USERS - 1)) begin
        rec_busy_q <= 1'b0;
      end
    end
  end

  assign rec_valid           = rec_busy_q && (rec_count_q[rec_user_q] != '0);
  assign rec_event.code      = REC_COUNT_ABORTED;
  assign rec_event.ctx       = rec_ctx_q;
  assign rec_event.slot      = rec_slot_q;
  assign rec_event.all_users = 1'b0;
  assign rec_event.user      = rec_user_q;
  assign rec_event.sym       = rec_sym_q;
  assign rec_event.count     = 32'(rec_count_q[rec_user_q]);

  // --------------------------------------------------------------------------
  // Busy
  // --------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = (!ctx_dead[c] && ((symcnt_q[c] != '0) || pack_busy[c])) || write_busy[c];
    end
  end

`ifndef SYNTHESIS
  // Assertions
  symq_never_full_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    symq_push |-> symq_in_ready && (32'(symq_count) < SYMQ_DEPTH));

  tag_fifo_has_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) tag_push |-> tag_in_ready);

  res_fifo_has_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> res_in_ready);

  segment_has_pilot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == ST_EVAL) && cur_live && (cur_q.sym >= seg_rd_entry.sym_first)
    && (cur_q.sym <= seg_rd_entry.sym_last) |-> (eval_pilots != '0));

  users_in_layer_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == ST_PREP) |-> (layer_valid_q[1] -> layer_valid_q[0]
      && layer_user_q[1] >= layer_user_q[0])
      && (layer_valid_q[2] -> layer_valid_q[1] && layer_user_q[2] >= layer_user_q[1])
      && (layer_valid_q[3] -> layer_valid_q[2] && layer_user_q[3] >= layer_user_q[2]));

  rec_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_event
  ));

  release_one_hot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rslot_release));

  prep_matches_slots_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(prep_count) <= NUM_SLOTS && 32'(job_count) <= 4);

  tags_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(tag_count) + 32'(res_count) <= CREDITS);
`endif

endmodule
