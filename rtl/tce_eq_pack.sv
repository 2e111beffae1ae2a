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
    output sym_t                       end_done_sym,
    output logic                       carried_valid,
    output ctx_t                       carried_ctx,
    output user_t                      carried_owner,
    output logic       [          2:0] carried_count,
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
  localparam int unsigned CANDIDATES = 2 * MAX_LAYERS;
  localparam int unsigned GROUP_W = $clog2(LANES + 1);
  localparam int unsigned CAND_COUNT_W = $clog2(CANDIDATES + 1);
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned BEAT_COUNT_W = 4;
  localparam code_t ERASURE_CODE = NOISE_SCALE_ERASURE;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [GROUP_W-1:0] group_count_t;
  typedef logic [CAND_COUNT_W-1:0] cand_count_t;

  // Packer state, one packer for each user of a segment, at its first layer
  cplx16_t      [ MAX_LAYERS-1:0][       LANES-1:0] acc_lane_q;
  code_t        [ MAX_LAYERS-1:0][       LANES-1:0] acc_code_q;
  pos_t         [ MAX_LAYERS-1:0]                   acc_pos_q;
  sc_t          [ MAX_LAYERS-1:0]                   acc_first_sc_q;

  // Open packets and pending closing beats
  logic         [  MAX_USERS-1:0]                   open_q;
  ctx_t                                             open_ctx_q;
  slot_t                                            open_slot_q;
  sym_t                                             open_sym_q;
  logic         [  MAX_USERS-1:0]                   close_q;
  ctx_t                                             close_ctx_q;
  slot_t                                            close_slot_q;
  sym_t                                             close_sym_q;

  // Beats of one RE, or one closing beat, on their way to the output queue
  logic                                             group_valid_q;
  group_count_t                                     group_count_q;
  out_beat_t    [      LANES-1:0]                   group_q;
  logic                                             group_push;
  logic                                             group_free;
  logic                                             form_group;
  group_count_t                                     form_count;
  out_beat_t    [      LANES-1:0]                   form_beats;
  ctx_t                                             form_ctx;

  // Output queue
  out_beat_t                                        out_beat;
  logic                                             out_valid;
  logic         [OUT_COUNT_W-1:0]                   out_free;
  logic         [OUT_COUNT_W-1:0]                   out_count;
  logic         [    NUM_CTX-1:0][BEAT_COUNT_W-1:0] ctx_beats_q;

  // REs of each packer that no formed beat holds a lane of yet
  logic         [ MAX_LAYERS-1:0][             1:0] held_q;
  logic         [ MAX_LAYERS-1:0][             1:0] held_next;
  logic         [            2:0]                   held_min;
  logic         [            2:0]                   held_next_min;

  // Current RE
  // The packers check the epoch of the tag, and the exponent and phase
  // steps of a segment are used by the MAC array only.
  /* verilator lint_off UNUSEDSIGNAL */
  seg_info_t                                        info;
  seg_wt_t                                          wt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                             live;
  logic                                             any_leader;
  pos_t         [ MAX_LAYERS-1:0]                   new_count;
  cplx16_t      [ MAX_LAYERS-1:0][     2*LANES-1:0] join_lane;
  code_t        [ MAX_LAYERS-1:0][     2*LANES-1:0] join_code;
  pos_t         [ MAX_LAYERS-1:0]                   total;
  logic         [ MAX_LAYERS-1:0]                   user_end;
  logic         [ MAX_LAYERS-1:0]                   close_now;
  logic         [ MAX_LAYERS-1:0]                   first_beat;
  logic         [ MAX_LAYERS-1:0]                   second_beat;
  logic         [ CANDIDATES-1:0]                   cand_valid;
  out_beat_t    [ CANDIDATES-1:0]                   cand;
  cand_count_t  [ CANDIDATES-1:0]                   cand_rank;
  cand_count_t                                      cand_total;
  logic                                             data_group;
  logic                                             data_pop;
  logic                                             re_pop;
  logic         [            3:0]                   close_pick;
  logic                                             close_beat;
  out_beat_t                                        close_out;
  logic                                             convert;
  logic         [  MAX_USERS-1:0]                   close_next;

  assign info       = slot_info[res.tag.slot];
  assign wt         = slot_wt[res.tag.slot];
  assign live       = !ctx_dead[res.tag.ctx] && (ctx_epoch[res.tag.ctx] == res.tag.epoch);
  assign any_leader = (info.leader != '0);

  // Append each user's new lanes behind its held ones
  always_comb begin
    for (int j = 0; j < MAX_LAYERS; j++) begin
      new_count[j] = info.leader[j] ? pos_t'(info.lane_count[j]) : '0;
      join_lane[j] = '0;
      join_code[j] = '0;
      for (int i = 0; i < LANES; i++) begin
        if (pos_t'(i) < acc_pos_q[j]) begin
          join_lane[j][i] = acc_lane_q[j][i];
          join_code[j][i] = acc_code_q[j][i];
        end
      end
      for (int i = 0; i < MAX_LAYERS; i++) begin
        if (pos_t'(i) < new_count[j]) begin
          join_lane[j][acc_pos_q[j]+pos_t'(i)] = res.x[info.lane_sel[j][i]];
          join_code[j][acc_pos_q[j]+pos_t'(i)] = res.erasure ? ERASURE_CODE
                                                             : wt.code[info.lane_sel[j][i]];
        end
      end
      total[j]       = acc_pos_q[j] + new_count[j];
      user_end[j]    = (res.tag.sc == info.user_last_sc[j]);
      close_now[j]   = user_end[j] || res.tag.last;
      first_beat[j]  = info.leader[j] && ((total[j] >= pos_t'(LANES)) || close_now[j]);
      second_beat[j] = info.leader[j] && close_now[j] && (total[j] > pos_t'(LANES));
    end
  end

  // Up to two beats for each user, in layer order
  always_comb begin
    for (int j = 0; j < MAX_LAYERS; j++) begin
      for (int k = 0; k < 2; k++) begin
        out_beat_t beat;
        pos_t      lanes;
        lanes                 = (k == 0) ? ((total[j] > pos_t'(LANES)) ? pos_t'(LANES) : total[j])
                                         : total[j] - pos_t'(LANES);
        beat = '0;
        beat.ctx = info.ctx;
        beat.id = info.layer_user[j];
        beat.last = user_end[j] && ((k == 1) || (total[j] <= pos_t'(LANES)));
        beat.tuser.slot = info.slot_num;
        beat.tuser.sym = info.sym;
        beat.tuser.first_sc = ((k == 0) && (acc_pos_q[j] != '0)) ? acc_first_sc_q[j] : res.tag.sc;
        beat.tuser.fallback = wt.fallback;
        beat.tuser.layer_missing = wt.layer_missing;
        for (int i = 0; i < LANES; i++) begin
          if (pos_t'(i) < lanes) begin
            beat.data[32*i+:32] = join_lane[j][LANES*k+i];
            beat.keep[4*i+:4] = 4'hF;
            beat.tuser.noise_scale[i] = join_code[j][LANES*k+i];
            beat.tuser.erasure = beat.tuser.erasure || (join_code[j][LANES*k+i] == ERASURE_CODE);
          end
        end
        cand[2*j+k]       = beat;
        cand_valid[2*j+k] = (k == 0) ? first_beat[j] : second_beat[j];
      end
    end
  end

  // Rank the candidates and gather them into the group
  always_comb begin
    cand_total = '0;
    for (int c = 0; c < CANDIDATES; c++) begin
      cand_rank[c] = cand_total;
      cand_total   = cand_total + cand_count_t'(cand_valid[c]);
    end
    form_beats = '0;
    for (int m = 0; m < LANES; m++) begin
      for (int c = 0; c < CANDIDATES; c++) begin
        if (cand_valid[c] && (cand_rank[c] == cand_count_t'(m))) begin
          form_beats[m] = cand[c];
        end
      end
    end
  end

  // Closing beat of the lowest user with one pending
  always_comb begin
    close_pick = '0;
    for (int u = MAX_USERS - 1; u >= 0; u--) begin
      if (close_q[u]) begin
        close_pick = 4'(u);
      end
    end
    close_beat              = (close_q != '0);
    close_out               = '0;
    close_out.ctx           = close_ctx_q;
    close_out.id            = close_pick;
    close_out.last          = 1'b1;
    close_out.tuser.slot    = close_slot_q;
    close_out.tuser.sym     = close_sym_q;
    close_out.tuser.aborted = 1'b1;
  end

  // Take one RE, or send one closing beat, whenever the group can move on
  assign group_push = group_valid_q && (OUT_COUNT_W'(group_count_q) <= out_free);
  assign group_free = !group_valid_q || group_push;
  assign re_pop     = group_free && !close_beat && res_valid;
  assign data_group = re_pop && !res.tag.is_end && live && any_leader && (cand_total != '0);
  assign form_group = (group_free && close_beat) || data_group;
  assign data_pop   = re_pop && !res.tag.is_end && live && any_leader;

  always_comb begin
    if (close_beat) begin
      form_count = group_count_t'(1);
      form_ctx   = close_ctx_q;
    end else begin
      form_count = group_count_t'(cand_total);
      form_ctx   = info.ctx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
      group_count_q <= '0;
    end else if (group_free) begin
      group_valid_q <= form_group;
      group_count_q <= form_count;
    end
  end

  always_ff @(posedge clk) begin
    if (form_group) begin
      if (close_beat) begin
        group_q    <= '0;
        group_q[0] <= close_out;
      end else begin
        group_q <= form_beats;
      end
    end
  end

  // Turn open packets into closing beats at a flush or a symbol end
  assign convert = (ctx_flush[open_ctx_q] || (re_pop && res.tag.is_end && live)) && (open_q != '0);

  always_comb begin
    close_next = close_q;
    if (close_beat && group_free) begin
      close_next[close_pick] = 1'b0;
    end
    if (convert) begin
      close_next = close_next | open_q;
    end
  end

  assign res_ready     = re_pop;
  assign slot_free     = re_pop && !res.tag.is_end && res.tag.last;
  assign slot_free_idx = res.tag.slot;
  assign end_done      = re_pop && res.tag.is_end && live;
  assign end_done_ctx  = res.tag.ctx;
  assign end_done_sym  = res.tag.sym;

  // Count the REs that gain their first formed lane, for the flushed counts
  always_comb begin
    held_min      = 3'd4;
    held_next_min = 3'd4;
    for (int j = 0; j < MAX_LAYERS; j++) begin
      held_next[j] = first_beat[j] ? 2'd0 : held_q[j] + 2'd1;
      if (info.leader[j]) begin
        if (3'(held_q[j]) < held_min) begin
          held_min = 3'(held_q[j]);
        end
        if (3'(held_next[j]) < held_next_min) begin
          held_next_min = 3'(held_next[j]);
        end
      end
    end
  end

  assign carried_valid = data_pop;
  assign carried_ctx   = info.ctx;
  assign carried_owner = info.owner;
  assign carried_count = 3'd1 + held_min - held_next_min;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (re_pop && !res.tag.is_end) begin
      for (int j = 0; j < MAX_LAYERS; j++) begin
        held_q[j] <= (live && info.leader[j]) ? held_next[j] : 2'd0;
      end
    end
  end

  // Packer state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_pos_q      <= '0;
      acc_first_sc_q <= '0;
    end else if (re_pop && !res.tag.is_end) begin
      for (int j = 0; j < MAX_LAYERS; j++) begin
        if (!live || !info.leader[j] || second_beat[j]) begin
          acc_pos_q[j] <= '0;
        end else if (first_beat[j]) begin
          acc_pos_q[j] <= (total[j] > pos_t'(LANES)) ? total[j] - pos_t'(LANES) : '0;
        end else begin
          acc_pos_q[j] <= total[j];
        end
        if (acc_pos_q[j] == '0 || first_beat[j]) begin
          acc_first_sc_q[j] <= res.tag.sc;
        end
      end
    end
  end

  // Held lanes
  always_ff @(posedge clk) begin
    if (re_pop && !res.tag.is_end) begin
      for (int j = 0; j < MAX_LAYERS; j++) begin
        for (int i = 0; i < LANES; i++) begin
          if (first_beat[j]) begin
            acc_lane_q[j][i] <= join_lane[j][i+LANES];
            acc_code_q[j][i] <= join_code[j][i+LANES];
          end else begin
            acc_lane_q[j][i] <= join_lane[j][i];
            acc_code_q[j][i] <= join_code[j][i];
          end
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
      if (data_group) begin
        for (int c = 0; c < CANDIDATES; c++) begin
          if (cand_valid[c]) begin
            open_q[cand[c].id] <= !cand[c].last;
          end
        end
        open_ctx_q  <= info.ctx;
        open_slot_q <= info.slot_num;
        open_sym_q  <= info.sym;
      end
    end
  end

  tce_eq_outq #(
      .T     (out_beat_t),
      .DEPTH (OUT_DEPTH),
      .WRITES(LANES)
  ) u_outq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (group_push),
      .in_count (group_count_q),
      .in_data  (group_q),
      .free     (out_free),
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

  // Count each context's beats in the group and the output queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_beats_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        ctx_beats_q[c] <= ctx_beats_q[c]
            + ((form_group && (form_ctx == ctx_t'(c))) ? BEAT_COUNT_W'(form_count) : '0)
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

  four_beats_an_re_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    re_pop && !res.tag.is_end && live |-> 32'(cand_total) <= LANES);

  packers_empty_after_segment_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    re_pop && !res.tag.is_end && res.tag.last |=> acc_pos_q == '0);

  queue_beats_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(ctx_beats_q[0]) + 32'(ctx_beats_q[1])
        == 32'(out_count) + (group_valid_q ? 32'(group_count_q) : 32'd0));

  close_only_when_open_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && res.tag.is_end && live && (open_q != '0) |-> (open_ctx_q == res.tag.ctx));
`endif

endmodule
