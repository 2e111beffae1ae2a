// LS estimates and pilot REs of the estimation pass
module tce_ls_emit
  import tce_pkg::*;
  import tce_ls_pkg::*;
#(
    parameter int unsigned GEN_W = 2,
    parameter int unsigned HELD_W = 8,
    parameter int unsigned WINDOW = 32,
    parameter int unsigned LS_DEPTH = 32
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic             [NUM_CTX-1:0]            ctx_flush,
    input logic             [NUM_CTX-1:0][GEN_W-1:0] gen,
    input port_timing_tab_t                          port_timing,

    output logic                       join_ready,
    input  logic                       join_fire,
    input  logic      [     GEN_W-1:0] join_gen,
    input  calc_tag_t                  join_tag,
    input  cplx16_t   [   MAX_ANT-1:0] join_y,
    input  lane_t     [PORT_LANES-1:0] join_lanes,
    input  cplx16_t   [PORT_LANES-1:0] join_pilot,

    output logic      ls_est_valid,
    input  logic      ls_est_ready,
    output ls_est_t   ls_est,
    output logic      stats_re_valid,
    input  logic      stats_re_ready,
    output stats_re_t stats_re,

    output logic [  $clog2(WINDOW+1)-1:0] win_count,
    output logic [$clog2(LS_DEPTH+1)-1:0] ls_free,
    output logic [           NUM_CTX-1:0] stats_taken,
    output logic [           NUM_CTX-1:0] ls_busy,
    output logic                          sat_event
);

  // Tags and lane records are copied whole and read in part
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned TAB_DEPTH = 1 << SEQ_W;
  localparam int unsigned TAB_W = MAX_ANT * $bits(cplx16_t) + 1;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned LANE_W = $clog2(PORT_LANES);
  localparam int unsigned CALC_STAGES = 6;
  localparam int unsigned LS_LEVEL_W = $clog2(LS_DEPTH + 1);

  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [LANE_W-1:0] lane_index_t;

  // Pilot RE, queued when it enters and read by tce_stats
  typedef struct packed {
    gen_t                  gen;
    ctx_t                  ctx;
    pidx_t                 pidx;
    sym_t                  sym;
    sc_t                   sc;
    logic                  last;
    logic                  fault;
    cplx16_t [MAX_ANT-1:0] y;
    logic [MAX_PORTS-1:0]  port_valid;
    user_t [MAX_PORTS-1:0] port_user;
    port_t [MAX_PORTS-1:0] port_idx;
  } re_entry_t;

  // Lane results of a pilot RE, queued once its last lane is done
  typedef struct packed {
    cplx16_t [MAX_PORTS-1:0] pilot;
    seq_t [MAX_PORTS-1:0]    ptr;
  } lane_entry_t;

  typedef struct packed {
    re_entry_t   re;
    lane_entry_t lanes;
  } window_t;

  typedef struct packed {
    gen_t    gen;
    ls_est_t est;
  } ls_item_t;

  typedef struct packed {
    logic                  fault;
    cplx16_t [MAX_ANT-1:0] h;
  } tab_t;

  // Fields of a lane that the arithmetic does not carry
  typedef struct packed {
    gen_t        gen;
    lane_index_t index;
    logic        last;
    user_t       first_user;
  } side_t;

  function automatic logic is_live(gen_t item_gen, ctx_t ctx, gen_t [NUM_CTX-1:0] current,
                                   logic [NUM_CTX-1:0] flush);
    return (item_gen == current[ctx]) && !flush[ctx];
  endfunction

  // Phase step of a user, zero where its entry is not valid
  function automatic phase_t user_step(port_timing_tab_t timing, ctx_t ctx, user_t user);
    return timing[ctx][user][0].valid ? timing[ctx][user][0].phase_step : '0;
  endfunction

  // --------------------------------------------------------------------------
  // Lanes of an RE, one a cycle
  // --------------------------------------------------------------------------
  // The pilot reads of the join already take one cycle a lane, so one lane
  // of arithmetic keeps pace with the pass.
  typedef struct packed {
    gen_t                     gen;
    calc_tag_t                tag;
    cplx16_t [MAX_ANT-1:0]    y;
    lane_t [PORT_LANES-1:0]   lanes;
    cplx16_t [PORT_LANES-1:0] pilot;
  } held_re_t;

  logic        hold_valid_q;
  held_re_t    hold_q;
  lane_index_t index_q;
  lane_t       item_lane;
  cplx16_t     item_pilot;
  logic        item_more;
  logic        item_last;

  // Select the lane operands
  always_comb begin
    item_lane = hold_q.lanes[index_q];
    item_pilot = hold_q.pilot[index_q];
    item_more  = (index_q != lane_index_t'(PORT_LANES - 1))
        && hold_q.lanes[lane_index_t'(index_q + lane_index_t'(1))].valid;
    item_last = !item_more;
  end

  logic join_lanes_fire;
  logic sym_pending_q;

  assign join_ready      = !hold_valid_q || item_last;
  assign join_lanes_fire = join_fire && join_lanes[0].valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      index_q      <= '0;
    end else if (join_lanes_fire) begin
      hold_valid_q <= 1'b1;
      index_q      <= '0;
    end else if (hold_valid_q) begin
      hold_valid_q <= item_more;
      index_q      <= index_q + lane_index_t'(1);
    end
  end

  // An RE without lanes goes straight to the window, so a symbol start that
  // it carries is kept for the next RE with lanes, which clears the
  // despreading slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_pending_q <= 1'b0;
    end else if (join_lanes_fire) begin
      sym_pending_q <= 1'b0;
    end else if (join_fire && join_tag.new_sym) begin
      sym_pending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (join_lanes_fire) begin
      hold_q.gen         <= join_gen;
      hold_q.tag         <= join_tag;
      hold_q.tag.new_sym <= join_tag.new_sym || sym_pending_q;
      hold_q.y           <= join_y;
      hold_q.lanes       <= join_lanes;
      hold_q.pilot       <= join_pilot;
    end
  end

  // --------------------------------------------------------------------------
  // Ramp of the RE's first user onto the pilot
  // --------------------------------------------------------------------------
  typedef struct packed {
    side_t                 side;
    calc_tag_t             tag;
    cplx16_t [MAX_ANT-1:0] y;
    lane_t                 lane;
    cplx16_t               pilot;
  } ramp_item_t;

  ramp_item_t            item;
  ramp_item_t            ramp_item;
  logic                  ramp_valid;
  phase_t     [0:0]      ramp_step;
  logic       [0:0]      ramp_present;
  sc_t        [0:0]      ramp_pos;
  cplx16_t    [0:0][0:0] ramp_pilot_in;
  cplx16_t    [0:0][0:0] ramp_pilot;
  logic                  ramp_sat;

  always_comb begin
    item.side.gen        = hold_q.gen;
    item.side.index      = index_q;
    item.side.last       = item_last;
    item.side.first_user = hold_q.lanes[0].user;
    item.tag             = hold_q.tag;
    item.tag.new_sym     = hold_q.tag.new_sym && (index_q == '0);
    item.y               = hold_q.y;
    item.lane            = item_lane;
    item.pilot           = item_pilot;
    ramp_step[0]         = user_step(port_timing, hold_q.tag.ctx, hold_q.lanes[0].user);
    ramp_present[0]      = item_lane.valid;
    ramp_pos[0]          = hold_q.tag.sc;
    ramp_pilot_in[0][0]  = item_pilot;
  end

  tce_ls_rot #(
      .T      (ramp_item_t),
      .NLANE  (1),
      .NANT   (1),
      .FORWARD(1'b1)
  ) u_ramp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hold_valid_q),
      .in_data  (item),
      .in_step  (ramp_step),
      .in_emit  (ramp_present),
      .in_pos   (ramp_pos),
      .in_h     (ramp_pilot_in),
      .out_valid(ramp_valid),
      .out_data (ramp_item),
      .out_h    (ramp_pilot),
      .out_sat  (ramp_sat)
  );

  // --------------------------------------------------------------------------
  // Arithmetic
  // --------------------------------------------------------------------------
  // The generation rides beside the arithmetic so that stale items are
  // counted out at the end instead of vanishing inside it.
  side_t [CALC_STAGES-1:0] side_q;
  logic  [CALC_STAGES-1:0] ramp_sat_q;

  always_ff @(posedge clk) begin
    side_q[0]     <= ramp_item.side;
    ramp_sat_q[0] <= ramp_sat;
    for (int stage = 1; stage < CALC_STAGES; stage++) begin
      side_q[stage]     <= side_q[stage-1];
      ramp_sat_q[stage] <= ramp_sat_q[stage-1];
    end
  end

  typedef struct packed {
    ctx_t  ctx;
    pidx_t pidx;
    sym_t  sym;
    seq_t  seq;
    user_t user;
    port_t port;
    logic  first;
    logic  last;
  } calc_key_t;

  typedef struct packed {
    side_t     side;
    calc_key_t key;
    cplx16_t   pilot_full;
    logic      emit;
    sc_t       pos;
    logic      fault;
    seq_t      apply_ptr;
    seq_t      write_ptr;
    logic      sat;
  } calc_out_t;

  logic                                 raw_valid;
  calc_out_t                            raw;
  calc_tag_t                            raw_tag;
  lane_t                                raw_lane;
  cplx16_t   [        0:0][MAX_ANT-1:0] raw_h;
  logic      [NUM_CTX-1:0]              calc_busy;
  logic                                 calc_raw_sat;

  tce_ls_calc #(
      .NLANE (1),
      .NANT  (MAX_ANT),
      .NGROUP(1)
  ) u_calc (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_flush     ('0),
      .in_valid      (ramp_valid),
      .in_tag        (ramp_item.tag),
      .in_y          (ramp_item.y),
      .in_lanes      (ramp_item.lane),
      .in_pilot      (ramp_item.pilot),
      .in_pilot_ramp (ramp_pilot[0]),
      .out_valid     (raw_valid),
      .out_tag       (raw_tag),
      .out_lanes     (raw_lane),
      .out_pilot_full(raw.pilot_full),
      .out_emit      (raw.emit),
      .out_h         (raw_h),
      .out_pos       (raw.pos),
      .out_fault     (raw.fault),
      .out_apply_ptr (raw.apply_ptr),
      .out_write_ptr (raw.write_ptr),
      .out_sat       (calc_raw_sat),
      .busy          (calc_busy)
  );

  assign raw.side      = side_q[CALC_STAGES-1];
  assign raw.key.ctx   = raw_tag.ctx;
  assign raw.key.pidx  = raw_tag.pidx;
  assign raw.key.sym   = raw_tag.sym;
  assign raw.key.seq   = raw_tag.seq;
  assign raw.key.user  = raw_lane.user;
  assign raw.key.port  = raw_lane.port;
  assign raw.key.first = raw_lane.emit_first;
  assign raw.key.last  = raw_lane.emit_last;
  assign raw.sat       = calc_raw_sat || ramp_sat_q[CALC_STAGES-1];

  // Take the lane user's ramp relative to the first user off its estimate
  phase_t    [0:0]              relative_step;
  logic                         done_valid;
  calc_out_t                    done;
  cplx16_t   [0:0][MAX_ANT-1:0] done_h;
  logic                         rot_sat;
  logic                         done_live;

  assign relative_step[0] = user_step(
      port_timing, raw_tag.ctx, raw_lane.user
  ) - user_step(
      port_timing, raw_tag.ctx, raw.side.first_user
  );

  tce_ls_rot #(
      .T      (calc_out_t),
      .NLANE  (1),
      .NANT   (MAX_ANT),
      .FORWARD(1'b0)
  ) u_rot (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (raw_valid),
      .in_data  (raw),
      .in_step  (relative_step),
      .in_emit  (raw.emit),
      .in_pos   (raw.pos),
      .in_h     (raw_h),
      .out_valid(done_valid),
      .out_data (done),
      .out_h    (done_h),
      .out_sat  (rot_sat)
  );

  logic re_done;

  assign done_live = done_valid && is_live(done.side.gen, done.key.ctx, gen, ctx_flush);
  assign re_done   = done_valid && done.side.last;

  // Count a saturation once an RE, at its last lane
  logic re_sat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_sat_q <= 1'b0;
    end else if (done_valid) begin
      re_sat_q <= !done.side.last && (re_sat_q || done.sat || rot_sat);
    end
  end

  assign sat_event = re_done && (re_sat_q || done.sat || rot_sat) && is_live(
      done.side.gen, done.key.ctx, gen, ctx_flush
  );

  // --------------------------------------------------------------------------
  // Estimate table, one RAM per lane
  // --------------------------------------------------------------------------
  logic [PORT_LANES-1:0][TAB_DEPTH-1:0] tab_valid_q;
  logic [PORT_LANES-1:0]                tab_rd_en;
  seq_t [PORT_LANES-1:0]                tab_rd_addr;
  logic [PORT_LANES-1:0][    TAB_W-1:0] tab_rd_data;
  logic [PORT_LANES-1:0]                tab_wr_en;
  tab_t                                 tab_wr;

  assign tab_wr.fault = done.fault;
  assign tab_wr.h     = done_h[0];

  for (genvar lane = 0; lane < PORT_LANES; lane++) begin : g_tab
    assign tab_wr_en[lane] = done_valid && done.emit && (done.side.index == lane_index_t'(lane));

    tce_ram_1r1w #(
        .WIDTH(TAB_W),
        .DEPTH(TAB_DEPTH)
    ) u_tab (
        .clk    (clk),
        .wr_en  (tab_wr_en[lane]),
        .wr_addr(done.write_ptr),
        .wr_data(tab_wr),
        .rd_en  (tab_rd_en[lane]),
        .rd_addr(tab_rd_addr[lane]),
        .rd_data(tab_rd_data[lane])
    );
  end

  // The first lane of an RE retires its table index, and every estimate
  // marks its own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_valid_q <= '0;
    end else if (done_valid) begin
      for (int lane = 0; lane < PORT_LANES; lane++) begin
        for (int entry = 0; entry < TAB_DEPTH; entry++) begin
          if (tab_wr_en[lane] && (done.write_ptr == seq_t'(entry))) begin
            tab_valid_q[lane][entry] <= 1'b1;
          end else if ((done.side.index == '0) && (done.key.seq == seq_t'(entry))) begin
            tab_valid_q[lane][entry] <= 1'b0;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // LS estimates to tce_finterp
  // --------------------------------------------------------------------------
  logic                      ls_push;
  ls_item_t                  ls_in;
  logic                      ls_in_ready;
  logic                      ls_out_valid;
  logic                      ls_out_pop;
  ls_item_t                  ls_out;
  logic                      ls_out_live;
  logic     [LS_LEVEL_W-1:0] ls_count;

  assign ls_push         = done_live && done.emit;
  assign ls_in.gen       = done.side.gen;
  assign ls_in.est.ctx   = done.key.ctx;
  assign ls_in.est.user  = done.key.user;
  assign ls_in.est.port  = done.key.port;
  assign ls_in.est.pidx  = done.key.pidx;
  assign ls_in.est.sym   = done.key.sym;
  assign ls_in.est.sc    = done.pos;
  assign ls_in.est.first = done.key.first;
  assign ls_in.est.last  = done.key.last;
  assign ls_in.est.fault = done.fault;
  assign ls_in.est.h     = done_h[0];

  tce_fifo #(
      .T    (ls_item_t),
      .DEPTH(LS_DEPTH)
  ) u_ls_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (ls_push),
      .in_ready (ls_in_ready),
      .in_data  (ls_in),
      .out_valid(ls_out_valid),
      .out_ready(ls_out_pop),
      .out_data (ls_out),
      .count    (ls_count)
  );

  // Leave room for four estimates of every RE in the arithmetic, less those
  // that it has already queued, so that the read credit never shrinks
  logic [HELD_W-1:0] pending_q;
  logic [LANE_W-1:0] partial_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      partial_q <= '0;
    end else begin
      pending_q <= pending_q + HELD_W'(join_lanes_fire) - HELD_W'(re_done);
      if (re_done) begin
        partial_q <= '0;
      end else if (ls_push) begin
        partial_q <= partial_q + LANE_W'(1);
      end
    end
  end

  assign ls_free = LS_LEVEL_W'(LS_DEPTH - 32'(ls_count) - PORT_LANES * 32'(pending_q)
      + 32'(partial_q));
  assign ls_out_live = is_live(ls_out.gen, ls_out.est.ctx, gen, ctx_flush);
  assign ls_est_valid = ls_out_valid && ls_out_live;
  assign ls_est = ls_out.est;
  assign ls_out_pop = ls_out_valid && (!ls_out_live || ls_est_ready);

  // --------------------------------------------------------------------------
  // RE window and pilot REs to tce_stats
  // --------------------------------------------------------------------------
  re_entry_t re_in;
  logic      re_in_ready;
  logic      re_valid;
  re_entry_t re_head;
  logic      win_pop;

  always_comb begin
    re_in.gen   = join_gen;
    re_in.ctx   = join_tag.ctx;
    re_in.pidx  = join_tag.pidx;
    re_in.sym   = join_tag.sym;
    re_in.sc    = join_tag.sc;
    re_in.last  = join_tag.re_last;
    re_in.fault = join_tag.re_fault;
    re_in.y     = join_y;
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      re_in.port_valid[lane] = join_lanes[lane].valid;
      re_in.port_user[lane]  = join_lanes[lane].valid ? join_lanes[lane].user : '0;
      re_in.port_idx[lane]   = join_lanes[lane].valid ? join_lanes[lane].port : '0;
    end
  end

  // Queue every RE of the normal pass as it is joined. The read credit
  // counts it from its ring read until it leaves this queue.
  tce_fifo #(
      .T    (re_entry_t),
      .DEPTH(WINDOW)
  ) u_re_window (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (join_fire),
      .in_ready (re_in_ready),
      .in_data  (re_in),
      .out_valid(re_valid),
      .out_ready(win_pop),
      .out_data (re_head),
      .count    (win_count)
  );

  // Gather the lane results of an RE
  cplx16_t     [      PORT_LANES-1:0] gather_pilot_q;
  seq_t        [      PORT_LANES-1:0] gather_ptr_q;
  lane_entry_t                        lane_in;
  logic                               lane_in_ready;
  logic                               lane_valid;
  lane_entry_t                        lane_head;
  logic        [$clog2(WINDOW+1)-1:0] lane_count;
  logic                               lane_pop;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      if (done_valid && (done.side.index == lane_index_t'(lane))) begin
        gather_pilot_q[lane] <= done.pilot_full;
        gather_ptr_q[lane]   <= done.apply_ptr;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      if (done.side.index == lane_index_t'(lane)) begin
        lane_in.pilot[lane] = done.pilot_full;
        lane_in.ptr[lane]   = done.apply_ptr;
      end else begin
        lane_in.pilot[lane] = gather_pilot_q[lane];
        lane_in.ptr[lane]   = gather_ptr_q[lane];
      end
    end
  end

  tce_fifo #(
      .T    (lane_entry_t),
      .DEPTH(WINDOW)
  ) u_lane_window (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (re_done),
      .in_ready (lane_in_ready),
      .in_data  (lane_in),
      .out_valid(lane_valid),
      .out_ready(lane_pop),
      .out_data (lane_head),
      .count    (lane_count)
  );

  // The head leaves once every lane's estimate is in the table
  logic                                win_valid;
  window_t                             win_head;
  logic                                head_ready;
  logic                                head_live;
  logic                                read_q;
  window_t                             read_item_q;
  logic      [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic                                out_in_ready;
  stats_re_t                           out_item;

  assign win_valid      = re_valid && (!re_head.port_valid[0] || lane_valid);
  assign win_head.re    = re_head;
  assign win_head.lanes = lane_head;

  always_comb begin
    head_ready = 1'b1;
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      if (win_head.re.port_valid[lane] && !tab_valid_q[lane][win_head.lanes.ptr[lane]]) begin
        head_ready = 1'b0;
      end
      tab_rd_addr[lane] = win_head.lanes.ptr[lane];
    end
  end

  assign head_live = is_live(win_head.re.gen, win_head.re.ctx, gen, ctx_flush);
  assign win_pop = win_valid && (!head_live
      || (head_ready && (32'(out_count) + 32'(read_q) < OUT_DEPTH)));
  assign tab_rd_en = (win_pop && head_live) ? win_head.re.port_valid : '0;
  assign lane_pop = win_pop && win_head.re.port_valid[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= win_pop && head_live;
    end
  end

  always_ff @(posedge clk) begin
    if (win_pop) begin
      read_item_q <= win_head;
    end
  end

  always_comb begin
    out_item.ctx        = read_item_q.re.ctx;
    out_item.pidx       = read_item_q.re.pidx;
    out_item.sym        = read_item_q.re.sym;
    out_item.sc         = read_item_q.re.sc;
    out_item.last       = read_item_q.re.last;
    out_item.fault      = read_item_q.re.fault && (read_item_q.re.port_valid != '0);
    out_item.y          = read_item_q.re.y;
    out_item.port_valid = read_item_q.re.port_valid;
    out_item.port_user  = read_item_q.re.port_user;
    out_item.port_idx   = read_item_q.re.port_idx;
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      tab_t entry;
      entry = tab_t'(tab_rd_data[lane]);
      out_item.pilot[lane] = read_item_q.re.port_valid[lane] ? read_item_q.lanes.pilot[lane] : '0;
      out_item.h_ls[lane] = read_item_q.re.port_valid[lane] ? entry.h : '0;
    end
  end

  logic stats_out_valid;
  logic stats_out_pop;
  logic stats_out_live;
  typedef struct packed {
    gen_t      gen;
    stats_re_t re;
  } stats_item_t;
  stats_item_t stats_in;
  stats_item_t stats_out;

  assign stats_in.gen = read_item_q.re.gen;
  assign stats_in.re  = out_item;

  tce_fifo #(
      .T    (stats_item_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (read_q),
      .in_ready (out_in_ready),
      .in_data  (stats_in),
      .out_valid(stats_out_valid),
      .out_ready(stats_out_pop),
      .out_data (stats_out),
      .count    (out_count)
  );

  assign stats_out_live = is_live(stats_out.gen, stats_out.re.ctx, gen, ctx_flush);
  assign stats_re_valid = stats_out_valid && stats_out_live;
  assign stats_re = stats_out.re;
  assign stats_out_pop = stats_out_valid && (!stats_out_live || stats_re_ready);

  assign stats_taken = {NUM_CTX{stats_out_pop && stats_out_live}}
      & (NUM_CTX'(1) << stats_out.re.ctx);

  // Estimates of each context in the queue
  logic [NUM_CTX-1:0][LS_LEVEL_W-1:0] ls_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_held_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (ctx_flush[ctx]) begin
          ls_held_q[ctx] <= '0;
        end else begin
          ls_held_q[ctx] <= ls_held_q[ctx] + LS_LEVEL_W'(ls_push && (done.key.ctx == ctx_t'(ctx)))
              - LS_LEVEL_W'(ls_out_pop && ls_out_live && (ls_out.est.ctx == ctx_t'(ctx)));
        end
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) ls_busy[ctx] = ls_held_q[ctx] != '0;
  end

  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // Assertions
  join_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) join_lanes_fire |-> join_ready);

  re_window_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) join_fire |-> re_in_ready);

  window_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) re_done |-> lane_in_ready);

  window_pair_a :
  assert property (@(posedge clk) disable iff (!rst_n) lane_valid |-> re_valid);

  ls_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(ls_count) + PORT_LANES * 32'(pending_q) <= LS_DEPTH + 32'(partial_q));

  ls_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) ls_push |-> ls_in_ready);

  out_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_q |-> out_in_ready);

  ls_est_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ls_est_valid && !ls_est_ready |=> (ls_est_valid && $stable(
      ls_est
  )) || (ctx_flush != '0) || ($past(
      ctx_flush
  ) != '0));

  stats_re_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      stats_re_valid && !stats_re_ready |=> (stats_re_valid && $stable(
      stats_re
  )) || (ctx_flush != '0) || ($past(
      ctx_flush
  ) != '0));
`endif

endmodule
