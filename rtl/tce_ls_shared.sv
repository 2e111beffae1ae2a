// Shared-PRB flags for missing pilot data
module tce_ls_shared
  import tce_pkg::*;
  import tce_ls_pkg::*;
(
    input logic                                                      clk,
    input logic                                                      rst_n,
    input ctx_cfg_t [NUM_CTX-1:0]                                    ctx_cfg,
    input ctx_geo_t [NUM_CTX-1:0]                                    geo,
    input logic     [NUM_CTX-1:0]                                    ctx_flush,
    input logic     [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] seq_ready,

    input logic       meas_valid,
    // Only the tags of a beat are read
    /* verilator lint_off UNUSEDSIGNAL */
    input meas_beat_t meas_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                     rec_valid,
    input  logic                     rec_ready,
    output rec_event_t               rec_event,
    output logic       [NUM_CTX-1:0] busy
);

  localparam int unsigned EVENT_DEPTH = 2;

  typedef struct packed {
    ctx_t                 ctx;
    slot_t                slot;
    sym_t                 sym;
    logic [MAX_USERS-1:0] missing;
    logic [MAX_USERS-1:0] part;
  } shared_event_t;

  // Symbol start from the beat itself
  logic new_sym;

  assign new_sym = meas_beat.first;

  // Find the users of the starting pilot symbol that take no part
  shared_event_t                 start_event;
  logic                          start_push;
  logic                          start_ready;
  logic          [MAX_USERS-1:0] active;

  always_comb begin
    for (int user = 0; user < MAX_USERS; user++) begin
      active[user] = geo[meas_beat.ctx][user].inside_ok
          && (ctx_cfg[meas_beat.ctx].users[user].sym_first <= meas_beat.sym)
          && (meas_beat.sym <= ctx_cfg[meas_beat.ctx].users[user].sym_last);
    end
  end

  assign start_event.ctx = meas_beat.ctx;
  assign start_event.slot = ctx_cfg[meas_beat.ctx].slot;
  assign start_event.sym = meas_beat.sym;
  assign start_event.part = seq_ready[meas_beat.ctx][meas_beat.pidx];
  assign start_event.missing = active & ~seq_ready[meas_beat.ctx][meas_beat.pidx];
  assign start_push = meas_valid && new_sym && !ctx_flush[meas_beat.ctx]
      && (start_event.missing != '0) && (start_event.part != '0);

  // The queue level and the copy of the missing mask are not read
  /* verilator lint_off UNUSEDSIGNAL */
  shared_event_t                             event_head;
  logic                                      event_valid;
  logic                                      event_pop;
  logic          [$clog2(EVENT_DEPTH+1)-1:0] event_count;

  tce_fifo #(
      .T    (shared_event_t),
      .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (start_push),
      .in_ready (start_ready),
      .in_data  (start_event),
      .out_valid(event_valid),
      .out_ready(event_pop),
      .out_data (event_head),
      .count    (event_count)
  );

  // Walk the missing users one a cycle and collect the users that share a PRB
  typedef enum logic [1:0] {
    SHARED_IDLE,
    SHARED_WALK,
    SHARED_SEND
  } shared_state_e;

  shared_state_e                 state_q;
  shared_event_t                 event_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [MAX_USERS-1:0] missing_left_q;
  logic          [MAX_USERS-1:0] flagged_q;
  user_t                         missing_user;
  user_t                         send_user;
  logic          [MAX_USERS-1:0] sharing;
  user_geo_t     [MAX_USERS-1:0] event_geo;

  assign event_geo = geo[event_q.ctx];
  assign event_pop = (state_q == SHARED_IDLE) && event_valid;

  always_comb begin
    missing_user = '0;
    for (int user = MAX_USERS - 1; user >= 0; user--) begin
      if (missing_left_q[user]) begin
        missing_user = user_t'(user);
      end
    end
    for (int user = 0; user < MAX_USERS; user++) begin
      sharing[user] = event_q.part[user] && event_geo[user].inside_ok
          && (event_geo[user].first_sc < event_geo[missing_user].end_sc)
          && (event_geo[missing_user].first_sc < event_geo[user].end_sc);
    end
    send_user = '0;
    for (int user = MAX_USERS - 1; user >= 0; user--) begin
      if (flagged_q[user]) begin
        send_user = user_t'(user);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= SHARED_IDLE;
      event_q        <= '0;
      missing_left_q <= '0;
      flagged_q      <= '0;
    end else begin
      case (state_q)
        SHARED_IDLE: begin
          if (event_valid) begin
            event_q        <= event_head;
            missing_left_q <= event_head.missing;
            flagged_q      <= '0;
            state_q        <= SHARED_WALK;
          end
        end
        SHARED_WALK: begin
          if (missing_left_q == '0) begin
            state_q <= SHARED_SEND;
          end else begin
            flagged_q <= flagged_q | sharing;
            missing_left_q[missing_user] <= 1'b0;
          end
        end
        default: begin
          if (flagged_q == '0) begin
            state_q <= SHARED_IDLE;
          end else if (rec_valid && rec_ready) begin
            flagged_q[send_user] <= 1'b0;
          end
        end
      endcase
    end
  end

  // Events found before a flush are still recorded, because records carry
  // their own slot and hold no context
  assign rec_valid           = (state_q == SHARED_SEND) && (flagged_q != '0);
  assign rec_event.code      = REC_SHARED_FLAGGED;
  assign rec_event.ctx       = event_q.ctx;
  assign rec_event.slot      = event_q.slot;
  assign rec_event.all_users = 1'b0;
  assign rec_event.user      = send_user;
  assign rec_event.sym       = event_q.sym;
  assign rec_event.count     = 32'd1;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      busy[ctx] = (event_valid && (event_head.ctx == ctx_t'(ctx)))
          || ((state_q == SHARED_WALK) && (event_q.ctx == ctx_t'(ctx)));
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  event_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_push |-> start_ready);

  rec_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_event
  ));

`endif

endmodule
