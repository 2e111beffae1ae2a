// Pilot mirror of the sample ring
module tce_ring_mirror
  import tce_pkg::*;
#(
    parameter tce_cfg_t    CFG   = TCE_CFG,
    parameter int unsigned NUM_LANES = GROUP_ANT
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic wr_valid,
    input logic wr_pilot,
    input logic wr_first,
    input ctx_t wr_ctx,
    input rslot_t wr_rslot,
    input sc_t wr_sc,
    input logic wr_group,
    input logic [NUM_LANES-1:0][38:0] wr_code,
    input logic [MAX_RING-1:0] rslot_release,
    input logic [NUM_CTX-1:0] ctx_flush,
    input logic rd_pend,
    input rslot_t rd_rslot,
    input sc_t rd_sc,
    output logic rd_hit,
    output logic rd_block,
    input logic rd_grant,
    output logic [CFG.num_antennas-1:0][38:0] rd_code,
    output logic miss_inc
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned NUM_GROUPS = (NUM_ANT + GROUP_ANT - 1) / GROUP_ANT;
  localparam int unsigned SC_MAX = SC_PER_PRB * CFG.max_prb;
  localparam int unsigned SC_ADDR_W = $clog2(SC_MAX);
  localparam int unsigned NUM_SLOTS = 3;
  localparam int unsigned MSLOT_W = $clog2(NUM_SLOTS);
  localparam int unsigned CODE_W = 39;
  localparam int unsigned WBUF_DEPTH = 16;
  localparam int unsigned HIGH_WATER = 12;
  localparam int unsigned WBUF_PTR_W = $clog2(WBUF_DEPTH);
  localparam int unsigned WBUF_CNT_W = $clog2(WBUF_DEPTH + 1);

  typedef logic [MSLOT_W-1:0] mslot_t;

  typedef struct packed {
    mslot_t                           mslot;
    rslot_t                           rslot;
    sc_t                              sc;
    logic                             group;
    logic [NUM_LANES-1:0][CODE_W-1:0] code;
  } wbuf_entry_t;

  logic        [ NUM_SLOTS-1:0]                            busy_q;
  rslot_t      [ NUM_SLOTS-1:0]                            rslot_q;
  ctx_t        [ NUM_SLOTS-1:0]                            ctx_q;
  logic        [ NUM_SLOTS-1:0]                            wr_hit;
  logic        [ NUM_SLOTS-1:0]                            rd_hit_slot;
  logic        [ NUM_SLOTS-1:0]                            free_first;
  logic        [ NUM_SLOTS-1:0]                            alloc;
  logic        [ NUM_SLOTS-1:0]                            release_slot;
  logic        [ NUM_SLOTS-1:0]                            wr_slot_onehot;
  logic                                                    wr_start;
  mslot_t                                                  wr_mslot;
  mslot_t                                                  rd_mslot;

  wbuf_entry_t                                             wbuf_in;
  wbuf_entry_t                                             wbuf_q         [WBUF_DEPTH];
  logic        [WBUF_DEPTH-1:0]                            wbuf_valid_q;
  logic        [WBUF_PTR_W-1:0]                            wbuf_head_q;
  logic        [WBUF_PTR_W-1:0]                            wbuf_tail_q;
  logic        [WBUF_CNT_W-1:0]                            wbuf_count_q;
  wbuf_entry_t                                             head_q;
  wbuf_entry_t                                             head_d;
  wbuf_entry_t                                             head_next;
  logic        [ NUM_SLOTS-1:0]                            head_sel_q;
  logic                                                    push;
  logic                                                    wr_pending;
  logic                                                    wr_urgent;
  logic                                                    grant_wr;
  logic                                                    rd_hazard;
  logic                                                    rd_take;
  mslot_t                                                  rd_mslot_q;
  logic        [   NUM_ANT-1:0][NUM_SLOTS-1:0][CODE_W-1:0] ram_rdata;

  // Look up the mirror slot of the written and the read ring slot
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      wr_hit[slot]      = busy_q[slot] && (rslot_q[slot] == wr_rslot);
      rd_hit_slot[slot] = busy_q[slot] && (rslot_q[slot] == rd_rslot);
    end
  end

  assign rd_hit = rd_hit_slot != '0;

  always_comb begin
    rd_mslot = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (rd_hit_slot[slot]) begin
        rd_mslot = mslot_t'(slot);
      end
    end
  end

  // Start a pilot symbol at its first stored beat
  assign wr_start = run && wr_valid && wr_pilot && wr_first;

  always_comb begin
    free_first = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (!busy_q[slot]) begin
        free_first = NUM_SLOTS'(1) << slot;
      end
    end
  end

  assign alloc = (wr_start && (wr_hit == '0)) ? free_first : '0;
  assign miss_inc = wr_start && (wr_hit == '0) && (free_first == '0);

  // Release at the end of the pass, on a flush, or when a data beat
  // overwrites the ring slot, which means tce_ingress freed it on its own.
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      release_slot[slot] = busy_q[slot] && (rslot_release[rslot_q[slot]] || ctx_flush[ctx_q[slot]] ||
                                            (run && wr_valid && !wr_pilot && wr_hit[slot]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= '0;
      rslot_q <= '0;
      ctx_q   <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (alloc[slot] || (wr_start && wr_hit[slot])) begin
          busy_q[slot]  <= 1'b1;
          rslot_q[slot] <= wr_rslot;
          ctx_q[slot]   <= wr_ctx;
        end else if (release_slot[slot]) begin
          busy_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Queue the pilot beats that have a mirror slot
  assign wr_slot_onehot = wr_start ? (alloc | wr_hit) : wr_hit;
  assign push = run && wr_valid && wr_pilot && (wr_slot_onehot != '0);

  always_comb begin
    wr_mslot = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (wr_slot_onehot[slot]) begin
        wr_mslot = mslot_t'(slot);
      end
    end
  end

  assign wbuf_in = '{
          mslot: wr_mslot,
          rslot: wr_rslot,
          sc: wr_sc,
          group: wr_group,
          code: wr_code
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_valid_q <= '0;
      wbuf_head_q  <= '0;
      wbuf_tail_q  <= '0;
      wbuf_count_q <= '0;
    end else begin
      if (push) begin
        wbuf_valid_q[wbuf_tail_q] <= 1'b1;
        wbuf_tail_q <= wbuf_tail_q + WBUF_PTR_W'(1);
      end
      if (grant_wr) begin
        wbuf_valid_q[wbuf_head_q] <= 1'b0;
        wbuf_head_q <= wbuf_head_q + WBUF_PTR_W'(1);
      end
      wbuf_count_q <= wbuf_count_q + WBUF_CNT_W'(push) - WBUF_CNT_W'(grant_wr);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      wbuf_q[wbuf_tail_q] <= wbuf_in;
    end
  end

  // Hold the oldest write in a register with its bank decoded
  assign head_next = (wbuf_count_q >= WBUF_CNT_W'(2)) ?
      wbuf_q[wbuf_head_q+WBUF_PTR_W'(1)] : wbuf_in;

  always_comb begin
    head_d = head_q;
    if (grant_wr) begin
      head_d = head_next;
    end else if (wbuf_count_q == '0) begin
      head_d = wbuf_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q     <= '0;
      head_sel_q <= '0;
    end else begin
      head_q     <= head_d;
      head_sel_q <= NUM_SLOTS'(1) << head_d.mslot;
    end
  end

  assign wr_pending = run && (wbuf_count_q != '0);

  // Hold the read back while a queued write owes data to its word
  always_comb begin
    rd_hazard = 1'b0;
    for (int entry = 0; entry < WBUF_DEPTH; entry++) begin
      if (wbuf_valid_q[entry] && (wbuf_q[entry].rslot == rd_rslot) &&
          (wbuf_q[entry].sc == rd_sc)) begin
        rd_hazard = 1'b1;
      end
    end
  end

  // Arbitrate each slot bank between the write head and the est read
  assign wr_urgent = (32'(wbuf_count_q) >= HIGH_WATER) || (rd_pend && rd_hit && rd_hazard);
  assign rd_block  = rd_hit && (rd_hazard || (wr_pending && wr_urgent && head_q.mslot == rd_mslot));
  assign rd_take   = rd_grant && rd_hit;
  assign grant_wr  = wr_pending && (wr_urgent || !(rd_take && head_q.mslot == rd_mslot));

  always_ff @(posedge clk) begin
    if (rd_take) begin
      rd_mslot_q <= rd_mslot;
    end
  end

  // Mirror slot banks
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    logic                 sel_wr;
    logic                 sel_rd;
    logic [SC_ADDR_W-1:0] addr;

    assign sel_wr = grant_wr && head_sel_q[slot];
    assign sel_rd = rd_take && (rd_mslot == mslot_t'(slot));
    assign addr   = sel_wr ? SC_ADDR_W'(head_q.sc) : SC_ADDR_W'(rd_sc);

    for (genvar ant = 0; ant < NUM_ANT; ant++) begin : g_ant
      localparam int unsigned LANE = ant % GROUP_ANT;
      localparam int unsigned GROUP = ant / GROUP_ANT;
      logic in_group;

      assign in_group = (NUM_GROUPS == 1) || (32'(head_q.group) == GROUP);

      tce_ram_sp #(
          .WIDTH(CODE_W),
          .DEPTH(SC_MAX)
      ) u_ram (
          .clk  (clk),
          .en   (sel_rd || (sel_wr && in_group)),
          .we   (sel_wr && in_group),
          .addr (addr),
          .wdata(head_q.code[LANE]),
          .rdata(ram_rdata[ant][slot])
      );
    end
  end

  // Select the bank that was read
  always_comb begin
    for (int ant = 0; ant < NUM_ANT; ant++) begin
      rd_code[ant] = ram_rdata[ant][rd_mslot_q];
    end
  end

`ifndef SYNTHESIS
  // Assertions
  wbuf_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(wbuf_count_q) <= HIGH_WATER);

  one_access_per_bank_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(grant_wr && rd_take && head_q.mslot == rd_mslot));

  read_after_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_take && rd_hazard));

  one_slot_per_rslot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_hit) && $onehot0(rd_hit_slot));

  slot_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(head_q.mslot) < NUM_SLOTS) && (!rd_hit || 32'(rd_mslot) < NUM_SLOTS));
`endif

endmodule
