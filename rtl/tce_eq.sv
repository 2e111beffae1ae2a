// Equalizer
module tce_eq
  import tce_pkg::*;
  import tce_eq_pkg::*;
#(
    parameter tce_cfg_t CFG = tce_pkg::TCE_CFG
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  ctx_cfg_t     [ NUM_CTX-1:0]                ctx_cfg,
    input  logic         [ NUM_CTX-1:0]                ctx_flush,
    input  logic         [ NUM_CTX-1:0][MAX_USERS-1:0] user_abort,
    input  logic                                       sym_event_valid,
    input  sym_event_t                                 sym_event,
    input  logic                                       wt_rec_valid,
    output logic                                       wt_rec_ready,
    input  wt_rec_t                                    wt_rec,
    output logic                                       seg_rd_valid,
    output seg_rd_req_t                                seg_rd_req,
    input  seg_entry_t                                 seg_rd_entry,
    output logic                                       rd_req_valid,
    input  logic                                       rd_req_ready,
    output ring_rd_req_t                               rd_req,
    input  logic                                       rd_rsp_valid,
    output logic                                       rd_rsp_ready,
    input  ring_rd_rsp_t                               rd_rsp,
    output logic         [MAX_RING-1:0]                rslot_release,
    output logic                                       m_axis_eq_tvalid,
    input  logic                                       m_axis_eq_tready,
    output logic         [       127:0]                m_axis_eq_tdata,
    output logic         [        15:0]                m_axis_eq_tkeep,
    output logic         [         3:0]                m_axis_eq_tid,
    output logic         [        63:0]                m_axis_eq_tuser,
    output logic                                       m_axis_eq_tlast,
    output logic                                       rec_valid,
    input  logic                                       rec_ready,
    output rec_event_t                                 rec_event,
    output logic                                       sat_event,
    output logic         [ NUM_CTX-1:0]                busy
);

  localparam int unsigned FIFO_COUNT_W = $clog2(4 + 1);
  localparam int unsigned CREDIT_COUNT_W = $clog2(CREDITS + 1);

  typedef enum logic [1:0] {
    SOURCE_ABORT,
    SOURCE_ECC,
    SOURCE_FLUSH
  } rec_source_e;

  // Context state
  logic        [       NUM_CTX-1:0]                              ctx_dead;
  epoch_t      [       NUM_CTX-1:0]                              ctx_epoch;
  logic        [       NUM_CTX-1:0]                              pack_busy;
  logic                                                          symq_push;
  logic                                                          end_done;
  ctx_t                                                          end_done_ctx;
  sym_t                                                          end_done_sym;
  sc_t                                                           symq_num_sc;
  logic        [       NUM_CTX-1:0]                              flush_busy;

  // Flushed counts
  logic                                                          carried_valid;
  ctx_t                                                          carried_ctx;
  user_t                                                         carried_owner;
  logic        [               2:0]                              carried_count;
  logic                                                          abort_rec_valid;
  logic                                                          abort_rec_ready;
  rec_event_t                                                    abort_rec_event;
  logic                                                          flush_rec_valid;
  logic                                                          flush_rec_ready;
  rec_event_t                                                    flush_rec_event;
  logic                                                          ecc_rec_valid;
  logic                                                          ecc_rec_ready;
  rec_event_t                                                    ecc_rec_event;
  logic                                                          hold_q;
  rec_source_e                                                   held_q;
  rec_source_e                                                   pick;

  // Scheduler outputs
  logic                                                          accept;
  slot_idx_t                                                     alloc_idx;
  seg_info_t                                                     new_info;
  prep_job_t                                                     prep_in;
  logic                                                          prep_ready;
  logic                                                          job_in_ready;
  logic                                                          job_push;
  read_job_t                                                     job_in;

  // Count records
  logic                                                          rec_busy;
  logic                                                          rec_start;
  logic        [     MAX_USERS-1:0][      SAMPLE_W-1:0]          rec_count;
  ctx_t                                                          rec_ctx;
  slot_t                                                         rec_slot;
  sym_t                                                          rec_sym;

  // Segment slots
  logic        [     NUM_SLOTS-1:0]                              slot_free_q;
  logic        [     NUM_SLOTS-1:0]                              slot_ready_q;
  seg_info_t   [     NUM_SLOTS-1:0]                              slot_info_q;
  logic        [     NUM_SLOTS-1:0][    MAX_LAYERS-1:0]          slot_out_mask;
  wmat_t       [     NUM_SLOTS-1:0]                              slot_w_q;
  seg_wt_t     [     NUM_SLOTS-1:0]                              slot_wt_q;
  logic                                                          interp_part;
  slot_idx_t                                                     interp_part_slot;
  logic        [       LAYER_W-1:0]                              interp_part_layer;
  logic                                                          interp_part_half;
  cplx16_t     [      HALF_ANT-1:0]                              interp_part_w;
  logic                                                          interp_done;
  slot_idx_t                                                     interp_slot;
  seg_wt_t                                                       interp_info;
  logic                                                          pack_slot_free;
  slot_idx_t                                                     pack_slot_idx;
  logic        [     NUM_SLOTS-1:0]                              slot_ecc_q;
  logic        [     NUM_SLOTS-1:0]                              slot_wait_q;
  logic                                                          ecc_hold;
  logic                                                          ecc_push_ready;
  logic                                                          ecc_valid;
  slot_idx_t                                                     ecc_slot;
  logic        [  FIFO_COUNT_W-1:0]                              ecc_count;
  logic        [       NUM_CTX-1:0]                              ecc_busy;

  // Weight store and interpolator
  logic                                                          prep_valid;
  logic                                                          prep_pop;
  prep_job_t                                                     prep_head;
  logic        [  FIFO_COUNT_W-1:0]                              prep_count;
  logic                                                          wrd_valid;
  logic                                                          wrd_ready;
  ctx_t                                                          wrd_ctx;
  pidx_t                                                         wrd_pidx;
  seg_t                                                          wrd_seg;
  wt_word_t                                                      wrd_data;
  logic        [       NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][SEG_W:0] seg_count;
  logic        [       NUM_CTX-1:0]                              write_busy;

  // Reads, MAC array and packers
  logic                                                          job_valid;
  logic                                                          job_pop;
  read_job_t                                                     job_head;
  logic        [  FIFO_COUNT_W-1:0]                              job_count;
  logic                                                          tag_push;
  re_tag_t                                                       tag_in;
  logic                                                          tag_in_ready;
  logic                                                          tag_valid;
  logic                                                          tag_pop;
  re_tag_t                                                       tag_head;
  logic        [CREDIT_COUNT_W-1:0]                              tag_count;
  logic                                                          res_valid;
  re_result_t                                                    res;
  logic                                                          res_in_ready;
  logic                                                          res_out_valid;
  logic                                                          res_out_ready;
  re_result_t                                                    res_head;
  logic                                                          pack_valid;
  logic                                                          pack_ready;
  re_result_t                                                    pack_res;
  logic        [CREDIT_COUNT_W-1:0]                              res_count;
  logic                                                          end_valid;
  // Only the context, epoch and ring slot of an end marker are needed
  /* verilator lint_off UNUSEDSIGNAL */
  re_tag_t                                                       end_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Context bookkeeping
  // --------------------------------------------------------------------------
  tce_eq_ctx u_ctx (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_cfg     (ctx_cfg),
      .ctx_flush   (ctx_flush),
      .symq_push   (symq_push),
      .symq_ctx    (sym_event.ctx),
      .end_done    (end_done),
      .end_done_ctx(end_done_ctx),
      .pack_busy   (pack_busy),
      .write_busy  (write_busy),
      .flush_busy  (flush_busy | ecc_busy),
      .ctx_dead    (ctx_dead),
      .ctx_epoch   (ctx_epoch),
      .busy        (busy)
  );

  // --------------------------------------------------------------------------
  // Symbol queue and segment scheduler
  // --------------------------------------------------------------------------
  tce_eq_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_cfg        (ctx_cfg),
      .ctx_dead       (ctx_dead),
      .ctx_epoch      (ctx_epoch),
      .user_abort     (user_abort),
      .sym_event_valid(sym_event_valid),
      .sym_event      (sym_event),
      .symq_push      (symq_push),
      .symq_num_sc    (symq_num_sc),
      .seg_rd_valid   (seg_rd_valid),
      .seg_rd_req     (seg_rd_req),
      .seg_rd_entry   (seg_rd_entry),
      .seg_count      (seg_count),
      .slot_free      (slot_free_q),
      .accept         (accept),
      .alloc_idx      (alloc_idx),
      .new_info       (new_info),
      .prep_ready     (prep_ready),
      .prep_job       (prep_in),
      .job_in_ready   (job_in_ready),
      .job_push       (job_push),
      .job            (job_in),
      .rec_busy       (rec_busy),
      .rec_start      (rec_start),
      .rec_count      (rec_count),
      .rec_ctx        (rec_ctx),
      .rec_slot       (rec_slot),
      .rec_sym        (rec_sym)
  );

  // --------------------------------------------------------------------------
  // Segment slots
  // --------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      slot_out_mask[i] = slot_info_q[i].out_mask;
    end
  end

  // Allocate at the scheduler, fill at the interpolator, free at the packers.
  // A slot whose segment had an uncorrectable RE stays allocated until its
  // REC_ECC_DATA record is taken, so the record fields stay in slot_info_q and
  // a blocked record port holds the scheduler instead of losing records.
  assign ecc_hold = pack_slot_free && slot_ecc_q[pack_slot_idx]
      && !ctx_dead[slot_info_q[pack_slot_idx].ctx]
      && (ctx_epoch[slot_info_q[pack_slot_idx].ctx] == slot_info_q[pack_slot_idx].epoch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_q  <= '1;
      slot_ready_q <= '0;
      slot_info_q  <= '0;
      slot_ecc_q   <= '0;
      slot_wait_q  <= '0;
    end else begin
      if (accept) begin
        slot_free_q[alloc_idx]  <= 1'b0;
        slot_ready_q[alloc_idx] <= 1'b0;
        slot_info_q[alloc_idx]  <= new_info;
        slot_ecc_q[alloc_idx]   <= 1'b0;
      end
      if (interp_done) begin
        slot_ready_q[interp_slot] <= 1'b1;
      end
      if (res_valid && res.erasure) begin
        slot_ecc_q[res.tag.slot] <= 1'b1;
      end
      if (pack_slot_free) begin
        if (ecc_hold) begin
          slot_wait_q[pack_slot_idx] <= 1'b1;
        end else begin
          slot_free_q[pack_slot_idx] <= 1'b1;
        end
      end
      if (ecc_rec_valid && ecc_rec_ready) begin
        slot_wait_q[ecc_slot] <= 1'b0;
        slot_free_q[ecc_slot] <= 1'b1;
      end
    end
  end

  // Queue the held slots in the order their segments finished
  tce_fifo #(
      .T    (slot_idx_t),
      .DEPTH(NUM_SLOTS)
  ) u_ecc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (ecc_hold),
      .in_ready (ecc_push_ready),
      .in_data  (pack_slot_idx),
      .out_valid(ecc_valid),
      .out_ready(ecc_rec_ready),
      .out_data (ecc_slot),
      .count    (ecc_count)
  );

  assign ecc_rec_valid = ecc_valid;
  assign ecc_rec_event = '{
          code: REC_ECC_DATA,
          ctx: slot_info_q[ecc_slot].ctx,
          slot: slot_info_q[ecc_slot].slot_num,
          all_users: 1'b0,
          user: slot_info_q[ecc_slot].owner,
          sym: slot_info_q[ecc_slot].sym,
          count: 32'd1
      };

  always_comb begin
    ecc_busy = '0;
    for (int i = 0; i < NUM_SLOTS; i++) begin
      if (slot_wait_q[i]) begin
        ecc_busy[slot_info_q[i].ctx] = 1'b1;
      end
    end
  end

  // Fill a slot's weights four at a time, then its segment fields
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_SLOTS; i++) begin
      for (int l = 0; l < MAX_LAYERS; l++) begin
        for (int h = 0; h < 2; h++) begin
          if (interp_part && (interp_part_slot == slot_idx_t'(i))
              && (interp_part_layer == LAYER_W'(l)) && (interp_part_half == h[0])) begin
            for (int a = 0; a < HALF_ANT; a++) begin
              slot_w_q[i][l][HALF_ANT*h+a] <= interp_part_w[a];
            end
          end
        end
      end
    end
    if (interp_done) begin
      slot_wt_q[interp_slot] <= interp_info;
    end
  end

  // --------------------------------------------------------------------------
  // Weight store and time interpolation
  // --------------------------------------------------------------------------
  tce_fifo #(
      .T    (prep_job_t),
      .DEPTH(4)
  ) u_prep_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (accept),
      .in_ready (prep_ready),
      .in_data  (prep_in),
      .out_valid(prep_valid),
      .out_ready(prep_pop),
      .out_data (prep_head),
      .count    (prep_count)
  );

  tce_eq_wstore #(
      .CFG(CFG)
  ) u_wstore (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_cfg     (ctx_cfg),
      .ctx_dead    (ctx_dead),
      .wt_rec_valid(wt_rec_valid),
      .wt_rec_ready(wt_rec_ready),
      .wt_rec      (wt_rec),
      .rd_valid    (wrd_valid),
      .rd_ready    (wrd_ready),
      .rd_ctx      (wrd_ctx),
      .rd_pidx     (wrd_pidx),
      .rd_seg      (wrd_seg),
      .rd_data     (wrd_data),
      .seg_count   (seg_count),
      .write_busy  (write_busy)
  );

  tce_eq_interp u_interp (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_valid (prep_valid),
      .job_ready (prep_pop),
      .job       (prep_head),
      .rd_valid  (wrd_valid),
      .rd_ready  (wrd_ready),
      .rd_ctx    (wrd_ctx),
      .rd_pidx   (wrd_pidx),
      .rd_seg    (wrd_seg),
      .rd_data   (wrd_data),
      .part_valid(interp_part),
      .part_slot (interp_part_slot),
      .part_layer(interp_part_layer),
      .part_half (interp_part_half),
      .part_w    (interp_part_w),
      .done_valid(interp_done),
      .done_slot (interp_slot),
      .done_info (interp_info)
  );

  // --------------------------------------------------------------------------
  // Ring reads
  // --------------------------------------------------------------------------
  tce_fifo #(
      .T    (read_job_t),
      .DEPTH(4)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (job_push),
      .in_ready (job_in_ready),
      .in_data  (job_in),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job_head),
      .count    (job_count)
  );

  tce_eq_issue u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_pop      (job_pop),
      .job          (job_head),
      .slot_ready   (slot_ready_q),
      .credit_return(pack_valid && pack_ready),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req       (rd_req),
      .tag_push     (tag_push),
      .tag          (tag_in)
  );

  tce_fifo #(
      .T    (re_tag_t),
      .DEPTH(CREDITS)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (tag_push),
      .in_ready (tag_in_ready),
      .in_data  (tag_in),
      .out_valid(tag_valid),
      .out_ready(tag_pop),
      .out_data (tag_head),
      .count    (tag_count)
  );

  tce_eq_mac #(
      .CFG(CFG)
  ) u_mac (
      .clk          (clk),
      .rst_n        (rst_n),
      .tag_valid    (tag_valid),
      .tag_pop      (tag_pop),
      .tag          (tag_head),
      .rd_rsp_valid (rd_rsp_valid),
      .rd_rsp_ready (rd_rsp_ready),
      .rd_rsp       (rd_rsp),
      .slot_w       (slot_w_q),
      .slot_wt      (slot_wt_q),
      .slot_out_mask(slot_out_mask),
      .end_valid    (end_valid),
      .end_tag      (end_tag),
      .res_valid    (res_valid),
      .res          (res),
      .sat_event    (sat_event)
  );

  tce_fifo #(
      .T    (re_result_t),
      .DEPTH(CREDITS)
  ) u_res_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (res_valid),
      .in_ready (res_in_ready),
      .in_data  (res),
      .out_valid(res_out_valid),
      .out_ready(res_out_ready),
      .out_data (res_head),
      .count    (res_count)
  );

  // Register the FIFO head ahead of the packers
  tce_skid #(
      .T(re_result_t)
  ) u_res_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (res_out_valid),
      .in_ready (res_out_ready),
      .in_data  (res_head),
      .out_valid(pack_valid),
      .out_ready(pack_ready),
      .out_data (pack_res)
  );

  // Release a data symbol's ring slot behind its last response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rslot_release <= '0;
    end else begin
      rslot_release <= '0;
      if (end_valid && !ctx_dead[end_tag.ctx] && (ctx_epoch[end_tag.ctx] == end_tag.epoch)) begin
        rslot_release[end_tag.rslot] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Packers
  // --------------------------------------------------------------------------
  tce_eq_pack u_pack (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_flush       (ctx_flush),
      .ctx_dead        (ctx_dead),
      .ctx_epoch       (ctx_epoch),
      .res_valid       (pack_valid),
      .res_ready       (pack_ready),
      .res             (pack_res),
      .slot_info       (slot_info_q),
      .slot_wt         (slot_wt_q),
      .slot_free       (pack_slot_free),
      .slot_free_idx   (pack_slot_idx),
      .end_done        (end_done),
      .end_done_ctx    (end_done_ctx),
      .end_done_sym    (end_done_sym),
      .carried_valid   (carried_valid),
      .carried_ctx     (carried_ctx),
      .carried_owner   (carried_owner),
      .carried_count   (carried_count),
      .out_busy        (pack_busy),
      .m_axis_eq_tvalid(m_axis_eq_tvalid),
      .m_axis_eq_tready(m_axis_eq_tready),
      .m_axis_eq_tdata (m_axis_eq_tdata),
      .m_axis_eq_tkeep (m_axis_eq_tkeep),
      .m_axis_eq_tid   (m_axis_eq_tid),
      .m_axis_eq_tuser (m_axis_eq_tuser),
      .m_axis_eq_tlast (m_axis_eq_tlast)
  );

  // --------------------------------------------------------------------------
  // Count records
  // --------------------------------------------------------------------------
  tce_eq_rec u_rec (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (rec_start),
      .count    (rec_count),
      .ctx      (rec_ctx),
      .slot     (rec_slot),
      .sym      (rec_sym),
      .busy     (rec_busy),
      .rec_valid(abort_rec_valid),
      .rec_ready(abort_rec_ready),
      .rec_event(abort_rec_event)
  );

  // --------------------------------------------------------------------------
  // Flushed counts
  // --------------------------------------------------------------------------
  tce_eq_flush #(
      .CFG(CFG)
  ) u_flush (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx_cfg      (ctx_cfg),
      .ctx_flush    (ctx_flush),
      .accept_valid (symq_push),
      .accept_ctx   (sym_event.ctx),
      .accept_sym   (sym_event.sym),
      .accept_num_sc(symq_num_sc),
      .carried_valid(carried_valid),
      .carried_ctx  (carried_ctx),
      .carried_owner(carried_owner),
      .carried_count(carried_count),
      .commit_valid (rec_start),
      .commit_ctx   (rec_ctx),
      .commit_sym   (rec_sym),
      .commit_count (rec_count),
      .end_valid    (end_done),
      .end_ctx      (end_done_ctx),
      .end_sym      (end_done_sym),
      .busy         (flush_busy),
      .rec_valid    (flush_rec_valid),
      .rec_ready    (flush_rec_ready),
      .rec_event    (flush_rec_event)
  );

  // Share the record port, keeping an offered record until it is taken
  always_comb begin
    if (hold_q) begin
      pick = held_q;
    end else if (abort_rec_valid) begin
      pick = SOURCE_ABORT;
    end else if (ecc_rec_valid) begin
      pick = SOURCE_ECC;
    end else begin
      pick = SOURCE_FLUSH;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      held_q <= SOURCE_ABORT;
    end else begin
      hold_q <= rec_valid && !rec_ready;
      held_q <= pick;
    end
  end

  always_comb begin
    unique case (pick)
      SOURCE_ABORT: begin
        rec_valid = abort_rec_valid;
        rec_event = abort_rec_event;
      end
      SOURCE_ECC: begin
        rec_valid = ecc_rec_valid;
        rec_event = ecc_rec_event;
      end
      default: begin
        rec_valid = flush_rec_valid;
        rec_event = flush_rec_event;
      end
    endcase
  end

  assign abort_rec_ready = (pick == SOURCE_ABORT) && rec_ready;
  assign ecc_rec_ready   = (pick == SOURCE_ECC) && rec_ready;
  assign flush_rec_ready = (pick == SOURCE_FLUSH) && rec_ready;

`ifndef SYNTHESIS
  // Assertions
  tag_fifo_has_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) tag_push |-> tag_in_ready);

  res_fifo_has_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> res_in_ready);

  release_one_hot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rslot_release));

  prep_matches_slots_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(prep_count) <= NUM_SLOTS && 32'(job_count) <= 4);

  ecc_fifo_has_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_hold |-> ecc_push_ready);

  ecc_waits_are_queued_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(ecc_count) == 32'($countones(
      slot_wait_q
  )));

  rec_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_event
  ));

  tags_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(tag_count) + 32'(res_count) <= CREDITS);
`endif

endmodule
