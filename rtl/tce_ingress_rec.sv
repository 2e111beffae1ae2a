// Ingress record writer
module tce_ingress_rec
  import tce_pkg::*;
  import tce_ingress_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    job_valid,
    output logic                                    job_ready,
    input  rec_job_t                                job,
    input  ctx_cfg_t   [NUM_CTX-1:0]                ctx_cfg,
    input  logic       [NUM_CTX-1:0][MAX_USERS-1:0] user_abort,
    output logic                                    rec_valid,
    input  logic                                    rec_ready,
    output rec_event_t                              rec_event,
    output logic                                    lost_valid,
    input  logic                                    lost_ack,
    output abort_req_t                              lost_req,
    output logic                                    busy
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned ANT_SHIFT = $clog2(NUM_ANT);
  localparam int unsigned GROUP_SHIFT = (NUM_ANT > GROUP_ANT) ? 1 : 0;
  localparam int unsigned LANE_SHIFT = (NUM_ANT < GROUP_ANT) ? $clog2(NUM_ANT) : 2;
  localparam int unsigned SCX_W = SC_W + 2;
  localparam int unsigned FLUSH_W = SCX_W + 4;
  localparam int unsigned SYMS = SYMS_PER_SLOT;
  localparam int unsigned HEAD_STEPS = 2;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_HEAD,
    ST_LOAD,
    ST_OWN,
    ST_CALC,
    ST_EMIT,
    ST_ABORT
  } state_e;

  state_e                                 state_q;
  rec_job_t                               job_q;
  logic                                   step_q;
  logic       [JOB_EVENTS_W-1:0]          repeat_q;
  logic                                   head_again;
  user_t                                  user_q;
  logic                                   users_live_q;
  logic       [   MAX_USERS-1:0]          lost_mask_q;
  logic       [   MAX_USERS-1:0][PRB_W:0] bounds_q;
  logic       [         PRB_W:0]          own_first_q;
  logic       [         PRB_W:0]          own_end_q;
  logic                                   by_owner_q;
  logic                                   eligible_q;
  logic       [       SCX_W-1:0]          lo_q;
  logic       [       SCX_W-1:0]          hi_q;
  logic       [             3:0]          waiting_q;
  sym_t                                   first_sym_q;
  logic       [     FLUSH_W-1:0]          flushed_sc_q;
  logic                                   head_valid;
  rec_event_t                             head_event;
  logic                                   user_valid;
  rec_event_t                             user_event;
  logic       [       SCX_W-1:0]          kept_sc;
  logic       [       SCX_W-1:0]          clamped;
  logic       [       SCX_W-1:0]          lost_sc;
  logic                                   lost_fault;
  logic                                   user_loop;
  logic                                   ctx_live;
  // Only the PRB range, symbol range and valid bit of a user are needed
  /* verilator lint_off UNUSEDSIGNAL */
  user_cfg_t                              ucfg_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   eligible_next;
  logic                                   by_owner_next;
  logic       [         PRB_W:0]          own_first_next;
  logic       [         PRB_W:0]          own_end_next;
  logic       [        SYMS-1:0]          range_next;
  logic       [             3:0]          waiting_next;
  sym_t                                   first_sym_next;

  // Fault records at the head of a job
  always_comb begin
    head_valid = 1'b0;
    head_event = '0;
    head_event.ctx = job_q.ctx;
    head_event.slot = job_q.slot;
    head_event.sym = job_q.sym;
    head_event.all_users = 1'b1;
    head_event.count = 32'd1;
    case (job_q.kind)
      JOB_SYMBOL: begin
        head_valid = !step_q && (job_q.status inside {SYM_MISSING, SYM_SHORT, SYM_LATE});
        case (job_q.status)
          SYM_MISSING: head_event.code = REC_SYM_MISSING;
          SYM_SHORT:   head_event.code = REC_SYM_SHORT;
          default:     head_event.code = REC_SYM_LATE;
        endcase
      end
      JOB_LONG: begin
        head_valid = !step_q;
        head_event.code = REC_SYM_LONG;
        head_event.count = 32'(job_q.beats) << LANE_SHIFT;
      end
      JOB_DUP: begin
        head_valid = !step_q;
        head_event.code = REC_SYM_DUP;
      end
      JOB_WRONG_SLOT: begin
        head_valid = !step_q;
        head_event.code = REC_SYM_LATE;
      end
      JOB_NO_JOB: begin
        if (!step_q) begin
          head_valid = job_q.first;
          head_event.code = REC_NO_JOB;
        end else begin
          head_valid = (job_q.beats != '0);
          head_event.code = REC_COUNT_NO_JOB;
          head_event.count = 32'(job_q.beats) << LANE_SHIFT;
        end
      end
      default: begin
        head_valid = 1'b0;
        head_event.code = REC_NONE;
      end
    endcase
  end

  // Send a merged fault job once for each of its events
  assign head_again = !step_q && (job_q.kind inside {JOB_DUP, JOB_WRONG_SLOT}) &&
      (32'(repeat_q) + 32'd1 < 32'(job_q.events));

  // Decide whether the job needs one record per user
  assign lost_fault = job_q.status inside {SYM_MISSING, SYM_SHORT, SYM_LATE, SYM_FLUSHED};
  assign ctx_live = ctx_cfg[job_q.ctx].valid && (ctx_cfg[job_q.ctx].epoch == job_q.epoch);
  assign user_loop = ctx_live && (((job_q.kind == JOB_SYMBOL) && lost_fault) ||
                                  ((job_q.kind == JOB_DUP) && job_q.is_pilot) ||
                                  (job_q.kind == JOB_PILOT_LATE) || (job_q.kind == JOB_FLUSH));

  // Select the next user
  assign ucfg_next = ctx_cfg[job_q.ctx].users[user_q];

  // Count records go to the owner of each RE, whether or not it is aborted.
  // The owned PRBs are found over two steps, the bounds and then their maximum.
  assign own_end_next = {1'b0, ucfg_next.prb_start} + {1'b0, ucfg_next.prb_count};
  assign own_first_next = bound_max(bounds_q);
  assign by_owner_next = (job_q.kind != JOB_PILOT_LATE) && ((job_q.kind == JOB_FLUSH) || !job_q.is_pilot);

  // Count the waiting data symbols in the user's range
  always_comb begin
    range_next = ((SYMS'(2) << ucfg_next.sym_last) - (SYMS'(1) << ucfg_next.sym_first)) & job_q.syms;
    waiting_next = '0;
    first_sym_next = '0;
    for (int sym = SYMS - 1; sym >= 0; sym--) begin
      waiting_next = waiting_next + 4'(range_next[sym]);
      if (range_next[sym]) begin
        first_sym_next = sym_t'(sym);
      end
    end
  end

  always_comb begin
    if (job_q.kind == JOB_PILOT_LATE) begin
      eligible_next = job_q.users[user_q];
    end else if (job_q.kind == JOB_FLUSH) begin
      eligible_next = ucfg_next.valid && (waiting_next != '0);
    end else if (job_q.is_pilot) begin
      eligible_next = ucfg_next.valid && (ucfg_next.sym_first <= job_q.sym) &&
          (job_q.sym <= ucfg_next.sym_last) && !user_abort[job_q.ctx][user_q];
    end else begin
      eligible_next = ucfg_next.valid && (ucfg_next.sym_first <= job_q.sym) &&
          (job_q.sym <= ucfg_next.sym_last);
    end
  end

  // Count the user's lost subcarriers
  assign kept_sc = SCX_W'(job_q.beats >> GROUP_SHIFT);

  always_comb begin
    if (kept_sc < lo_q) begin
      clamped = lo_q;
    end else if (kept_sc > hi_q) begin
      clamped = hi_q;
    end else begin
      clamped = kept_sc;
    end
    lost_sc = (job_q.status == SYM_SHORT) ? hi_q - clamped : hi_q - lo_q;
  end

  always_comb begin
    user_event = '0;
    user_event.ctx = job_q.ctx;
    user_event.slot = job_q.slot;
    user_event.sym = job_q.sym;
    user_event.user = user_q;
    user_event.count = 32'd1;
    if (job_q.kind == JOB_PILOT_LATE) begin
      user_valid = eligible_q;
      user_event.code = REC_PILOT_LATE;
    end else if (job_q.kind == JOB_FLUSH) begin
      user_valid = eligible_q;
      user_event.code = REC_COUNT_FLUSHED;
      user_event.sym = first_sym_q;
      user_event.count = 32'(flushed_sc_q) << ANT_SHIFT;
    end else if (job_q.is_pilot) begin
      user_valid = eligible_q;
      user_event.code = REC_PILOT_LOST;
    end else begin
      user_valid = eligible_q && (lost_sc != '0);
      user_event.code = REC_COUNT_SYMBOL;
      user_event.count = 32'(lost_sc) << ANT_SHIFT;
    end
  end

  // Offer the record of the current step
  assign job_ready = (state_q == ST_IDLE);
  assign rec_valid = ((state_q == ST_HEAD) && head_valid) || ((state_q == ST_EMIT) && user_valid);
  assign rec_event = (state_q == ST_HEAD) ? head_event : user_event;
  assign lost_valid = (state_q == ST_ABORT) && (lost_mask_q != '0);
  assign lost_req = '{ctx: job_q.ctx, users: lost_mask_q, code: REC_PILOT_LOST};
  assign busy = (state_q != ST_IDLE);

  // Step through the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      job_q        <= '0;
      step_q       <= 1'b0;
      repeat_q     <= '0;
      user_q       <= '0;
      users_live_q <= 1'b0;
      lost_mask_q  <= '0;
      bounds_q     <= '0;
      own_first_q  <= '0;
      own_end_q    <= '0;
      by_owner_q   <= 1'b0;
      eligible_q   <= 1'b0;
      lo_q         <= '0;
      hi_q         <= '0;
      waiting_q    <= '0;
      first_sym_q  <= '0;
      flushed_sc_q <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (job_valid) begin
            job_q       <= job;
            step_q      <= 1'b0;
            repeat_q    <= '0;
            user_q      <= '0;
            lost_mask_q <= '0;
            state_q     <= ST_HEAD;
          end
        end
        ST_HEAD: begin
          if (head_valid && rec_ready && head_again) begin
            repeat_q <= repeat_q + 1'b1;
          end else if (!head_valid || rec_ready) begin
            if (step_q == 1'(HEAD_STEPS - 1)) begin
              users_live_q <= user_loop;
              state_q <= user_loop ? ST_LOAD : ST_IDLE;
            end
            step_q <= step_q + 1'b1;
          end
        end
        ST_LOAD: begin
          for (int index = 0; index < MAX_USERS; index++) begin
            bounds_q[index] <= own_bound(
                ctx_cfg[job_q.ctx].users[index].valid,
                ctx_cfg[job_q.ctx].users[index].prb_start,
                ctx_cfg[job_q.ctx].users[index].prb_count,
                user_t'(index),
                ucfg_next.prb_start,
                ucfg_next.prb_count,
                user_q
            );
          end
          own_end_q   <= own_end_next;
          by_owner_q  <= by_owner_next;
          eligible_q  <= eligible_next;
          waiting_q   <= waiting_next;
          first_sym_q <= first_sym_next;

          // Skip the owner and range steps for records that count no samples
          state_q     <= by_owner_next ? ST_OWN : ST_EMIT;
        end
        ST_OWN: begin
          own_first_q <= own_first_next;
          if (by_owner_q && (own_first_next >= own_end_q)) begin
            eligible_q <= 1'b0;
          end
          state_q <= ST_CALC;
        end
        ST_CALC: begin
          lo_q <= SCX_W'(own_first_q) * SCX_W'(SC_PER_PRB);
          hi_q <= SCX_W'(own_end_q) * SCX_W'(SC_PER_PRB);
          flushed_sc_q <= FLUSH_W'(waiting_q) * FLUSH_W'(own_end_q - own_first_q) * FLUSH_W'(SC_PER_PRB);
          state_q <= ST_EMIT;
        end
        ST_EMIT: begin
          if (!user_valid || rec_ready) begin
            if (user_valid && (user_event.code == REC_PILOT_LOST)) begin
              lost_mask_q[user_q] <= 1'b1;
            end
            user_q  <= user_q + 1'b1;
            state_q <= (user_q == user_t'(MAX_USERS - 1)) ? ST_ABORT : ST_LOAD;
          end
        end
        ST_ABORT: begin
          if (!lost_valid || lost_ack) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  // Owned runs of the job's users, noted as the user loop forms them. An
  // owned run ends at its user's allocation end, so one bound serves both.
  logic        [MAX_USERS-1:0] note_valid_q;
  logic        [MAX_USERS-1:0] note_owned_q;
  run_bounds_t                 note_start_q;
  run_bounds_t                 note_first_q;
  run_bounds_t                 note_stop_q;
  logic                        note_whole_q;
  logic                        loop_end;
  logic                        owners_checked_q;
  logic                        owners_disjoint_q;
  logic                        owners_cover_q;

  assign loop_end = (state_q == ST_EMIT) && (!user_valid || rec_ready)
      && (user_q == user_t'(MAX_USERS - 1));

  // Check the owned runs once a job, after its last user. The check is
  // skipped when the context changed during the loop, because the runs then
  // come from two users tables.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      note_valid_q      <= '0;
      note_owned_q      <= '0;
      note_start_q      <= '0;
      note_first_q      <= '0;
      note_stop_q       <= '0;
      note_whole_q      <= 1'b0;
      owners_checked_q  <= 1'b0;
      owners_disjoint_q <= 1'b0;
      owners_cover_q    <= 1'b0;
    end else begin
      if (state_q == ST_IDLE) begin
        note_whole_q <= 1'b1;
      end else if ((state_q == ST_LOAD) || (state_q == ST_OWN)) begin
        note_whole_q <= note_whole_q && ctx_live;
      end

      if (state_q == ST_OWN) begin
        note_valid_q[user_q] <= ucfg_next.valid;
        note_owned_q[user_q] <= ucfg_next.valid && (own_first_next < own_end_q);
        note_start_q[user_q] <= 16'(ucfg_next.prb_start);
        note_first_q[user_q] <= 16'(own_first_next);
        note_stop_q[user_q]  <= 16'(own_end_q);
      end

      owners_checked_q <= loop_end && by_owner_q && note_whole_q;
      if (loop_end && by_owner_q && note_whole_q) begin
        owners_disjoint_q <= owned_disjoint(note_owned_q, note_first_q, note_stop_q);
        owners_cover_q <= owned_cover(
            note_valid_q, note_start_q, note_stop_q, note_owned_q, note_first_q, note_stop_q
        );
      end
    end
  end

  // Assertions
  owners_disjoint_a :
  assert property (@(posedge clk) disable iff (!rst_n) owners_checked_q |-> owners_disjoint_q);

  owners_cover_a :
  assert property (@(posedge clk) disable iff (!rst_n) owners_checked_q |-> owners_cover_q);

  rec_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_event
  ));

  lost_only_after_users_a :
  assert property (@(posedge clk) disable iff (!rst_n) lost_valid |-> users_live_q);
`endif

endmodule
