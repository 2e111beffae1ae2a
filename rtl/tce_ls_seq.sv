// DFT pre-read plan and comb sequences
module tce_ls_seq
  import tce_pkg::*;
  import tce_ls_pkg::*;
#(
    parameter int unsigned GEN_W = 2
) (
    input logic clk,
    input logic rst_n,

    // Only the policy and size fields of the users are read
    /* verilator lint_off UNUSEDSIGNAL */
    input ctx_cfg_t         [NUM_CTX-1:0]                                    ctx_cfg,
    input ctx_geo_t         [NUM_CTX-1:0]                                    geo,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] take_part,
    input logic             [NUM_CTX-1:0]                                    ctx_flush,
    input logic             [NUM_CTX-1:0][         GEN_W-1:0]                gen,
    input port_timing_tab_t                                                  port_timing,
    // Only the valid and estimator fields of a choice are read
    /* verilator lint_off UNUSEDSIGNAL */
    input est_choice_tab_t                                                   est_choice,
    /* verilator lint_on UNUSEDSIGNAL */

    // Plan of a pass
    input  logic                  plan_start,
    input  logic                  plan_cancel,
    input  ctx_t                  plan_ctx,
    input  pidx_t                 plan_pidx,
    output logic                  plan_done,
    output logic                  pre_any,
    output sc_t                   pre_last_sc,
    output logic  [MAX_USERS-1:0] smoothed,

    output logic     fs_pass_valid,
    input  logic     fs_pass_ready,
    output fs_pass_t fs_pass,

    // Pre-read REs from the join
    input  logic                  reserve,
    input  logic                  release_slot,
    output logic                  room,
    input  logic                  push,
    input  logic    [  GEN_W-1:0] push_gen,
    input  ctx_t                  push_ctx,
    input  pidx_t                 push_pidx,
    input  sym_t                  push_sym,
    input  sc_t                   push_sc,
    input  logic                  push_fault,
    // Only the user, index and end fields of the lane are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  lane_t                 push_lane,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cplx16_t [MAX_ANT-1:0] push_y,
    input  cplx16_t               push_pilot,
    output logic                  pre_done,

    output logic      comb_seq_valid,
    input  logic      comb_seq_ready,
    output comb_seq_t comb_seq,

    output logic               sat_event,
    output logic [NUM_CTX-1:0] busy
);

  localparam int unsigned SEQ_DEPTH = 16;
  localparam int unsigned OCC_W = $clog2(SEQ_DEPTH + 1);
  localparam int unsigned SCAN_W = $clog2(MAX_USERS + 1);

  // --------------------------------------------------------------------------
  // Plan: one user a cycle
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PLAN_IDLE,
    PLAN_SCAN,
    PLAN_OFFER
  } plan_state_e;

  plan_state_e                                plan_state_q;
  ctx_t                                       ctx_q;
  pidx_t                                      pidx_q;
  logic        [   SCAN_W-1:0]                scan_q;
  logic        [MAX_USERS-1:0]                dft_q;
  logic        [MAX_USERS-1:0]                smoothed_q;
  logic        [MAX_USERS-1:0][MAX_USERS-1:0] group_q;
  sc_t                                        last_q;

  // Users that take part and are DFT-smoothed, for the context being planned
  logic        [MAX_USERS-1:0]                part;
  logic        [MAX_USERS-1:0]                dft_now;

  always_comb begin
    part = take_part[ctx_q][pidx_q];
    for (int user = 0; user < MAX_USERS; user++) begin
      est_policy_e policy;
      policy = ctx_cfg[ctx_q].users[user].est_policy;
      dft_now[user] = part[user]
          && ((policy == EST_DFT)
              || ((policy == EST_ADAPTIVE) && est_choice[ctx_q][user][pidx_q].valid
                  && (est_choice[ctx_q][user][pidx_q].est == EST_DFT)))
          && (32'(ctx_cfg[ctx_q].users[user].prb_count)
              >= 32'(comb_factor(ctx_cfg[ctx_q].users[user].comb)));
    end
  end

  // Group of the scanned user: equal comb, offset and PRB range
  user_t                 scan_user;
  logic  [MAX_USERS-1:0] scan_row;
  sc_t                   scan_last;

  assign scan_user = user_t'(scan_q);

  always_comb begin
    for (int user = 0; user < MAX_USERS; user++) begin
      scan_row[user] = part[scan_user] && part[user]
          && (geo[ctx_q][user].first_sc == geo[ctx_q][scan_user].first_sc)
          && (geo[ctx_q][user].end_sc == geo[ctx_q][scan_user].end_sc)
          && (geo[ctx_q][user].comb_log2 == geo[ctx_q][scan_user].comb_log2)
          && (geo[ctx_q][user].offset == geo[ctx_q][scan_user].offset);
    end
    scan_last = geo[ctx_q][scan_user].first_pilot
        + sc_t'((geo[ctx_q][scan_user].count - COUNT_W'(1)) << geo[ctx_q][scan_user].comb_log2);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_state_q <= PLAN_IDLE;
      ctx_q        <= '0;
      pidx_q       <= '0;
      scan_q       <= '0;
      dft_q        <= '0;
      smoothed_q   <= '0;
      group_q      <= '0;
      last_q       <= '0;
    end else if (plan_cancel) begin
      plan_state_q <= PLAN_IDLE;
    end else begin
      unique case (plan_state_q)
        PLAN_IDLE: begin
          if (plan_start) begin
            plan_state_q <= PLAN_SCAN;
            ctx_q        <= plan_ctx;
            pidx_q       <= plan_pidx;
            scan_q       <= '0;
            smoothed_q   <= '0;
            group_q      <= '0;
            last_q       <= '0;
          end
        end
        PLAN_SCAN: begin
          dft_q <= dft_now;
          group_q[scan_user] <= scan_row;
          if ((scan_row & dft_now) != '0) begin
            smoothed_q[scan_user] <= 1'b1;
            if (scan_last > last_q) begin
              last_q <= scan_last;
            end
          end
          scan_q <= scan_q + SCAN_W'(1);
          if (32'(scan_q) == MAX_USERS - 1) begin
            plan_state_q <= PLAN_OFFER;
          end
        end
        default: begin
          if (fs_pass_ready) begin
            plan_state_q <= PLAN_IDLE;
          end
        end
      endcase
    end
  end

  assign fs_pass_valid    = (plan_state_q == PLAN_OFFER) && !plan_cancel;
  assign fs_pass.ctx      = ctx_q;
  assign fs_pass.pidx     = pidx_q;
  assign fs_pass.users    = take_part[ctx_q][pidx_q];
  assign fs_pass.dft      = dft_q;
  assign fs_pass.smoothed = smoothed_q;

  assign plan_done        = fs_pass_valid && fs_pass_ready;
  assign pre_any          = smoothed_q != '0;
  assign pre_last_sc      = last_q;
  assign smoothed         = smoothed_q;

  // --------------------------------------------------------------------------
  // Conjugate products of the pre-read REs
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [GEN_W-1:0] gen;
    comb_seq_t        beat;
  } seq_entry_t;

  typedef logic signed [31:0] product_t;

  // Lowest user's ramp onto its pilot
  typedef struct packed {
    logic [GEN_W-1:0]      gen;
    ctx_t                  ctx;
    pidx_t                 pidx;
    sym_t                  sym;
    sc_t                   sc;
    logic                  fault;
    lane_t                 lane;
    cplx16_t [MAX_ANT-1:0] y;
  } push_item_t;

  push_item_t            push_item;
  push_item_t            ramp_item;
  logic                  ramp_valid;
  phase_t     [0:0]      ramp_step;
  sc_t        [0:0]      ramp_pos;
  cplx16_t    [0:0][0:0] ramp_pilot_in;
  cplx16_t    [0:0][0:0] ramp_pilot;
  logic                  ramp_sat;

  always_comb begin
    push_item.gen = push_gen;
    push_item.ctx = push_ctx;
    push_item.pidx = push_pidx;
    push_item.sym = push_sym;
    push_item.sc = push_sc;
    push_item.fault = push_fault;
    push_item.lane = push_lane;
    push_item.y = push_y;
    ramp_step[0]        = port_timing[push_ctx][push_lane.user][0].valid
        ? port_timing[push_ctx][push_lane.user][0].phase_step : '0;
    ramp_pos[0] = push_sc;
    ramp_pilot_in[0][0] = push_pilot;
  end

  tce_ls_rot #(
      .T      (push_item_t),
      .NLANE  (1),
      .NANT   (1),
      .FORWARD(1'b1)
  ) u_ramp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_data  (push_item),
      .in_step  (ramp_step),
      .in_emit  (1'b1),
      .in_pos   (ramp_pos),
      .in_h     (ramp_pilot_in),
      .out_valid(ramp_valid),
      .out_data (ramp_item),
      .out_h    (ramp_pilot),
      .out_sat  (ramp_sat)
  );

  logic                          s1_valid_q;
  seq_entry_t                    s1_entry_q;
  product_t   [MAX_ANT-1:0][3:0] s1_product_q;
  logic                          s1_sat_q;
  logic                          s2_valid_q;
  seq_entry_t                    s2_entry_q;
  logic                          s2_sat_q;
  logic       [        2:0]      s1_code_q;
  logic                          s3_valid_q;
  seq_entry_t                    s3_entry_q;
  logic                          s3_sat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= ramp_valid;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  // Stage 1: tags and exact products
  always_ff @(posedge clk) begin
    cplx16_t pilot;
    pilot = ramp_pilot[0][0];
    s1_sat_q                  <= ramp_sat;
    s1_code_q                 <= ramp_item.lane.code;
    s1_entry_q.gen            <= ramp_item.gen;
    s1_entry_q.beat.ctx       <= ramp_item.ctx;
    s1_entry_q.beat.pidx      <= ramp_item.pidx;
    s1_entry_q.beat.sym       <= ramp_item.sym;
    s1_entry_q.beat.users     <= group_q[ramp_item.lane.user] & smoothed_q;
    s1_entry_q.beat.sc        <= ramp_item.sc;
    s1_entry_q.beat.first     <= ramp_item.lane.k == '0;
    s1_entry_q.beat.last      <= ramp_item.lane.tail_end;
    s1_entry_q.beat.pass_last <= ramp_item.sc == last_q;
    s1_entry_q.beat.fault     <= ramp_item.fault;
    s1_entry_q.beat.z         <= '0;
    for (int ant = 0; ant < MAX_ANT; ant++) begin
      s1_product_q[ant][0] <= product_t'(ramp_item.y[ant].re) * product_t'(pilot.re);
      s1_product_q[ant][1] <= product_t'(ramp_item.y[ant].im) * product_t'(pilot.im);
      s1_product_q[ant][2] <= product_t'(ramp_item.y[ant].im) * product_t'(pilot.re);
      s1_product_q[ant][3] <= product_t'(ramp_item.y[ant].re) * product_t'(pilot.im);
    end
  end

  // Stage 2: round and saturate y conj(p)
  logic [2:0] s2_code_q;

  always_ff @(posedge clk) begin
    logic any_sat;
    any_sat = s1_sat_q;
    s2_entry_q <= s1_entry_q;
    s2_code_q  <= s1_code_q;
    for (int ant = 0; ant < MAX_ANT; ant++) begin
      logic [16:0] re;
      logic [16:0] im;
      re = round_sat(ACC_W'(s1_product_q[ant][0]) + ACC_W'(s1_product_q[ant][1]), 15);
      im = round_sat(ACC_W'(s1_product_q[ant][2]) - ACC_W'(s1_product_q[ant][3]), 15);
      s2_entry_q.beat.z[ant].re <= re[15:0];
      s2_entry_q.beat.z[ant].im <= im[15:0];
      any_sat = any_sat || re[16] || im[16];
    end
    s2_sat_q <= any_sat;
  end

  // Stage 3: remove the code of the group's first port
  always_ff @(posedge clk) begin
    logic any_sat;
    any_sat = 1'b0;
    s3_entry_q <= s2_entry_q;
    for (int ant = 0; ant < MAX_ANT; ant++) begin
      rot_t        q;
      logic [16:0] re;
      logic [16:0] im;
      q  = rotate(s2_entry_q.beat.z[ant], s2_code_q);
      re = round_sat(ACC_W'(q.re), 15);
      im = round_sat(ACC_W'(q.im), 15);
      s3_entry_q.beat.z[ant].re <= re[15:0];
      s3_entry_q.beat.z[ant].im <= im[15:0];
      any_sat = any_sat || re[16] || im[16];
    end
    s3_sat_q <= any_sat;
  end

  assign sat_event = (s2_valid_q && s2_sat_q) || (s3_valid_q && s3_sat_q);

  // --------------------------------------------------------------------------
  // Output queue, stale beats dropped at its head
  // --------------------------------------------------------------------------
  logic                                 fifo_in_ready;
  logic                                 fifo_valid;
  logic                                 fifo_pop;
  seq_entry_t                           fifo_head;
  // The queue level is covered by the occupancy count
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [$clog2(SEQ_DEPTH+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 head_live;
  logic       [              OCC_W-1:0] occupancy_q;

  tce_fifo #(
      .T    (seq_entry_t),
      .DEPTH(SEQ_DEPTH)
  ) u_seq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (s3_valid_q),
      .in_ready (fifo_in_ready),
      .in_data  (s3_entry_q),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_head),
      .count    (fifo_count)
  );

  assign head_live = (fifo_head.gen == gen[fifo_head.beat.ctx]) && !ctx_flush[fifo_head.beat.ctx];
  assign comb_seq_valid = fifo_valid && head_live;
  assign comb_seq = fifo_head.beat;
  assign fifo_pop = fifo_valid && (comb_seq_ready || !head_live);
  assign pre_done = comb_seq_valid && comb_seq_ready && fifo_head.beat.pass_last;

  // Every issued pre-read holds a place until its beat leaves the queue or is
  // dropped at the join
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + OCC_W'(reserve) - OCC_W'(release_slot && !push)
          - OCC_W'(fifo_pop);
    end
  end

  assign room = 32'(occupancy_q) < SEQ_DEPTH;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      busy[ctx] = ((plan_state_q != PLAN_IDLE) && (ctx_q == ctx_t'(ctx)))
          || (fifo_valid && (fifo_head.beat.ctx == ctx_t'(ctx)) && head_live)
          || (s1_valid_q && (s1_entry_q.beat.ctx == ctx_t'(ctx)) && !ctx_flush[ctx])
          || (s2_valid_q && (s2_entry_q.beat.ctx == ctx_t'(ctx)) && !ctx_flush[ctx]);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  seq_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid_q |-> fifo_in_ready);

  occupancy_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(occupancy_q) <= SEQ_DEPTH);

  push_released_a :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> release_slot);

  fs_pass_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fs_pass_valid && !fs_pass_ready && !plan_cancel |=> $stable(
      fs_pass
  ));

  comb_seq_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      comb_seq_valid && !comb_seq_ready |=> $stable(
      comb_seq
  ) || !comb_seq_valid);
`endif

endmodule
