// Estimation pass walk
module tce_ls_walk
  import tce_pkg::*;
  import tce_ls_pkg::*;
#(
    parameter int unsigned HELD_W = 8
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input ctx_geo_t [NUM_CTX-1:0]                                    geo,
    input sc_t      [NUM_CTX-1:0]                                    last_sc,
    input logic     [NUM_CTX-1:0]                                    any_user,
    input logic     [NUM_CTX-1:0]                                    ctx_flush,
    input logic     [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] take_part,
    input logic     [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0]                timing_ready,
    input logic     [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0]                choice_ready,
    input est_gen_t [NUM_CTX-1:0]                                    gen,

    input logic       sym_event_valid,
    // Only the pilot, ring and status fields of an event are read
    /* verilator lint_off UNUSEDSIGNAL */
    input sym_event_t sym_event,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                  plan_start,
    output logic                  plan_cancel,
    output ctx_t                  plan_ctx,
    output pidx_t                 plan_pidx,
    input  logic                  plan_done,
    input  logic                  pre_any,
    input  sc_t                   pre_last_sc,
    input  logic  [MAX_USERS-1:0] smoothed,
    input  logic                  pre_done,

    output logic         head_valid,
    input  logic         head_pop,
    output est_decoded_t head,

    output logic   pass_live,
    output logic   skip_release,
    output rslot_t skip_rslot,

    input  logic [NUM_CTX-1:0] stats_taken,
    output logic [NUM_CTX-1:0] busy
);

  // Queue levels and copies of the pass entry are read only in part
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned PASS_DEPTH = NUM_CTX * MAX_PILOT_SYMS;
  localparam int unsigned DECODE_DEPTH = 8;

  typedef struct packed {
    est_gen_t gen;
    ctx_t     ctx;
    slot_t    slot;
    sym_t     sym;
    pidx_t    pidx;
    rslot_t   rslot;
    logic     ok;
  } pass_t;

  // Pass queue
  pass_t                            pass_in;
  logic                             pass_push;
  logic                             pass_in_ready;
  logic                             pass_valid;
  logic                             pass_pop;
  pass_t                            pass_head;
  logic  [$clog2(PASS_DEPTH+1)-1:0] pass_count;

  assign pass_in.gen = gen[sym_event.ctx];
  assign pass_in.ctx = sym_event.ctx;
  assign pass_in.slot = sym_event.slot;
  assign pass_in.sym = sym_event.sym;
  assign pass_in.pidx = sym_event.pidx;
  assign pass_in.rslot = sym_event.rslot;
  // A long symbol keeps its expected beats, so its pass runs as for OK
  assign pass_in.ok = (sym_event.status == SYM_OK) || (sym_event.status == SYM_LONG);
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

  // Pass control
  typedef enum logic [2:0] {
    PASS_IDLE,
    PASS_SETUP,
    PASS_PLAN,
    PASS_PRE,
    PASS_DRAIN,
    PASS_READ
  } pass_state_e;

  pass_state_e state_q;
  pass_t       pass_q;
  sc_t         walk_sc_q;
  sc_t         last_sc_q;
  sc_t         walk_end;
  logic        pre_done_q;
  logic        walk_push;
  est_walk_t   walk_item;
  sc_t         setup_last_sc;
  logic        setup_any;

  assign pass_live = est_live(pass_q.gen, pass_q.ctx, gen, ctx_flush);
  assign setup_last_sc = last_sc[pass_q.ctx];
  assign setup_any = any_user[pass_q.ctx];
  assign pass_pop = (state_q == PASS_IDLE) && pass_valid;

  assign plan_start = (state_q == PASS_SETUP) && pass_live && pass_q.ok && setup_any
      && timing_ready[pass_q.ctx][pass_q.pidx] && choice_ready[pass_q.ctx][pass_q.pidx];
  assign plan_cancel = (state_q == PASS_PLAN) && !pass_live;
  assign plan_ctx = pass_q.ctx;
  assign plan_pidx = pass_q.pidx;
  assign walk_end = (state_q == PASS_PRE) ? pre_last_sc : last_sc_q;
  assign skip_rslot = pass_q.rslot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= PASS_IDLE;
      pass_q       <= '0;
      walk_sc_q    <= '0;
      last_sc_q    <= '0;
      pre_done_q   <= 1'b0;
      skip_release <= 1'b0;
    end else begin
      skip_release <= 1'b0;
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
            skip_release <= 1'b1;
            state_q      <= PASS_IDLE;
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

  // Lane decode of the walked subcarriers
  logic                                      decode_mid_valid;
  ctx_t                                      decode_mid_ctx;
  logic         [$clog2(DECODE_DEPTH+1)-1:0] decoded_count;
  logic         [                       1:0] decode_inflight_q;
  logic                                      dec_valid;
  est_walk_t                                 dec_walk;
  lane_t        [            PORT_LANES-1:0] dec_lanes;
  logic                                      dec_allocated;
  logic                                      dec_push;
  logic                                      new_pending_q;
  logic                                      decoded_in_ready;
  est_decoded_t                              decoded_in;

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
      .T(est_walk_t)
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
      .T    (est_decoded_t),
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

  // Count held subcarriers and queued passes per context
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
                        && (dec_walk.ctx == ctx_t'(ctx)) && (dec_walk.gen == gen[ctx]))
              - HELD_W'(stats_taken[ctx]);
          passes_q[ctx] <= passes_q[ctx]
              + HELD_W'(pass_push && (sym_event.ctx == ctx_t'(ctx)))
              - HELD_W'(pass_pop && (pass_head.ctx == ctx_t'(ctx))
                        && (pass_head.gen == gen[ctx]));
        end
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      busy[ctx] = (held_q[ctx] != '0) || (passes_q[ctx] != '0)
          || ((state_q != PASS_IDLE) && (pass_q.ctx == ctx_t'(ctx)))
          || (decode_mid_valid && (decode_mid_ctx == ctx_t'(ctx)) && !ctx_flush[ctx])
          || (skip_release && (pass_q.ctx == ctx_t'(ctx)));
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // Assertions
`ifndef SYNTHESIS
  pass_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) pass_push |-> pass_in_ready);

  decoded_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) dec_push |-> decoded_in_ready);
`endif

endmodule
