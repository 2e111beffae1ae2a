// DFT smoothing output sequencer
module tce_fsmooth_out
  import tce_pkg::*;
  import tce_fsmooth_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                           pass_active,
    input ctx_t                           pass_ctx,
    input pidx_t                          pass_pidx,
    input sym_t                           pass_sym,
    input logic                           pass_abort,
    input logic                           input_complete,
    input logic                           setup_idle,
    input logic           [       SC_W:0] in_position,
    input fs_group_info_t [FS_GROUPS-1:0] groups,

    input logic       [FS_SLOTS-1:0] holder_valid,
    input fs_holder_t [FS_SLOTS-1:0] holder,

    input logic     done_valid,
    input fs_done_t done,

    output logic    [FS_HALVES*FS_BANKS-1:0]                   out_rd_en,
    output logic    [FS_HALVES*FS_BANKS-1:0][FS_OUT_ROW_W-1:0] out_rd_addr,
    input  cplx16_t [FS_HALVES*FS_BANKS-1:0][  FS_ENGINES-1:0] out_rd_data,

    output logic       chan_est_valid,
    input  logic       chan_est_ready,
    output chan_pair_t chan_est,

    output logic pass_done,
    output logic busy
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned HOLDER_COUNT_W = $clog2(FS_GROUPS + 1);
  localparam int unsigned PRB_SC = SC_PER_PRB;

  typedef enum logic {
    SEQ_CHECK = 1'b0,
    SEQ_EMIT  = 1'b1
  } seq_state_e;

  seq_state_e                      state_q;
  prb_t                            prb_q;
  logic       [            SC_W:0] prb_first;
  logic       [            SC_W:0] prb_end;
  logic       [      FS_SLOTS-1:0] head_valid;
  fs_holder_t [      FS_SLOTS-1:0] head;
  logic       [      FS_SLOTS-1:0] head_pop;
  // Only the queues' own checks use the counts
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [HOLDER_COUNT_W-1:0] holder_count  [ FS_SLOTS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [      FS_SLOTS-1:0] holder_room;
  logic       [      FS_SLOTS-1:0] member;
  logic       [      FS_SLOTS-1:0] member_ready;
  logic       [      FS_SLOTS-1:0] emit_left_q;
  oslot_t                          emit_slot;
  logic       [               3:0] offset_q;
  logic                            known;
  logic                            holders_empty;
  logic       [            SC_W:0] written_q     [FS_GROUPS];
  logic                            flush;
  logic                            issue;
  logic                            read_valid_q;
  chan_pair_t                      read_est_q;
  logic                            read_phase_q;
  chan_pair_t                      out_data;
  logic                            out_ready;
  logic       [       COUNT_W-1:0] out_count;
  logic                            pass_done_q;
  sc_t                             emit_sc;

  assign flush = pass_abort || pass_done_q;
  assign prb_first = (SC_W + 1)'(prb_q) * (SC_W + 1)'(PRB_SC);
  assign prb_end = prb_first + (SC_W + 1)'(PRB_SC);

  // Keep the holders of each output slot in allocation order
  for (genvar s = 0; s < FS_SLOTS; s++) begin : g_holder
    tce_fifo #(
        .T    (fs_holder_t),
        .DEPTH(FS_GROUPS)
    ) u_holders (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (holder_valid[s]),
        .in_ready (holder_room[s]),
        .in_data  (holder[s]),
        .out_valid(head_valid[s]),
        .out_ready(head_pop[s]),
        .out_data (head[s]),
        .count    (holder_count[s])
    );
  end

  // Record how far each group is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < FS_GROUPS; g++) begin
        written_q[g] <= '0;
      end
    end else if (!pass_active || flush) begin
      for (int g = 0; g < FS_GROUPS; g++) begin
        written_q[g] <= '0;
      end
    end else if (done_valid) begin
      written_q[done.group] <= done.keep_end;
    end
  end

  // Find the ports on the PRB and whether their estimates are written
  always_comb begin
    holders_empty = 1'b1;
    for (int s = 0; s < FS_SLOTS; s++) begin
      member[s] = head_valid[s] && (head[s].alloc_first < prb_end) && (prb_first < head[s].alloc_end);
      member_ready[s] = (written_q[head[s].group] >= prb_end) && groups[head[s].group].complete;
      if (head_valid[s]) begin
        holders_empty = 1'b0;
      end
    end
    known = setup_idle && (input_complete || (in_position >= prb_end));
    emit_slot = '0;
    for (int s = FS_SLOTS - 1; s >= 0; s--) begin
      if (emit_left_q[s]) begin
        emit_slot = oslot_t'(s);
      end
    end
  end

  // Walk the PRBs, two subcarriers of one port a cycle
  assign emit_sc = sc_t'(prb_first) + sc_t'(offset_q);
  assign issue   = (state_q == SEQ_EMIT) && (32'(out_count) + 32'(read_valid_q) < OUT_DEPTH);

  always_comb begin
    head_pop = '0;
    if ((state_q == SEQ_EMIT) && issue && (offset_q == 4'(PRB_SC - 2))
        && ((emit_left_q & ~(FS_SLOTS'(1) << emit_slot)) == '0)) begin
      for (int s = 0; s < FS_SLOTS; s++) begin
        head_pop[s] = member[s] && (head[s].alloc_end == prb_end);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= SEQ_CHECK;
      prb_q       <= '0;
      offset_q    <= '0;
      emit_left_q <= '0;
      pass_done_q <= 1'b0;
    end else if (!pass_active || flush) begin
      state_q     <= SEQ_CHECK;
      prb_q       <= '0;
      offset_q    <= '0;
      emit_left_q <= '0;
      pass_done_q <= 1'b0;
    end else begin
      unique case (state_q)
        SEQ_CHECK: begin
          if (holders_empty && input_complete && setup_idle && !read_valid_q && (out_count == '0))
          begin
            pass_done_q <= 1'b1;
          end else if (known && (member == '0) && (32'(prb_q) < MAX_PRB - 1)) begin
            prb_q <= prb_q + prb_t'(1);
          end else if (known && (member != '0) && ((member & ~member_ready) == '0)) begin
            emit_left_q <= member;
            offset_q    <= '0;
            state_q     <= SEQ_EMIT;
          end
        end
        default: begin
          if (issue) begin
            if (offset_q == 4'(PRB_SC - 2)) begin
              offset_q <= '0;
              emit_left_q[emit_slot] <= 1'b0;
              if ((emit_left_q & ~(FS_SLOTS'(1) << emit_slot)) == '0) begin
                prb_q   <= prb_q + prb_t'(1);
                state_q <= SEQ_CHECK;
              end
            end else begin
              offset_q <= offset_q + 4'd2;
            end
          end
        end
      endcase
    end
  end

  // Read both antenna halves of the two subcarriers, which sit in
  // neighbouring banks of one row because emit_sc is even
  always_comb begin
    out_rd_en   = '0;
    out_rd_addr = '0;
    for (int h = 0; h < FS_HALVES; h++) begin
      for (int k = 0; k < 2; k++) begin
        out_rd_en[{h[0], emit_sc[1], k[0]}]   = issue;
        out_rd_addr[{h[0], emit_sc[1], k[0]}] = {emit_slot, 10'(emit_sc >> 2)};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_est_q     <= '0;
      read_est_q.two <= 1'b1;
      for (int k = 0; k < 2; k++) begin
        read_est_q.est[k].ctx <= pass_ctx;
        read_est_q.est[k].user <= head[emit_slot].user;
        read_est_q.est[k].port <= head[emit_slot].port;
        read_est_q.est[k].pidx <= pass_pidx;
        read_est_q.est[k].sym <= pass_sym;
        read_est_q.est[k].sc <= emit_sc + sc_t'(k);
        read_est_q.est[k].first <= (SC_W + 1)'(emit_sc) + (SC_W + 1)'(k)
                                == head[emit_slot].alloc_first;
        read_est_q.est[k].last  <= (SC_W + 1)'(emit_sc) + (SC_W + 1)'(k + 1)
                                == head[emit_slot].alloc_end;
        read_est_q.est[k].fault <= groups[head[emit_slot].group].fault;
      end
      read_phase_q <= emit_sc[1];
    end
  end

  always_comb begin
    out_data = read_est_q;
    for (int k = 0; k < 2; k++) begin
      for (int h = 0; h < FS_HALVES; h++) begin
        for (int e = 0; e < FS_ENGINES; e++) begin
          out_data.est[k].h[h*FS_ENGINES+e] = out_rd_data[{h[0], read_phase_q, k[0]}][e];
        end
      end
    end
  end

  tce_fifo #(
      .T    (chan_pair_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (pass_abort),
      .in_valid (read_valid_q && !pass_abort),
      .in_ready (out_ready),
      .in_data  (out_data),
      .out_valid(chan_est_valid),
      .out_ready(chan_est_ready),
      .out_data (chan_est),
      .count    (out_count)
  );

  assign pass_done = pass_done_q;
  assign busy = pass_active || (out_count != '0) || read_valid_q;

  // Check invariants
`ifndef SYNTHESIS
  chan_est_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_est_valid && !chan_est_ready && !pass_abort |=> (chan_est_valid && $stable(
      chan_est
  )) || pass_abort);

  queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_q && !pass_abort |-> out_ready);

  holders_fit_a :
  assert property (@(posedge clk) disable iff (!rst_n) (holder_valid & ~holder_room) == '0);

  even_offset_a :
  assert property (@(posedge clk) disable iff (!rst_n) !offset_q[0]);

  members_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == SEQ_EMIT) |-> emit_left_q != '0);
`endif

endmodule
