// AXI4 master for descriptors, pilots, reports and records
module tce_dma
  import tce_pkg::*;
#(
    // The DMA has no build-dependent sizing.
    /* verilator lint_off UNUSEDPARAM */
    parameter tce_cfg_t CFG       = TCE_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter type      axi_req_t = tce_pkg::axi_req_t,
    parameter type      axi_rsp_t = tce_pkg::axi_rsp_t
) (
    input logic clk,
    input logic rst_n,

    output axi_req_t m_axi_req,
    input  axi_rsp_t m_axi_rsp,

    // Only retry_limit is read from the shared control fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input tce_ctrl_t ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic        [DMA_NUM_RD-1:0] rd_req_valid,
    output logic        [DMA_NUM_RD-1:0] rd_req_ready,
    input  dma_req_t    [DMA_NUM_RD-1:0] rd_req,
    output logic        [DMA_NUM_RD-1:0] rd_rsp_valid,
    input  logic        [DMA_NUM_RD-1:0] rd_rsp_ready,
    output dma_rd_rsp_t [DMA_NUM_RD-1:0] rd_rsp,

    input  logic         [DMA_NUM_WR-1:0] wr_req_valid,
    output logic         [DMA_NUM_WR-1:0] wr_req_ready,
    input  dma_req_t     [DMA_NUM_WR-1:0] wr_req,
    input  logic         [DMA_NUM_WR-1:0] wr_data_valid,
    output logic         [DMA_NUM_WR-1:0] wr_data_ready,
    input  dma_wr_data_t [DMA_NUM_WR-1:0] wr_data,
    output logic         [DMA_NUM_WR-1:0] wr_rsp_valid,
    input  logic         [DMA_NUM_WR-1:0] wr_rsp_ready,
    output dma_wr_rsp_t  [DMA_NUM_WR-1:0] wr_rsp,

    input  logic               quiesce,
    output logic               idle,
    output logic [NUM_CTX-1:0] busy,
    output logic               error_event
);

  localparam int unsigned RD_SLOTS = 4;
  localparam int unsigned WR_SLOTS = 2;
  localparam int unsigned RD_SLOT_W = $clog2(RD_SLOTS);
  localparam int unsigned WR_SLOT_W = $clog2(WR_SLOTS);
  localparam int unsigned RD_FAIL_W = $clog2(RD_SLOTS + 2);
  localparam int unsigned WR_FAIL_W = $clog2(WR_SLOTS + 2);
  localparam int unsigned CLIENT_W = 2;
  localparam int unsigned BURST_MAX = 16;
  localparam int unsigned RD_RAM_DEPTH = DMA_NUM_RD * RD_SLOTS * BURST_MAX;
  localparam int unsigned RD_RAM_ADDR_W = CLIENT_W + RD_SLOT_W + 4;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned W_QUEUE_DEPTH = 4;
  localparam int unsigned W_QUEUE_W = $clog2(W_QUEUE_DEPTH);
  localparam int unsigned ERROR_PENDING_W = 8;

  localparam logic [2:0] AXI_SIZE_16 = 3'd4;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_NORMAL = 4'b0010;

  typedef struct packed {
    logic [CLIENT_W-1:0]  client;
    logic [WR_SLOT_W-1:0] slot;
    logic [4:0]           beats;
  } w_burst_t;

  // Read channels
  logic        [     DMA_NUM_RD-1:0]                  rd_issue_valid;
  addr_t       [     DMA_NUM_RD-1:0]                  rd_issue_addr;
  logic        [     DMA_NUM_RD-1:0][            4:0] rd_issue_beats;
  logic        [     DMA_NUM_RD-1:0]                  rd_issue_grant;
  logic        [     DMA_NUM_RD-1:0]                  rd_beat_valid;
  logic        [     DMA_NUM_RD-1:0][  RD_SLOT_W-1:0] rd_beat_slot;
  logic        [     DMA_NUM_RD-1:0][            3:0] rd_beat_index;
  logic        [     DMA_NUM_RD-1:0]                  rd_drain_valid;
  logic        [     DMA_NUM_RD-1:0][  RD_SLOT_W-1:0] rd_drain_slot;
  logic        [     DMA_NUM_RD-1:0][            3:0] rd_drain_beat;
  logic        [     DMA_NUM_RD-1:0]                  rd_drain_error;
  logic        [     DMA_NUM_RD-1:0]                  rd_drain_last;
  logic        [     DMA_NUM_RD-1:0][  DMA_TAG_W-1:0] rd_drain_tag;
  logic        [     DMA_NUM_RD-1:0]                  rd_drain_grant;
  logic        [     DMA_NUM_RD-1:0]                  rd_bus_busy;
  logic        [     DMA_NUM_RD-1:0][  RD_FAIL_W-1:0] rd_fail_count;

  // Write channels
  logic        [     DMA_NUM_WR-1:0]                  wr_issue_valid;
  addr_t       [     DMA_NUM_WR-1:0]                  wr_issue_addr;
  logic        [     DMA_NUM_WR-1:0][            4:0] wr_issue_beats;
  logic        [     DMA_NUM_WR-1:0][  WR_SLOT_W-1:0] wr_issue_slot;
  logic        [     DMA_NUM_WR-1:0]                  wr_issue_grant;
  logic        [     DMA_NUM_WR-1:0]                  wr_b_valid;
  logic        [     DMA_NUM_WR-1:0]                  wr_read_enable;
  logic        [     DMA_NUM_WR-1:0][ AXI_DATA_W-1:0] wr_read_data;
  logic        [     DMA_NUM_WR-1:0]                  wr_bus_busy;
  logic        [     DMA_NUM_WR-1:0][  WR_FAIL_W-1:0] wr_fail_count;

  // AR register
  logic                                               ar_valid_q;
  axi_ax_t                                            ar_q;
  logic                                               ar_load;
  logic        [       CLIENT_W-1:0]                  ar_pointer_q;
  logic                                               ar_found;
  logic        [       CLIENT_W-1:0]                  ar_client;

  // R input register
  logic                                               r_valid_q;
  axi_r_t                                             r_q;
  logic                                               r_client_ok;
  logic        [  RD_RAM_ADDR_W-1:0]                  r_ram_addr;

  // Read-out
  logic        [       CLIENT_W-1:0]                  drain_pointer_q;
  logic                                               drain_found;
  logic        [       CLIENT_W-1:0]                  drain_client;
  logic        [     DMA_NUM_RD-1:0]                  drain_room;
  logic        [     DMA_NUM_RD-1:0][OUT_COUNT_W-1:0] out_count;
  logic        [  RD_RAM_ADDR_W-1:0]                  drain_ram_addr;
  logic        [     AXI_DATA_W-1:0]                  rd_ram_data;
  logic                                               drain_pending_q;
  logic        [       CLIENT_W-1:0]                  drain_pending_client_q;
  dma_rd_rsp_t                                        drain_pending_meta_q;
  dma_rd_rsp_t                                        out_push_data;
  logic        [     DMA_NUM_RD-1:0]                  out_push;
  logic        [     DMA_NUM_RD-1:0]                  out_in_ready;

  // AW register and W order queue
  logic                                               aw_valid_q;
  axi_ax_t                                            aw_q;
  logic                                               aw_load;
  logic                                               aw_found;
  logic        [       CLIENT_W-1:0]                  aw_client;
  w_burst_t                                           w_queue_q              [W_QUEUE_DEPTH];
  logic        [      W_QUEUE_W-1:0]                  w_queue_head_q;
  logic        [      W_QUEUE_W-1:0]                  w_queue_tail_q;
  logic        [        W_QUEUE_W:0]                  w_queue_count_q;
  w_burst_t                                           w_head;

  // W streamer
  logic        [                3:0]                  w_beat_q;
  logic                                               w_read;
  logic                                               w_read_last;
  logic                                               w_pending_q;
  logic                                               w_pending_last_q;
  logic        [       CLIENT_W-1:0]                  w_pending_client_q;
  logic        [    OUT_COUNT_W-1:0]                  w_fifo_count;
  logic                                               w_fifo_in_ready;
  axi_w_t                                             w_fifo_in;
  logic                                               w_fifo_valid;
  axi_w_t                                             w_fifo_out;

  // B input register
  logic                                               b_valid_q;
  axi_b_t                                             b_q;

  // Error event pacing
  logic        [ERROR_PENDING_W-1:0]                  error_pending_q;
  logic        [ERROR_PENDING_W-1:0]                  fail_sum;

  // --------------------------------------------------------------------------
  // Client channels
  // --------------------------------------------------------------------------
  for (genvar c = 0; c < DMA_NUM_RD; c++) begin : g_rd
    tce_dma_rd_chan #(
        .SLOTS(RD_SLOTS)
    ) u_chan (
        .clk        (clk),
        .rst_n      (rst_n),
        .quiesce    (quiesce),
        .retry_limit(ctrl.retry_limit),
        .req_valid  (rd_req_valid[c]),
        .req_ready  (rd_req_ready[c]),
        .req        (rd_req[c]),
        .issue_valid(rd_issue_valid[c]),
        .issue_addr (rd_issue_addr[c]),
        .issue_beats(rd_issue_beats[c]),
        .issue_grant(rd_issue_grant[c]),
        .beat_valid (rd_beat_valid[c]),
        .beat_error (r_q.resp[1]),
        .beat_last  (r_q.last),
        .beat_slot  (rd_beat_slot[c]),
        .beat_index (rd_beat_index[c]),
        .drain_valid(rd_drain_valid[c]),
        .drain_slot (rd_drain_slot[c]),
        .drain_beat (rd_drain_beat[c]),
        .drain_error(rd_drain_error[c]),
        .drain_last (rd_drain_last[c]),
        .drain_tag  (rd_drain_tag[c]),
        .drain_grant(rd_drain_grant[c]),
        .bus_busy   (rd_bus_busy[c]),
        .fail_count (rd_fail_count[c])
    );
  end

  for (genvar c = 0; c < DMA_NUM_WR; c++) begin : g_wr
    tce_dma_wr_chan #(
        .SLOTS(WR_SLOTS)
    ) u_chan (
        .clk        (clk),
        .rst_n      (rst_n),
        .quiesce    (quiesce),
        .retry_limit(ctrl.retry_limit),
        .req_valid  (wr_req_valid[c]),
        .req_ready  (wr_req_ready[c]),
        .req        (wr_req[c]),
        .data_valid (wr_data_valid[c]),
        .data_ready (wr_data_ready[c]),
        .data       (wr_data[c]),
        .rsp_valid  (wr_rsp_valid[c]),
        .rsp_ready  (wr_rsp_ready[c]),
        .rsp        (wr_rsp[c]),
        .issue_valid(wr_issue_valid[c]),
        .issue_addr (wr_issue_addr[c]),
        .issue_beats(wr_issue_beats[c]),
        .issue_slot (wr_issue_slot[c]),
        .issue_grant(wr_issue_grant[c]),
        .b_valid    (wr_b_valid[c]),
        .b_error    (b_q.resp[1]),
        .read_enable(wr_read_enable[c]),
        .read_slot  (w_head.slot),
        .read_beat  (w_beat_q),
        .read_data  (wr_read_data[c]),
        .bus_busy   (wr_bus_busy[c]),
        .fail_count (wr_fail_count[c])
    );
  end

  // --------------------------------------------------------------------------
  // Read address
  // --------------------------------------------------------------------------

  // Rotate priority among read clients
  always_comb begin
    ar_found  = 1'b0;
    ar_client = '0;
    for (int k = DMA_NUM_RD; k >= 1; k--) begin
      logic [CLIENT_W-1:0] candidate;
      candidate = CLIENT_W'((32'(ar_pointer_q) + 32'(k)) % DMA_NUM_RD);
      if (rd_issue_valid[candidate]) begin
        ar_found  = 1'b1;
        ar_client = candidate;
      end
    end
  end

  assign ar_load = ar_found && (!ar_valid_q || m_axi_rsp.ar_ready);

  for (genvar c = 0; c < DMA_NUM_RD; c++) begin : g_ar_grant
    assign rd_issue_grant[c] = ar_load && (ar_client == CLIENT_W'(c));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q   <= 1'b0;
      ar_q         <= '0;
      ar_pointer_q <= CLIENT_W'(DMA_NUM_RD - 1);
    end else if (ar_load) begin
      ar_valid_q   <= 1'b1;
      ar_pointer_q <= ar_client;
      ar_q.id      <= AXI_ID_W'(ar_client);
      ar_q.addr    <= rd_issue_addr[ar_client];
      ar_q.len     <= 8'(rd_issue_beats[ar_client] - 5'd1);
      ar_q.size    <= AXI_SIZE_16;
      ar_q.burst   <= AXI_BURST_INCR;
      ar_q.cache   <= AXI_CACHE_NORMAL;
      ar_q.prot    <= '0;
    end else if (m_axi_rsp.ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Read data into the buffer
  // --------------------------------------------------------------------------

  // Register R so that the slot lookup starts from a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_q       <= '0;
    end else begin
      r_valid_q <= m_axi_rsp.r_valid;
      if (m_axi_rsp.r_valid) begin
        r_q <= m_axi_rsp.r;
      end
    end
  end

  assign r_client_ok = (r_q.id < AXI_ID_W'(DMA_NUM_RD));

  for (genvar c = 0; c < DMA_NUM_RD; c++) begin : g_r_route
    assign rd_beat_valid[c] = r_valid_q && (r_q.id == AXI_ID_W'(c));
  end

  assign r_ram_addr = {
    r_q.id[CLIENT_W-1:0], rd_beat_slot[r_q.id[CLIENT_W-1:0]], rd_beat_index[r_q.id[CLIENT_W-1:0]]
  };

  tce_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(RD_RAM_DEPTH)
  ) u_read_buffer (
      .clk    (clk),
      .wr_en  (r_valid_q && r_client_ok),
      .wr_addr(r_ram_addr),
      .wr_data(r_q.data),
      .rd_en  (drain_found),
      .rd_addr(drain_ram_addr),
      .rd_data(rd_ram_data)
  );

  // --------------------------------------------------------------------------
  // Read-out to the clients
  // --------------------------------------------------------------------------

  // Reserve output queue room for the read in flight
  for (genvar c = 0; c < DMA_NUM_RD; c++) begin : g_room
    assign drain_room[c] = (32'(out_count[c]) +
                            32'(drain_pending_q && (drain_pending_client_q == CLIENT_W'(c))))
                           < OUT_DEPTH;
  end

  always_comb begin
    drain_found  = 1'b0;
    drain_client = '0;
    for (int k = DMA_NUM_RD; k >= 1; k--) begin
      logic [CLIENT_W-1:0] candidate;
      candidate = CLIENT_W'((32'(drain_pointer_q) + 32'(k)) % DMA_NUM_RD);
      if (rd_drain_valid[candidate] && drain_room[candidate]) begin
        drain_found  = 1'b1;
        drain_client = candidate;
      end
    end
  end

  for (genvar c = 0; c < DMA_NUM_RD; c++) begin : g_drain_grant
    assign rd_drain_grant[c] = drain_found && (drain_client == CLIENT_W'(c));
  end

  assign drain_ram_addr = {drain_client, rd_drain_slot[drain_client], rd_drain_beat[drain_client]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_pointer_q        <= CLIENT_W'(DMA_NUM_RD - 1);
      drain_pending_q        <= 1'b0;
      drain_pending_client_q <= '0;
      drain_pending_meta_q   <= '0;
    end else begin
      drain_pending_q <= drain_found;
      if (drain_found) begin
        drain_pointer_q            <= drain_client;
        drain_pending_client_q     <= drain_client;
        drain_pending_meta_q.data  <= '0;
        drain_pending_meta_q.tag   <= rd_drain_tag[drain_client];
        drain_pending_meta_q.last  <= rd_drain_last[drain_client];
        drain_pending_meta_q.error <= rd_drain_error[drain_client];
      end
    end
  end

  // Zero the data of failed beats
  always_comb begin
    out_push_data = drain_pending_meta_q;
    if (!drain_pending_meta_q.error) begin
      out_push_data.data = rd_ram_data;
    end
  end

  for (genvar c = 0; c < DMA_NUM_RD; c++) begin : g_out
    assign out_push[c] = drain_pending_q && (drain_pending_client_q == CLIENT_W'(c));

    tce_fifo #(
        .T    (dma_rd_rsp_t),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (out_push[c]),
        .in_ready (out_in_ready[c]),
        .in_data  (out_push_data),
        .out_valid(rd_rsp_valid[c]),
        .out_ready(rd_rsp_ready[c]),
        .out_data (rd_rsp[c]),
        .count    (out_count[c])
    );
  end

  // --------------------------------------------------------------------------
  // Write address
  // --------------------------------------------------------------------------

  // Give records strict priority over reports
  always_comb begin
    aw_found  = 1'b0;
    aw_client = '0;
    for (int c = DMA_NUM_WR - 1; c >= 0; c--) begin
      if (wr_issue_valid[c]) begin
        aw_found  = 1'b1;
        aw_client = CLIENT_W'(c);
      end
    end
  end

  assign aw_load = aw_found && (!aw_valid_q || m_axi_rsp.aw_ready) &&
                   (32'(w_queue_count_q) < W_QUEUE_DEPTH);

  for (genvar c = 0; c < DMA_NUM_WR; c++) begin : g_aw_grant
    assign wr_issue_grant[c] = aw_load && (aw_client == CLIENT_W'(c));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_q       <= '0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
      aw_q.id    <= AXI_ID_W'(aw_client);
      aw_q.addr  <= wr_issue_addr[aw_client];
      aw_q.len   <= 8'(wr_issue_beats[aw_client] - 5'd1);
      aw_q.size  <= AXI_SIZE_16;
      aw_q.burst <= AXI_BURST_INCR;
      aw_q.cache <= AXI_CACHE_NORMAL;
      aw_q.prot  <= '0;
    end else if (m_axi_rsp.aw_ready) begin
      aw_valid_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Write data in AW order
  // --------------------------------------------------------------------------
  assign w_head = w_queue_q[w_queue_head_q];
  assign w_read = (w_queue_count_q != '0) && ((32'(w_fifo_count) + 32'(w_pending_q)) < OUT_DEPTH);
  assign w_read_last = (5'(w_beat_q) + 5'd1 == w_head.beats);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_queue_head_q  <= '0;
      w_queue_tail_q  <= '0;
      w_queue_count_q <= '0;
      w_beat_q        <= '0;
    end else begin
      if (aw_load) begin
        w_queue_tail_q <= w_queue_tail_q + W_QUEUE_W'(1);
      end
      if (w_read) begin
        if (w_read_last) begin
          w_beat_q       <= '0;
          w_queue_head_q <= w_queue_head_q + W_QUEUE_W'(1);
        end else begin
          w_beat_q <= w_beat_q + 4'd1;
        end
      end
      w_queue_count_q <= w_queue_count_q + (W_QUEUE_W + 1)'(aw_load) -
                         (W_QUEUE_W + 1)'(w_read && w_read_last);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      w_queue_q[w_queue_tail_q] <= '{
          client: aw_client,
          slot: wr_issue_slot[aw_client],
          beats: wr_issue_beats[aw_client]
      };
    end
  end

  for (genvar c = 0; c < DMA_NUM_WR; c++) begin : g_w_read
    assign wr_read_enable[c] = w_read && (w_head.client == CLIENT_W'(c));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_pending_q        <= 1'b0;
      w_pending_last_q   <= 1'b0;
      w_pending_client_q <= '0;
    end else begin
      w_pending_q <= w_read;
      if (w_read) begin
        w_pending_last_q   <= w_read_last;
        w_pending_client_q <= w_head.client;
      end
    end
  end

  assign w_fifo_in = '{data: wr_read_data[w_pending_client_q], strb: '1, last: w_pending_last_q};

  tce_fifo #(
      .T    (axi_w_t),
      .DEPTH(OUT_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (w_pending_q),
      .in_ready (w_fifo_in_ready),
      .in_data  (w_fifo_in),
      .out_valid(w_fifo_valid),
      .out_ready(m_axi_rsp.w_ready),
      .out_data (w_fifo_out),
      .count    (w_fifo_count)
  );

  // --------------------------------------------------------------------------
  // Write responses
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_q       <= '0;
    end else begin
      b_valid_q <= m_axi_rsp.b_valid;
      if (m_axi_rsp.b_valid) begin
        b_q <= m_axi_rsp.b;
      end
    end
  end

  for (genvar c = 0; c < DMA_NUM_WR; c++) begin : g_b_route
    assign wr_b_valid[c] = b_valid_q && (b_q.id == AXI_ID_W'(c));
  end

  // --------------------------------------------------------------------------
  // Bus outputs
  // --------------------------------------------------------------------------
  always_comb begin
    m_axi_req          = '0;
    m_axi_req.ar       = ar_q;
    m_axi_req.ar_valid = ar_valid_q;
    m_axi_req.r_ready  = 1'b1;
    m_axi_req.aw       = aw_q;
    m_axi_req.aw_valid = aw_valid_q;
    m_axi_req.w        = w_fifo_out;
    m_axi_req.w_valid  = w_fifo_valid;
    m_axi_req.b_ready  = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------

  // Send one error pulse a cycle for every burst that failed for good
  always_comb begin
    fail_sum = '0;
    for (int c = 0; c < DMA_NUM_RD; c++) begin
      fail_sum = fail_sum + ERROR_PENDING_W'(rd_fail_count[c]);
    end
    for (int c = 0; c < DMA_NUM_WR; c++) begin
      fail_sum = fail_sum + ERROR_PENDING_W'(wr_fail_count[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_pending_q <= '0;
    end else begin
      error_pending_q <= error_pending_q + fail_sum - ERROR_PENDING_W'(error_pending_q != '0);
    end
  end

  assign error_event = (error_pending_q != '0);

  assign idle = !ar_valid_q && !aw_valid_q && !(|rd_bus_busy) && !(|wr_bus_busy) &&
                (w_queue_count_q == '0) && !w_pending_q && !w_fifo_valid;

  // Clients track their own context activity
  assign busy = '0;

`ifndef SYNTHESIS
  // Assertions
  ar_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_req.ar_valid && !m_axi_rsp.ar_ready |=> m_axi_req.ar_valid && $stable(
      m_axi_req.ar
  ));

  aw_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_req.aw_valid && !m_axi_rsp.aw_ready |=> m_axi_req.aw_valid && $stable(
      m_axi_req.aw
  ));

  w_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_req.w_valid && !m_axi_rsp.w_ready |=> m_axi_req.w_valid && $stable(
      m_axi_req.w
  ));

  ar_in_page_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_req.ar_valid |->
      (13'(m_axi_req.ar.addr[11:0]) + 13'({m_axi_req.ar.len[3:0], 4'h0}) + 13'd16 <= 13'd4096)
      && (m_axi_req.ar.len < 8'd16));

  aw_in_page_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_req.aw_valid |->
      (13'(m_axi_req.aw.addr[11:0]) + 13'({m_axi_req.aw.len[3:0], 4'h0}) + 13'd16 <= 13'd4096)
      && (m_axi_req.aw.len < 8'd16));

  out_push_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n) |out_push |-> |(out_push & out_in_ready));

  w_push_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n) w_pending_q |-> w_fifo_in_ready);

  r_id_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid_q |-> r_client_ok);

  b_id_known_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_valid_q |-> (b_q.id < AXI_ID_W'(DMA_NUM_WR)));

  error_pending_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) error_pending_q != '1);

  quiesce_stays_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(quiesce && idle) && quiesce |-> idle);
`endif

endmodule
