// Estimation pass ring reads and join
module tce_ls_join
  import tce_pkg::*;
  import tce_ls_pkg::*;
#(
    parameter int unsigned OUTSTANDING = 8,
    parameter int unsigned WINDOW = 32,
    parameter int unsigned LS_DEPTH = 64,
    parameter int unsigned HELD_W = 8
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic     [NUM_CTX-1:0]                                    ctx_flush,
    input est_gen_t [NUM_CTX-1:0]                                    gen,
    input logic                                                      pass_live,
    input ctx_geo_t [NUM_CTX-1:0]                                    geo,
    input logic     [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] take_part,

    input  logic         head_valid,
    output logic         head_pop,
    input  est_decoded_t head,

    output logic                        rd_req_valid,
    input  logic                        rd_req_ready,
    output ring_rd_req_t                rd_req,
    output logic                        rd_req_silent,
    input  logic                        rd_rsp_valid,
    output logic                        rd_rsp_ready,
    input  ring_rd_rsp_t                rd_rsp,
    output logic         [MAX_RING-1:0] rslot_release,
    input  logic                        skip_release,
    input  rslot_t                      skip_rslot,

    output logic    pilot_rd_valid,
    output ctx_t    pilot_rd_ctx,
    output pidx_t   pilot_rd_pidx,
    output word_t   pilot_rd_word,
    input  cplx16_t pilot_rd_data,

    input logic [  $clog2(WINDOW+1)-1:0] win_count,
    input logic [$clog2(LS_DEPTH+1)-1:0] ls_free,
    input logic                          seq_room,
    input logic                          emit_ready,

    output logic                       pre_issue,
    output logic                       join_fire,
    output est_item_t                  item_head,
    output logic                       item_live,
    output logic                       re_fault,
    output cplx16_t   [   MAX_ANT-1:0] join_y,
    output cplx16_t   [PORT_LANES-1:0] join_pilot,

    output logic       abort_valid,
    output abort_req_t abort_req,
    output logic       rec_valid,
    input  logic       rec_ready,
    output rec_event_t rec_event,

    output logic [NUM_CTX-1:0] busy
);

  // Ring words, queue levels and item copies are read only in part
  /* verilator lint_off UNUSEDSIGNAL */

  // Ring reads from the head of the queue
  logic queue_live;
  logic head_has_lanes;
  logic issue;
  logic credit_ok;
  logic pre_credit;
  logic fetch_push_ready;
  logic item_in_ready;
  seq_t seq_q;

  assign queue_live = est_live(head.walk.gen, head.walk.ctx, gen, ctx_flush);
  assign head_has_lanes = head.lanes[0].valid;
  assign rd_req_valid = head_valid && queue_live && item_in_ready
      && (head.walk.pre ? pre_credit : credit_ok)
      && (!head_has_lanes || fetch_push_ready);
  assign rd_req.rslot = head.walk.rslot;
  assign rd_req.sc = head.walk.sc;

  // Leave the ECC count of a pre-read word to the normal read of the same RE
  assign rd_req_silent = head.walk.pre;
  assign issue = rd_req_valid && rd_req_ready;
  assign head_pop = issue || (head_valid && !queue_live);
  assign pre_issue = issue && head.walk.pre;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (issue && !head.walk.pre) begin
      seq_q <= seq_q + SEQ_W'(1);
    end
  end

  // Item queue in read order
  est_item_t                             item_in;
  logic                                  item_valid;
  logic                                  item_pop;
  logic      [$clog2(OUTSTANDING+1)-1:0] item_count;

  assign item_in.gen     = head.walk.gen;
  assign item_in.ctx     = head.walk.ctx;
  assign item_in.slot    = head.walk.slot;
  assign item_in.sym     = head.walk.sym;
  assign item_in.pidx    = head.walk.pidx;
  assign item_in.rslot   = head.walk.rslot;
  assign item_in.sc      = head.walk.sc;
  assign item_in.pre     = head.walk.pre;
  assign item_in.new_sym = head.new_sym;
  assign item_in.re_last = head.walk.re_last;
  assign item_in.seq     = seq_q;
  assign item_in.lanes   = head.lanes;

  tce_fifo #(
      .T    (est_item_t),
      .DEPTH(OUTSTANDING)
  ) u_item_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (issue),
      .in_ready (item_in_ready),
      .in_data  (item_in),
      .out_valid(item_valid),
      .out_ready(item_pop),
      .out_data (item_head),
      .count    (item_count)
  );

  // Pilot values of the lanes
  logic  [PORT_LANES-1:0] head_mask;
  word_t [PORT_LANES-1:0] head_words;
  logic                   set_valid;
  logic                   set_pop;
  logic                   fetch_empty;

  always_comb begin
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      head_mask[lane]  = head.lanes[lane].valid;
      head_words[lane] = head.lanes[lane].word;
    end
  end

  tce_ls_fetch #(
      .REQ_DEPTH(OUTSTANDING),
      .RSP_DEPTH(OUTSTANDING)
  ) u_fetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue && head_has_lanes),
      .push_ready(fetch_push_ready),
      .push_ctx  (head.walk.ctx),
      .push_pidx (head.walk.pidx),
      .push_mask (head_mask),
      .push_word (head_words),
      .rd_valid  (pilot_rd_valid),
      .rd_ctx    (pilot_rd_ctx),
      .rd_pidx   (pilot_rd_pidx),
      .rd_word   (pilot_rd_word),
      .rd_data   (pilot_rd_data),
      .pop_valid (set_valid),
      .pop_ready (set_pop),
      .pop_data  (join_pilot),
      .empty     (fetch_empty)
  );

  // Ring responses
  logic                                     rsp_valid;
  logic                                     rsp_pop;
  ring_rd_rsp_t                             rsp_head;
  logic         [$clog2(OUTSTANDING+1)-1:0] rsp_count;

  tce_fifo #(
      .T    (ring_rd_rsp_t),
      .DEPTH(OUTSTANDING)
  ) u_rsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (rd_rsp_valid),
      .in_ready (rd_rsp_ready),
      .in_data  (rd_rsp),
      .out_valid(rsp_valid),
      .out_ready(rsp_pop),
      .out_data (rsp_head),
      .count    (rsp_count)
  );

  // Join and ECC faults
  logic                      join_ready;
  logic                      item_has_lanes;
  logic                      re_zeroed;
  logic                      fault_start;
  logic      [MAX_USERS-1:0] lane_users;
  logic      [MAX_USERS-1:0] faulted_q;
  logic      [MAX_USERS-1:0] rec_pending_q;
  est_item_t                 rec_item_q;

  assign item_has_lanes = item_head.lanes[0].valid;
  assign item_live = est_live(item_head.gen, item_head.ctx, gen, ctx_flush);
  assign re_fault = item_has_lanes && (rsp_head.uncorrectable != '0);
  assign re_zeroed = rsp_head.uncorrectable != '0;

  always_comb begin
    lane_users = '0;
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      if (item_head.lanes[lane].valid) begin
        lane_users[item_head.lanes[lane].user] = 1'b1;
      end
    end
    for (int ant = 0; ant < MAX_ANT; ant++) begin
      join_y[ant] = rsp_head.uncorrectable[ant] ? '0 : rsp_head.sample[ant];
    end
  end

  // Fault stage: one cycle after the join of a zeroed RE
  logic                      fault_q;
  est_item_t                 fault_item_q;
  logic      [MAX_USERS-1:0] fault_ports_q;

  assign fault_start = join_fire && re_zeroed && item_live && !item_head.pre;

  // A zeroed RE waits until the fault before it has been handled, and an
  // RE with lanes until the arithmetic has taken the lanes before it
  assign join_ready = item_valid && rsp_valid && (!item_has_lanes || set_valid)
      && (item_head.pre || !item_has_lanes || emit_ready)
      && !(re_zeroed && !item_head.pre && (fault_q || (rec_pending_q != '0)));
  assign join_fire = join_ready;
  assign item_pop = join_fire;
  assign rsp_pop = join_fire;
  assign set_pop = join_fire && item_has_lanes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_q <= 1'b0;
    end else begin
      fault_q <= fault_start;
    end
  end

  always_ff @(posedge clk) begin
    if (fault_start) begin
      fault_item_q  <= item_head;
      fault_ports_q <= lane_users;
    end
  end

  // Users reached by the zeroed RE: those whose allocation holds it, and
  // with a port on it, those that overlap the allocation of the lowest port
  // user. Users with a port on one RE have one PRB range by validation.
  user_geo_t [MAX_USERS-1:0] fault_geo;
  logic      [MAX_USERS-1:0] fault_part;
  user_t                     port_user;
  sc_t                       port_first;
  sc_t                       port_end;
  logic      [MAX_USERS-1:0] reached;
  logic      [MAX_USERS-1:0] new_faults;
  logic      [MAX_USERS-1:0] faulted_base;

  assign fault_geo  = geo[fault_item_q.ctx];
  assign fault_part = take_part[fault_item_q.ctx][fault_item_q.pidx];

  always_comb begin
    port_user = '0;
    for (int user = MAX_USERS - 1; user >= 0; user--) begin
      if (fault_ports_q[user]) begin
        port_user = user_t'(user);
      end
    end
    port_first = fault_geo[port_user].first_sc;
    port_end   = fault_geo[port_user].end_sc;
    for (int user = 0; user < MAX_USERS; user++) begin
      logic holds;
      logic overlaps;
      holds = (fault_item_q.sc >= fault_geo[user].first_sc)
          && (fault_item_q.sc < fault_geo[user].end_sc);
      overlaps = (fault_ports_q != '0) && (fault_geo[user].first_sc < port_end)
          && (port_first < fault_geo[user].end_sc);
      reached[user] = fault_part[user] && fault_geo[user].inside_ok && (holds || overlaps);
    end
  end

  assign faulted_base = fault_item_q.new_sym ? '0 : faulted_q;
  assign new_faults   = fault_q ? (reached & ~faulted_base) : '0;

  // Faults are kept per pilot symbol; a later item that starts a symbol
  // clears them after the fault stage has added its own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      faulted_q <= '0;
    end else if (join_fire && !item_head.pre && item_head.new_sym && !re_zeroed) begin
      faulted_q <= '0;
    end else if (fault_q) begin
      faulted_q <= faulted_base | reached;
    end
  end

  // Abort and records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_valid <= 1'b0;
      abort_req   <= '0;
    end else begin
      abort_valid     <= new_faults != '0;
      abort_req.ctx   <= fault_item_q.ctx;
      abort_req.users <= new_faults;
      abort_req.code  <= REC_ECC_PILOT;
    end
  end

  logic  [MAX_USERS-1:0] rec_first;
  user_t                 rec_user;

  always_comb begin
    rec_user = '0;
    for (int user = MAX_USERS - 1; user >= 0; user--) begin
      if (rec_pending_q[user]) begin
        rec_user = user_t'(user);
      end
    end
    rec_first = MAX_USERS'(1) << rec_user;
  end

  assign rec_valid           = rec_pending_q != '0;
  assign rec_event.code      = REC_ECC_PILOT;
  assign rec_event.ctx       = rec_item_q.ctx;
  assign rec_event.slot      = rec_item_q.slot;
  assign rec_event.all_users = 1'b0;
  assign rec_event.user      = rec_user;
  assign rec_event.sym       = rec_item_q.sym;
  assign rec_event.count     = 32'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_pending_q <= '0;
      rec_item_q    <= '0;
    end else begin
      if (new_faults != '0) begin
        rec_pending_q <= new_faults;
        rec_item_q    <= fault_item_q;
      end else if (rec_valid && rec_ready) begin
        rec_pending_q <= rec_pending_q & ~rec_first;
      end
    end
  end

  // Release the ring slot when the last RE of the pass is in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rslot_release <= '0;
    end else begin
      rslot_release <= '0;
      if (skip_release) begin
        rslot_release[skip_rslot] <= 1'b1;
      end
      if (join_fire && item_head.re_last && item_live) begin
        rslot_release[item_head.rslot] <= 1'b1;
      end
    end
  end

  // Credits
  logic [HELD_W-1:0] inflight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + HELD_W'(issue && !head.walk.pre)
          - HELD_W'(join_fire && !item_head.pre);
    end
  end

  // Every read in flight may add an RE to the window and four estimates to
  // the estimate queue. The estimate credit counts four a read, so that it
  // never shrinks while a request waits for the ring.
  assign credit_ok = (32'(item_count) < OUTSTANDING)
      && (32'(inflight_q) + 32'(win_count) < WINDOW)
      && (PORT_LANES * (32'(inflight_q) + 1) <= 32'(ls_free));

  // A pre-read needs only a place in the sequence queue
  assign pre_credit = (32'(item_count) < OUTSTANDING) && seq_room;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      busy[ctx] = ((rec_pending_q != '0) && (rec_item_q.ctx == ctx_t'(ctx)))
          || (fault_q && (fault_item_q.ctx == ctx_t'(ctx)))
          || (abort_valid && (abort_req.ctx == ctx_t'(ctx)));
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // Assertions
`ifndef SYNTHESIS
  response_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> rd_rsp_ready);

  rd_req_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> (rd_req_valid && $stable(
      rd_req
  )) || !pass_live);
`endif

endmodule
