// Descriptor capture and validation
module tce_job_check
  import tce_pkg::*;
  import tce_job_pkg::*;
#(
    parameter tce_cfg_t          CFG           = tce_pkg::TCE_CFG,
    parameter bit                IRC_SUPPORT   = 1'b1,
    parameter logic        [7:0] EST_SUPPORT   = 8'b0001_1111,
    parameter int unsigned       LAYER_SUPPORT = CFG.num_layers
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            start,
    input  addr_t                                           start_addr,
    input  ctx_t                                            start_ctx,
    input  logic                                            abandon,
    input  logic                                            forget,
    output logic                                            idle,
    output logic                                            owed,
    output logic                                            desc_req_valid,
    input  logic                                            desc_req_ready,
    output dma_req_t                                        desc_req,
    input  logic                                            desc_rsp_valid,
    output logic                                            desc_rsp_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Descriptor reads always carry tag zero
    input  dma_rd_rsp_t                                     desc_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                            seg_start,
    input  logic                                            seg_done,
    input  logic        [          8:0]                     seg_count,
    output logic                                            commit,
    output ctx_t                                            job_ctx,
    output ctx_cfg_t                                        job,
    output logic        [MAX_USERS-1:0][MAX_PILOT_SYMS-1:0] job_pidx,
    output logic                                            rec_valid,
    input  logic                                            rec_ready,
    output rec_event_t                                      rec_event,
    output logic                                            job_reject,
    output logic                                            status_load,
    output logic        [         31:0]                     status,
    output logic        [          3:0]                     reject_reason
);

  localparam int unsigned BEAT_W = $clog2(DESC_BEATS + 1);
  localparam int unsigned LAYER_LIMIT = (LAYER_SUPPORT < CFG.num_layers) ? LAYER_SUPPORT : CFG.num_layers;
  localparam int unsigned STORE_W = 14;
  localparam int unsigned NUM_W = SC_W + 2;
  localparam logic [3:0] REASON_USERS = 4'd1;
  localparam logic [3:0] REASON_CARRIER = 4'd2;
  localparam logic [3:0] REASON_PILOTS = 4'd3;
  localparam logic [3:0] REASON_SLOT = 4'd4;
  localparam logic [3:0] REASON_DESC = 4'd5;
  localparam logic [3:0] REASON_RING = 4'd6;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_REQ,
    ST_RECV,
    ST_DRAIN,
    ST_JOB_SCAN,
    ST_JOB_DECIDE,
    ST_USER_LOAD,
    ST_USER_LOCAL,
    ST_USER_STEP,
    ST_USER_WAIT,
    ST_USER_FINAL,
    ST_SEG_WAIT,
    ST_COMMIT,
    ST_REJECT
  } state_e;

  state_e                                                state_q;
  ctx_t                                                  ctx_q;
  addr_t                                                 addr_q;
  logic         [        BEAT_W-1:0]                     beat_q;
  logic                                                  beat_error_q;
  ctx_cfg_t                                              job_q;
  logic         [     MAX_USERS-1:0][         END_W-1:0] end_q;
  logic         [     MAX_USERS-1:0][MAX_PILOT_SYMS-1:0] pidx_q;
  logic         [     MAX_USERS-1:0]                     accepted_q;
  logic         [     MAX_USERS-1:0]                     rejected_q;
  logic                                                  prev_valid_q;
  slot_t                                                 prev_slot_q;
  logic         [               3:0]                     reason_q;

  // Job scan results
  logic         [               2:0]                     pilot_num_q;
  sym_t         [MAX_PILOT_SYMS-1:0]                     pilot_pos_q;
  sym_t                                                  pilot_first_q;
  sym_t                                                  pilot_last_q;
  logic         [               3:0]                     pilot_bits_q;

  // Per-user state
  user_t                                                 user_q;
  logic         [          USER_W:0]                     step_q;
  logic         [               1:0]                     drain_q;
  check_user_t                                           cur_q;
  reject_e                                               local_code_q;
  logic         [         NUM_W-1:0]                     pilot_num_raw_q;
  logic         [MAX_PILOT_SYMS-1:0]                     cur_pidx_q;
  reject_e                                               pair_code_q;
  logic         [     MAX_USERS-1:0]                     group_q;
  logic         [        LOAD_W-1:0]                     max_load_q;
  logic         [       STORE_W-1:0]                     store_used_q;

  logic                                                  beat_take;
  logic         [        BEAT_W-1:0]                     user_beat;
  user_t                                                 beat_user;
  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved descriptor fields are ignored
  desc_hdr_t                                             hdr;
  desc_hdr2_t                                            hdr2;
  desc_user_a_t                                          user_a;
  /* verilator lint_on UNUSEDSIGNAL */
  desc_user_b_t                                          user_b;
  logic                                                  step_last;
  logic                                                  issue;
  reject_e                                               final_code;
  logic         [            SC_W:0]                     final_count;
  logic                                                  final_accept;
  logic                                                  final_store_over;
  logic                                                  final_sparse_group;

  assign hdr            = desc_hdr_t'(desc_rsp.data);
  assign hdr2           = desc_hdr2_t'(desc_rsp.data);
  assign user_a         = desc_user_a_t'(desc_rsp.data);
  assign user_b         = desc_user_b_t'(desc_rsp.data);
  assign user_beat      = beat_q - BEAT_W'(2);
  assign beat_user      = user_t'(user_beat >> 1);

  assign idle           = (state_q == ST_IDLE);
  assign owed           = (state_q == ST_RECV) || (state_q == ST_DRAIN);
  assign desc_req_valid = (state_q == ST_REQ) && !abandon;
  assign desc_rsp_ready = owed;
  assign beat_take      = desc_rsp_valid && desc_rsp_ready;

  always_comb begin
    desc_req       = '0;
    desc_req.addr  = addr_q;
    desc_req.beats = DMA_LEN_W'(DESC_BEATS);
    desc_req.tag   = '0;
  end

  // Sequence the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      ctx_q   <= '0;
      addr_q  <= '0;
      user_q  <= '0;
      step_q  <= '0;
      drain_q <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start && !abandon) begin
            state_q <= ST_REQ;
            ctx_q   <= start_ctx;
            addr_q  <= start_addr;
          end
        end
        ST_REQ: begin
          if (abandon) begin
            state_q <= ST_IDLE;
          end else if (desc_req_ready) begin
            state_q <= ST_RECV;
          end
        end
        ST_RECV: begin
          if (beat_take && desc_rsp.last) begin
            if (abandon) begin
              state_q <= ST_IDLE;
            end else if (beat_error_q || desc_rsp.error
                         || (beat_q != BEAT_W'(DESC_BEATS - 1))) begin
              state_q <= ST_REJECT;
            end else begin
              state_q <= ST_JOB_SCAN;
            end
          end else if (abandon) begin
            state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (beat_take && desc_rsp.last) begin
            state_q <= ST_IDLE;
          end
        end
        ST_JOB_SCAN: begin
          state_q <= abandon ? ST_IDLE : ST_JOB_DECIDE;
        end
        ST_JOB_DECIDE: begin
          if (abandon) begin
            state_q <= ST_IDLE;
          end else if (reason_q != '0) begin
            state_q <= ST_REJECT;
          end else begin
            state_q <= ST_USER_LOAD;
            user_q  <= '0;
          end
        end
        ST_USER_LOAD: begin
          if (abandon) begin
            state_q <= ST_IDLE;
          end else if (5'(user_q) >= job_q.num_users) begin
            if (user_q == user_t'(MAX_USERS - 1)) begin
              state_q <= ST_SEG_WAIT;
            end else begin
              user_q <= user_q + user_t'(1);
            end
          end else begin
            state_q <= ST_USER_LOCAL;
          end
        end
        ST_USER_LOCAL: begin
          state_q <= abandon ? ST_IDLE : ST_USER_STEP;
          step_q  <= '0;
        end
        ST_USER_STEP: begin
          if (abandon) begin
            state_q <= ST_IDLE;
          end else if (step_last) begin
            state_q <= ST_USER_WAIT;
            drain_q <= 2'd2;
          end else begin
            step_q <= step_q + 5'd1;
          end
        end
        ST_USER_WAIT: begin
          if (abandon) begin
            state_q <= ST_IDLE;
          end else if (drain_q == '0) begin
            state_q <= ST_USER_FINAL;
          end else begin
            drain_q <= drain_q - 2'd1;
          end
        end
        ST_USER_FINAL: begin
          if (abandon) begin
            state_q <= ST_IDLE;
          end else if (final_accept || rec_ready) begin
            if (user_q == user_t'(MAX_USERS - 1)) begin
              state_q <= ST_SEG_WAIT;
            end else begin
              state_q <= ST_USER_LOAD;
              user_q  <= user_q + user_t'(1);
            end
          end
        end
        ST_SEG_WAIT: begin
          if (abandon) begin
            state_q <= ST_IDLE;
          end else if (seg_done) begin
            state_q <= ST_COMMIT;
          end
        end
        ST_COMMIT: begin
          state_q <= ST_IDLE;
        end
        ST_REJECT: begin
          if (abandon || rec_ready) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Start the segment walk on entry to the wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_start <= 1'b0;
    end else begin
      seg_start <= !abandon
          && (((state_q == ST_USER_LOAD) && (5'(user_q) >= job_q.num_users))
              || ((state_q == ST_USER_FINAL) && (final_accept || rec_ready)))
          && (user_q == user_t'(MAX_USERS - 1));
    end
  end

  // Capture descriptor beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q       <= '0;
      beat_error_q <= 1'b0;
    end else if (state_q == ST_REQ) begin
      beat_q       <= '0;
      beat_error_q <= 1'b0;
    end else if (beat_take) begin
      if (beat_q != BEAT_W'(DESC_BEATS)) begin
        beat_q <= beat_q + BEAT_W'(1);
      end
      if (desc_rsp.error || (beat_q == BEAT_W'(DESC_BEATS))) begin
        beat_error_q <= 1'b1;
      end
    end
  end

  // Scan the pilot mask
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_num_q   <= '0;
      pilot_pos_q   <= '0;
      pilot_first_q <= '0;
      pilot_last_q  <= '0;
      pilot_bits_q  <= '0;
    end else if (state_q == ST_JOB_SCAN) begin
      logic [               3:0] bits;
      logic [               2:0] found;
      sym_t                      first;
      sym_t                      last;
      sym_t [MAX_PILOT_SYMS-1:0] pos;
      bits  = '0;
      found = '0;
      first = '0;
      last  = '0;
      pos   = '0;
      for (int s = SYMS_PER_SLOT - 1; s >= 0; s--) begin
        if (job_q.pilot_mask[s]) begin
          first = sym_t'(s);
        end
      end
      for (int s = 0; s < SYMS_PER_SLOT; s++) begin
        if (job_q.pilot_mask[s]) begin
          last = sym_t'(s);
          bits = bits + 4'd1;
          if (found < 3'(MAX_PILOT_SYMS)) begin
            pos[found[1:0]] = sym_t'(s);
            found = found + 3'd1;
          end
        end
      end
      pilot_num_q   <= found;
      pilot_pos_q   <= pos;
      pilot_first_q <= first;
      pilot_last_q  <= last;
      pilot_bits_q  <= bits;
    end
  end

  // Whole-job checks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reason_q <= '0;
    end else if (state_q == ST_REQ) begin
      reason_q <= REASON_DESC;
    end else if (state_q == ST_JOB_SCAN) begin
      logic [SLOT_W-1:0] slot_step;
      logic [       3:0] mask_bits;
      sym_t              first;
      slot_step = job_q.slot - prev_slot_q;
      mask_bits = '0;
      first = '0;
      for (int s = 0; s < SYMS_PER_SLOT; s++) begin
        mask_bits = mask_bits + 4'(job_q.pilot_mask[s]);
      end
      for (int s = SYMS_PER_SLOT - 1; s >= 0; s--) begin
        if (job_q.pilot_mask[s]) begin
          first = sym_t'(s);
        end
      end
      if ((job_q.num_users == '0) || (32'(job_q.num_users) > CFG.max_users)) begin
        reason_q <= REASON_USERS;
      end else if ((job_q.carrier_prb == '0) || (32'(job_q.carrier_prb) > CFG.max_prb)) begin
        reason_q <= REASON_CARRIER;
      end else if ((mask_bits == '0) || (mask_bits > 4'(MAX_PILOT_SYMS))) begin
        reason_q <= REASON_PILOTS;
      end else if (prev_valid_q && ((slot_step == '0) || slot_step[SLOT_W-1])) begin
        reason_q <= REASON_SLOT;
      end else if ((32'(first) + 32'd2) > CFG.ring_symbols) begin
        reason_q <= REASON_RING;
      end else begin
        reason_q <= '0;
      end
    end
  end

  // Check the user's own fields
  tce_job_own #(
      .CFG          (CFG),
      .IRC_SUPPORT  (IRC_SUPPORT),
      .EST_SUPPORT  (EST_SUPPORT),
      .LAYER_SUPPORT(LAYER_SUPPORT)
  ) u_own (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (state_q == ST_USER_LOAD),
      .check        (state_q == ST_USER_LOCAL),
      .entry        (job_q.users[user_q]),
      .entry_end    (end_q[user_q]),
      .carrier_prb  (job_q.carrier_prb),
      .pilot_num    (pilot_num_q),
      .pilot_pos    (pilot_pos_q),
      .cur          (cur_q),
      .code         (local_code_q),
      .pilot_num_raw(pilot_num_raw_q),
      .pidx         (cur_pidx_q)
  );

  // Step through every lower user, then the user itself for its own start
  assign step_last = (step_q == 5'(user_q));
  assign issue     = (state_q == ST_USER_STEP) && !abandon;

  tce_job_pair u_pair (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (state_q == ST_USER_LOCAL),
      .issue    (issue),
      .step     (user_t'(step_q)),
      .step_last(step_last),
      .cur      (cur_q),
      .users    (job_q.users),
      .ends     (end_q),
      .accepted (accepted_q),
      .pair_code(pair_code_q),
      .group    (group_q),
      .max_load (max_load_q)
  );

  // Decide the user
  assign final_count = (SC_W + 1)'(pilot_num_raw_q >> comb_log2(cur_q.comb));
  assign final_store_over = (STORE_W'(store_used_q) + STORE_W'(final_count))
      > STORE_W'(PILOT_STORE_WORDS);

  // A multi-port group is despread over blocks of four pilots
  assign final_sparse_group = ((cur_q.layers > 3'd1) || (group_q != '0))
      && (final_count < (SC_W + 1)'(4));

  always_comb begin
    if (local_code_q != REJ_NONE) begin
      final_code = local_code_q;
    end else if (pair_code_q != REJ_NONE) begin
      final_code = pair_code_q;
    end else if (32'(max_load_q) > LAYER_LIMIT) begin
      final_code = REJ_LAYERS;
    end else if (final_sparse_group) begin
      final_code = REJ_UNSUPPORTED;
    end else if (final_store_over) begin
      final_code = REJ_PILOT_COUNT;
    end else begin
      final_code = REJ_NONE;
    end
  end

  assign final_accept = (final_code == REJ_NONE);

  // Job record: header, users, and outcome of each user
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q        <= '0;
      end_q        <= '0;
      pidx_q       <= '0;
      accepted_q   <= '0;
      rejected_q   <= '0;
      store_used_q <= '0;
    end else if (state_q == ST_REQ) begin
      job_q        <= '0;
      end_q        <= '0;
      pidx_q       <= '0;
      accepted_q   <= '0;
      rejected_q   <= '0;
      store_used_q <= '0;
    end else begin
      if (beat_take && (state_q == ST_RECV)) begin
        if (beat_q == BEAT_W'(0)) begin
          job_q.slot        <= hdr.slot;
          job_q.num_users   <= hdr.num_users;
          job_q.carrier_prb <= hdr.carrier_prb;
          job_q.pilot_mask  <= hdr.pilot_mask;
          job_q.causal      <= hdr.causal;
        end else if (beat_q == BEAT_W'(1)) begin
          job_q.job_id   <= hdr2.job_id;
          job_q.deadline <= hdr2.deadline;
        end else if (beat_q < BEAT_W'(DESC_BEATS)) begin
          // Capture the two beats of each user
          for (int u = 0; u < MAX_USERS; u++) begin
            if ((beat_user == user_t'(u)) && !user_beat[0]) begin
              job_q.users[u].prb_start <= user_a.prb_start;
              job_q.users[u].prb_count <= user_a.prb_count;
              job_q.users[u].sym_first <= user_a.sym_first;
              job_q.users[u].sym_last <= user_a.sym_last;
              job_q.users[u].layers <= user_a.layers;
              job_q.users[u].comb <= comb_e'(user_a.comb);
              job_q.users[u].comb_offset <= user_a.comb_offset;
              job_q.users[u].cover_code <= user_a.cover_code;
              job_q.users[u].cshift <= user_a.cshift;
              job_q.users[u].rx_mode <= rx_mode_e'(user_a.rx_mode);
              job_q.users[u].est_policy <= est_policy_e'(user_a.est_policy);
              end_q[u] <= END_W'(user_a.prb_start) + END_W'(user_a.prb_count);
            end else if (beat_user == user_t'(u)) begin
              job_q.users[u].pilot_addr  <= user_b.pilot_addr[ADDR_W-1:0];
              job_q.users[u].report_addr <= user_b.report_addr[ADDR_W-1:0];
            end
          end
        end
      end

      if (state_q == ST_JOB_DECIDE) begin
        logic [4:0] between;
        logic [4:0] need;

        // Data symbols wait for the first pilot, or between the first and last
        between = 5'(pilot_last_q) - 5'(pilot_first_q) + 5'd1 - 5'(pilot_bits_q);
        need = ((between > 5'(pilot_first_q)) ? between : 5'(pilot_first_q)) + 5'd2;
        job_q.causal <= job_q.causal || (32'(need) > CFG.ring_symbols);
      end

      // Write each user on a compare with its own index. A write indexed by
      // user_q builds a decoder and mask across all 16 users for every field.
      for (int u = 0; u < MAX_USERS; u++) begin
        if ((state_q == ST_USER_LOAD) && (5'(user_q) >= job_q.num_users)
            && (user_q == user_t'(u))) begin
          job_q.users[u] <= '0;
        end

        if ((state_q == ST_USER_FINAL) && !abandon && (final_accept || rec_ready)) begin
          if (user_q == user_t'(u)) begin
            if (final_accept) begin
              job_q.users[u].valid       <= 1'b1;
              job_q.users[u].reject      <= REJ_NONE;
              job_q.users[u].pilot_count <= final_count;
              job_q.users[u].pilot_base  <= SC_W'(store_used_q);
              job_q.users[u].group_multi <= (cur_q.layers > 3'd1) || (group_q != '0);
              accepted_q[u]              <= 1'b1;
              pidx_q[u]                  <= cur_pidx_q;
            end else begin
              job_q.users[u].valid       <= 1'b0;
              job_q.users[u].reject      <= final_code;
              job_q.users[u].pilot_count <= '0;
              job_q.users[u].pilot_base  <= '0;
              job_q.users[u].group_multi <= 1'b0;
              rejected_q[u]              <= 1'b1;
            end
          end
          if (final_accept && group_q[u]) begin
            job_q.users[u].group_multi <= 1'b1;
          end
        end
      end

      if ((state_q == ST_USER_FINAL) && !abandon && final_accept) begin
        store_used_q <= store_used_q + STORE_W'(final_count);
      end

      if (seg_done && (state_q == ST_SEG_WAIT)) begin
        job_q.num_seg <= seg_count;
      end
    end
  end

  // Previous accepted slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      prev_slot_q  <= '0;
    end else if (forget) begin
      prev_valid_q <= 1'b0;
    end else if (commit) begin
      prev_valid_q <= 1'b1;
      prev_slot_q  <= job_q.slot;
    end
  end

  // Records
  always_comb begin
    rec_valid       = 1'b0;
    rec_event       = '0;
    rec_event.ctx   = ctx_q;
    rec_event.slot  = job_q.slot;
    rec_event.count = 32'd1;
    if ((state_q == ST_USER_FINAL) && !final_accept && !abandon) begin
      rec_valid      = 1'b1;
      rec_event.code = REC_USER_INVALID;
      rec_event.user = user_q;
    end else if ((state_q == ST_REJECT) && !abandon) begin
      rec_valid           = 1'b1;
      rec_event.code      = (reason_q == REASON_DESC) ? REC_DESC_ERROR : REC_JOB_INVALID;
      rec_event.all_users = 1'b1;
    end
  end

  // Outcome
  assign commit        = (state_q == ST_COMMIT);
  assign job_reject    = (state_q == ST_REJECT) && !abandon && rec_ready;
  assign status_load   = commit || job_reject;
  assign reject_reason = commit ? 4'd0 : reason_q;
  assign job_ctx       = ctx_q;
  assign job           = job_q;
  assign job_pidx      = pidx_q;

  always_comb begin
    status             = '0;
    status[SLOT_W-1:0] = job_q.slot;
    status[8]          = commit;
    status[9]          = job_reject;
    status[12]         = ctx_q;
    status[31:16]      = rejected_q;
  end

  // Assertions
`ifndef SYNTHESIS
  desc_req_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_req_valid && !desc_req_ready && !abandon |=> desc_req_valid && $stable(
      desc_req
  ));

  users_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n) (accepted_q & rejected_q) == '0);

  store_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) store_used_q <= STORE_W'(PILOT_STORE_WORDS));

  start_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle);
`endif

endmodule
