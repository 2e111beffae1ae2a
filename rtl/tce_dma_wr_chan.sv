// DMA write client channel
module tce_dma_wr_chan
  import tce_pkg::*;
#(
    parameter int unsigned SLOTS   = 2,
    parameter int unsigned INDEX_W = $clog2(SLOTS),
    parameter int unsigned FAIL_W  = $clog2(SLOTS + 2)
) (
    input logic clk,
    input logic rst_n,

    input logic       quiesce,
    input logic [3:0] retry_limit,

    input  logic     req_valid,
    output logic     req_ready,
    input  dma_req_t req,

    input  logic         data_valid,
    output logic         data_ready,
    input  dma_wr_data_t data,

    output logic        rsp_valid,
    input  logic        rsp_ready,
    output dma_wr_rsp_t rsp,

    output logic                issue_valid,
    output addr_t               issue_addr,
    output logic  [        4:0] issue_beats,
    output logic  [INDEX_W-1:0] issue_slot,
    input  logic                issue_grant,

    input logic b_valid,
    input logic b_error,

    input  logic                  read_enable,
    input  logic [   INDEX_W-1:0] read_slot,
    input  logic [           3:0] read_beat,
    output logic [AXI_DATA_W-1:0] read_data,

    output logic              bus_busy,
    output logic [FAIL_W-1:0] fail_count
);

  localparam int unsigned BURST_MAX = 16;
  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned RAM_DEPTH = SLOTS * BURST_MAX;

  typedef enum logic [2:0] {
    SLOT_FREE   = 3'd0,
    SLOT_FILL   = 3'd1,
    SLOT_ISSUE  = 3'd2,
    SLOT_FLIGHT = 3'd3,
    SLOT_DONE   = 3'd4
  } slot_state_e;

  typedef struct packed {
    addr_t                addr;
    logic [4:0]           beats;
    logic [DMA_TAG_W-1:0] tag;
    logic                 last;
    logic [3:0]           retries;
    logic                 failed;
    logic                 error;
  } burst_slot_t;

  slot_state_e [    SLOTS-1:0] state_q;
  burst_slot_t                 slot_q          [SLOTS];

  // Request being split
  logic                        live_q;
  logic                        current_valid_q;
  addr_t                       current_addr_q;
  logic        [DMA_LEN_W-1:0] current_left_q;
  logic        [DMA_TAG_W-1:0] current_tag_q;
  logic        [          4:0] burst_cap;
  logic        [          4:0] burst_beats;
  logic                        burst_final;
  logic                        allocate;

  // Slot being filled
  logic                        filling_q;
  logic        [  INDEX_W-1:0] fill_slot_q;
  logic        [          3:0] fill_beat_q;
  logic                        data_take;
  logic                        fill_done;

  // Circle pointers
  logic        [  INDEX_W-1:0] alloc_ptr_q;
  logic        [  INDEX_W-1:0] head_ptr_q;

  // Issue order of bursts on the bus
  logic        [  INDEX_W-1:0] order_q         [SLOTS];
  logic        [  INDEX_W-1:0] order_head_q;
  logic        [  INDEX_W-1:0] order_tail_q;
  logic        [  COUNT_W-1:0] order_count_q;
  logic        [  INDEX_W-1:0] b_slot;

  logic                        issue_found;
  logic        [  INDEX_W-1:0] issue_index;
  logic                        retry_allowed;
  logic                        fail_on_b;
  logic        [   FAIL_W-1:0] quiesce_fails;

  // Response to the client
  logic                        retire;
  logic                        request_error_q;
  logic                        rsp_valid_q;
  dma_wr_rsp_t                 rsp_q;

  // Split the current request
  assign burst_cap = (current_addr_q[11:8] == 4'hF) ? 5'(BURST_MAX) - {1'b0, current_addr_q[7:4]}
                                                    : 5'(BURST_MAX);
  assign burst_beats = (current_left_q < DMA_LEN_W'(burst_cap)) ? current_left_q[4:0] : burst_cap;
  assign burst_final = (current_left_q == DMA_LEN_W'(burst_beats));
  assign allocate = current_valid_q && !filling_q && (state_q[alloc_ptr_q] == SLOT_FREE);
  assign req_ready = live_q && !current_valid_q && !quiesce;

  // Hold requests off until the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid_q <= 1'b0;
      current_addr_q  <= '0;
      current_left_q  <= '0;
      current_tag_q   <= '0;
    end else if (req_valid && req_ready) begin
      current_valid_q <= 1'b1;
      current_addr_q  <= {req.addr[ADDR_W-1:4], 4'h0};
      current_left_q  <= req.beats;
      current_tag_q   <= req.tag;
    end else if (allocate) begin
      current_valid_q <= !burst_final;
      current_addr_q  <= current_addr_q + ADDR_W'({burst_beats, 4'h0});
      current_left_q  <= current_left_q - DMA_LEN_W'(burst_beats);
    end
  end

  // Take data beats into the slot being filled
  assign data_ready = filling_q;
  assign data_take  = data_valid && data_ready;
  assign fill_done  = data_take && (5'(fill_beat_q) + 5'd1 == slot_q[fill_slot_q].beats);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filling_q   <= 1'b0;
      fill_slot_q <= '0;
      fill_beat_q <= '0;
    end else if (allocate) begin
      filling_q   <= 1'b1;
      fill_slot_q <= alloc_ptr_q;
      fill_beat_q <= '0;
    end else if (fill_done) begin
      filling_q   <= 1'b0;
      fill_beat_q <= '0;
    end else if (data_take) begin
      fill_beat_q <= fill_beat_q + 4'd1;
    end
  end

  // Hold the buffer in a register-file macro. At exactly 4,096 bits it would
  // otherwise be built from flops, about 22,700 cells a channel.
  tce_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(RAM_DEPTH),
      .MACRO(1'b1)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (data_take),
      .wr_addr({fill_slot_q, fill_beat_q}),
      .wr_data(data.data),
      .rd_en  (read_enable),
      .rd_addr({read_slot, read_beat}),
      .rd_data(read_data)
  );

  // Pick the oldest slot waiting for its address
  always_comb begin
    issue_found = 1'b0;
    issue_index = head_ptr_q;
    for (int k = SLOTS - 1; k >= 0; k--) begin
      if (state_q[head_ptr_q+INDEX_W'(k)] == SLOT_ISSUE) begin
        issue_found = 1'b1;
        issue_index = head_ptr_q + INDEX_W'(k);
      end
    end
  end

  assign issue_valid = issue_found && !quiesce;
  assign issue_slot = issue_index;
  assign issue_addr = slot_q[issue_index].addr;
  assign issue_beats = slot_q[issue_index].beats;

  // Attribute write responses to the oldest burst on the bus
  assign b_slot = order_q[order_head_q];
  assign retry_allowed = (slot_q[b_slot].retries < retry_limit) && !quiesce;
  assign fail_on_b = b_valid && b_error && !retry_allowed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
    end else begin
      if (issue_grant) begin
        order_tail_q <= order_tail_q + INDEX_W'(1);
      end
      if (b_valid) begin
        order_head_q <= order_head_q + INDEX_W'(1);
      end
      order_count_q <= order_count_q + COUNT_W'(issue_grant) - COUNT_W'(b_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_grant) begin
      order_q[order_tail_q] <= issue_index;
    end
  end

  // Retire finished slots in circle order
  assign retire = (state_q[head_ptr_q] == SLOT_DONE) &&
                  (!slot_q[head_ptr_q].last || !rsp_valid_q || rsp_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ptr_q      <= '0;
      alloc_ptr_q     <= '0;
      request_error_q <= 1'b0;
      rsp_valid_q     <= 1'b0;
      rsp_q           <= '0;
    end else begin
      if (rsp_valid_q && rsp_ready) begin
        rsp_valid_q <= 1'b0;
      end
      if (retire) begin
        head_ptr_q <= head_ptr_q + INDEX_W'(1);
        if (slot_q[head_ptr_q].last) begin
          rsp_valid_q     <= 1'b1;
          rsp_q.tag       <= slot_q[head_ptr_q].tag;
          rsp_q.error     <= request_error_q || slot_q[head_ptr_q].error;
          request_error_q <= 1'b0;
        end else begin
          request_error_q <= request_error_q || slot_q[head_ptr_q].error;
        end
      end
      if (allocate) begin
        alloc_ptr_q <= alloc_ptr_q + INDEX_W'(1);
      end
    end
  end

  assign rsp_valid = rsp_valid_q;
  assign rsp = rsp_q;

  // Count slots stopped by quiesce after a bus error
  always_comb begin
    quiesce_fails = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (quiesce && (state_q[s] == SLOT_ISSUE) && slot_q[s].failed) begin
        quiesce_fails = quiesce_fails + FAIL_W'(1);
      end
    end
  end

  assign fail_count = quiesce_fails + FAIL_W'(fail_on_b);

  // Slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {SLOTS{SLOT_FREE}};
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (quiesce && (state_q[s] == SLOT_ISSUE)) begin
          state_q[s] <= SLOT_DONE;
        end
      end
      if (allocate) begin
        state_q[alloc_ptr_q] <= SLOT_FILL;
      end
      if (fill_done) begin
        state_q[fill_slot_q] <= quiesce ? SLOT_DONE : SLOT_ISSUE;
      end
      if (issue_grant) begin
        state_q[issue_index] <= SLOT_FLIGHT;
      end
      if (b_valid) begin
        state_q[b_slot] <= (b_error && retry_allowed) ? SLOT_ISSUE : SLOT_DONE;
      end
      if (retire) begin
        state_q[head_ptr_q] <= SLOT_FREE;
      end
    end
  end

  // Slot contents
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (quiesce && (state_q[s] == SLOT_ISSUE)) begin
          slot_q[s].error <= 1'b1;
        end
      end
      if (allocate) begin
        slot_q[alloc_ptr_q] <= '{
            addr: current_addr_q,
            beats: burst_beats,
            tag: current_tag_q,
            last: burst_final,
            retries: '0,
            failed: 1'b0,
            error: 1'b0
        };
      end
      if (fill_done && quiesce) begin
        slot_q[fill_slot_q].error <= 1'b1;
      end
      if (b_valid && b_error) begin
        slot_q[b_slot].failed <= 1'b1;
        if (retry_allowed) begin
          slot_q[b_slot].retries <= slot_q[b_slot].retries + 4'd1;
        end else begin
          slot_q[b_slot].error <= 1'b1;
        end
      end
    end
  end

  assign bus_busy = issue_found || (order_count_q != '0);

`ifndef SYNTHESIS
  // Assertions
  zero_beats_a :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> (req.beats != '0));

  grant_needs_offer_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue_grant |-> issue_valid);

  b_has_burst_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_valid |-> (order_count_q != '0) && (state_q[b_slot] == SLOT_FLIGHT));

  data_last_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_take |-> (data.last == (fill_done && slot_q[fill_slot_q].last)));

  order_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) order_count_q <= COUNT_W'(SLOTS));

  req_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req
  ));

  rsp_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid && !rsp_ready |=> rsp_valid && $stable(
      rsp
  ));

  burst_in_page_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    allocate |-> (13'(current_addr_q[11:0]) + 13'({burst_beats, 4'h0}) <= 13'd4096));
`endif

endmodule
