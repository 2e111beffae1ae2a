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

    input logic                       join_fire,
    input logic      [     GEN_W-1:0] join_gen,
    input calc_tag_t                  join_tag,
    input cplx16_t   [   MAX_ANT-1:0] join_y,
    input lane_t     [PORT_LANES-1:0] join_lanes,
    input cplx16_t   [PORT_LANES-1:0] join_pilot,

    output logic      ls_est_valid,
    input  logic      ls_est_ready,
    output ls_est_t   ls_est,
    output logic      stats_re_valid,
    input  logic      stats_re_ready,
    output stats_re_t stats_re,

    output logic                          calc_valid,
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

  typedef logic [GEN_W-1:0] gen_t;

  typedef struct packed {
    gen_t                    gen;
    ctx_t                    ctx;
    pidx_t                   pidx;
    sym_t                    sym;
    sc_t                     sc;
    logic                    last;
    logic                    fault;
    cplx16_t [MAX_ANT-1:0]   y;
    logic [MAX_PORTS-1:0]    port_valid;
    user_t [MAX_PORTS-1:0]   port_user;
    port_t [MAX_PORTS-1:0]   port_idx;
    cplx16_t [MAX_PORTS-1:0] pilot;
    seq_t [MAX_PORTS-1:0]    ptr;
  } window_t;

  typedef struct packed {
    gen_t    gen;
    ls_est_t est;
  } ls_item_t;

  typedef struct packed {
    logic                  fault;
    cplx16_t [MAX_ANT-1:0] h;
  } tab_t;

  function automatic logic is_live(gen_t item_gen, ctx_t ctx, gen_t [NUM_CTX-1:0] current,
                                   logic [NUM_CTX-1:0] flush);
    return (item_gen == current[ctx]) && !flush[ctx];
  endfunction

  // Phase step of a user, zero where its entry is not valid
  function automatic phase_t user_step(port_timing_tab_t timing, ctx_t ctx, user_t user);
    return timing[ctx][user][0].valid ? timing[ctx][user][0].phase_step : '0;
  endfunction

  // --------------------------------------------------------------------------
  // Ramp of the RE's first user onto the pilots
  // --------------------------------------------------------------------------
  typedef struct packed {
    gen_t                     gen;
    calc_tag_t                tag;
    cplx16_t [MAX_ANT-1:0]    y;
    lane_t [PORT_LANES-1:0]   lanes;
    cplx16_t [PORT_LANES-1:0] pilot;
  } join_item_t;

  join_item_t                       join_item;
  join_item_t                       ramp_item;
  logic                             ramp_valid;
  phase_t     [PORT_LANES-1:0]      ramp_step;
  logic       [PORT_LANES-1:0]      ramp_present;
  sc_t        [PORT_LANES-1:0]      ramp_pos;
  cplx16_t    [PORT_LANES-1:0][0:0] ramp_pilot_in;
  cplx16_t    [PORT_LANES-1:0][0:0] ramp_pilot;
  logic                             ramp_sat;

  always_comb begin
    join_item.gen   = join_gen;
    join_item.tag   = join_tag;
    join_item.y     = join_y;
    join_item.lanes = join_lanes;
    join_item.pilot = join_pilot;
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      ramp_step[lane]        = user_step(port_timing, join_tag.ctx, join_lanes[0].user);
      ramp_present[lane]     = join_lanes[lane].valid;
      ramp_pos[lane]         = join_tag.sc;
      ramp_pilot_in[lane][0] = join_pilot[lane];
    end
  end

  tce_ls_rot #(
      .T      (join_item_t),
      .NLANE  (PORT_LANES),
      .NANT   (1),
      .FORWARD(1'b1)
  ) u_ramp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (join_fire),
      .in_data  (join_item),
      .in_step  (ramp_step),
      .in_emit  (ramp_present),
      .in_pos   (ramp_pos),
      .in_h     (ramp_pilot_in),
      .out_valid(ramp_valid),
      .out_data (ramp_item),
      .out_h    (ramp_pilot),
      .out_sat  (ramp_sat)
  );

  cplx16_t [PORT_LANES-1:0] calc_pilot_ramp;

  always_comb begin
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      calc_pilot_ramp[lane] = ramp_pilot[lane][0];
    end
  end

  // --------------------------------------------------------------------------
  // Arithmetic
  // --------------------------------------------------------------------------
  // The generation rides beside the arithmetic so that stale items are
  // counted out at the end instead of vanishing inside it.
  localparam int unsigned CALC_STAGES = 6;
  gen_t [CALC_STAGES-1:0] calc_gen_q;

  logic [CALC_STAGES-1:0] ramp_sat_q;
  logic                   calc_raw_sat;

  always_ff @(posedge clk) begin
    calc_gen_q[0] <= ramp_item.gen;
    ramp_sat_q[0] <= ramp_sat;
    for (int stage = 1; stage < CALC_STAGES; stage++) begin
      calc_gen_q[stage] <= calc_gen_q[stage-1];
      ramp_sat_q[stage] <= ramp_sat_q[stage-1];
    end
  end

  typedef struct packed {
    gen_t                     gen;
    calc_tag_t                tag;
    cplx16_t [MAX_ANT-1:0]    y;
    lane_t [PORT_LANES-1:0]   lanes;
    cplx16_t [PORT_LANES-1:0] pilot_full;
    logic [PORT_LANES-1:0]    emit;
    sc_t [PORT_LANES-1:0]     pos;
    logic [PORT_LANES-1:0]    fault;
    seq_t [PORT_LANES-1:0]    apply_ptr;
    seq_t [PORT_LANES-1:0]    write_ptr;
    logic                     sat;
  } calc_out_t;

  logic                                    raw_valid;
  calc_out_t                               raw;
  cplx16_t   [PORT_LANES-1:0][MAX_ANT-1:0] raw_h;
  logic      [   NUM_CTX-1:0]              calc_busy;

  calc_out_t                               calc_out;
  calc_tag_t                               calc_tag;
  cplx16_t   [   MAX_ANT-1:0]              calc_y;
  lane_t     [PORT_LANES-1:0]              calc_lanes;
  cplx16_t   [PORT_LANES-1:0]              calc_pilot_full;
  logic      [PORT_LANES-1:0]              calc_emit;
  cplx16_t   [PORT_LANES-1:0][MAX_ANT-1:0] calc_h;
  sc_t       [PORT_LANES-1:0]              calc_pos;
  logic      [PORT_LANES-1:0]              calc_fault;
  seq_t      [PORT_LANES-1:0]              calc_apply_ptr;
  seq_t      [PORT_LANES-1:0]              calc_write_ptr;
  gen_t                                    calc_gen;
  logic                                    calc_sat;
  logic                                    rot_sat;
  logic                                    calc_live;

  tce_ls_calc #(
      .NANT  (MAX_ANT),
      .NGROUP(1)
  ) u_calc (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_flush     ('0),
      .in_valid      (ramp_valid),
      .in_tag        (ramp_item.tag),
      .in_y          (ramp_item.y),
      .in_lanes      (ramp_item.lanes),
      .in_pilot      (ramp_item.pilot),
      .in_pilot_ramp (calc_pilot_ramp),
      .out_valid     (raw_valid),
      .out_tag       (raw.tag),
      .out_y         (raw.y),
      .out_lanes     (raw.lanes),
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

  assign raw.gen = calc_gen_q[CALC_STAGES-1];
  assign raw.sat = calc_raw_sat || ramp_sat_q[CALC_STAGES-1];

  // Take each user's ramp relative to the first user off its estimates
  phase_t [PORT_LANES-1:0] relative_step;

  always_comb begin
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      relative_step[lane] = user_step(port_timing, raw.tag.ctx, raw.lanes[lane].user) -
          user_step(port_timing, raw.tag.ctx, raw.lanes[0].user);
    end
  end

  tce_ls_rot #(
      .T      (calc_out_t),
      .NLANE  (PORT_LANES),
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
      .out_valid(calc_valid),
      .out_data (calc_out),
      .out_h    (calc_h),
      .out_sat  (rot_sat)
  );

  assign calc_tag        = calc_out.tag;
  assign calc_y          = calc_out.y;
  assign calc_lanes      = calc_out.lanes;
  assign calc_pilot_full = calc_out.pilot_full;
  assign calc_emit       = calc_out.emit;
  assign calc_pos        = calc_out.pos;
  assign calc_fault      = calc_out.fault;
  assign calc_apply_ptr  = calc_out.apply_ptr;
  assign calc_write_ptr  = calc_out.write_ptr;
  assign calc_gen        = calc_out.gen;
  assign calc_sat        = calc_out.sat;

  assign calc_live       = calc_valid && is_live(calc_gen, calc_tag.ctx, gen, ctx_flush);
  assign sat_event       = (calc_sat || rot_sat) && calc_live;

  // --------------------------------------------------------------------------
  // Estimate table, one RAM per lane
  // --------------------------------------------------------------------------
  logic [PORT_LANES-1:0][TAB_DEPTH-1:0] tab_valid_q;
  logic [PORT_LANES-1:0]                tab_rd_en;
  seq_t [PORT_LANES-1:0]                tab_rd_addr;
  logic [PORT_LANES-1:0][    TAB_W-1:0] tab_rd_data;

  for (genvar lane = 0; lane < PORT_LANES; lane++) begin : g_tab
    tab_t tab_wr;

    assign tab_wr.fault = calc_fault[lane];
    assign tab_wr.h     = calc_h[lane];

    tce_ram_1r1w #(
        .WIDTH(TAB_W),
        .DEPTH(TAB_DEPTH)
    ) u_tab (
        .clk    (clk),
        .wr_en  (calc_valid && calc_emit[lane]),
        .wr_addr(calc_write_ptr[lane]),
        .wr_data(tab_wr),
        .rd_en  (tab_rd_en[lane]),
        .rd_addr(tab_rd_addr[lane]),
        .rd_data(tab_rd_data[lane])
    );
  end

  // An RE retires its table index, and every estimate marks its own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_valid_q <= '0;
    end else if (calc_valid) begin
      for (int lane = 0; lane < PORT_LANES; lane++) begin
        tab_valid_q[lane][calc_tag.seq] <= 1'b0;
        if (calc_emit[lane]) begin
          tab_valid_q[lane][calc_write_ptr[lane]] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // LS estimates to tce_finterp
  // --------------------------------------------------------------------------
  logic     [PORT_LANES-1:0] ls_mask;
  ls_item_t [PORT_LANES-1:0] ls_data;
  logic                      ls_empty;
  logic                      ls_out_valid;
  logic                      ls_out_pop;
  ls_item_t                  ls_out;
  logic                      ls_out_live;

  always_comb begin
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      ls_mask[lane]           = calc_live && calc_emit[lane];
      ls_data[lane].gen       = calc_gen;
      ls_data[lane].est.ctx   = calc_tag.ctx;
      ls_data[lane].est.user  = calc_lanes[lane].user;
      ls_data[lane].est.port  = calc_lanes[lane].port;
      ls_data[lane].est.pidx  = calc_tag.pidx;
      ls_data[lane].est.sym   = calc_tag.sym;
      ls_data[lane].est.sc    = calc_pos[lane];
      ls_data[lane].est.first = calc_lanes[lane].emit_first;
      ls_data[lane].est.last  = calc_lanes[lane].emit_last;
      ls_data[lane].est.fault = calc_fault[lane];
      ls_data[lane].est.h     = calc_h[lane];
    end
  end

  tce_ls_merge #(
      .T    (ls_item_t),
      .DEPTH(LS_DEPTH)
  ) u_ls_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_mask  (ls_mask),
      .in_data  (ls_data),
      .out_valid(ls_out_valid),
      .out_ready(ls_out_pop),
      .out_data (ls_out),
      .free     (ls_free),
      .empty    (ls_empty)
  );

  assign ls_out_live  = is_live(ls_out.gen, ls_out.est.ctx, gen, ctx_flush);
  assign ls_est_valid = ls_out_valid && ls_out_live;
  assign ls_est       = ls_out.est;
  assign ls_out_pop   = ls_out_valid && (!ls_out_live || ls_est_ready);

  // --------------------------------------------------------------------------
  // RE window and pilot REs to tce_stats
  // --------------------------------------------------------------------------
  window_t win_in;
  logic    win_in_ready;
  logic    win_valid;
  logic    win_pop;
  window_t win_head;

  always_comb begin
    win_in.gen   = calc_gen;
    win_in.ctx   = calc_tag.ctx;
    win_in.pidx  = calc_tag.pidx;
    win_in.sym   = calc_tag.sym;
    win_in.sc    = calc_tag.sc;
    win_in.last  = calc_tag.re_last;
    win_in.fault = calc_tag.re_fault;
    win_in.y     = calc_y;
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      win_in.port_valid[lane] = calc_lanes[lane].valid;
      win_in.port_user[lane]  = calc_lanes[lane].valid ? calc_lanes[lane].user : '0;
      win_in.port_idx[lane]   = calc_lanes[lane].valid ? calc_lanes[lane].port : '0;
      win_in.pilot[lane]      = calc_lanes[lane].valid ? calc_pilot_full[lane] : '0;
      win_in.ptr[lane]        = calc_apply_ptr[lane];
    end
  end

  tce_fifo #(
      .T    (window_t),
      .DEPTH(WINDOW)
  ) u_window (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (calc_valid),
      .in_ready (win_in_ready),
      .in_data  (win_in),
      .out_valid(win_valid),
      .out_ready(win_pop),
      .out_data (win_head),
      .count    (win_count)
  );

  // The head leaves once every lane's estimate is in the table
  logic head_ready;
  logic head_live;
  logic read_q;
  window_t read_item_q;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic out_in_ready;
  stats_re_t out_item;

  always_comb begin
    head_ready = 1'b1;
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      if (win_head.port_valid[lane] && !tab_valid_q[lane][win_head.ptr[lane]]) begin
        head_ready = 1'b0;
      end
      tab_rd_addr[lane] = win_head.ptr[lane];
    end
  end

  assign head_live = is_live(win_head.gen, win_head.ctx, gen, ctx_flush);
  assign win_pop = win_valid && (!head_live
      || (head_ready && (32'(out_count) + 32'(read_q) < OUT_DEPTH)));
  assign tab_rd_en = (win_pop && head_live) ? win_head.port_valid : '0;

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
    out_item.ctx        = read_item_q.ctx;
    out_item.pidx       = read_item_q.pidx;
    out_item.sym        = read_item_q.sym;
    out_item.sc         = read_item_q.sc;
    out_item.last       = read_item_q.last;
    out_item.fault      = read_item_q.fault && (read_item_q.port_valid != '0);
    out_item.y          = read_item_q.y;
    out_item.port_valid = read_item_q.port_valid;
    out_item.port_user  = read_item_q.port_user;
    out_item.port_idx   = read_item_q.port_idx;
    out_item.pilot      = read_item_q.pilot;
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      tab_t entry;
      entry = tab_t'(tab_rd_data[lane]);
      out_item.h_ls[lane] = read_item_q.port_valid[lane] ? entry.h : '0;
    end
  end

  logic stats_out_valid;
  logic stats_out_pop;
  logic stats_out_live;
  gen_t out_gen_q;
  typedef struct packed {
    gen_t      gen;
    stats_re_t re;
  } stats_item_t;
  stats_item_t stats_in;
  stats_item_t stats_out;

  always_ff @(posedge clk) begin
    if (win_pop) begin
      out_gen_q <= win_head.gen;
    end
  end

  assign stats_in.gen = out_gen_q;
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

  // Estimates of each context in the merge
  logic [NUM_CTX-1:0][HELD_W-1:0] ls_held_q;
  logic [NUM_CTX-1:0][HELD_W-1:0] pushed;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      pushed[ctx] = '0;
      for (int lane = 0; lane < PORT_LANES; lane++) begin
        pushed[ctx] = pushed[ctx] + HELD_W'(ls_mask[lane] && (calc_tag.ctx == ctx_t'(ctx)));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_held_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (ctx_flush[ctx]) begin
          ls_held_q[ctx] <= '0;
        end else begin
          ls_held_q[ctx] <= ls_held_q[ctx] + pushed[ctx]
              - HELD_W'(ls_out_pop && ls_out_live && (ls_out.est.ctx == ctx_t'(ctx)));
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
  window_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) calc_valid |-> win_in_ready);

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
