// DMA read client channel
module tce_dma_rd_chan
  import tce_pkg::*;
#(
    parameter int unsigned SLOTS   = 4,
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

    output logic        issue_valid,
    output addr_t       issue_addr,
    output logic  [4:0] issue_beats,
    input  logic        issue_grant,

    input  logic               beat_valid,
    input  logic               beat_error,
    input  logic               beat_last,
    output logic [INDEX_W-1:0] beat_slot,
    output logic [        3:0] beat_index,

    output logic                 drain_valid,
    output logic [  INDEX_W-1:0] drain_slot,
    output logic [          3:0] drain_beat,
    output logic                 drain_error,
    output logic                 drain_last,
    output logic [DMA_TAG_W-1:0] drain_tag,
    input  logic                 drain_grant,

    output logic              bus_busy,
    output logic [FAIL_W-1:0] fail_count
);

  localparam int unsigned BURST_MAX = 16;
  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);

  typedef enum logic [1:0] {
    SLOT_FREE   = 2'd0,
    SLOT_ISSUE  = 2'd1,
    SLOT_FLIGHT = 2'd2,
    SLOT_DONE   = 2'd3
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

  // Circle pointers
  logic        [  INDEX_W-1:0] alloc_ptr_q;
  logic        [  INDEX_W-1:0] head_ptr_q;
  logic        [          3:0] drain_beat_q;

  // Issue order of bursts on the bus
  logic        [  INDEX_W-1:0] order_q         [SLOTS];
  logic        [  INDEX_W-1:0] order_head_q;
  logic        [  INDEX_W-1:0] order_tail_q;
  logic        [  COUNT_W-1:0] order_count_q;
  logic        [          3:0] beat_count_q;
  logic                        beat_failed_q;
  logic                        burst_bad;

  logic                        issue_found;
  logic        [  INDEX_W-1:0] issue_index;
  logic                        retry_allowed;
  logic                        fail_on_last;
  logic        [   FAIL_W-1:0] quiesce_fails;

  // Split the current request
  assign burst_cap = (current_addr_q[11:8] == 4'hF) ? 5'(BURST_MAX) - {1'b0, current_addr_q[7:4]}
                                                    : 5'(BURST_MAX);
  assign burst_beats = (current_left_q < DMA_LEN_W'(burst_cap)) ? current_left_q[4:0] : burst_cap;
  assign burst_final = (current_left_q == DMA_LEN_W'(burst_beats));
  assign allocate = current_valid_q && (state_q[alloc_ptr_q] == SLOT_FREE);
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
  assign issue_addr = slot_q[issue_index].addr;
  assign issue_beats = slot_q[issue_index].beats;

  // Attribute read beats to the oldest burst on the bus
  assign beat_slot = order_q[order_head_q];
  assign beat_index = beat_count_q;
  assign burst_bad = beat_failed_q || beat_error;
  assign retry_allowed = (slot_q[beat_slot].retries < retry_limit) && !quiesce;
  assign fail_on_last = beat_valid && beat_last && burst_bad && !retry_allowed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q  <= '0;
      beat_failed_q <= 1'b0;
    end else if (beat_valid) begin
      if (beat_last) begin
        beat_count_q  <= '0;
        beat_failed_q <= 1'b0;
      end else begin
        beat_count_q  <= beat_count_q + 4'd1;
        beat_failed_q <= burst_bad;
      end
    end
  end

  // Keep the bus order of issued bursts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
    end else begin
      if (issue_grant) begin
        order_tail_q <= order_tail_q + INDEX_W'(1);
      end
      if (beat_valid && beat_last) begin
        order_head_q <= order_head_q + INDEX_W'(1);
      end
      order_count_q <= order_count_q + COUNT_W'(issue_grant) - COUNT_W'(beat_valid && beat_last);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_grant) begin
      order_q[order_tail_q] <= issue_index;
    end
  end

  // Hand finished slots to the client in circle order
  assign drain_slot = head_ptr_q;
  assign drain_beat = drain_beat_q;
  assign drain_valid = (state_q[head_ptr_q] == SLOT_DONE);
  assign drain_error = slot_q[head_ptr_q].error;
  assign drain_tag = slot_q[head_ptr_q].tag;
  assign drain_last  = slot_q[head_ptr_q].last && (5'(drain_beat_q) + 5'd1 == slot_q[head_ptr_q].beats);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_beat_q <= '0;
      head_ptr_q   <= '0;
      alloc_ptr_q  <= '0;
    end else begin
      if (drain_grant) begin
        if (5'(drain_beat_q) + 5'd1 == slot_q[head_ptr_q].beats) begin
          drain_beat_q <= '0;
          head_ptr_q   <= head_ptr_q + INDEX_W'(1);
        end else begin
          drain_beat_q <= drain_beat_q + 4'd1;
        end
      end
      if (allocate) begin
        alloc_ptr_q <= alloc_ptr_q + INDEX_W'(1);
      end
    end
  end

  // Count slots stopped by quiesce after a bus error
  always_comb begin
    quiesce_fails = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (quiesce && (state_q[s] == SLOT_ISSUE) && slot_q[s].failed) begin
        quiesce_fails = quiesce_fails + FAIL_W'(1);
      end
    end
  end

  assign fail_count = quiesce_fails + FAIL_W'(fail_on_last);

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
        state_q[alloc_ptr_q] <= quiesce ? SLOT_DONE : SLOT_ISSUE;
      end
      if (issue_grant) begin
        state_q[issue_index] <= SLOT_FLIGHT;
      end
      if (beat_valid && beat_last) begin
        state_q[beat_slot] <= (burst_bad && retry_allowed) ? SLOT_ISSUE : SLOT_DONE;
      end
      if (drain_grant && (5'(drain_beat_q) + 5'd1 == slot_q[head_ptr_q].beats)) begin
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
            error: quiesce
        };
      end
      if (beat_valid && beat_last && burst_bad) begin
        slot_q[beat_slot].failed <= 1'b1;
        if (retry_allowed) begin
          slot_q[beat_slot].retries <= slot_q[beat_slot].retries + 4'd1;
        end else begin
          slot_q[beat_slot].error <= 1'b1;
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

  beat_has_burst_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid |-> (order_count_q != '0) && (state_q[beat_slot] == SLOT_FLIGHT));

  last_on_length_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid |-> (beat_last == (5'(beat_count_q) + 5'd1 == slot_q[beat_slot].beats)));

  order_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) order_count_q <= COUNT_W'(SLOTS));

  req_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req
  ));

  burst_in_page_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    allocate |-> (13'(current_addr_q[11:0]) + 13'({burst_beats, 4'h0}) <= 13'd4096));
`endif

endmodule
