// Least-squares pilot estimation
module tce_ls
  import tce_pkg::*;
  import tce_ls_pkg::*;
#(
    // Streams are sized for the fixed limits, so no build field is needed
    /* verilator lint_off UNUSEDPARAM */
    parameter tce_cfg_t CFG = TCE_CFG
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    input ctx_cfg_t         [NUM_CTX-1:0]                ctx_cfg,
    input logic             [NUM_CTX-1:0]                ctx_flush,
    input port_timing_tab_t                              port_timing,
    // Only the valid and estimator fields of a choice are read
    /* verilator lint_off UNUSEDSIGNAL */
    input est_choice_tab_t                               est_choice,
    /* verilator lint_on UNUSEDSIGNAL */
    // Aborted users stay in the estimation wherever their pilots are on chip
    /* verilator lint_off UNUSEDSIGNAL */
    input logic             [NUM_CTX-1:0][MAX_USERS-1:0] user_abort,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic       meas_valid,
    input  meas_beat_t meas_beat,
    output logic       meas_est_valid,
    output meas_est_t  meas_est,

    input logic       sym_event_valid,
    input sym_event_t sym_event,

    input  logic        pilot_rsp_valid,
    output logic        pilot_rsp_ready,
    input  dma_rd_rsp_t pilot_rsp,
    output logic        pilot_done_valid,
    output pilot_done_t pilot_done,

    output logic                        rd_req_valid,
    input  logic                        rd_req_ready,
    output ring_rd_req_t                rd_req,
    output logic                        rd_req_silent,
    input  logic                        rd_rsp_valid,
    output logic                        rd_rsp_ready,
    input  ring_rd_rsp_t                rd_rsp,
    output logic         [MAX_RING-1:0] rslot_release,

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

    output logic                     abort_valid,
    output abort_req_t               abort_req,
    output logic                     rec_valid,
    input  logic                     rec_ready,
    output rec_event_t               rec_event,
    output logic                     sat_event,
    output logic       [NUM_CTX-1:0] busy
);

  logic       [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] seq_ready;
  logic       [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] take_part;
  logic       [NUM_CTX-1:0]                                    store_busy;
  logic       [NUM_CTX-1:0]                                    meas_busy;
  logic       [NUM_CTX-1:0]                                    est_busy;
  logic                                                        meas_sat;
  logic                                                        est_sat;

  logic                                                        done_failed;
  logic                                                        fetch_rec_hold;
  logic                                                        est_rec_valid;
  logic                                                        est_rec_ready;
  rec_event_t                                                  est_rec_event;
  logic                                                        meas_rd_valid;
  ctx_t                                                        meas_rd_ctx;
  pidx_t                                                       meas_rd_pidx;
  word_t                                                       meas_rd_word;
  cplx16_t                                                     meas_rd_data;
  logic                                                        est_rd_valid;
  ctx_t                                                        est_rd_ctx;
  pidx_t                                                       est_rd_pidx;
  word_t                                                       est_rd_word;
  cplx16_t                                                     est_rd_data;

  // User geometry
  ctx_geo_t   [NUM_CTX-1:0]                                    geo;
  sc_t        [NUM_CTX-1:0]                                    last_sc;
  logic       [NUM_CTX-1:0]                                    any_user;

  tce_ls_users u_users (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx_cfg (ctx_cfg),
      .geo     (geo),
      .last_sc (last_sc),
      .any_user(any_user)
  );

  // Pilot store
  tce_ls_store u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_cfg         (ctx_cfg),
      .pilot_rsp_valid (pilot_rsp_valid),
      .pilot_rsp_ready (pilot_rsp_ready),
      .pilot_rsp       (pilot_rsp),
      .pilot_done_valid(pilot_done_valid),
      .pilot_done      (pilot_done),
      .done_failed     (done_failed),
      .hold            (fetch_rec_hold),
      .seq_ready       (seq_ready),
      .busy            (store_busy),
      .meas_rd_valid   (meas_rd_valid),
      .meas_rd_ctx     (meas_rd_ctx),
      .meas_rd_pidx    (meas_rd_pidx),
      .meas_rd_word    (meas_rd_word),
      .meas_rd_data    (meas_rd_data),
      .est_rd_valid    (est_rd_valid),
      .est_rd_ctx      (est_rd_ctx),
      .est_rd_pidx     (est_rd_pidx),
      .est_rd_word     (est_rd_word),
      .est_rd_data     (est_rd_data)
  );

  // Flush generations mark the items of a flushed context in both passes
  est_gen_t [NUM_CTX-1:0] generation;

  tce_flush_generation #(
      .WIDTH(EST_GEN_W)
  ) u_generation (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (ctx_flush),
      .generation(generation)
  );

  // Measurement pass
  tce_ls_meas u_meas (
      .clk           (clk),
      .rst_n         (rst_n),
      .geo           (geo),
      .ctx_flush     (ctx_flush),
      .gen           (generation),
      .seq_ready     (seq_ready),
      .meas_valid    (meas_valid),
      .meas_beat     (meas_beat),
      .meas_est_valid(meas_est_valid),
      .meas_est      (meas_est),
      .rd_valid      (meas_rd_valid),
      .rd_ctx        (meas_rd_ctx),
      .rd_pidx       (meas_rd_pidx),
      .rd_word       (meas_rd_word),
      .rd_data       (meas_rd_data),
      .take_part     (take_part),
      .sat_event     (meas_sat),
      .busy          (meas_busy)
  );

  // Timing ramps of the users whose first pilot symbol a pass is
  logic [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0] timing_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_ready <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        for (int pidx = 0; pidx < MAX_PILOT_SYMS; pidx++) begin
          logic ready;
          ready = 1'b1;
          for (int user = 0; user < MAX_USERS; user++) begin
            logic [13:0] below;
            logic [ 3:0] first_pidx;
            below = ctx_cfg[ctx].pilot_mask
                  & ((14'd1 << ctx_cfg[ctx].users[user].sym_first) - 14'd1);
            first_pidx = 4'($countones(below));
            if (take_part[ctx][pidx][user] && (first_pidx == 4'(pidx))) begin
              for (int port = 0; port < MAX_PORTS; port++) begin
                if ((port < int'(ctx_cfg[ctx].users[user].layers))
                    && !port_timing[ctx][user][port].valid) begin
                  ready = 1'b0;
                end
              end
            end
          end
          timing_ready[ctx][pidx] <= ready;
        end
      end
    end
  end

  // Choices of the adaptive users that take part in a pass
  logic [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0] choice_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      choice_ready <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        for (int pidx = 0; pidx < MAX_PILOT_SYMS; pidx++) begin
          logic ready;
          ready = 1'b1;
          for (int user = 0; user < MAX_USERS; user++) begin
            if (take_part[ctx][pidx][user]
                && (ctx_cfg[ctx].users[user].est_policy == EST_ADAPTIVE)
                && !est_choice[ctx][user][pidx].valid) begin
              ready = 1'b0;
            end
          end
          choice_ready[ctx][pidx] <= ready;
        end
      end
    end
  end

  // Estimation pass
  tce_ls_est u_est (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_cfg        (ctx_cfg),
      .geo            (geo),
      .last_sc        (last_sc),
      .any_user       (any_user),
      .ctx_flush      (ctx_flush),
      .gen            (generation),
      .take_part      (take_part),
      .timing_ready   (timing_ready),
      .choice_ready   (choice_ready),
      .est_choice     (est_choice),
      .port_timing    (port_timing),
      .sym_event_valid(sym_event_valid),
      .sym_event      (sym_event),
      .rd_req_valid   (rd_req_valid),
      .rd_req_ready   (rd_req_ready),
      .rd_req         (rd_req),
      .rd_req_silent  (rd_req_silent),
      .rd_rsp_valid   (rd_rsp_valid),
      .rd_rsp_ready   (rd_rsp_ready),
      .rd_rsp         (rd_rsp),
      .rslot_release  (rslot_release),
      .pilot_rd_valid (est_rd_valid),
      .pilot_rd_ctx   (est_rd_ctx),
      .pilot_rd_pidx  (est_rd_pidx),
      .pilot_rd_word  (est_rd_word),
      .pilot_rd_data  (est_rd_data),
      .ls_est_valid   (ls_est_valid),
      .ls_est_ready   (ls_est_ready),
      .ls_est         (ls_est),
      .stats_re_valid (stats_re_valid),
      .stats_re_ready (stats_re_ready),
      .stats_re       (stats_re),
      .comb_seq_valid (comb_seq_valid),
      .comb_seq_ready (comb_seq_ready),
      .comb_seq       (comb_seq),
      .fs_pass_valid  (fs_pass_valid),
      .fs_pass_ready  (fs_pass_ready),
      .fs_pass        (fs_pass),
      .abort_valid    (abort_valid),
      .abort_req      (abort_req),
      .rec_valid      (est_rec_valid),
      .rec_ready      (est_rec_ready),
      .rec_event      (est_rec_event),
      .sat_event      (est_sat),
      .busy           (est_busy)
  );

  // Users that share PRBs with a user missing its pilot data
  logic                     shared_rec_valid;
  logic                     shared_rec_ready;
  rec_event_t               shared_rec_event;
  logic       [NUM_CTX-1:0] shared_busy;

  tce_ls_shared u_shared (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctx_cfg   (ctx_cfg),
      .geo       (geo),
      .ctx_flush (ctx_flush),
      .seq_ready (seq_ready),
      .meas_valid(meas_valid),
      .meas_beat (meas_beat),
      .rec_valid (shared_rec_valid),
      .rec_ready (shared_rec_ready),
      .rec_event (shared_rec_event),
      .busy      (shared_busy)
  );

  // Records of failed pilot fetches
  localparam int unsigned FETCH_REC_DEPTH = 8;

  function automatic sym_t pilot_symbol(logic [13:0] mask, pidx_t pidx);
    pidx_t seen;
    sym_t  found;
    seen  = '0;
    found = '0;
    for (int sym = 0; sym < SYMS_PER_SLOT; sym++) begin
      if (mask[sym]) begin
        if (seen == pidx) begin
          found = sym_t'(sym);
        end
        seen = seen + pidx_t'(1);
      end
    end
    return found;
  endfunction

  logic                                       fetch_rec_push;
  rec_event_t                                 fetch_rec_in;
  logic                                       fetch_rec_in_ready;
  logic                                       fetch_rec_valid;
  logic                                       fetch_rec_pop;
  rec_event_t                                 fetch_rec;
  logic       [$clog2(FETCH_REC_DEPTH+1)-1:0] fetch_rec_count;

  assign fetch_rec_in.code      = REC_PILOT_ERROR;
  assign fetch_rec_in.ctx       = pilot_done.ctx;
  assign fetch_rec_in.slot      = ctx_cfg[pilot_done.ctx].slot;
  assign fetch_rec_in.all_users = 1'b0;
  assign fetch_rec_in.user      = pilot_done.user;
  assign fetch_rec_in.sym       = pilot_symbol(ctx_cfg[pilot_done.ctx].pilot_mask, pilot_done.pidx);
  assign fetch_rec_in.count     = 32'd1;

  tce_fifo #(
      .T    (rec_event_t),
      .DEPTH(FETCH_REC_DEPTH)
  ) u_fetch_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (fetch_rec_push),
      .in_ready (fetch_rec_in_ready),
      .in_data  (fetch_rec_in),
      .out_valid(fetch_rec_valid),
      .out_ready(fetch_rec_pop),
      .out_data (fetch_rec),
      .count    (fetch_rec_count)
  );

  // Only the first failure of a user makes a record, because the user is
  // aborted for the rest of the slot by it
  logic   [NUM_CTX-1:0][MAX_USERS-1:0] failed_q;
  epoch_t [NUM_CTX-1:0]                failed_epoch_q;

  assign fetch_rec_push = pilot_done_valid && done_failed
      && !failed_q[pilot_done.ctx][pilot_done.user];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q       <= '0;
      failed_epoch_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        failed_epoch_q[ctx] <= ctx_cfg[ctx].epoch;
        if (!ctx_cfg[ctx].valid || (failed_epoch_q[ctx] != ctx_cfg[ctx].epoch)) begin
          failed_q[ctx] <= '0;
        end else if (fetch_rec_push && (pilot_done.ctx == ctx_t'(ctx))) begin
          failed_q[ctx][pilot_done.user] <= 1'b1;
        end
      end
    end
  end

  // Stop taking pilot beats while the queue could not take two more records
  assign fetch_rec_hold = 32'(fetch_rec_count) + 2 >= FETCH_REC_DEPTH;

  // Record port: fetch failures, then shared flags, then ECC faults, the
  // choice held until the record is taken
  typedef enum logic [1:0] {
    REC_FROM_FETCH,
    REC_FROM_SHARED,
    REC_FROM_EST
  } rec_source_e;

  rec_source_e source_q;
  rec_source_e source;
  logic        held_q;

  always_comb begin
    if (held_q) begin
      source = source_q;
    end else if (fetch_rec_valid) begin
      source = REC_FROM_FETCH;
    end else if (shared_rec_valid) begin
      source = REC_FROM_SHARED;
    end else begin
      source = REC_FROM_EST;
    end
    case (source)
      REC_FROM_FETCH: begin
        rec_valid = fetch_rec_valid;
        rec_event = fetch_rec;
      end
      REC_FROM_SHARED: begin
        rec_valid = shared_rec_valid;
        rec_event = shared_rec_event;
      end
      default: begin
        rec_valid = est_rec_valid;
        rec_event = est_rec_event;
      end
    endcase
  end

  assign fetch_rec_pop = (source == REC_FROM_FETCH) && rec_ready;
  assign shared_rec_ready = (source == REC_FROM_SHARED) && rec_ready;
  assign est_rec_ready = (source == REC_FROM_EST) && rec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q   <= 1'b0;
      source_q <= REC_FROM_FETCH;
    end else begin
      held_q   <= rec_valid && !rec_ready;
      source_q <= source;
    end
  end

  assign sat_event = meas_sat || est_sat;
  assign busy = store_busy | meas_busy | est_busy | shared_busy;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  fetch_rec_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_rec_push |-> fetch_rec_in_ready);

  rec_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_event
  ));
`endif

endmodule
