// Segment weight solver
module tce_solve
  import tce_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic       [NUM_CTX-1:0] ctx_flush,
    input  logic                     seg_rec_valid,
    output logic                     seg_rec_ready,
    input  seg_rec_t                 seg_rec,
    output logic                     wt_rec_valid,
    input  logic                     wt_rec_ready,
    output wt_rec_t                  wt_rec,
    input  ctx_cfg_t   [NUM_CTX-1:0] ctx_cfg,
    output logic                     rec_valid,
    input  logic                     rec_ready,
    output rec_event_t               rec_event,
    output logic                     sat_event,
    output logic       [NUM_CTX-1:0] busy
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned NUM_SLOTS = 2;
  localparam int unsigned LAYER_W = $clog2(MAX_LAYERS);
  localparam int unsigned LCOUNT_W = LAYER_W + 1;
  localparam int unsigned REC_DEPTH = 4;
  localparam int unsigned RECIP_W = 19;
  localparam int unsigned WEXP_W = 12;
  localparam int unsigned MAX_SHIFT = 40;
  localparam int unsigned MAX_LEFT = 20;
  localparam int unsigned SHIFT_W = 7;

  typedef logic [LAYER_W-1:0] layer_t;
  typedef logic [LCOUNT_W-1:0] lcount_t;
  typedef logic signed [EXP_W-1:0] exp7_t;

  // Segment slot contents (everything of seg_rec except the covariance)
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
    phase_t [MAX_LAYERS-1:0]               phase_step;
    logic [MAX_LAYERS-1:0]                 layer_fault;
    logic                                  last;
    logic [MAX_LAYERS-1:0]                 mmse;
  } slot_rec_t;

  // Per-layer result of the pivot pipeline
  typedef struct packed {
    logic [RECIP_W-1:0]       recip;
    logic signed [WEXP_W-1:0] layer_exp;
    logic signed [WEXP_W-1:0] want_exp;
    logic                     has_weight;
    mant_t                    nv_mant;
    bfp_exp_t                 nv_exp;
    logic                     fallback;
  } layer_res_t;


  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  // Round half up by n bits, or shift left for n <= 0, then limit to 16 bits
  function automatic logic signed [16:0] round_sat16(input logic signed [35:0] value,
                                                     input int signed n);
    logic signed [63:0] wide;
    logic signed [63:0] result;
    logic               over;
    wide = 64'(value);
    if (n > 0) begin
      result = (wide + (64'sd1 <<< (n - 1))) >>> n;
    end else begin
      result = wide <<< (-n);
    end
    over = (result > 64'sd32767) || (result < -64'sd32768);
    if (result > 64'sd32767) result = 64'sd32767;
    if (result < -64'sd32768) result = -64'sd32768;
    return {over, result[15:0]};
  endfunction

  // Limit a weight shift to the range of the rounding stage
  function automatic int signed limit_shift(input int signed shift);
    if (shift > int'(MAX_SHIFT)) return int'(MAX_SHIFT);
    if (shift < -int'(MAX_LEFT)) return -int'(MAX_LEFT);
    return shift;
  endfunction

  // --------------------------------------------------------------------------
  // Segment slots
  // --------------------------------------------------------------------------
  slot_rec_t                                  slot_q            [NUM_SLOTS];
  logic       [NUM_SLOTS-1:0]                 slot_valid_q;
  logic       [NUM_SLOTS-1:0]                 slot_drop_q;
  logic       [NUM_SLOTS-1:0]                 slot_issue_done_q;
  lcount_t                                    slot_issued_q     [NUM_SLOTS];
  lcount_t                                    slot_done_q       [NUM_SLOTS];
  layer_res_t [NUM_SLOTS-1:0][MAX_LAYERS-1:0] slot_res_q;

  logic                                       alloc_ptr_q;
  logic                                       issue_ptr_q;
  logic                                       apply_ptr_q;

  logic                                       accept;
  slot_rec_t                                  incoming;

  // The covariance fields are not read because the IRC path is not built.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       unused_cov;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_cov = ^{seg_rec.cov, seg_rec.cov_exp};

  assign seg_rec_ready = !slot_valid_q[alloc_ptr_q];
  assign accept = seg_rec_valid && seg_rec_ready;

  // Pick the mode of every layer from its user
  always_comb begin
    incoming.ctx         = seg_rec.ctx;
    incoming.pidx        = seg_rec.pidx;
    incoming.sym         = seg_rec.sym;
    incoming.seg         = seg_rec.seg;
    incoming.entry       = seg_rec.entry;
    incoming.h_mean      = seg_rec.h_mean;
    incoming.h_exp       = seg_rec.h_exp;
    incoming.noise_mant  = seg_rec.noise_mant;
    incoming.noise_exp   = seg_rec.noise_exp;
    incoming.phase_step  = seg_rec.phase_step;
    incoming.layer_fault = seg_rec.layer_fault;
    incoming.last        = seg_rec.last;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      incoming.mmse[l] = ctx_cfg[seg_rec.ctx].users[seg_rec.entry.layer_user[l]].rx_mode != RX_MRC;
    end
  end

  // --------------------------------------------------------------------------
  // Layer issue
  // --------------------------------------------------------------------------
  logic   issue_fire;
  layer_t issue_layer;
  logic   issue_slot;

  assign issue_slot = issue_ptr_q;
  assign issue_layer = layer_t'(slot_issued_q[issue_ptr_q]);
  assign issue_fire  = slot_valid_q[issue_ptr_q] && !slot_issue_done_q[issue_ptr_q]
                    && !slot_drop_q[issue_ptr_q];

  // --------------------------------------------------------------------------
  // Pivot pipeline
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic   slot;
    layer_t layer;
    logic   used;
  } pipe_tag_t;

  pipe_tag_t  issue_tag;
  logic       result_valid;
  pipe_tag_t  result_tag;
  layer_res_t result_res;
  logic       result_lim;

  assign issue_tag.slot  = issue_slot;
  assign issue_tag.layer = issue_layer;
  assign issue_tag.used  = slot_q[issue_slot].entry.layer_valid[issue_layer];

  tce_solve_pivot #(
      .CFG  (CFG),
      .tag_t(pipe_tag_t)
  ) u_pivot (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (issue_fire),
      .in_tag        (issue_tag),
      .in_h          (slot_q[issue_slot].h_mean[issue_layer]),
      .in_mmse       (slot_q[issue_slot].mmse[issue_layer]),
      .in_h_exp      (slot_q[issue_slot].h_exp),
      .in_noise_mant (slot_q[issue_slot].noise_mant),
      .in_noise_exp  (slot_q[issue_slot].noise_exp),
      .out_valid     (result_valid),
      .out_tag       (result_tag),
      .out_recip     (result_res.recip),
      .out_layer_exp (result_res.layer_exp),
      .out_want_exp  (result_res.want_exp),
      .out_has_weight(result_res.has_weight),
      .out_nv_mant   (result_res.nv_mant),
      .out_nv_exp    (result_res.nv_exp),
      .out_fallback  (result_res.fallback),
      .out_limited   (result_lim)
  );

  // Layers of a slot still in the pipeline
  logic [NUM_SLOTS-1:0] slot_in_flight;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_in_flight[s] = slot_issued_q[s] != slot_done_q[s];
    end
  end

  // --------------------------------------------------------------------------
  // Weight application
  // --------------------------------------------------------------------------
  logic                         apply_ready;
  logic                         apply_start;
  logic                         apply_active_q;
  layer_t                       apply_layer_q;
  logic                         apply_slot_q;
  logic                         apply_stage_q;
  layer_t                       apply_stage_layer_q;
  logic                         apply_stage_last_q;
  logic signed [    WEXP_W-1:0] seg_exp_q;
  logic        [MAX_LAYERS-1:0] apply_fallback;
  logic                         rec_in_ready;
  logic                         out_valid_q;
  logic                         out_drop_q;
  wt_rec_t                      out_q;
  logic                         out_free;
  logic                         apply_sat_q;

  // Segment exponent and fallback set of the slot at the head
  logic signed [    WEXP_W-1:0] head_exp;
  logic                         head_exp_lim;

  always_comb begin
    logic found;
    int signed best;
    found = 1'b0;
    best  = 0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      apply_fallback[l] = slot_res_q[apply_ptr_q][l].fallback
                        && slot_q[apply_ptr_q].entry.layer_valid[l];
      if (slot_q[apply_ptr_q].entry.layer_valid[l] && slot_res_q[apply_ptr_q][l].has_weight) begin
        if (!found || int'(slot_res_q[apply_ptr_q][l].want_exp) > best) begin
          best = int'(slot_res_q[apply_ptr_q][l].want_exp);
        end
        found = 1'b1;
      end
    end
    head_exp_lim = 1'b0;
    if (best > 63) begin
      best = 63;
      head_exp_lim = 1'b1;
    end else if (best < -64) begin
      best = -64;
      head_exp_lim = 1'b1;
    end
    head_exp = WEXP_W'(best);
  end

  assign out_free = !out_valid_q;
  assign apply_ready = slot_valid_q[apply_ptr_q]
                    && (slot_done_q[apply_ptr_q] == lcount_t'(MAX_LAYERS))
                    && !apply_active_q && !apply_stage_q && out_free;
  assign apply_start = apply_ready && !slot_drop_q[apply_ptr_q]
                    && ((apply_fallback == '0) || rec_in_ready);

  // Walk the layers of the head slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_active_q      <= 1'b0;
      apply_layer_q       <= '0;
      apply_slot_q        <= 1'b0;
      apply_stage_q       <= 1'b0;
      apply_stage_layer_q <= '0;
      apply_stage_last_q  <= 1'b0;
    end else begin
      apply_stage_q       <= apply_active_q;
      apply_stage_layer_q <= apply_layer_q;
      apply_stage_last_q  <= apply_active_q && (apply_layer_q == layer_t'(MAX_LAYERS - 1));
      if (apply_start) begin
        apply_active_q <= 1'b1;
        apply_layer_q  <= '0;
        apply_slot_q   <= apply_ptr_q;
      end else if (apply_active_q) begin
        apply_layer_q <= apply_layer_q + layer_t'(1);
        if (apply_layer_q == layer_t'(MAX_LAYERS - 1)) begin
          apply_active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apply_start) begin
      seg_exp_q <= head_exp;
    end
  end

  // Conjugate channel times the layer reciprocal
  logic signed [       35:0] apply_re_q    [MAX_ANT];
  logic signed [       35:0] apply_im_q    [MAX_ANT];
  logic signed [SHIFT_W-1:0] apply_shift_q;
  logic                      apply_used_q;

  always_ff @(posedge clk) begin
    cplx16_t               h;
    logic    [RECIP_W-1:0] recip;
    recip = slot_res_q[apply_slot_q][apply_layer_q].recip;
    for (int a = 0; a < MAX_ANT; a++) begin
      h = slot_q[apply_slot_q].h_mean[apply_layer_q][a];
      if (a < NUM_ANT) begin
        apply_re_q[a] <= 36'($signed(h.re)) * $signed({17'd0, recip});
        apply_im_q[a] <= -(36'($signed(h.im)) * $signed({17'd0, recip}));
      end else begin
        apply_re_q[a] <= '0;
        apply_im_q[a] <= '0;
      end
    end
    apply_shift_q <= SHIFT_W'(limit_shift(
        int'(seg_exp_q) - int'(slot_res_q[apply_slot_q][apply_layer_q].layer_exp)
    ));
    apply_used_q <= slot_q[apply_slot_q].entry.layer_valid[apply_layer_q];
  end

  // Output register
  logic out_take;
  logic flush_out;

  assign out_take  = out_valid_q && wt_rec_ready;
  assign flush_out = out_valid_q && ctx_flush[out_q.ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_drop_q  <= 1'b0;
    end else begin
      if (out_take || flush_out) begin
        out_valid_q <= 1'b0;
      end
      if (apply_start) begin
        out_drop_q <= ctx_flush[slot_q[apply_ptr_q].ctx];
      end else if (ctx_flush[out_q.ctx] && (apply_active_q || apply_stage_q)) begin
        out_drop_q <= 1'b1;
      end
      if (apply_stage_last_q && !out_drop_q && !ctx_flush[out_q.ctx]) begin
        out_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    apply_sat_q <= 1'b0;
    if (apply_start) begin
      out_q.ctx         <= slot_q[apply_ptr_q].ctx;
      out_q.pidx        <= slot_q[apply_ptr_q].pidx;
      out_q.sym         <= slot_q[apply_ptr_q].sym;
      out_q.seg         <= slot_q[apply_ptr_q].seg;
      out_q.entry       <= slot_q[apply_ptr_q].entry;
      out_q.w_exp       <= exp7_t'(head_exp);
      out_q.phase_step  <= slot_q[apply_ptr_q].phase_step;
      out_q.layer_fault <= slot_q[apply_ptr_q].layer_fault;
      out_q.fallback    <= apply_fallback != '0;
      out_q.last        <= slot_q[apply_ptr_q].last;
      for (int l = 0; l < MAX_LAYERS; l++) begin
        if (slot_q[apply_ptr_q].entry.layer_valid[l]) begin
          out_q.nv_mant[l] <= slot_res_q[apply_ptr_q][l].nv_mant;
          out_q.nv_exp[l]  <= slot_res_q[apply_ptr_q][l].nv_exp;
        end else begin
          out_q.nv_mant[l] <= '0;
          out_q.nv_exp[l]  <= '0;
        end
      end
    end
    if (apply_stage_q) begin
      for (int a = 0; a < MAX_ANT; a++) begin
        logic signed [16:0] re;
        logic signed [16:0] im;
        re = round_sat16(apply_re_q[a], int'(apply_shift_q));
        im = round_sat16(apply_im_q[a], int'(apply_shift_q));
        if (apply_used_q) begin
          out_q.w[apply_stage_layer_q][a].re <= re[15:0];
          out_q.w[apply_stage_layer_q][a].im <= im[15:0];
          if (re[16] || im[16]) apply_sat_q <= 1'b1;
        end else begin
          out_q.w[apply_stage_layer_q][a] <= '0;
        end
      end
    end
  end

  assign wt_rec_valid = out_valid_q;
  assign wt_rec       = out_q;

  // --------------------------------------------------------------------------
  // Fallback records
  // --------------------------------------------------------------------------
  rec_event_t fallback_event;

  always_comb begin
    logic [2:0] count;
    logic       found;
    fallback_event = '0;
    fallback_event.code = REC_FALLBACK;
    fallback_event.ctx = slot_q[apply_ptr_q].ctx;
    fallback_event.slot = ctx_cfg[slot_q[apply_ptr_q].ctx].slot;
    fallback_event.sym = slot_q[apply_ptr_q].sym;
    count = '0;
    found = 1'b0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      if (apply_fallback[l]) begin
        count = count + 3'd1;
        if (!found) fallback_event.user = slot_q[apply_ptr_q].entry.layer_user[l];
        found = 1'b1;
      end
    end
    fallback_event.count = 32'(count);
  end

  logic [$clog2(REC_DEPTH+1)-1:0] rec_count;

  tce_fifo #(
      .T    (rec_event_t),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (apply_start && (apply_fallback != '0)),
      .in_ready (rec_in_ready),
      .in_data  (fallback_event),
      .out_valid(rec_valid),
      .out_ready(rec_ready),
      .out_data (rec_event),
      .count    (rec_count)
  );

  // --------------------------------------------------------------------------
  // Slot bookkeeping
  // --------------------------------------------------------------------------
  logic head_release;

  // Release the head after its last layer is read, or once a dropped head
  // has drained from the pipeline
  assign head_release = (apply_active_q && (apply_layer_q == layer_t'(MAX_LAYERS - 1)))
                     || (!apply_active_q && slot_valid_q[apply_ptr_q] && slot_drop_q[apply_ptr_q]
                         && slot_issue_done_q[apply_ptr_q] && !slot_in_flight[apply_ptr_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_drop_q <= '0;
      slot_issue_done_q <= '0;
      alloc_ptr_q <= 1'b0;
      issue_ptr_q <= 1'b0;
      apply_ptr_q <= 1'b0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_issued_q[s] <= '0;
        slot_done_q[s]   <= '0;
      end
    end else begin
      // Allocate
      if (accept) begin
        slot_valid_q[alloc_ptr_q]      <= 1'b1;
        slot_drop_q[alloc_ptr_q]       <= ctx_flush[seg_rec.ctx];
        slot_issue_done_q[alloc_ptr_q] <= 1'b0;
        slot_issued_q[alloc_ptr_q]     <= '0;
        slot_done_q[alloc_ptr_q]       <= '0;
        alloc_ptr_q                    <= !alloc_ptr_q;
      end

      // Issue layers, or skip a dropped slot
      if (issue_fire) begin
        slot_issued_q[issue_ptr_q] <= slot_issued_q[issue_ptr_q] + lcount_t'(1);
        if (issue_layer == layer_t'(MAX_LAYERS - 1)) begin
          slot_issue_done_q[issue_ptr_q] <= 1'b1;
          issue_ptr_q <= !issue_ptr_q;
        end
      end else if (slot_valid_q[issue_ptr_q] && !slot_issue_done_q[issue_ptr_q]
                   && slot_drop_q[issue_ptr_q]) begin
        slot_issue_done_q[issue_ptr_q] <= 1'b1;
        issue_ptr_q <= !issue_ptr_q;
      end

      // Collect results
      if (result_valid) begin
        slot_done_q[result_tag.slot] <= slot_done_q[result_tag.slot] + lcount_t'(1);
      end

      // Drop on flush
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot_valid_q[s] && ctx_flush[slot_q[s].ctx]) begin
          slot_drop_q[s] <= 1'b1;
        end
      end

      // Release the head
      if (head_release) begin
        slot_valid_q[apply_ptr_q] <= 1'b0;
        slot_drop_q[apply_ptr_q]  <= 1'b0;
        apply_ptr_q               <= !apply_ptr_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      slot_q[alloc_ptr_q] <= incoming;
    end
    if (result_valid) begin
      slot_res_q[result_tag.slot][result_tag.layer] <= result_res;
    end
  end

  // --------------------------------------------------------------------------
  // Saturation and busy
  // --------------------------------------------------------------------------
  logic result_sat;

  assign result_sat = result_valid && result_tag.used && result_lim;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_event <= 1'b0;
    end else begin
      sat_event <= result_sat || apply_sat_q || (apply_start && head_exp_lim);
    end
  end

  logic [NUM_CTX-1:0] sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        sent_q[c] <= out_take && (out_q.ctx == ctx_t'(c));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = sent_q[c] || (out_valid_q && out_q.ctx == ctx_t'(c))
             || ((apply_active_q || apply_stage_q) && out_q.ctx == ctx_t'(c));
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot_valid_q[s] && slot_q[s].ctx == ctx_t'(c)) busy[c] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  seg_rec_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_rec_valid && !seg_rec_ready |=> seg_rec_valid);

  wt_rec_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    wt_rec_valid && !wt_rec_ready && !ctx_flush[wt_rec.ctx]
    |=> wt_rec_valid && $stable(
      wt_rec
  ));

  no_output_after_flush_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_flush[wt_rec.ctx] && wt_rec_valid |=> !wt_rec_valid);

  result_count_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_done_q[0] <= slot_issued_q[0] && slot_done_q[1] <= slot_issued_q[1]);

  result_to_live_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid |-> slot_valid_q[result_tag.slot]);

  apply_needs_output_a :
  assert property (@(posedge clk) disable iff (!rst_n) apply_start |-> !out_valid_q);

  rec_queue_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rec_count) <= REC_DEPTH);
`endif

endmodule
