// Estimation pass
module tce_ls_est
  import tce_pkg::*;
  import tce_ls_pkg::*;
(
    input logic                                                              clk,
    input logic                                                              rst_n,
    input ctx_cfg_t         [NUM_CTX-1:0]                                    ctx_cfg,
    input ctx_geo_t         [NUM_CTX-1:0]                                    geo,
    input sc_t              [NUM_CTX-1:0]                                    last_sc,
    input logic             [NUM_CTX-1:0]                                    any_user,
    input logic             [NUM_CTX-1:0]                                    ctx_flush,
    input est_gen_t         [NUM_CTX-1:0]                                    gen,
    input logic             [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] take_part,
    input logic             [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0]                timing_ready,
    input logic             [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0]                choice_ready,
    input port_timing_tab_t                                                  port_timing,
    input est_choice_tab_t                                                   est_choice,

    input logic       sym_event_valid,
    input sym_event_t sym_event,

    output logic                        rd_req_valid,
    input  logic                        rd_req_ready,
    output ring_rd_req_t                rd_req,
    output logic                        rd_req_silent,
    input  logic                        rd_rsp_valid,
    output logic                        rd_rsp_ready,
    input  ring_rd_rsp_t                rd_rsp,
    output logic         [MAX_RING-1:0] rslot_release,

    output logic    pilot_rd_valid,
    output ctx_t    pilot_rd_ctx,
    output pidx_t   pilot_rd_pidx,
    output word_t   pilot_rd_word,
    input  cplx16_t pilot_rd_data,

    output logic      ls_est_valid,
    input  logic      ls_est_ready,
    output ls_est_t   ls_est,
    output logic      stats_re_valid,
    input  logic      stats_re_ready,
    output stats_re_t stats_re,

    output logic      comb_seq_valid,
    input  logic      comb_seq_ready,
    output comb_seq_t comb_seq,
    output logic      fs_pass_valid,
    input  logic      fs_pass_ready,
    output fs_pass_t  fs_pass,

    output logic       abort_valid,
    output abort_req_t abort_req,
    output logic       rec_valid,
    input  logic       rec_ready,
    output rec_event_t rec_event,

    output logic               sat_event,
    output logic [NUM_CTX-1:0] busy
);

  localparam int unsigned OUTSTANDING = 8;
  localparam int unsigned WINDOW = 32;
  // Hold as many estimates as four lanes of 64 held, because the
  // estimators take them in bursts
  localparam int unsigned LS_DEPTH = 256;
  localparam int unsigned HELD_W = 8;

  // Pass control and subcarrier walk
  logic                         plan_start;
  logic                         plan_cancel;
  ctx_t                         plan_ctx;
  pidx_t                        plan_pidx;
  logic                         plan_done;
  logic                         pre_any;
  sc_t                          pre_last_sc;
  logic         [MAX_USERS-1:0] smoothed;
  logic                         pre_done;
  logic                         head_valid;
  logic                         head_pop;
  est_decoded_t                 head;
  logic                         pass_live;
  logic                         skip_release;
  rslot_t                       skip_rslot;
  logic         [  NUM_CTX-1:0] stats_taken;
  logic         [  NUM_CTX-1:0] walk_busy;

  tce_ls_walk #(
      .HELD_W(HELD_W)
  ) u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .geo            (geo),
      .last_sc        (last_sc),
      .any_user       (any_user),
      .ctx_flush      (ctx_flush),
      .take_part      (take_part),
      .timing_ready   (timing_ready),
      .choice_ready   (choice_ready),
      .gen            (gen),
      .sym_event_valid(sym_event_valid),
      .sym_event      (sym_event),
      .plan_start     (plan_start),
      .plan_cancel    (plan_cancel),
      .plan_ctx       (plan_ctx),
      .plan_pidx      (plan_pidx),
      .plan_done      (plan_done),
      .pre_any        (pre_any),
      .pre_last_sc    (pre_last_sc),
      .smoothed       (smoothed),
      .pre_done       (pre_done),
      .head_valid     (head_valid),
      .head_pop       (head_pop),
      .head           (head),
      .pass_live      (pass_live),
      .skip_release   (skip_release),
      .skip_rslot     (skip_rslot),
      .stats_taken    (stats_taken),
      .busy           (walk_busy)
  );

  // Ring reads, pilot values and ECC faults
  logic      [  $clog2(WINDOW+1)-1:0] win_count;
  logic      [$clog2(LS_DEPTH+1)-1:0] ls_free;
  logic                               seq_room;
  logic                               emit_ready;
  logic                               pre_issue;
  logic                               join_fire;
  // The slot and ring slot of an item stay in the join
  /* verilator lint_off UNUSEDSIGNAL */
  est_item_t                          item_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               item_live;
  logic                               re_fault;
  cplx16_t   [           MAX_ANT-1:0] join_y;
  cplx16_t   [        PORT_LANES-1:0] join_pilot;
  logic      [           NUM_CTX-1:0] join_busy;

  tce_ls_join #(
      .OUTSTANDING(OUTSTANDING),
      .WINDOW     (WINDOW),
      .LS_DEPTH   (LS_DEPTH),
      .HELD_W     (HELD_W)
  ) u_join (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_flush     (ctx_flush),
      .gen           (gen),
      .pass_live     (pass_live),
      .geo           (geo),
      .take_part     (take_part),
      .head_valid    (head_valid),
      .head_pop      (head_pop),
      .head          (head),
      .rd_req_valid  (rd_req_valid),
      .rd_req_ready  (rd_req_ready),
      .rd_req        (rd_req),
      .rd_req_silent (rd_req_silent),
      .rd_rsp_valid  (rd_rsp_valid),
      .rd_rsp_ready  (rd_rsp_ready),
      .rd_rsp        (rd_rsp),
      .rslot_release (rslot_release),
      .skip_release  (skip_release),
      .skip_rslot    (skip_rslot),
      .pilot_rd_valid(pilot_rd_valid),
      .pilot_rd_ctx  (pilot_rd_ctx),
      .pilot_rd_pidx (pilot_rd_pidx),
      .pilot_rd_word (pilot_rd_word),
      .pilot_rd_data (pilot_rd_data),
      .win_count     (win_count),
      .ls_free       (ls_free),
      .seq_room      (seq_room),
      .emit_ready    (emit_ready),
      .pre_issue     (pre_issue),
      .join_fire     (join_fire),
      .item_head     (item_head),
      .item_live     (item_live),
      .re_fault      (re_fault),
      .join_y        (join_y),
      .join_pilot    (join_pilot),
      .abort_valid   (abort_valid),
      .abort_req     (abort_req),
      .rec_valid     (rec_valid),
      .rec_ready     (rec_ready),
      .rec_event     (rec_event),
      .busy          (join_busy)
  );

  // Arithmetic and outputs
  calc_tag_t               join_tag;
  logic                    emit_sat;
  logic                    seq_sat;
  logic      [NUM_CTX-1:0] ls_busy;

  assign join_tag.ctx      = item_head.ctx;
  assign join_tag.pidx     = item_head.pidx;
  assign join_tag.sym      = item_head.sym;
  assign join_tag.sc       = item_head.sc;
  assign join_tag.group    = 1'b0;
  assign join_tag.new_sc   = 1'b1;
  assign join_tag.new_sym  = item_head.new_sym;
  assign join_tag.re_last  = item_head.re_last;
  assign join_tag.re_fault = re_fault;
  assign join_tag.seq      = item_head.seq;

  tce_ls_emit #(
      .GEN_W   (EST_GEN_W),
      .HELD_W  (HELD_W),
      .WINDOW  (WINDOW),
      .LS_DEPTH(LS_DEPTH)
  ) u_emit (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_flush     (ctx_flush),
      .gen           (gen),
      .port_timing   (port_timing),
      .join_ready    (emit_ready),
      .join_fire     (join_fire && !item_head.pre),
      .join_gen      (item_head.gen),
      .join_tag      (join_tag),
      .join_y        (join_y),
      .join_lanes    (item_head.lanes),
      .join_pilot    (join_pilot),
      .ls_est_valid  (ls_est_valid),
      .ls_est_ready  (ls_est_ready),
      .ls_est        (ls_est),
      .stats_re_valid(stats_re_valid),
      .stats_re_ready(stats_re_ready),
      .stats_re      (stats_re),
      .win_count     (win_count),
      .ls_free       (ls_free),
      .stats_taken   (stats_taken),
      .ls_busy       (ls_busy),
      .sat_event     (emit_sat)
  );

  assign sat_event = emit_sat || seq_sat;

  // DFT pre-read
  logic [NUM_CTX-1:0] seq_busy;

  tce_ls_seq #(
      .GEN_W(EST_GEN_W)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_cfg       (ctx_cfg),
      .geo           (geo),
      .take_part     (take_part),
      .ctx_flush     (ctx_flush),
      .gen           (gen),
      .port_timing   (port_timing),
      .est_choice    (est_choice),
      .plan_start    (plan_start),
      .plan_cancel   (plan_cancel),
      .plan_ctx      (plan_ctx),
      .plan_pidx     (plan_pidx),
      .plan_done     (plan_done),
      .pre_any       (pre_any),
      .pre_last_sc   (pre_last_sc),
      .smoothed      (smoothed),
      .fs_pass_valid (fs_pass_valid),
      .fs_pass_ready (fs_pass_ready),
      .fs_pass       (fs_pass),
      .reserve       (pre_issue),
      .release_slot  (join_fire && item_head.pre),
      .room          (seq_room),
      .push          (join_fire && item_head.pre && item_live),
      .push_gen      (item_head.gen),
      .push_ctx      (item_head.ctx),
      .push_pidx     (item_head.pidx),
      .push_sym      (item_head.sym),
      .push_sc       (item_head.sc),
      .push_fault    (re_fault),
      .push_lane     (item_head.lanes[0]),
      .push_y        (join_y),
      .push_pilot    (join_pilot[0]),
      .pre_done      (pre_done),
      .comb_seq_valid(comb_seq_valid),
      .comb_seq_ready(comb_seq_ready),
      .comb_seq      (comb_seq),
      .sat_event     (seq_sat),
      .busy          (seq_busy)
  );

  assign busy = walk_busy | join_busy | ls_busy | seq_busy;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  head_pop_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid);

  pre_issue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) pre_issue |-> seq_room);

  window_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(win_count) <= WINDOW);

  ls_free_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ls_free) <= LS_DEPTH);

  fs_pass_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fs_pass_valid && !fs_pass_ready |=> fs_pass_valid || plan_cancel);

  rec_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid && !rec_ready |=> rec_valid);

  abort_has_users_a :
  assert property (@(posedge clk) disable iff (!rst_n) abort_valid |-> abort_req.users != '0);

  // A context must read busy while any of its outputs waits
  ls_est_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n) ls_est_valid |-> busy[ls_est.ctx]);

  stats_re_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n) stats_re_valid |-> busy[stats_re.ctx]);

  comb_seq_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n) comb_seq_valid |-> busy[comb_seq.ctx]);

  fs_pass_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n) fs_pass_valid |-> busy[fs_pass.ctx]);
`endif

endmodule
