// Segment weight solver
module tce_solve
  import tce_pkg::*;
  import tce_solve_pkg::*;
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

  localparam int unsigned NUM_LANES = lane_count(CFG.num_antennas);
  localparam int unsigned LANE_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1;
  localparam int unsigned REC_DEPTH = 4;
  localparam int unsigned LCOUNT_W = $clog2(MAX_LAYERS + 1);
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(NUM_LANES - 1);

  typedef logic [LANE_W-1:0] lane_t;

  // Tags copied from the segment record to the weight record
  typedef struct packed {
    ctx_t                    ctx;
    pidx_t                   pidx;
    sym_t                    sym;
    seg_t                    seg;
    seg_entry_t              entry;
    phase_t [MAX_LAYERS-1:0] phase_step;
    logic [MAX_LAYERS-1:0]   layer_fault;
    logic                    last;
  } lane_tag_t;

  // --------------------------------------------------------------------------
  // Segment mode from the users of the valid layers
  // --------------------------------------------------------------------------
  rx_mode_e seg_mode;

  always_comb begin
    logic irc_any;
    logic mmse_any;
    irc_any  = 1'b0;
    mmse_any = 1'b0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      if (seg_rec.entry.layer_valid[l]) begin
        unique case (ctx_cfg[seg_rec.ctx].users[seg_rec.entry.layer_user[l]].rx_mode)
          RX_MMSE_IRC: begin
            irc_any  = 1'b1;
            mmse_any = 1'b1;
          end
          RX_MMSE: mmse_any = 1'b1;
          default: ;
        endcase
      end
    end
    if (irc_any && CFG.en_irc) seg_mode = RX_MMSE_IRC;
    else if (mmse_any) seg_mode = RX_MMSE;
    else seg_mode = RX_MRC;
  end

  // --------------------------------------------------------------------------
  // Dispatch to the lanes in turn
  // --------------------------------------------------------------------------
  logic      [NUM_LANES-1:0] lane_busy_q;
  logic      [NUM_LANES-1:0] lane_drop_q;
  lane_tag_t                 lane_tag_q  [NUM_LANES];
  lane_t                     disp_q;
  lane_t                     coll_q;
  logic                      alive_q;
  logic                      accept;

  assign seg_rec_ready = alive_q && !lane_busy_q[disp_q];
  assign accept = seg_rec_valid && seg_rec_ready;

  logic      [ NUM_LANES-1:0] lane_done;
  cand_res_t                  lane_res     [NUM_LANES];
  logic      [MAX_LAYERS-1:0] lane_fallback[NUM_LANES];

  for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane
    tce_solve_lane #(
        .CFG  (CFG),
        .res_t(cand_res_t)
    ) u_lane (
        .clk        (clk),
        .rst_n      (rst_n),
        .start      (accept && disp_q == lane_t'(k)),
        .cancel     (lane_drop_q[k]),
        .h_mean     (seg_rec.h_mean),
        .h_exp      (seg_rec.h_exp),
        .noise_mant (seg_rec.noise_mant),
        .noise_exp  (seg_rec.noise_exp),
        .cov        (seg_rec.cov),
        .cov_exp    (seg_rec.cov_exp),
        .layer_valid(seg_rec.entry.layer_valid),
        .mode       (seg_mode),
        .done       (lane_done[k]),
        .res        (lane_res[k]),
        .fallback   (lane_fallback[k])
    );
  end

  // In a build without the covariance path these fields are not read
  if (!CFG.en_irc) begin : g_no_cov
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_cov;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_cov = ^{seg_rec.cov, seg_rec.cov_exp};
  end

  // --------------------------------------------------------------------------
  // Collection in order
  // --------------------------------------------------------------------------
  logic                       out_valid_q;
  wt_rec_t                    out_q;
  logic                       out_take;
  logic                       head_ready;
  logic                       head_drop;
  logic                       head_emit;
  logic                       rec_in_ready;
  lane_tag_t                  head_tag;
  cand_res_t                  head_res;
  logic      [MAX_LAYERS-1:0] head_fallback;

  assign out_take = out_valid_q && wt_rec_ready;
  assign head_tag = lane_tag_q[coll_q];
  assign head_res = lane_res[coll_q];

  // The lane has already turned fail and dead into the fallback flags
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_head;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_head = ^{head_res.fail, head_res.dead};
  assign head_fallback = lane_fallback[coll_q];
  assign head_ready = lane_busy_q[coll_q] && lane_done[coll_q];
  assign head_drop = head_ready && lane_drop_q[coll_q];
  assign head_emit = head_ready && !lane_drop_q[coll_q] && !ctx_flush[head_tag.ctx]
                  && (!out_valid_q || out_take)
                  && (head_fallback == '0 || rec_in_ready);

  // Build the fallback event
  rec_event_t fallback_event;

  always_comb begin
    logic [LCOUNT_W-1:0] count;
    logic                found;
    fallback_event = '0;
    fallback_event.code = REC_FALLBACK;
    fallback_event.ctx = head_tag.ctx;
    fallback_event.slot = ctx_cfg[head_tag.ctx].slot;
    fallback_event.sym = head_tag.sym;
    count = '0;
    found = 1'b0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      if (head_fallback[l]) begin
        count = count + LCOUNT_W'(1);
        if (!found) fallback_event.user = head_tag.entry.layer_user[l];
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
      .in_valid (head_emit && head_fallback != '0),
      .in_ready (rec_in_ready),
      .in_data  (fallback_event),
      .out_valid(rec_valid),
      .out_ready(rec_ready),
      .out_data (rec_event),
      .count    (rec_count)
  );

  // --------------------------------------------------------------------------
  // Lane bookkeeping
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
      lane_busy_q <= '0;
      lane_drop_q <= '0;
      disp_q <= '0;
      coll_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;

      // Drop held segments on a flush
      for (int k = 0; k < NUM_LANES; k++) begin
        if (lane_busy_q[k] && ctx_flush[lane_tag_q[k].ctx]) lane_drop_q[k] <= 1'b1;
      end

      // Start a lane
      if (accept) begin
        lane_busy_q[disp_q] <= 1'b1;
        lane_drop_q[disp_q] <= ctx_flush[seg_rec.ctx];
        disp_q <= (disp_q == LAST_LANE) ? '0 : disp_q + lane_t'(1);
      end

      // Release the head lane
      if (head_drop || head_emit) begin
        lane_busy_q[coll_q] <= 1'b0;
        lane_drop_q[coll_q] <= 1'b0;
        coll_q <= (coll_q == LAST_LANE) ? '0 : coll_q + lane_t'(1);
      end

      // Output register
      if (head_emit) begin
        out_valid_q <= 1'b1;
      end else if (out_take || (out_valid_q && ctx_flush[out_q.ctx])) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      lane_tag_q[disp_q] <= '{
          ctx: seg_rec.ctx,
          pidx: seg_rec.pidx,
          sym: seg_rec.sym,
          seg: seg_rec.seg,
          entry: seg_rec.entry,
          phase_step: seg_rec.phase_step,
          layer_fault: seg_rec.layer_fault,
          last: seg_rec.last
      };
    end
    if (head_emit) begin
      out_q.ctx         <= head_tag.ctx;
      out_q.pidx        <= head_tag.pidx;
      out_q.sym         <= head_tag.sym;
      out_q.seg         <= head_tag.seg;
      out_q.entry       <= head_tag.entry;
      out_q.w           <= head_res.w;
      out_q.w_exp       <= head_res.w_exp;
      out_q.nv_mant     <= head_res.nv_mant;
      out_q.nv_exp      <= head_res.nv_exp;
      out_q.phase_step  <= head_tag.phase_step;
      out_q.layer_fault <= head_tag.layer_fault;
      out_q.fallback    <= head_fallback != '0;
      out_q.last        <= head_tag.last;
    end
  end

  assign wt_rec_valid = out_valid_q;
  assign wt_rec = out_q;

  // --------------------------------------------------------------------------
  // Saturation and busy
  // --------------------------------------------------------------------------
  logic [NUM_CTX-1:0] sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_event <= 1'b0;
      sent_q <= '0;
    end else begin
      sat_event <= head_emit && head_res.sat;
      for (int c = 0; c < NUM_CTX; c++) begin
        sent_q[c] <= out_take && (out_q.ctx == ctx_t'(c));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = sent_q[c] || (out_valid_q && out_q.ctx == ctx_t'(c));
      for (int k = 0; k < NUM_LANES; k++) begin
        if (lane_busy_q[k] && lane_tag_q[k].ctx == ctx_t'(c)) busy[c] = 1'b1;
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

  collect_from_busy_lane_a :
  assert property (@(posedge clk) disable iff (!rst_n) head_emit |-> lane_busy_q[coll_q]);

  dispatch_to_free_lane_a :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !lane_busy_q[disp_q]);

  rec_queue_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rec_count) <= REC_DEPTH);
`endif

endmodule
