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
    input logic             [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] take_part,
    input logic             [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0]                timing_ready,
    input port_timing_tab_t                                                  port_timing,

    input logic       sym_event_valid,
    // Only the pilot, ring and status fields of an event are read
    /* verilator lint_off UNUSEDSIGNAL */
    input sym_event_t sym_event,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                        rd_req_valid,
    input  logic                        rd_req_ready,
    output ring_rd_req_t                rd_req,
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

  // Events, ring words, queue levels and item copies are read only in part
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned PASS_DEPTH = NUM_CTX * MAX_PILOT_SYMS;
  localparam int unsigned OUTSTANDING = 8;
  localparam int unsigned WINDOW = 32;
  localparam int unsigned LS_DEPTH = 64;
  localparam int unsigned GEN_W = 2;
  localparam int unsigned HELD_W = 8;

  typedef logic [GEN_W-1:0] gen_t;

  typedef struct packed {
    gen_t   gen;
    ctx_t   ctx;
    slot_t  slot;
    sym_t   sym;
    pidx_t  pidx;
    rslot_t rslot;
    logic   ok;
  } pass_t;

  typedef struct packed {
    gen_t                   gen;
    ctx_t                   ctx;
    slot_t                  slot;
    sym_t                   sym;
    pidx_t                  pidx;
    rslot_t                 rslot;
    sc_t                    sc;
    logic                   pre;
    logic                   new_sym;
    logic                   re_last;
    seq_t                   seq;
    lane_t [PORT_LANES-1:0] lanes;
  } item_t;


  function automatic sc_t alloc_base(prb_t prb);
    return sc_t'({prb, 3'b000}) + sc_t'({prb, 2'b00});
  endfunction

  // Flush generations
  gen_t [NUM_CTX-1:0] gen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (ctx_flush[ctx]) begin
          gen_q[ctx] <= gen_q[ctx] + GEN_W'(1);
        end
      end
    end
  end

  function automatic logic is_live(gen_t gen, ctx_t ctx, gen_t [NUM_CTX-1:0] current,
                                   logic [NUM_CTX-1:0] flush);
    return (gen == current[ctx]) && !flush[ctx];
  endfunction

  // --------------------------------------------------------------------------
  // Pass queue
  // --------------------------------------------------------------------------
  pass_t pass_in;
  logic pass_push;
  logic pass_in_ready;
  logic pass_valid;
  logic pass_pop;
  pass_t pass_head;
  logic [$clog2(PASS_DEPTH+1)-1:0] pass_count;

  assign pass_in.gen = gen_q[sym_event.ctx];
  assign pass_in.ctx = sym_event.ctx;
  assign pass_in.slot = sym_event.slot;
  assign pass_in.sym = sym_event.sym;
  assign pass_in.pidx = sym_event.pidx;
  assign pass_in.rslot = sym_event.rslot;
  assign pass_in.ok = sym_event.status == SYM_OK;
  assign pass_push = sym_event_valid && sym_event.has_job && sym_event.is_pilot
      && sym_event.in_ring && !ctx_flush[sym_event.ctx];

  tce_fifo #(
      .T    (pass_t),
      .DEPTH(PASS_DEPTH)
  ) u_pass_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (pass_push),
      .in_ready (pass_in_ready),
      .in_data  (pass_in),
      .out_valid(pass_valid),
      .out_ready(pass_pop),
      .out_data (pass_head),
      .count    (pass_count)
  );

  // --------------------------------------------------------------------------
  // Pass control and ring reads
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    PASS_IDLE,
    PASS_SETUP,
    PASS_PLAN,
    PASS_PRE,
    PASS_DRAIN,
    PASS_READ
  } pass_state_e;

  // Entry of the decoded subcarrier queue
  typedef struct packed {
    gen_t   gen;
    ctx_t   ctx;
    slot_t  slot;
    sym_t   sym;
    pidx_t  pidx;
    rslot_t rslot;
    sc_t    sc;
    logic   pre;
    logic   re_last;
    logic   first;
  } walk_t;

  typedef struct packed {
    walk_t                  walk;
    logic                   new_sym;
    lane_t [PORT_LANES-1:0] lanes;
  } decoded_t;

  localparam int unsigned DECODE_DEPTH = 8;

  pass_state_e state_q;
  pass_t       pass_q;
  sc_t         walk_sc_q;
  sc_t         last_sc_q;
  sc_t         walk_end;
  logic        pre_done_q;
  seq_t        seq_q;
  logic        release_now;
  logic        pass_live;
  logic        walk_push;
  walk_t       walk_item;

  assign pass_live = is_live(pass_q.gen, pass_q.ctx, gen_q, ctx_flush);

  // Highest subcarrier of any accepted user, from the geometry table
  sc_t  setup_last_sc;
  logic setup_any;

  assign setup_last_sc = last_sc[pass_q.ctx];
  assign setup_any = any_user[pass_q.ctx];

  assign pass_pop = (state_q == PASS_IDLE) && pass_valid;

  // DFT pre-read plan, after the timing ramps are in
  logic                 plan_start;
  logic                 plan_cancel;
  logic                 plan_done;
  logic                 pre_any;
  sc_t                  pre_last_sc;
  logic [MAX_USERS-1:0] smoothed;
  logic                 pre_done;

  assign plan_start = (state_q == PASS_SETUP) && pass_live && pass_q.ok && setup_any
      && timing_ready[pass_q.ctx][pass_q.pidx];
  assign plan_cancel = (state_q == PASS_PLAN) && !pass_live;
  assign walk_end = (state_q == PASS_PRE) ? pre_last_sc : last_sc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= PASS_IDLE;
      pass_q      <= '0;
      walk_sc_q   <= '0;
      last_sc_q   <= '0;
      pre_done_q  <= 1'b0;
      release_now <= 1'b0;
    end else begin
      release_now <= 1'b0;
      case (state_q)
        PASS_IDLE: begin
          if (pass_valid) begin
            pass_q  <= pass_head;
            state_q <= PASS_SETUP;
          end
        end
        PASS_SETUP: begin
          walk_sc_q <= '0;
          last_sc_q <= setup_last_sc;
          if (!pass_live) begin
            state_q <= PASS_IDLE;
          end else if (!pass_q.ok || !setup_any) begin
            release_now <= 1'b1;
            state_q     <= PASS_IDLE;
          end else if (plan_start) begin
            state_q <= PASS_PLAN;
          end
        end
        PASS_PLAN: begin
          pre_done_q <= 1'b0;
          if (!pass_live) begin
            state_q <= PASS_IDLE;
          end else if (plan_done) begin
            state_q <= pre_any ? PASS_PRE : PASS_READ;
          end
        end
        PASS_DRAIN: begin
          walk_sc_q <= '0;
          if (!pass_live) begin
            state_q <= PASS_IDLE;
          end else if (pre_done_q || pre_done) begin
            state_q <= PASS_READ;
          end
        end
        default: begin
          if (!pass_live) begin
            state_q <= PASS_IDLE;
          end else if (walk_push) begin
            if (walk_sc_q == walk_end) begin
              state_q <= (state_q == PASS_PRE) ? PASS_DRAIN : PASS_IDLE;
            end
            walk_sc_q <= walk_sc_q + sc_t'(1);
          end
        end
      endcase
      if (pre_done) begin
        pre_done_q <= 1'b1;
      end
    end
  end

  // Walk the subcarriers through the lane decode
  logic                                  decode_mid_valid;
  ctx_t                                  decode_mid_ctx;
  logic     [$clog2(DECODE_DEPTH+1)-1:0] decoded_count;
  logic     [                       1:0] decode_inflight_q;
  logic                                  dec_valid;
  walk_t                                 dec_walk;
  lane_t    [            PORT_LANES-1:0] dec_lanes;
  logic                                  dec_allocated;
  logic                                  dec_push;
  logic                                  new_pending_q;
  logic                                  decoded_in_ready;
  decoded_t                              decoded_in;
  logic                                  head_valid;
  logic                                  head_pop;
  decoded_t                              head;

  assign walk_item.gen = pass_q.gen;
  assign walk_item.ctx = pass_q.ctx;
  assign walk_item.slot = pass_q.slot;
  assign walk_item.sym = pass_q.sym;
  assign walk_item.pidx = pass_q.pidx;
  assign walk_item.rslot = pass_q.rslot;
  assign walk_item.sc = walk_sc_q;
  assign walk_item.pre = state_q == PASS_PRE;
  assign walk_item.re_last = (walk_sc_q == last_sc_q) && (state_q == PASS_READ);
  assign walk_item.first = (walk_sc_q == '0) && (state_q == PASS_READ);

  assign walk_push = ((state_q == PASS_READ) || (state_q == PASS_PRE)) && pass_live
      && (32'(decoded_count) + 32'(decode_inflight_q) < DECODE_DEPTH);

  tce_ls_lanes #(
      .T(walk_t)
  ) u_lanes (
      .clk          (clk),
      .rst_n        (rst_n),
      .geo          (geo),
      .take_part    (take_part),
      .in_valid     (walk_push),
      .in_ctx       (pass_q.ctx),
      .in_pidx      (pass_q.pidx),
      .in_sc        (walk_sc_q),
      .in_data      (walk_item),
      .out_valid    (dec_valid),
      .out_data     (dec_walk),
      .out_lanes    (dec_lanes),
      .out_allocated(dec_allocated),
      .mid_valid    (decode_mid_valid),
      .mid_ctx      (decode_mid_ctx)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_inflight_q <= '0;
      new_pending_q     <= 1'b0;
    end else begin
      decode_inflight_q <= decode_inflight_q + 2'(walk_push) - 2'(dec_valid);
      if (dec_push) begin
        new_pending_q <= 1'b0;
      end else if (dec_valid && dec_walk.first) begin
        new_pending_q <= 1'b1;
      end
    end
  end

  // Only subcarriers inside an allocation are kept, and the first of each
  // pass starts the symbol. The pre-read keeps the pilot REs of smoothed
  // groups and fetches the pilot value of the group's lowest user only.
  logic dec_smoothed;

  assign dec_smoothed = dec_lanes[0].valid && smoothed[dec_lanes[0].user];
  assign dec_push = dec_valid && dec_allocated && (!dec_walk.pre || dec_smoothed);
  assign decoded_in.walk = dec_walk;
  assign decoded_in.new_sym = dec_walk.first || new_pending_q;

  always_comb begin
    decoded_in.lanes = dec_lanes;
    if (dec_walk.pre) begin
      for (int lane = 1; lane < PORT_LANES; lane++) begin
        decoded_in.lanes[lane] = '0;
      end
    end
  end

  tce_fifo #(
      .T    (decoded_t),
      .DEPTH(DECODE_DEPTH)
  ) u_decoded_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (dec_push),
      .in_ready (decoded_in_ready),
      .in_data  (decoded_in),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (decoded_count)
  );

  // Ring reads from the head of the queue
  logic queue_live;
  logic head_has_lanes;
  logic issue;
  logic credit_ok;
  logic pre_credit;
  logic fetch_push_ready;
  logic item_in_ready;

  assign queue_live = is_live(head.walk.gen, head.walk.ctx, gen_q, ctx_flush);
  assign head_has_lanes = head.lanes[0].valid;
  assign rd_req_valid = head_valid && queue_live && item_in_ready
      && (head.walk.pre ? pre_credit : credit_ok)
      && (!head_has_lanes || fetch_push_ready);
  assign rd_req.rslot = head.walk.rslot;
  assign rd_req.sc = head.walk.sc;
  assign issue = rd_req_valid && rd_req_ready;
  assign head_pop = issue || (head_valid && !queue_live);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
    end else if (issue && !head.walk.pre) begin
      seq_q <= seq_q + SEQ_W'(1);
    end
  end

  // Item queue in read order
  item_t                             item_in;
  logic                              item_valid;
  logic                              item_pop;
  item_t                             item_head;
  logic  [$clog2(OUTSTANDING+1)-1:0] item_count;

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
      .T    (item_t),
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
  logic    [PORT_LANES-1:0] head_mask;
  word_t   [PORT_LANES-1:0] head_words;
  logic                     set_valid;
  logic                     set_pop;
  cplx16_t [PORT_LANES-1:0] set_data;
  logic                     fetch_empty;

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
      .pop_data  (set_data),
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

  // --------------------------------------------------------------------------
  // Join, ECC faults and release
  // --------------------------------------------------------------------------
  logic                    emit_sat;
  logic                    seq_sat;
  logic                    join_ready;
  logic                    join_fire;
  logic                    item_live;
  logic                    item_has_lanes;
  logic                    re_fault;
  logic                    re_zeroed;
  logic                    fault_start;
  logic    [MAX_USERS-1:0] lane_users;
  logic    [MAX_USERS-1:0] faulted_q;
  logic    [MAX_USERS-1:0] rec_pending_q;
  item_t                   rec_item_q;
  cplx16_t [  MAX_ANT-1:0] join_y;

  assign item_has_lanes = item_head.lanes[0].valid;
  assign item_live = is_live(item_head.gen, item_head.ctx, gen_q, ctx_flush);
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
  logic                  fault_q;
  item_t                 fault_item_q;
  logic  [MAX_USERS-1:0] fault_ports_q;

  assign fault_start = join_fire && re_zeroed && item_live && !item_head.pre;

  // A zeroed RE waits until the fault before it has been handled
  assign join_ready = item_valid && rsp_valid && (!item_has_lanes || set_valid)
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
      if (release_now) begin
        rslot_release[pass_q.rslot] <= 1'b1;
      end
      if (join_fire && item_head.re_last && item_live) begin
        rslot_release[item_head.rslot] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Arithmetic and outputs
  // --------------------------------------------------------------------------
  calc_tag_t                          join_tag;
  logic                               calc_valid;
  logic      [  $clog2(WINDOW+1)-1:0] win_count;
  logic      [$clog2(LS_DEPTH+1)-1:0] ls_free;
  logic      [           NUM_CTX-1:0] stats_taken;
  logic      [           NUM_CTX-1:0] ls_busy;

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
      .GEN_W   (GEN_W),
      .HELD_W  (HELD_W),
      .WINDOW  (WINDOW),
      .LS_DEPTH(LS_DEPTH)
  ) u_emit (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_flush     (ctx_flush),
      .gen           (gen_q),
      .port_timing   (port_timing),
      .join_fire     (join_fire && !item_head.pre),
      .join_gen      (item_head.gen),
      .join_tag      (join_tag),
      .join_y        (join_y),
      .join_lanes    (item_head.lanes),
      .join_pilot    (set_data),
      .ls_est_valid  (ls_est_valid),
      .ls_est_ready  (ls_est_ready),
      .ls_est        (ls_est),
      .stats_re_valid(stats_re_valid),
      .stats_re_ready(stats_re_ready),
      .stats_re      (stats_re),
      .calc_valid    (calc_valid),
      .win_count     (win_count),
      .ls_free       (ls_free),
      .stats_taken   (stats_taken),
      .ls_busy       (ls_busy),
      .sat_event     (emit_sat)
  );

  assign sat_event = emit_sat || seq_sat;

  // --------------------------------------------------------------------------
  // DFT pre-read
  // --------------------------------------------------------------------------
  logic               seq_room;
  logic [NUM_CTX-1:0] seq_busy;

  tce_ls_seq #(
      .GEN_W(GEN_W)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_cfg       (ctx_cfg),
      .geo           (geo),
      .take_part     (take_part),
      .ctx_flush     (ctx_flush),
      .gen           (gen_q),
      .port_timing   (port_timing),
      .plan_start    (plan_start),
      .plan_cancel   (plan_cancel),
      .plan_ctx      (pass_q.ctx),
      .plan_pidx     (pass_q.pidx),
      .plan_done     (plan_done),
      .pre_any       (pre_any),
      .pre_last_sc   (pre_last_sc),
      .smoothed      (smoothed),
      .fs_pass_valid (fs_pass_valid),
      .fs_pass_ready (fs_pass_ready),
      .fs_pass       (fs_pass),
      .reserve       (issue && head.walk.pre),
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
      .push_pilot    (set_data[0]),
      .pre_done      (pre_done),
      .comb_seq_valid(comb_seq_valid),
      .comb_seq_ready(comb_seq_ready),
      .comb_seq      (comb_seq),
      .sat_event     (seq_sat),
      .busy          (seq_busy)
  );

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------
  logic [HELD_W-1:0] inflight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + HELD_W'(issue && !head.walk.pre) - HELD_W'(calc_valid);
    end
  end

  // Every read in flight may add an RE to the window and an estimate to each
  // lane queue. The lane credit counts four a read, so that it never shrinks
  // while a request waits for the ring.
  assign credit_ok = (32'(item_count) < OUTSTANDING)
      && (32'(inflight_q) + 32'(win_count) < WINDOW)
      && (PORT_LANES * (32'(inflight_q) + 1) <= 32'(ls_free));

  // A pre-read needs only a place in the sequence queue
  assign pre_credit = (32'(item_count) < OUTSTANDING) && seq_room;

  // --------------------------------------------------------------------------
  // Context activity
  // --------------------------------------------------------------------------
  logic [NUM_CTX-1:0][HELD_W-1:0] held_q;
  logic [NUM_CTX-1:0][HELD_W-1:0] passes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q   <= '0;
      passes_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        // Work of a flushed context stops counting at once, and its stale
        // entries are dropped when they reach the head of their queue
        if (ctx_flush[ctx]) begin
          held_q[ctx]   <= '0;
          passes_q[ctx] <= '0;
        end else begin
          held_q[ctx] <= held_q[ctx]
              + HELD_W'(walk_push && (state_q == PASS_READ) && (pass_q.ctx == ctx_t'(ctx)))
              - HELD_W'(dec_valid && !dec_allocated && !dec_walk.pre
                        && (dec_walk.ctx == ctx_t'(ctx)) && (dec_walk.gen == gen_q[ctx]))
              - HELD_W'(stats_taken[ctx]);
          passes_q[ctx] <= passes_q[ctx]
              + HELD_W'(pass_push && (sym_event.ctx == ctx_t'(ctx)))
              - HELD_W'(pass_pop && (pass_head.ctx == ctx_t'(ctx))
                        && (pass_head.gen == gen_q[ctx]));
        end
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      busy[ctx] = (held_q[ctx] != '0) || (passes_q[ctx] != '0) || ls_busy[ctx] || seq_busy[ctx]
          || ((state_q != PASS_IDLE) && (pass_q.ctx == ctx_t'(ctx)))
          || (decode_mid_valid && (decode_mid_ctx == ctx_t'(ctx)) && !ctx_flush[ctx])
          || ((rec_pending_q != '0) && (rec_item_q.ctx == ctx_t'(ctx)))
          || (fault_q && (fault_item_q.ctx == ctx_t'(ctx)))
          || (abort_valid && (abort_req.ctx == ctx_t'(ctx)))
          || (release_now && (pass_q.ctx == ctx_t'(ctx)));
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  pass_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) pass_push |-> pass_in_ready);

  response_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_valid |-> rd_rsp_ready);

  rd_req_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> (rd_req_valid && $stable(
      rd_req
  )) || !pass_live);

`endif

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
