// LMMSE bank loader
module tce_finterp_load
  import tce_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  load_cmd,
    input addr_t load_addr,
    input logic  ignored_clear,
    input logic  hold,

    output logic     req_valid,
    input  logic     req_ready,
    output dma_req_t req,

    input  logic        rsp_valid,
    output logic        rsp_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Beats arrive in request order, so the tag and last are not needed
    input  dma_rd_rsp_t rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                   bank_wr_en,
    output logic [BANK_ADDR_W-1:0] bank_wr_addr,
    output logic [ BANK_ROW_W-1:0] bank_wr_data,

    output bank_status_t status,

    output logic       rec_valid,
    input  logic       rec_ready,
    output rec_event_t rec_event
);

  localparam int unsigned REQUESTS = 2;
  localparam int unsigned REQ_BEATS = BANK_IMAGE_BEATS / REQUESTS;
  localparam int unsigned REQ_BYTES = REQ_BEATS * 16;
  localparam int unsigned BEAT_W = 128;
  localparam int unsigned BEATS_PER_ROW = BANK_ROW_W / BEAT_W;
  localparam int unsigned COUNT_W = $clog2(BANK_IMAGE_BEATS + 1);

  typedef enum logic [1:0] {
    LOAD_IDLE = 2'd0,
    LOAD_WAIT = 2'd1,
    LOAD_READ = 2'd2
  } load_state_e;

  load_state_e                                state_q;
  addr_t                                      addr_q;
  logic                                       req_valid_q;
  logic        [                         0:0] req_index_q;
  logic        [                 COUNT_W-1:0] received_q;
  logic        [                         1:0] part_q;
  logic        [BEAT_W*(BEATS_PER_ROW-1)-1:0] row_low_q;
  logic        [             BANK_ADDR_W-1:0] row_q;
  logic                                       failed_q;
  logic                                       loaded_q;
  logic                                       ignored_q;
  logic                                       rec_valid_q;
  logic                                       take;
  logic                                       first_end;
  logic                                       last_beat;

  assign rsp_ready = 1'b1;
  assign take = rsp_valid && (state_q == LOAD_READ);
  assign first_end = take && (received_q == COUNT_W'(REQ_BEATS - 1));
  assign last_beat = (first_end && (failed_q || rsp.error)) ||
      (take && (received_q == COUNT_W'(BANK_IMAGE_BEATS - 1)));

  // Command, wait for the filter to let go, read, finish
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= LOAD_IDLE;
      addr_q      <= '0;
      req_valid_q <= 1'b0;
      req_index_q <= '0;
      received_q  <= '0;
      part_q      <= '0;
      row_q       <= '0;
      failed_q    <= 1'b0;
      loaded_q    <= 1'b0;
      ignored_q   <= 1'b0;
      rec_valid_q <= 1'b0;
    end else begin
      if (ignored_clear) begin
        ignored_q <= 1'b0;
      end
      if (rec_valid_q && rec_ready) begin
        rec_valid_q <= 1'b0;
      end

      case (state_q)
        LOAD_IDLE: begin
          if (load_cmd) begin
            state_q  <= LOAD_WAIT;
            addr_q   <= load_addr;
            loaded_q <= 1'b0;
            failed_q <= 1'b0;
          end
        end
        LOAD_WAIT: begin
          if (!hold) begin
            state_q     <= LOAD_READ;
            req_valid_q <= 1'b1;
            req_index_q <= '0;
            received_q  <= '0;
            part_q      <= '0;
            row_q       <= '0;
          end
        end
        default: begin
          // Ask for the second half only once the first has come back clean.
          // A failure in the first half still ends at its last beat, because
          // the DMA returns every beat of an accepted request.
          if (req_valid_q && req_ready) begin
            req_valid_q <= 1'b0;
            req_index_q <= 1'b1;
          end
          if (first_end && !failed_q && !rsp.error) begin
            req_valid_q <= 1'b1;
          end
          if (take) begin
            received_q <= received_q + COUNT_W'(1);
            part_q     <= (part_q == 2'(BEATS_PER_ROW - 1)) ? '0 : part_q + 2'd1;
            if (part_q == 2'(BEATS_PER_ROW - 1)) begin
              row_q <= row_q + BANK_ADDR_W'(1);
            end
            if (rsp.error) begin
              failed_q <= 1'b1;
            end
          end
          if (last_beat) begin
            state_q <= LOAD_IDLE;
            if (failed_q || rsp.error) begin
              rec_valid_q <= 1'b1;
            end else begin
              loaded_q <= 1'b1;
            end
          end
        end
      endcase

      if (load_cmd && (state_q != LOAD_IDLE)) begin
        ignored_q <= 1'b1;
      end
    end
  end

  // Keep the first two beats of a row
  always_ff @(posedge clk) begin
    if (take && (part_q != 2'(BEATS_PER_ROW - 1))) begin
      row_low_q <= {rsp.data, row_low_q[BEAT_W*(BEATS_PER_ROW-1)-1:BEAT_W]};
    end
  end

  assign req_valid = req_valid_q;
  assign req.addr = addr_q + ((req_index_q == 1'b1) ? addr_t'(REQ_BYTES) : '0);
  assign req.beats = DMA_LEN_W'(REQ_BEATS);
  assign req.tag = DMA_TAG_W'(req_index_q);

  // Write a row on its third beat while no beat has failed
  assign bank_wr_en = take && (part_q == 2'(BEATS_PER_ROW - 1)) && !failed_q && !rsp.error;
  assign bank_wr_addr = row_q;
  assign bank_wr_data = {rsp.data, row_low_q};

  assign status.busy = (state_q != LOAD_IDLE);
  assign status.loaded = loaded_q;
  assign status.failed = failed_q && (state_q == LOAD_IDLE);
  assign status.ignored = ignored_q;

  assign rec_valid = rec_valid_q;

  always_comb begin
    rec_event           = '0;
    rec_event.code      = REC_BANK_ERROR;
    rec_event.all_users = 1'b1;
    rec_event.count     = 32'd1;
  end

`ifndef SYNTHESIS
  req_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ));

  rows_complete_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_beat && !failed_q && !rsp.error |-> 32'(row_q) == BANK_ROWS - 1);

  no_request_after_failure_a :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !failed_q);

  one_request_open_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_index_q |-> received_q == COUNT_W'(REQ_BEATS));

  no_record_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_beat && (failed_q || rsp.error) |-> !rec_valid_q);
`endif

endmodule
