// Equalizer symbol queue and segment scheduler
module tce_eq_sched
  import tce_pkg::*;
  import tce_eq_pkg::*;
#(
    parameter tce_cfg_t CFG = tce_pkg::TCE_CFG
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  ctx_cfg_t    [  NUM_CTX-1:0]                              ctx_cfg,
    input  logic        [  NUM_CTX-1:0]                              ctx_dead,
    input  epoch_t      [  NUM_CTX-1:0]                              ctx_epoch,
    input  logic        [  NUM_CTX-1:0][     MAX_USERS-1:0]          user_abort,
    input  logic                                                     sym_event_valid,
    // Only data symbols of a loaded context are used, so the slot, pilot
    // index and slot end fields are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sym_event_t                                               sym_event,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                     symq_push,
    output sc_t                                                      symq_num_sc,
    output logic                                                     seg_rd_valid,
    output seg_rd_req_t                                              seg_rd_req,
    input  seg_entry_t                                               seg_rd_entry,
    input  logic        [  NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][SEG_W:0] seg_count,
    input  logic        [NUM_SLOTS-1:0]                              slot_free,
    output logic                                                     accept,
    output slot_idx_t                                                alloc_idx,
    output seg_info_t                                                new_info,
    input  logic                                                     prep_ready,
    output prep_job_t                                                prep_job,
    input  logic                                                     job_in_ready,
    output logic                                                     job_push,
    output read_job_t                                                job,
    input  logic                                                     rec_busy,
    output logic                                                     rec_start,
    output logic        [MAX_USERS-1:0][      SAMPLE_W-1:0]          rec_count,
    output ctx_t                                                     rec_ctx,
    output slot_t                                                    rec_slot,
    output sym_t                                                     rec_sym
);

  localparam int unsigned ANT_SHIFT = $clog2(CFG.num_antennas);
  localparam int unsigned GROUP_SHIFT = (CFG.num_antennas > GROUP_ANT) ? 1 : 0;
  localparam int unsigned SYMQ_COUNT_W = $clog2(SYMQ_DEPTH + 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,
    ST_EVAL,
    ST_PREP,
    ST_CHECK,
    ST_END,
    ST_RECORD
  } state_e;

  // Symbol queue
  logic                                           symq_in_ready;
  symq_t                                          symq_in;
  logic                                           symq_valid;
  logic                                           symq_pop;
  symq_t                                          symq_head;
  logic   [SYMQ_COUNT_W-1:0]                      symq_count;

  // Scheduler state
  state_e                                         state_q;
  symq_t                                          cur_q;
  slot_t                                          cur_slot_num_q;
  seg_t                                           seg_q;
  logic   [  MAX_LAYERS-1:0]                      layer_valid_q;
  user_t  [  MAX_LAYERS-1:0]                      layer_user_q;
  port_t  [  MAX_LAYERS-1:0]                      layer_port_q;
  logic   [  MAX_LAYERS-1:0][MAX_LAYERS-1:0][1:0] lane_sel;
  logic   [  MAX_LAYERS-1:0][MAX_LAYERS-1:0][1:0] lane_sel_q;
  logic                                           entries_consistent;
  logic                                           covered_q;
  logic                                           received_q;
  logic   [       NRE_W-1:0]                      num_re_q;
  sc_t                                            sc_first_q;
  sym_t                                           t0_q;
  sym_t                                           t1_q;
  sym_t                                           step_q;
  sym_t                                           span_q;
  logic                                           cur_live;
  logic   [   MAX_USERS-1:0][  SAMPLE_W-1:0]      count_q;

  // Evaluation of the entry in ST_EVAL
  sc_t                                            eval_sc_first;
  sc_t                                            eval_sc_count;
  logic   [            13:0]                      eval_pilots;
  logic                                           eval_has_below;
  logic                                           eval_has_above;
  sym_t                                           eval_below;
  sym_t                                           eval_above;
  sym_t                                           eval_first;
  sym_t                                           eval_last;
  sym_t                                           eval_t0;
  sym_t                                           eval_t1;

  // Decision in ST_PREP and ST_CHECK
  logic   [  MAX_LAYERS-1:0]                      out_mask;
  pidx_t                                          pidx0;
  pidx_t                                          pidx1;
  logic   [            15:0]                      alpha;
  logic                                           present;
  sc_t    [  MAX_LAYERS-1:0]                      user_last_sc;
  user_t                                          lead_user;
  pidx_t                                          pidx0_q;
  pidx_t                                          pidx1_q;
  logic   [            15:0]                      alpha_q;
  sc_t    [  MAX_LAYERS-1:0]                      user_last_sc_q;
  user_t                                          lead_user_q;
  logic   [  MAX_LAYERS-1:0]                      leader;
  logic   [  MAX_LAYERS-1:0][           2:0]      lane_count;
  logic   [  MAX_LAYERS-1:0]                      leader_q;
  logic   [  MAX_LAYERS-1:0][           2:0]      lane_count_q;
  logic                                           slot_free_any;
  logic                                           accept_seg;
  logic                                           skip_seg;
  logic                                           count_seg;

  function automatic logic is_live(ctx_t ctx, epoch_t epoch, logic [NUM_CTX-1:0] dead,
                                   epoch_t [NUM_CTX-1:0] current);
    return !dead[ctx] && (current[ctx] == epoch);
  endfunction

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

  assign cur_live = is_live(cur_q.ctx, cur_q.epoch, ctx_dead, ctx_epoch);
  assign symq_num_sc = symq_in.num_sc;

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
      leader[j]     = layer_valid_q[j] && (layer_port_q[j] == '0);
      lane_count[j] = '0;
      for (int l = 0; l < MAX_LAYERS; l++) begin
        if (layer_valid_q[l] && (layer_user_q[l] == layer_user_q[j])) begin
          lane_count[j] = lane_count[j] + 3'd1;
        end
      end
    end
    // Owner of the segment, the user that precedes the others
    lead_user = '0;
    for (int l = MAX_LAYERS - 1; l >= 0; l--) begin
      logic first;
      first = layer_valid_q[l];
      for (int m = 0; m < MAX_LAYERS; m++) begin
        if (layer_valid_q[m] && user_precedes(
                ctx_cfg[cur_q.ctx].users[layer_user_q[m]].prb_start,
                ctx_cfg[cur_q.ctx].users[layer_user_q[m]].prb_count,
                layer_user_q[m],
                ctx_cfg[cur_q.ctx].users[layer_user_q[l]].prb_start,
                ctx_cfg[cur_q.ctx].users[layer_user_q[l]].prb_count,
                layer_user_q[l]
            )) begin
          first = 1'b0;
        end
      end
      if (first) begin
        lead_user = layer_user_q[l];
      end
    end
    // Entry of each port of the user of entry j, in port order
    entries_consistent = 1'b1;
    for (int j = 0; j < MAX_LAYERS; j++) begin
      lane_sel[j] = '0;
      for (int e = 0; e < MAX_LAYERS; e++) begin
        if (layer_valid_q[e] && (layer_user_q[e] == layer_user_q[j])) begin
          lane_sel[j][layer_port_q[e]] = 2'(e);
        end
      end
      if (layer_valid_q[j] && (3'(layer_port_q[j]) >= lane_count[j])) begin
        entries_consistent = 1'b0;
      end
    end
    pidx0 = pilot_order(ctx_cfg[cur_q.ctx].pilot_mask, t0_q);
    pidx1 = pilot_order(ctx_cfg[cur_q.ctx].pilot_mask, t1_q);
    alpha = 16'(32'(step_q) * 32'(recip(span_q)));
    present = (seg_count[cur_q.ctx][pidx0_q] > (SEG_W + 1)'(seg_q))
        && (seg_count[cur_q.ctx][pidx1_q] > (SEG_W + 1)'(seg_q));
    alloc_idx = '0;
    for (int i = NUM_SLOTS - 1; i >= 0; i--) begin
      if (slot_free[i]) begin
        alloc_idx = slot_idx_t'(i);
      end
    end
    slot_free_any = (slot_free != '0);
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
      layer_port_q   <= '0;
      lane_sel_q     <= '0;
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
          layer_port_q <= seg_rd_entry.layer_port;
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
          lane_sel_q     <= lane_sel;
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
          if (!rec_busy) begin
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

  // Hand an accepted segment to the slots, the interpolator and the reads
  assign accept = (state_q == ST_CHECK) && cur_live && accept_seg;

  always_comb begin
    new_info              = '0;
    new_info.ctx          = cur_q.ctx;
    new_info.epoch        = cur_q.epoch;
    new_info.slot_num     = cur_slot_num_q;
    new_info.sym          = cur_q.sym;
    new_info.out_mask     = out_mask;
    new_info.leader       = leader_q & out_mask;
    new_info.lane_count   = lane_count_q;
    new_info.lane_sel     = lane_sel_q;
    new_info.owner        = lead_user_q;
    new_info.layer_user   = layer_user_q;
    new_info.user_last_sc = user_last_sc_q;
  end

  assign prep_job.slot = alloc_idx;
  assign prep_job.ctx = cur_q.ctx;
  assign prep_job.pidx0 = pidx0_q;
  assign prep_job.pidx1 = pidx1_q;
  assign prep_job.seg = seg_q;
  assign prep_job.alpha = alpha_q;

  assign job_push = accept || ((state_q == ST_END) && cur_live && job_in_ready);

  always_comb begin
    job          = '0;
    job.is_end   = (state_q == ST_END);
    job.slot     = alloc_idx;
    job.ctx      = cur_q.ctx;
    job.epoch    = cur_q.epoch;
    job.rslot    = cur_q.rslot;
    job.sym      = cur_q.sym;
    job.sc_first = sc_first_q;
    job.num_re   = num_re_q;
  end

  // Count records of the finished symbol
  // Drop the counts of a symbol whose context was flushed, because the flushed
  // count takes them
  assign rec_start = (state_q == ST_RECORD) && !rec_busy && cur_live;
  assign rec_count = count_q;
  assign rec_ctx   = cur_q.ctx;
  assign rec_slot  = cur_slot_num_q;
  assign rec_sym   = cur_q.sym;

`ifndef SYNTHESIS
  // Assertions
  symq_never_full_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    symq_push |-> symq_in_ready && (32'(symq_count) < SYMQ_DEPTH));

  segment_has_pilot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == ST_EVAL) && cur_live && (cur_q.sym >= seg_rd_entry.sym_first)
    && (cur_q.sym <= seg_rd_entry.sym_last) |-> (eval_pilots != '0));

  ports_of_a_user_complete_a :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == ST_PREP) |-> entries_consistent);

  accept_into_free_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> slot_free[alloc_idx]);
`endif

endmodule
