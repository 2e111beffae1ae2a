// Frequency interpolation and estimator choice
module tce_finterp
  import tce_pkg::*;
#(
    parameter tce_cfg_t CFG          = TCE_CFG,
    parameter bit       DFT_SUPPORT  = 1'b0,
    parameter bit       MEAS_SUPPORT = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input ctx_cfg_t [NUM_CTX-1:0] ctx_cfg,
    input logic     [NUM_CTX-1:0] ctx_flush,

    input  logic    ls_est_valid,
    output logic    ls_est_ready,
    input  ls_est_t ls_est,

    output logic      chan_est_valid,
    input  logic      chan_est_ready,
    output chan_est_t chan_est,

    input  est_meas_tab_t   est_meas,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the selection and bank fields are used here
    input  tce_ctrl_t       ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    output est_choice_tab_t est_choice,
    output bank_status_t    bank_status,

    output logic     bank_req_valid,
    input  logic     bank_req_ready,
    output dma_req_t bank_req,

    input  logic        bank_rsp_valid,
    output logic        bank_rsp_ready,
    input  dma_rd_rsp_t bank_rsp,

    output logic       rec_valid,
    input  logic       rec_ready,
    output rec_event_t rec_event,

    output logic               sat_event,
    output logic [NUM_CTX-1:0] busy
);

  localparam int unsigned PENDING_W = USER_W + PIDX_W + 1;

  est_policy_e                              policy;
  /* verilator lint_off UNUSEDSIGNAL */
  // The reason and class fields are for the reports
  est_choice_t                              choice;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     adaptive;
  logic                                     choice_wait;
  logic                                     average;
  logic                                     lmmse;
  logic                                     avg_ready;
  logic                                     lmmse_ready;
  logic                                     avg_out_valid;
  logic                                     avg_out_ready;
  ls_est_t                                  avg_out;
  logic                                     point_valid;
  logic                                     point_ready;
  ls_est_t                                  point;
  logic        [        1:0]                slice_valid_q;
  ls_est_t     [        1:0]                slice_q;
  logic        [NUM_CTX-1:0]                slice_busy;
  logic                                     head_live;
  logic                                     tail_live;
  logic                                     in_live;
  logic                                     lin_valid;
  logic                                     lin_ready;
  chan_est_t                                lin_est;
  logic                                     lin_sat;
  logic                                     lmmse_valid;
  logic                                     lmmse_out_ready;
  chan_est_t                                lmmse_est;
  logic                                     lmmse_sat;
  logic                                     lmmse_idle;
  logic                                     lmmse_pick;
  ctx_t                                     lmmse_pick_ctx;
  logic                                     lmmse_lower;
  logic                                     stream_done;
  ctx_t                                     stream_done_ctx;
  logic        [NUM_CTX-1:0]                clear;
  logic        [NUM_CTX-1:0]                avg_busy;
  logic        [NUM_CTX-1:0]                lin_busy;
  logic        [NUM_CTX-1:0]                lmmse_busy;
  logic        [NUM_CTX-1:0][PENDING_W-1:0] pending_q;

  // Choose the estimator of every user and pilot symbol
  tce_finterp_select #(
      .CFG        (CFG),
      .DFT_SUPPORT(DFT_SUPPORT)
  ) u_select (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_cfg       (ctx_cfg),
      .ctx_flush     (ctx_flush),
      .est_meas      (MEAS_SUPPORT ? est_meas : '0),
      .est_default   (ctrl.est_default),
      .est_bias      (ctrl.est_bias),
      .est_lmmse_gain(ctrl.est_lmmse_gain),
      .fsmooth_window(ctrl.fsmooth_window),
      .banks_loaded  (bank_status.loaded),
      .est_choice    (est_choice),
      .lmmse_pick    (lmmse_pick),
      .lmmse_pick_ctx(lmmse_pick_ctx),
      .clear         (clear)
  );

  // Hold an adaptive or LMMSE stream until its choice exists
  assign policy = ctx_cfg[ls_est.ctx].users[ls_est.user].est_policy;
  assign choice = est_choice[ls_est.ctx][ls_est.user][ls_est.pidx];
  // Without measurements an adaptive or LMMSE user is estimated linearly
  assign adaptive = MEAS_SUPPORT && ((policy == EST_ADAPTIVE) || (policy == EST_LMMSE));
  assign choice_wait = adaptive && !choice.valid;
  assign average = (policy == EST_AVERAGING) || (adaptive && (choice.est == EST_AVERAGING));
  assign lmmse = CFG.en_lmmse && adaptive && (choice.est == EST_LMMSE);
  assign ls_est_ready = !choice_wait && (lmmse ? lmmse_ready : avg_ready);

  // Averaging and linear streams
  tce_finterp_avg u_avg (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctx_flush (ctx_flush),
      .in_valid  (ls_est_valid && !choice_wait && !lmmse),
      .in_ready  (avg_ready),
      .in_item   (ls_est),
      .in_average(average),
      .out_valid (avg_out_valid),
      .out_ready (avg_out_ready),
      .out_item  (avg_out),
      .busy      (avg_busy)
  );

  // Register the ready between the averaging and linear streams. Without
  // this slice ls_est_ready followed ctx_flush and chan_est_ready through
  // both pipelines in one cycle. An entry of a flushed context is dropped
  // in the flush cycle, as in the pipelines on either side.
  assign avg_out_ready = !slice_valid_q[1];
  assign point_valid = slice_valid_q[0];
  assign point = slice_q[0];

  assign head_live = slice_valid_q[0] && !point_ready && !ctx_flush[slice_q[0].ctx];
  assign tail_live = slice_valid_q[1] && !ctx_flush[slice_q[1].ctx];
  assign in_live = avg_out_valid && avg_out_ready && !ctx_flush[avg_out.ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_valid_q <= '0;
    end else if (head_live) begin
      slice_valid_q <= {tail_live || in_live, 1'b1};
    end else if (tail_live) begin
      slice_valid_q <= {in_live, 1'b1};
    end else begin
      slice_valid_q <= {1'b0, in_live};
    end
  end

  always_ff @(posedge clk) begin
    if (head_live) begin
      if (!tail_live) begin
        slice_q[1] <= avg_out;
      end
    end else if (tail_live) begin
      slice_q[0] <= slice_q[1];
      slice_q[1] <= avg_out;
    end else begin
      slice_q[0] <= avg_out;
    end
  end

  always_comb begin
    slice_busy = '0;
    for (int e = 0; e < 2; e++) begin
      if (slice_valid_q[e]) begin
        slice_busy[slice_q[e].ctx] = 1'b1;
      end
    end
  end

  tce_finterp_lin u_lin (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_cfg       (ctx_cfg),
      .ctx_flush     (ctx_flush),
      .ls_est_valid  (point_valid),
      .ls_est_ready  (point_ready),
      .ls_est        (point),
      .chan_est_valid(lin_valid),
      .chan_est_ready(lin_ready),
      .chan_est      (lin_est),
      .sat_event     (lin_sat),
      .busy          (lin_busy)
  );

  // LMMSE streams and the bank loader
  if (CFG.en_lmmse) begin : g_lmmse
    logic                   bank_wr_en;
    logic [BANK_ADDR_W-1:0] bank_wr_addr;
    logic [ BANK_ROW_W-1:0] bank_wr_data;
    logic                   load_hold;

    tce_finterp_lmmse #(
        .CFG(CFG)
    ) u_lmmse (
        .clk            (clk),
        .rst_n          (rst_n),
        .ctx_cfg        (ctx_cfg),
        .ctx_flush      (ctx_flush),
        .in_valid       (ls_est_valid && !choice_wait && lmmse),
        .in_ready       (lmmse_ready),
        .in_item        (ls_est),
        .in_bank        (choice.bank),
        .bank_wr_en     (bank_wr_en),
        .bank_wr_addr   (bank_wr_addr),
        .bank_wr_data   (bank_wr_data),
        .out_valid      (lmmse_valid),
        .out_ready      (lmmse_out_ready),
        .out_est        (lmmse_est),
        .stream_done    (stream_done),
        .stream_done_ctx(stream_done_ctx),
        .sat_event      (lmmse_sat),
        .idle           (lmmse_idle),
        .busy           (lmmse_busy)
    );

    assign lmmse_lower = lmmse_est.sc <= lin_est.sc;

    // Wait until every LMMSE choice made so far has been used
    assign load_hold   = (pending_q != '0) || !lmmse_idle;

    tce_finterp_load u_load (
        .clk          (clk),
        .rst_n        (rst_n),
        .load_cmd     (ctrl.bank_load),
        .load_addr    (ctrl.bank_addr),
        .ignored_clear(ctrl.bank_ignored_clear),
        .hold         (load_hold),
        .req_valid    (bank_req_valid),
        .req_ready    (bank_req_ready),
        .req          (bank_req),
        .rsp_valid    (bank_rsp_valid),
        .rsp_ready    (bank_rsp_ready),
        .rsp          (bank_rsp),
        .bank_wr_en   (bank_wr_en),
        .bank_wr_addr (bank_wr_addr),
        .bank_wr_data (bank_wr_data),
        .status       (bank_status),
        .rec_valid    (rec_valid),
        .rec_ready    (rec_ready),
        .rec_event    (rec_event)
    );
  end else begin : g_no_lmmse
    // Without banks the DMA client, record and merge inputs are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_inputs;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_inputs = ^{bank_req_ready, bank_rsp_valid, bank_rsp, rec_ready,
        lmmse_out_ready, lmmse_idle};
    assign lmmse_ready = 1'b0;
    assign lmmse_valid = 1'b0;
    assign lmmse_est = '0;
    assign lmmse_sat = 1'b0;
    assign lmmse_idle = 1'b1;
    assign lmmse_busy = '0;
    assign lmmse_lower = 1'b0;
    assign stream_done = 1'b0;
    assign stream_done_ctx = '0;
    assign bank_status = '0;
    assign bank_req_valid = 1'b0;
    assign bank_req = '0;
    assign bank_rsp_ready = 1'b1;
    assign rec_valid = 1'b0;
    assign rec_event = '0;
  end

  // Count the LMMSE choices whose stream has not finished
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (clear[ctx]) begin
          pending_q[ctx] <= '0;
        end else begin
          pending_q[ctx] <= pending_q[ctx]
              + PENDING_W'(lmmse_pick && (lmmse_pick_ctx == ctx_t'(ctx)))
              - PENDING_W'(stream_done && (stream_done_ctx == ctx_t'(ctx)) && (pending_q[ctx] != '0));
        end
      end
    end
  end

  // Merge the two outputs in the order of the estimation pass, holding the
  // grant while an output waits
  localparam int unsigned ORDER_W = 3;

  logic                                                 lock_q;
  logic                                                 lock_lmmse_q;
  logic                                                 in_pass_valid_q;
  ctx_t                                                 in_ctx_q;
  pidx_t                                                in_pidx_q;
  logic  [ORDER_W-1:0]                                  order_next_q;
  logic  [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][ORDER_W-1:0] order_q;
  logic                                                 lmmse_first;
  logic                                                 pick_lmmse;

  // Number the passes as their estimates arrive
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pass_valid_q <= 1'b0;
      in_ctx_q        <= '0;
      in_pidx_q       <= '0;
      order_next_q    <= '0;
      order_q         <= '0;
    end else if (ls_est_valid && ls_est_ready) begin
      if (!in_pass_valid_q || (ls_est.ctx != in_ctx_q) || (ls_est.pidx != in_pidx_q)) begin
        order_q[ls_est.ctx][ls_est.pidx] <= order_next_q;
        order_next_q <= order_next_q + ORDER_W'(1);
      end
      in_pass_valid_q <= 1'b1;
      in_ctx_q        <= ls_est.ctx;
      in_pidx_q       <= ls_est.pidx;
    end
  end

  // Count the open streams of each pass on both sides of the merge, from the
  // first estimate taken to the last output sent
  localparam int unsigned STREAM_W = USER_W + PORT_W + 1;

  logic [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][STREAM_W-1:0] lin_open_q;
  logic [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][STREAM_W-1:0] lmmse_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lin_open_q   <= '0;
      lmmse_open_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        for (int pidx = 0; pidx < MAX_PILOT_SYMS; pidx++) begin
          logic opens;
          opens = ls_est_valid && ls_est_ready && ls_est.first && (ls_est.ctx == ctx_t'(ctx))
              && (ls_est.pidx == pidx_t'(pidx));
          if (ctx_flush[ctx]) begin
            lin_open_q[ctx][pidx]   <= '0;
            lmmse_open_q[ctx][pidx] <= '0;
          end else begin
            lin_open_q[ctx][pidx] <= lin_open_q[ctx][pidx] + STREAM_W'(opens && !lmmse)
                - STREAM_W'(lin_valid && lin_ready && lin_est.last && (lin_est.ctx == ctx_t'(ctx))
                && (lin_est.pidx == pidx_t'(pidx)));
            lmmse_open_q[ctx][pidx] <= lmmse_open_q[ctx][pidx] + STREAM_W'(opens && lmmse)
                - STREAM_W'(lmmse_valid && lmmse_out_ready && lmmse_est.last
                && (lmmse_est.ctx == ctx_t'(ctx)) && (lmmse_est.pidx == pidx_t'(pidx)));
          end
        end
      end
    end
  end

  // Hold an output while the other side still has a stream of an older
  // pass, because the merge in front of the statistics takes the passes one
  // at a time and would wait for the older one forever. The pass numbers
  // wrap, which is safe while fewer than four passes are in flight.
  function automatic logic pass_older(logic [ORDER_W-1:0] order, logic [ORDER_W-1:0] than);
    logic [ORDER_W-1:0] distance;
    distance = order - than;
    return distance[ORDER_W-1];
  endfunction

  logic lin_hold;
  logic lmmse_hold;

  always_comb begin
    lin_hold   = 1'b0;
    lmmse_hold = 1'b0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      for (int pidx = 0; pidx < MAX_PILOT_SYMS; pidx++) begin
        if ((lmmse_open_q[ctx][pidx] != '0) && pass_older(
                order_q[ctx][pidx], order_q[lin_est.ctx][lin_est.pidx]
            )) begin
          lin_hold = 1'b1;
        end
        if ((lin_open_q[ctx][pidx] != '0) && pass_older(
                order_q[ctx][pidx], order_q[lmmse_est.ctx][lmmse_est.pidx]
            )) begin
          lmmse_hold = 1'b1;
        end
      end
    end
  end

  // Take the older pass first, and within a pass the lower subcarrier. A
  // closed LMMSE bundle must not be passed by the linear outputs of later
  // estimates, because the merge in front of the statistics holds only a few
  // PRBs ahead of the oldest one it waits for.
  always_comb begin
    logic same_pass;
    same_pass = (lin_est.ctx == lmmse_est.ctx) && (lin_est.pidx == lmmse_est.pidx);
    if (same_pass) begin
      lmmse_first = lmmse_lower;
    end else begin
      lmmse_first =
          pass_older(order_q[lmmse_est.ctx][lmmse_est.pidx], order_q[lin_est.ctx][lin_est.pidx]);
    end
  end

  assign pick_lmmse = lock_q ? lock_lmmse_q :
      (lmmse_valid && !lmmse_hold && (!lin_valid || lin_hold || lmmse_first));
  assign chan_est_valid = pick_lmmse ? lmmse_valid : (lin_valid && !lin_hold);
  assign chan_est = pick_lmmse ? lmmse_est : lin_est;
  assign lin_ready = chan_est_ready && !pick_lmmse && !lin_hold;
  assign lmmse_out_ready = chan_est_ready && pick_lmmse;
  assign sat_event = lin_sat || lmmse_sat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q       <= 1'b0;
      lock_lmmse_q <= 1'b0;
    end else begin
      lock_q       <= chan_est_valid && !chan_est_ready;
      lock_lmmse_q <= pick_lmmse;
    end
  end

  assign busy = avg_busy | slice_busy | lin_busy | lmmse_busy;

`ifndef SYNTHESIS
  slice_filled_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) slice_valid_q[1] |-> slice_valid_q[0]);

  // Keep the pass of the last transfer for the order check
  logic               sent_valid_q;
  logic [ORDER_W-1:0] sent_order_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid_q <= 1'b0;
      sent_order_q <= '0;
    end else if (chan_est_valid && chan_est_ready) begin
      sent_valid_q <= 1'b1;
      sent_order_q <= order_q[chan_est.ctx][chan_est.pidx];
    end
  end

  pending_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_done && !clear[stream_done_ctx] |-> pending_q[stream_done_ctx] != '0);

  pass_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_est_valid && chan_est_ready && sent_valid_q
      |-> !pass_older(
      order_q[chan_est.ctx][chan_est.pidx], sent_order_q
  ));

  lin_open_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lin_valid && lin_ready && lin_est.last |-> lin_open_q[lin_est.ctx][lin_est.pidx] != '0);

  lmmse_open_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lmmse_valid && lmmse_out_ready && lmmse_est.last
      |-> lmmse_open_q[lmmse_est.ctx][lmmse_est.pidx] != '0);

  lmmse_single_port_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ls_est_valid && lmmse |-> !ctx_cfg[ls_est.ctx].users[ls_est.user].group_multi);
`endif

endmodule
