// Record queue and record ring writer
module tce_ras_queue
  import tce_pkg::*;
#(
    parameter int unsigned DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    input logic              event_valid,
    // The context of an event is not part of the record.
    /* verilator lint_off UNUSEDSIGNAL */
    input rec_event_t        event_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [31:0] event_cycle,

    input addr_t        rec_base,
    input logic  [15:0] rec_size,
    input logic  [15:0] rec_rd_ptr,

    output logic         wr_req_valid,
    input  logic         wr_req_ready,
    output dma_req_t     wr_req,
    output logic         wr_data_valid,
    input  logic         wr_data_ready,
    output dma_wr_data_t wr_data,
    input  logic         wr_rsp_valid,
    output logic         wr_rsp_ready,
    // One batch is in flight, so the response tag is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_wr_rsp_t  wr_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [15:0] wr_ptr,
    output logic        event_wait,
    output logic        record_lost,
    output logic        records_written,
    output logic        ring_blocked
);

  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = INDEX_W + 1;
  localparam int unsigned BATCH_MAX = DEPTH;
  localparam int unsigned BATCH_W = $clog2(DEPTH + 1);
  localparam int unsigned HOLD_CYCLES = 256;
  localparam int unsigned HOLD_W = $clog2(HOLD_CYCLES + 1);
  localparam logic [7:0] COUNT_CODE_FIRST = 8'h40;

  typedef struct packed {
    rec_code_e   code;
    slot_t       slot;
    logic        all_users;
    user_t       user;
    sym_t        sym;
    logic [31:0] count;
    logic [31:0] cycle;
  } entry_t;

  typedef enum logic [2:0] {
    WRITER_IDLE = 3'd0,
    WRITER_CALC = 3'd1,
    WRITER_SIZE = 3'd2,
    WRITER_PICK = 3'd3,
    WRITER_REQ  = 3'd4,
    WRITER_DATA = 3'd5,
    WRITER_RESP = 3'd6,
    WRITER_HOLD = 3'd7
  } writer_state_e;

  entry_t                            entry_q         [DEPTH];

  // Queue pointers: head is the oldest entry, send the oldest unsent one
  logic          [  PTR_W-1:0]       head_q;
  logic          [  PTR_W-1:0]       send_q;
  logic          [  PTR_W-1:0]       tail_q;
  logic          [  PTR_W-1:0]       occupancy;
  logic          [  PTR_W-1:0]       unsent;

  // Event matching
  logic          [  DEPTH-1:0]       unsent_mask;
  logic          [  DEPTH-1:0]       key_match;
  logic                              match_found;
  logic          [INDEX_W-1:0]       match_index;
  logic                              carries_samples;
  logic          [       31:0]       increment;
  logic          [  DEPTH-1:0][31:0] coalesced_count;
  logic                              append;

  // Writer
  writer_state_e                     state_q;
  logic          [       31:0]       seq_q;
  logic          [       15:0]       occupied_q;
  logic          [       15:0]       ring_index_q;
  addr_t                             req_addr_q;
  logic          [       16:0]       ring_free_q;
  logic          [       16:0]       ring_to_end_q;
  logic          [BATCH_W-1:0]       batch_q;
  logic          [BATCH_W-1:0]       pick;
  logic          [BATCH_W-1:0]       beat_q;
  logic          [INDEX_W-1:0]       data_index;
  logic          [ HOLD_W-1:0]       hold_q;
  logic                              blocked_q;
  entry_t                            data_entry;
  record_t                           record;

  assign occupancy = tail_q - head_q;
  assign unsent = tail_q - send_q;

  // Mark entries not yet sent
  for (genvar i = 0; i < DEPTH; i++) begin : g_unsent
    logic [INDEX_W-1:0] distance;
    assign distance = INDEX_W'(i) - send_q[INDEX_W-1:0];
    assign unsent_mask[i] = (PTR_W'(distance) < unsent);
  end

  // Compare the event key with every unsent entry
  for (genvar i = 0; i < DEPTH; i++) begin : g_match
    assign key_match[i] = unsent_mask[i] &&
        (entry_q[i].code == event_data.code) &&
        (entry_q[i].slot == event_data.slot) &&
        (entry_q[i].all_users == event_data.all_users) &&
        (event_data.all_users || (entry_q[i].user == event_data.user));
  end

  // Take the oldest match
  always_comb begin
    match_found = 1'b0;
    match_index = '0;
    for (int k = DEPTH - 1; k >= 0; k--) begin
      if (key_match[send_q[INDEX_W-1:0]+INDEX_W'(k)]) begin
        match_found = 1'b1;
        match_index = send_q[INDEX_W-1:0] + INDEX_W'(k);
      end
    end
  end

  // Count records and the long-symbol record add their samples, other fault
  // records one event
  assign carries_samples = (8'(event_data.code) >= COUNT_CODE_FIRST) ||
      (event_data.code == REC_SYM_LONG);
  assign increment = carries_samples ? event_data.count : 32'd1;

  // Add the increment to every entry in parallel, to keep the adder off the
  // match path
  for (genvar i = 0; i < DEPTH; i++) begin : g_sum
    logic [32:0] sum;
    assign sum = {1'b0, entry_q[i].count} + {1'b0, increment};
    assign coalesced_count[i] = sum[32] ? '1 : sum[31:0];
  end
  // A record that carries samples waits for room instead of being lost
  assign append = event_valid && !match_found && (occupancy < PTR_W'(DEPTH));
  assign event_wait = event_valid && !match_found && (occupancy == PTR_W'(DEPTH)) &&
      carries_samples;
  assign record_lost = event_valid && !match_found && (occupancy == PTR_W'(DEPTH)) &&
      !carries_samples;

  // Coalesce or append. A coalesced record keeps the lowest symbol of its
  // events, because two units can count one owner's symbols out of order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < DEPTH; i++) begin
        entry_q[i] <= '0;
      end
    end else if (event_valid) begin
      if (match_found) begin
        entry_q[match_index].count <= coalesced_count[match_index];
        if (event_data.sym < entry_q[match_index].sym) begin
          entry_q[match_index].sym <= event_data.sym;
        end
      end else if (append) begin
        entry_q[tail_q[INDEX_W-1:0]] <= '{
            code: event_data.code,
            slot: event_data.slot,
            all_users: event_data.all_users,
            user: event_data.all_users ? '0 : event_data.user,
            sym: event_data.sym,
            count: increment,
            cycle: event_cycle
        };
      end
    end
  end

  // Size the next batch
  assign pick = BATCH_W'((32'(unsent) < BATCH_MAX) ? 32'(unsent) : BATCH_MAX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= WRITER_IDLE;
      occupied_q    <= '0;
      ring_index_q  <= '0;
      req_addr_q    <= '0;
      ring_free_q   <= '0;
      ring_to_end_q <= '0;
      batch_q       <= '0;
      beat_q        <= '0;
      hold_q        <= '0;
      blocked_q     <= 1'b0;
      head_q        <= '0;
      send_q        <= '0;
      tail_q        <= '0;
      seq_q         <= '0;
    end else begin
      if (append) begin
        tail_q <= tail_q + PTR_W'(1);
      end

      case (state_q)
        WRITER_IDLE: begin
          if ((unsent != '0) && (rec_size != '0)) begin
            state_q <= WRITER_CALC;
          end
        end

        WRITER_CALC: begin
          occupied_q   <= seq_q[15:0] - rec_rd_ptr;
          ring_index_q <= seq_q[15:0] & (rec_size - 16'd1);
          state_q      <= WRITER_SIZE;
        end

        // Register the burst address, which keeps the adder off the port path
        WRITER_SIZE: begin
          ring_free_q   <= (occupied_q >= rec_size) ? '0 : 17'(rec_size) - 17'(occupied_q);
          ring_to_end_q <= 17'(rec_size) - 17'(ring_index_q);
          req_addr_q    <= rec_base + ADDR_W'({ring_index_q, 4'h0});
          state_q       <= WRITER_PICK;
        end

        WRITER_PICK: begin
          batch_q <= pick;
          if (ring_free_q < 17'(pick)) begin
            batch_q <= BATCH_W'(ring_free_q);
          end
          if ((ring_to_end_q < 17'(pick)) && (ring_to_end_q < ring_free_q)) begin
            batch_q <= BATCH_W'(ring_to_end_q);
          end
          blocked_q <= (ring_free_q == '0);
          state_q   <= (ring_free_q == '0) ? WRITER_IDLE : WRITER_REQ;
        end

        WRITER_REQ: begin
          if (wr_req_ready) begin
            send_q  <= send_q + PTR_W'(batch_q);
            beat_q  <= '0;
            state_q <= WRITER_DATA;
          end
        end

        WRITER_DATA: begin
          if (wr_data_ready) begin
            beat_q <= beat_q + BATCH_W'(1);
            if (beat_q + BATCH_W'(1) == batch_q) begin
              state_q <= WRITER_RESP;
            end
          end
        end

        WRITER_RESP: begin
          if (wr_rsp_valid) begin
            if (wr_rsp.error) begin
              send_q  <= head_q;
              hold_q  <= HOLD_W'(HOLD_CYCLES);
              state_q <= WRITER_HOLD;
            end else begin
              head_q  <= head_q + PTR_W'(batch_q);
              seq_q   <= seq_q + 32'(batch_q);
              state_q <= WRITER_IDLE;
            end
          end
        end

        default: begin
          hold_q <= hold_q - HOLD_W'(1);
          if (hold_q == HOLD_W'(1)) begin
            state_q <= WRITER_IDLE;
          end
        end
      endcase
    end
  end

  assign ring_blocked = (state_q == WRITER_PICK) && (ring_free_q == '0) && !blocked_q;
  assign records_written = (state_q == WRITER_RESP) && wr_rsp_valid && !wr_rsp.error;
  assign wr_ptr = seq_q[15:0];

  // Write request
  assign wr_req_valid = (state_q == WRITER_REQ);
  assign wr_req.addr = req_addr_q;
  assign wr_req.beats = DMA_LEN_W'(batch_q);
  assign wr_req.tag = '0;

  // Build the record beat from the frozen entry
  assign data_index = head_q[INDEX_W-1:0] + INDEX_W'(beat_q);
  assign data_entry = entry_q[data_index];

  always_comb begin
    record           = '0;
    record.seq_num   = seq_q + 32'(beat_q);
    record.cycle     = data_entry.cycle;
    record.count     = data_entry.count;
    record.all_users = data_entry.all_users;
    record.sym       = data_entry.sym;
    record.user      = data_entry.user;
    record.slot      = data_entry.slot;
    record.code      = data_entry.code;
  end

  assign wr_data_valid = (state_q == WRITER_DATA);
  assign wr_data.data  = record;
  assign wr_data.last  = (beat_q + BATCH_W'(1) == batch_q);
  assign wr_rsp_ready  = (state_q == WRITER_RESP);

`ifndef SYNTHESIS
  // Assertions
  occupancy_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= PTR_W'(DEPTH));

  send_inside_queue_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((send_q - head_q) <= occupancy) && (unsent <= occupancy));

  batch_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q == WRITER_REQ) |-> (batch_q != '0) && (32'(batch_q) <= BATCH_MAX) &&
                                (PTR_W'(batch_q) <= unsent));

  one_batch_in_flight_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_q inside {WRITER_IDLE, WRITER_CALC, WRITER_SIZE, WRITER_PICK, WRITER_REQ,
                     WRITER_HOLD}) |-> (send_q == head_q));

  rsp_only_when_waiting_a :
  assert property (@(posedge clk) disable iff (!rst_n) wr_rsp_valid |-> (state_q == WRITER_RESP));

  req_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req
  ));

  data_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_data_valid && !wr_data_ready |=> wr_data_valid && $stable(
      wr_data
  ));
`endif

endmodule
