// Equalizer output packers
module tce_eq_pack
  import tce_pkg::*;
  import tce_eq_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic       [  NUM_CTX-1:0] ctx_flush,
    input  logic       [  NUM_CTX-1:0] ctx_dead,
    input  epoch_t     [  NUM_CTX-1:0] ctx_epoch,
    input  logic                       res_valid,
    output logic                       res_ready,
    input  re_result_t                 res,
    input  seg_info_t  [NUM_SLOTS-1:0] slot_info,
    input  seg_wt_t    [NUM_SLOTS-1:0] slot_wt,
    output logic                       slot_free,
    output slot_idx_t                  slot_free_idx,
    output logic                       end_done,
    output ctx_t                       end_done_ctx,
    output logic       [  NUM_CTX-1:0] out_busy,
    output logic                       m_axis_eq_tvalid,
    input  logic                       m_axis_eq_tready,
    output logic       [        127:0] m_axis_eq_tdata,
    output logic       [         15:0] m_axis_eq_tkeep,
    output logic       [          3:0] m_axis_eq_tid,
    output logic       [         63:0] m_axis_eq_tuser,
    output logic                       m_axis_eq_tlast
);

  localparam int unsigned POS_W = 3;
  localparam int unsigned BEAT_COUNT_W = 4;
  localparam code_t ERASURE_CODE = NOISE_SCALE_ERASURE;

  typedef logic [POS_W-1:0] pos_t;

  // Packer state, one packer for each user of a segment
  cplx16_t   [MAX_LAYERS-1:0][       LANES-1:0] acc_lane_q;
  code_t     [MAX_LAYERS-1:0][       LANES-1:0] acc_code_q;
  pos_t      [MAX_LAYERS-1:0]                   acc_pos_q;
  sc_t       [MAX_LAYERS-1:0]                   acc_first_sc_q;
  logic      [MAX_LAYERS-1:0]                   done_q;
  logic      [MAX_LAYERS-1:0]                   tail_q;

  // Open packets and pending closing beats
  logic      [ MAX_USERS-1:0]                   open_q;
  ctx_t                                         open_ctx_q;
  slot_t                                        open_slot_q;
  sym_t                                         open_sym_q;
  logic      [ MAX_USERS-1:0]                   close_q;
  ctx_t                                         close_ctx_q;
  slot_t                                        close_slot_q;
  sym_t                                         close_sym_q;

  // Output FIFO
  logic                                         beat_valid;
  logic                                         beat_ready;
  out_beat_t                                    beat;
  out_beat_t                                    out_beat;
  logic                                         out_valid;
  logic      [ $clog2(5)-1:0]                   out_count;
  logic      [   NUM_CTX-1:0][BEAT_COUNT_W-1:0] ctx_beats_q;

  // Current RE
  // The packers check the epoch of the tag, and the exponent and phase
  // steps of a segment are used by the MAC array only.
  /* verilator lint_off UNUSEDSIGNAL */
  seg_info_t                                    info;
  seg_wt_t                                      wt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         live;
  logic      [MAX_LAYERS-1:0]                   leader;
  logic      [MAX_LAYERS-1:0]                   pending;
  logic      [           1:0]                   pick;
  logic                                         any_pending;
  cplx16_t   [     LANES-1:0]                   new_lane;
  code_t     [     LANES-1:0]                   new_code;
  pos_t                                         new_count;
  cplx16_t   [   2*LANES-1:0]                   join_lane;
  code_t     [   2*LANES-1:0]                   join_code;
  pos_t                                         total;
  logic                                         user_end;
  logic                                         close_now;
  logic                                         data_beat;
  logic                                         packer_done;
  logic                                         re_pop;
  logic      [           3:0]                   close_pick;
  logic                                         close_beat;
  logic                                         convert;
  logic      [ MAX_USERS-1:0]                   close_next;

  assign info = slot_info[res.tag.slot];
  assign wt   = slot_wt[res.tag.slot];
  assign live = !ctx_dead[res.tag.ctx] && (ctx_epoch[res.tag.ctx] == res.tag.epoch);

  // Take the users of the segment in layer order
  always_comb begin
    leader      = info.leader;
    pending     = leader & ~done_q;
    any_pending = (pending != '0);
    pick        = '0;
    for (int j = MAX_LAYERS - 1; j >= 0; j--) begin
      if (pending[j]) begin
        pick = 2'(j);
      end
    end
  end

  // Gather the picked user's lanes, which are consecutive layers
  always_comb begin
    new_lane  = '0;
    new_code  = '0;
    new_count = tail_q[pick] ? '0 : pos_t'(info.lane_count[pick]);
    for (int i = 0; i < LANES; i++) begin
      if (pos_t'(i) < new_count) begin
        new_lane[i] = res.x[2'(pick+2'(i))];
        new_code[i] = res.erasure ? ERASURE_CODE : wt.code[2'(pick+2'(i))];
      end
    end
  end

  // Append the new lanes behind the held ones
  always_comb begin
    join_lane = '0;
    join_code = '0;
    for (int i = 0; i < 2 * LANES; i++) begin
      if (i < int'(acc_pos_q[pick])) begin
        join_lane[i] = acc_lane_q[pick][i];
        join_code[i] = acc_code_q[pick][i];
      end else if (i - int'(acc_pos_q[pick]) < int'(new_count)) begin
        join_lane[i] = new_lane[i-int'(acc_pos_q[pick])];
        join_code[i] = new_code[i-int'(acc_pos_q[pick])];
      end
    end
    total     = acc_pos_q[pick] + new_count;
    user_end  = (res.tag.sc == info.user_last_sc[pick]);
    close_now = user_end || res.tag.last;
  end

  // Choose this cycle's beat
  always_comb begin
    close_pick = '0;
    for (int u = MAX_USERS - 1; u >= 0; u--) begin
      if (close_q[u]) begin
        close_pick = 4'(u);
      end
    end
    close_beat  = (close_q != '0);
    data_beat   = 1'b0;
    packer_done = 1'b0;
    beat        = '0;
    if (close_beat) begin
      beat.ctx           = close_ctx_q;
      beat.id            = close_pick;
      beat.last          = 1'b1;
      beat.tuser.slot    = close_slot_q;
      beat.tuser.sym     = close_sym_q;
      beat.tuser.aborted = 1'b1;
    end else if (res_valid && !res.tag.is_end && live && any_pending) begin
      if (total >= pos_t'(LANES) || (close_now && total != '0)) begin
        data_beat = 1'b1;
      end
      packer_done = !(total > pos_t'(LANES) && close_now);
      beat.ctx = info.ctx;
      beat.id = info.layer_user[pick];
      beat.last = user_end && (total <= pos_t'(LANES));
      beat.tuser.slot = info.slot_num;
      beat.tuser.sym = info.sym;
      beat.tuser.first_sc = (acc_pos_q[pick] != '0) ? acc_first_sc_q[pick] : res.tag.sc;
      beat.tuser.fallback = wt.fallback;
      for (int i = 0; i < LANES; i++) begin
        if (pos_t'(i) < total) begin
          beat.data[32*i+:32]       = join_lane[i];
          beat.keep[4*i+:4]         = 4'hF;
          beat.tuser.noise_scale[i] = join_code[i];
          beat.tuser.erasure        = beat.tuser.erasure || (join_code[i] == ERASURE_CODE);
        end
      end
    end
  end

  assign beat_valid = close_beat || data_beat;

  // Turn open packets into closing beats at a flush or a symbol end
  assign convert = (ctx_flush[open_ctx_q] || (re_pop && res.tag.is_end && live)) && (open_q != '0);

  always_comb begin
    close_next = close_q;
    if (close_beat && beat_ready) begin
      close_next[close_pick] = 1'b0;
    end
    if (convert) begin
      close_next = close_next | open_q;
    end
  end

  // Pop the RE once every user has taken its lanes
  always_comb begin
    re_pop = 1'b0;
    if (!close_beat && res_valid) begin
      if (res.tag.is_end || !live || !any_pending) begin
        re_pop = 1'b1;
      end else if (packer_done && (!data_beat || beat_ready)) begin
        re_pop = ((pending & ~(4'b1 << pick)) == '0);
      end
    end
  end

  assign res_ready     = re_pop;
  assign slot_free     = re_pop && !res.tag.is_end && res.tag.last;
  assign slot_free_idx = res.tag.slot;
  assign end_done      = re_pop && res.tag.is_end && live;
  assign end_done_ctx  = res.tag.ctx;

  // Packer state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_pos_q      <= '0;
      acc_first_sc_q <= '0;
      done_q         <= '0;
      tail_q         <= '0;
    end else if (!close_beat && res_valid && !res.tag.is_end) begin
      if (!live || !any_pending) begin
        done_q <= '0;
        tail_q <= '0;
        if (res.tag.last) begin
          acc_pos_q <= '0;
        end
      end else if (!data_beat || beat_ready) begin
        if (re_pop) begin
          done_q <= '0;
        end else if (packer_done) begin
          done_q[pick] <= 1'b1;
        end
        tail_q[pick] <= !packer_done;
        if (data_beat) begin
          acc_pos_q[pick] <= (total > pos_t'(LANES)) ? total - pos_t'(LANES) : '0;
        end else begin
          acc_pos_q[pick] <= total;
        end
        if (acc_pos_q[pick] == '0 || (data_beat && total > pos_t'(LANES))) begin
          acc_first_sc_q[pick] <= res.tag.sc;
        end
      end
    end
  end

  // Held lanes
  always_ff @(posedge clk) begin
    if (!close_beat && res_valid && !res.tag.is_end && live && any_pending
        && (!data_beat || beat_ready)) begin
      for (int i = 0; i < LANES; i++) begin
        if (data_beat) begin
          acc_lane_q[pick][i] <= join_lane[i+LANES];
          acc_code_q[pick][i] <= join_code[i+LANES];
        end else begin
          acc_lane_q[pick][i] <= join_lane[i];
          acc_code_q[pick][i] <= join_code[i];
        end
      end
    end
  end

  // Open packets and closing beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= '0;
      open_ctx_q   <= '0;
      open_slot_q  <= '0;
      open_sym_q   <= '0;
      close_q      <= '0;
      close_ctx_q  <= '0;
      close_slot_q <= '0;
      close_sym_q  <= '0;
    end else begin
      close_q <= close_next;
      if (convert) begin
        close_ctx_q  <= open_ctx_q;
        close_slot_q <= open_slot_q;
        close_sym_q  <= open_sym_q;
        open_q       <= '0;
      end
      if (data_beat && beat_ready) begin
        open_q[beat.id] <= !beat.last;
        open_ctx_q      <= info.ctx;
        open_slot_q     <= info.slot_num;
        open_sym_q      <= info.sym;
      end
    end
  end

  tce_fifo #(
      .T    (out_beat_t),
      .DEPTH(4)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (beat_valid),
      .in_ready (beat_ready),
      .in_data  (beat),
      .out_valid(out_valid),
      .out_ready(m_axis_eq_tready),
      .out_data (out_beat),
      .count    (out_count)
  );

  assign m_axis_eq_tvalid = out_valid;
  assign m_axis_eq_tdata  = out_beat.data;
  assign m_axis_eq_tkeep  = out_beat.keep;
  assign m_axis_eq_tid    = out_beat.id;
  assign m_axis_eq_tuser  = out_beat.tuser;
  assign m_axis_eq_tlast  = out_beat.last;

  // Count each context's beats in the FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_beats_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        ctx_beats_q[c] <= ctx_beats_q[c]
            + BEAT_COUNT_W'(beat_valid && beat_ready && (beat.ctx == ctx_t'(c)))
            - BEAT_COUNT_W'(out_valid && m_axis_eq_tready && (out_beat.ctx == ctx_t'(c)));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      out_busy[c] = !ctx_dead[c] && ((ctx_beats_q[c] != '0)
          || ((close_q != '0) && (close_ctx_q == ctx_t'(c)))
          || ((open_q != '0) && (open_ctx_q == ctx_t'(c))));
    end
  end

`ifndef SYNTHESIS
  // Assertions
  axis_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_eq_tvalid && !m_axis_eq_tready |=> m_axis_eq_tvalid && $stable(
      {m_axis_eq_tdata, m_axis_eq_tkeep, m_axis_eq_tid, m_axis_eq_tuser, m_axis_eq_tlast}
  ));

  keep_from_lane_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_eq_tvalid |-> m_axis_eq_tkeep inside {16'h0000, 16'h000F, 16'h00FF, 16'h0FFF,
                                                 16'hFFFF});

  empty_beat_closes_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_eq_tvalid && (m_axis_eq_tkeep == '0) |-> m_axis_eq_tlast && m_axis_eq_tuser[58]);

  fifo_beats_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(ctx_beats_q[0]) + 32'(ctx_beats_q[1]) == 32'(out_count));

  close_only_when_open_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && res.tag.is_end && live && (open_q != '0) |-> (open_ctx_q == res.tag.ctx));
`endif

endmodule
