// Measurement pass
module tce_ls_meas
  import tce_pkg::*;
  import tce_ls_pkg::*;
(
    input logic                                                      clk,
    input logic                                                      rst_n,
    input ctx_geo_t [NUM_CTX-1:0]                                    geo,
    input logic     [NUM_CTX-1:0]                                    ctx_flush,
    input est_gen_t [NUM_CTX-1:0]                                    gen,
    input logic     [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] seq_ready,

    input logic       meas_valid,
    input meas_beat_t meas_beat,

    output logic      meas_est_valid,
    output meas_est_t meas_est,

    output logic    rd_valid,
    output ctx_t    rd_ctx,
    output pidx_t   rd_pidx,
    output word_t   rd_word,
    input  cplx16_t rd_data,

    output logic [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] take_part,
    output logic                                                  sat_event,
    output logic [NUM_CTX-1:0]                                    busy
);

  // The pilot reads of a subcarrier must be back before its beat leaves the
  // delay, so the delay covers four reads behind a full set of four.
  localparam int unsigned DELAY = 12;
  localparam int unsigned DELAY_DEPTH = 16;
  localparam int unsigned STAMP_W = 5;
  localparam int unsigned MERGE_DEPTH = 8;
  localparam int unsigned HELD_W = 6;

  typedef logic [STAMP_W-1:0] stamp_t;

  typedef struct packed {
    meas_beat_t             beat;
    logic                   new_sc;
    logic                   new_sym;
    lane_t [PORT_LANES-1:0] lanes;
    stamp_t                 stamp;
    est_gen_t               gen;
  } delayed_t;

  stamp_t now_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + STAMP_W'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Symbol and subcarrier tracking
  // --------------------------------------------------------------------------
  sc_t  prev_sc_q;
  logic new_sym;
  logic new_sc;

  // Start a symbol only at its own first beat, because a symbol cut short
  // never delivers the last beat that would close it.
  assign new_sym = meas_beat.first;
  assign new_sc  = new_sym || (meas_beat.sc != prev_sc_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_sc_q <= '0;
    end else if (meas_valid) begin
      prev_sc_q <= meas_beat.sc;
    end
  end

  // Latch the users that take part at the first beat of a pilot symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_part <= '0;
    end else if (meas_valid && new_sym && !ctx_flush[meas_beat.ctx]) begin
      take_part[meas_beat.ctx][meas_beat.pidx] <= seq_ready[meas_beat.ctx][meas_beat.pidx];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: lane decode
  // --------------------------------------------------------------------------
  typedef struct packed {
    meas_beat_t beat;
    logic       new_sc;
    logic       new_sym;
    est_gen_t   gen;
  } decode_t;

  logic    s1_valid_q;
  decode_t s1_item_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= meas_valid;
    end
  end

  // The users that take part are latched by now
  always_ff @(posedge clk) begin
    s1_item_q.beat    <= meas_beat;
    s1_item_q.new_sc  <= new_sc;
    s1_item_q.new_sym <= new_sym;
    s1_item_q.gen     <= gen[meas_beat.ctx];
  end

  logic                     decode_mid_valid;
  ctx_t                     decode_mid_ctx;
  logic                     s2_valid_q;
  decode_t                  s2_decode;
  lane_t   [PORT_LANES-1:0] s2_lanes;
  // Every beat goes through, allocated or not
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     s2_allocated;
  /* verilator lint_on UNUSEDSIGNAL */

  tce_ls_lanes #(
      .T(decode_t)
  ) u_lanes (
      .clk          (clk),
      .rst_n        (rst_n),
      .geo          (geo),
      .take_part    (take_part),
      .in_valid     (s1_valid_q),
      .in_ctx       (s1_item_q.beat.ctx),
      .in_pidx      (s1_item_q.beat.pidx),
      .in_sc        (s1_item_q.beat.sc),
      .in_data      (s1_item_q),
      .out_valid    (s2_valid_q),
      .out_data     (s2_decode),
      .out_lanes    (s2_lanes),
      .out_allocated(s2_allocated),
      .mid_valid    (decode_mid_valid),
      .mid_ctx      (decode_mid_ctx)
  );

  // --------------------------------------------------------------------------
  // Stage 2: pilot reads and delay
  // --------------------------------------------------------------------------
  delayed_t                  s2_item_q;
  logic     [PORT_LANES-1:0] s2_mask;
  word_t    [PORT_LANES-1:0] s2_words;
  logic                      s2_fetch;
  logic                      fetch_push_ready;

  assign s2_item_q.beat    = s2_decode.beat;
  assign s2_item_q.new_sc  = s2_decode.new_sc;
  assign s2_item_q.new_sym = s2_decode.new_sym;
  assign s2_item_q.lanes   = s2_lanes;
  assign s2_item_q.stamp   = now_q;
  assign s2_item_q.gen     = s2_decode.gen;

  always_comb begin
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      s2_mask[lane]  = s2_item_q.lanes[lane].valid;
      s2_words[lane] = s2_item_q.lanes[lane].word;
    end
  end

  assign s2_fetch = s2_valid_q && s2_item_q.new_sc && (s2_mask != '0);

  logic    set_valid;
  logic    set_pop;
  cplx16_t [PORT_LANES-1:0] set_data;
  // Activity is counted per context instead of these flags
  /* verilator lint_off UNUSEDSIGNAL */
  logic    fetch_empty;

  tce_ls_fetch #(
      .REQ_DEPTH(8),
      .RSP_DEPTH(8)
  ) u_fetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s2_fetch),
      .push_ready(fetch_push_ready),
      .push_ctx  (s2_item_q.beat.ctx),
      .push_pidx (s2_item_q.beat.pidx),
      .push_mask (s2_mask),
      .push_word (s2_words),
      .rd_valid  (rd_valid),
      .rd_ctx    (rd_ctx),
      .rd_pidx   (rd_pidx),
      .rd_word   (rd_word),
      .rd_data   (rd_data),
      .pop_valid (set_valid),
      .pop_ready (set_pop),
      .pop_data  (set_data),
      .empty     (fetch_empty)
  );

  logic                                 delay_in_ready;
  logic                                 delay_valid;
  logic                                 delay_pop;
  delayed_t                             delay_item;
  logic     [$clog2(DELAY_DEPTH+1)-1:0] delay_count;
  /* verilator lint_on UNUSEDSIGNAL */

  tce_fifo #(
      .T    (delayed_t),
      .DEPTH(DELAY_DEPTH)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (s2_valid_q),
      .in_ready (delay_in_ready),
      .in_data  (s2_item_q),
      .out_valid(delay_valid),
      .out_ready(delay_pop),
      .out_data (delay_item),
      .count    (delay_count)
  );

  // Items of each context inside the delay
  logic [NUM_CTX-1:0][HELD_W-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        held_q[ctx] <= held_q[ctx]
            + HELD_W'(s2_valid_q && (s2_item_q.beat.ctx == ctx_t'(ctx)))
            - HELD_W'(delay_pop && (delay_item.beat.ctx == ctx_t'(ctx)));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: join with the pilot values
  // --------------------------------------------------------------------------
  logic                     delay_due;
  logic                     delay_live;
  logic                     delay_has_set;
  cplx16_t [PORT_LANES-1:0] pilot_q;
  cplx16_t [PORT_LANES-1:0] pilot;

  assign delay_due = delay_valid && (stamp_t'(now_q - delay_item.stamp) >= stamp_t'(DELAY));
  assign delay_pop = delay_due;
  assign delay_live = delay_due && (delay_item.gen == gen[delay_item.beat.ctx])
      && !ctx_flush[delay_item.beat.ctx];

  // Lanes fill from lane 0
  assign delay_has_set = delay_item.new_sc && delay_item.lanes[0].valid;

  // A set is popped for every subcarrier that read one, even a dropped one
  assign set_pop = delay_due && delay_has_set;
  assign pilot = (delay_item.new_sc) ? set_data : pilot_q;

  always_ff @(posedge clk) begin
    if (set_pop) begin
      pilot_q <= set_data;
    end
  end

  calc_tag_t calc_tag;

  assign calc_tag.ctx      = delay_item.beat.ctx;
  assign calc_tag.pidx     = delay_item.beat.pidx;
  assign calc_tag.sym      = delay_item.beat.sym;
  assign calc_tag.sc       = delay_item.beat.sc;
  assign calc_tag.group    = delay_item.beat.group;
  assign calc_tag.new_sc   = delay_item.new_sc;
  assign calc_tag.new_sym  = delay_item.new_sym;
  assign calc_tag.re_last  = delay_item.beat.last;
  assign calc_tag.re_fault = 1'b0;
  assign calc_tag.seq      = '0;

  // --------------------------------------------------------------------------
  // Arithmetic
  // --------------------------------------------------------------------------
  // The measurement pass sends no samples, pilots, faults or pointers
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      calc_valid;
  calc_tag_t                                 calc_out_tag;
  lane_t     [PORT_LANES-1:0]                calc_lanes;
  cplx16_t   [PORT_LANES-1:0]                calc_pilot_full;
  logic      [PORT_LANES-1:0]                calc_emit;
  cplx16_t   [PORT_LANES-1:0][GROUP_ANT-1:0] calc_h;
  sc_t       [PORT_LANES-1:0]                calc_pos;
  logic      [PORT_LANES-1:0]                calc_fault;
  seq_t      [PORT_LANES-1:0]                calc_apply_ptr;
  seq_t      [PORT_LANES-1:0]                calc_write_ptr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      calc_sat;
  logic      [   NUM_CTX-1:0]                calc_busy;

  tce_ls_calc #(
      .NANT(GROUP_ANT),
      .NGROUP(MAX_GROUPS),
      .FULL_PILOT_SAT(1'b0)
  ) u_calc (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_flush     (ctx_flush),
      .in_valid      (delay_live),
      .in_tag        (calc_tag),
      .in_y          (delay_item.beat.sample),
      .in_lanes      (delay_item.lanes),
      .in_pilot      (pilot),
      .in_pilot_ramp (pilot),
      .out_valid     (calc_valid),
      .out_tag       (calc_out_tag),
      .out_lanes     (calc_lanes),
      .out_pilot_full(calc_pilot_full),
      .out_emit      (calc_emit),
      .out_h         (calc_h),
      .out_pos       (calc_pos),
      .out_fault     (calc_fault),
      .out_apply_ptr (calc_apply_ptr),
      .out_write_ptr (calc_write_ptr),
      .out_sat       (calc_sat),
      .busy          (calc_busy)
  );

  // --------------------------------------------------------------------------
  // Output merge
  // --------------------------------------------------------------------------
  typedef struct packed {
    est_gen_t  gen;
    meas_est_t est;
  } merge_item_t;

  logic        [           PORT_LANES-1:0] merge_mask;
  merge_item_t [           PORT_LANES-1:0] merge_data;
  // The output never stalls, so the merge room is only asserted on
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(MERGE_DEPTH+1)-1:0] merge_free;
  logic                                    merge_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    merge_valid;
  merge_item_t                             merge_out;

  always_comb begin
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      merge_mask[lane]           = calc_valid && calc_emit[lane];
      merge_data[lane].gen       = gen[calc_out_tag.ctx];
      merge_data[lane].est.ctx   = calc_out_tag.ctx;
      merge_data[lane].est.user  = calc_lanes[lane].user;
      merge_data[lane].est.port  = calc_lanes[lane].port;
      merge_data[lane].est.pidx  = calc_out_tag.pidx;
      merge_data[lane].est.sc    = calc_pos[lane];
      merge_data[lane].est.group = calc_out_tag.group;
      merge_data[lane].est.first = calc_lanes[lane].emit_first;
      merge_data[lane].est.last  = calc_lanes[lane].emit_last;
      merge_data[lane].est.h     = calc_h[lane];
    end
  end

  tce_ls_merge #(
      .T    (merge_item_t),
      .DEPTH(MERGE_DEPTH)
  ) u_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_mask  (merge_mask),
      .in_data  (merge_data),
      .out_valid(merge_valid),
      .out_ready(1'b1),
      .out_data (merge_out),
      .free     (merge_free),
      .empty    (merge_empty)
  );

  // Estimates of a context flushed while they waited are dropped here
  assign meas_est_valid = merge_valid && (merge_out.gen == gen[merge_out.est.ctx])
      && !ctx_flush[merge_out.est.ctx];
  assign meas_est = merge_out.est;

  // Work of each context in the fetch and merge queues
  logic [NUM_CTX-1:0][HELD_W-1:0] sets_q;
  logic [NUM_CTX-1:0][HELD_W-1:0] queued_q;

  // Estimates of each context entering the merge
  logic [NUM_CTX-1:0][HELD_W-1:0] pushed;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      pushed[ctx] = '0;
      for (int lane = 0; lane < PORT_LANES; lane++) begin
        pushed[ctx] = pushed[ctx] + HELD_W'(merge_mask[lane] && (calc_out_tag.ctx == ctx_t'(ctx)));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sets_q   <= '0;
      queued_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        sets_q[ctx] <= sets_q[ctx]
            + HELD_W'(s2_fetch && (s2_item_q.beat.ctx == ctx_t'(ctx)))
            - HELD_W'(set_pop && (delay_item.beat.ctx == ctx_t'(ctx)));
        queued_q[ctx] <= queued_q[ctx] + pushed[ctx]
            - HELD_W'(merge_valid && (merge_out.est.ctx == ctx_t'(ctx)));
      end
    end
  end

  assign sat_event = calc_sat;

  // Context activity
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      busy[ctx] = calc_busy[ctx] || (held_q[ctx] != '0)
          || (s1_valid_q && (s1_item_q.beat.ctx == ctx_t'(ctx)))
          || (decode_mid_valid && (decode_mid_ctx == ctx_t'(ctx)))
          || (s2_valid_q && (s2_item_q.beat.ctx == ctx_t'(ctx)))
          || (sets_q[ctx] != '0) || (queued_q[ctx] != '0);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  delay_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid_q |-> delay_in_ready);

  fetch_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) s2_fetch |-> fetch_push_ready);

  pilots_in_time_a :
  assert property (@(posedge clk) disable iff (!rst_n) set_pop |-> set_valid);

  first_beat_at_start_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      meas_valid && meas_beat.first |-> (meas_beat.sc == '0) && !meas_beat.group);

  delay_not_late_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      delay_valid |-> stamp_t'(now_q - delay_item.stamp) <= stamp_t'(DELAY));
`endif

endmodule
