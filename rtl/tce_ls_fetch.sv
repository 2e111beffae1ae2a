// Pilot value reader, one set of lanes at a time
module tce_ls_fetch
  import tce_pkg::*;
  import tce_ls_pkg::*;
#(
    parameter int unsigned REQ_DEPTH = 8,
    parameter int unsigned RSP_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic                   push_valid,
    output logic                   push_ready,
    input  ctx_t                   push_ctx,
    input  pidx_t                  push_pidx,
    input  logic  [PORT_LANES-1:0] push_mask,
    input  word_t [PORT_LANES-1:0] push_word,

    output logic    rd_valid,
    output ctx_t    rd_ctx,
    output pidx_t   rd_pidx,
    output word_t   rd_word,
    input  cplx16_t rd_data,

    output logic                     pop_valid,
    input  logic                     pop_ready,
    output cplx16_t [PORT_LANES-1:0] pop_data,
    output logic                     empty
);

  localparam int unsigned LANE_W = $clog2(PORT_LANES);

  typedef struct packed {
    ctx_t                   ctx;
    pidx_t                  pidx;
    logic [PORT_LANES-1:0]  mask;
    word_t [PORT_LANES-1:0] word;
  } fetch_req_t;

  typedef cplx16_t [PORT_LANES-1:0] value_set_t;

  fetch_req_t                           push_req;
  fetch_req_t                           head;
  logic                                 head_valid;
  logic                                 head_pop;
  logic       [$clog2(REQ_DEPTH+1)-1:0] req_count;
  logic       [$clog2(RSP_DEPTH+1)-1:0] rsp_count;
  logic       [         PORT_LANES-1:0] left_q;
  logic                                 started_q;
  logic       [         PORT_LANES-1:0] left;
  logic       [             LANE_W-1:0] lane;
  logic                                 room;
  logic                                 issue;
  logic                                 final_read;

  assign push_req.ctx  = push_ctx;
  assign push_req.pidx = push_pidx;
  assign push_req.mask = push_mask;
  assign push_req.word = push_word;

  tce_fifo #(
      .T    (fetch_req_t),
      .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_req),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (req_count)
  );

  // Pick the lowest lane still to read
  assign left = started_q ? left_q : head.mask;

  always_comb begin
    lane = '0;
    for (int index = PORT_LANES - 1; index >= 0; index--) begin
      if (left[index]) begin
        lane = LANE_W'(index);
      end
    end
  end

  logic rsp_valid_q;
  logic rsp_final_q;
  logic [LANE_W-1:0] rsp_lane_q;

  assign room       = 32'(rsp_count) + 32'(rsp_final_q) < RSP_DEPTH;
  assign issue      = head_valid && room && (left != '0);
  assign final_read = issue && ((left & ~(PORT_LANES'(1) << lane)) == '0);
  assign head_pop   = final_read;

  assign rd_valid   = issue;
  assign rd_ctx     = head.ctx;
  assign rd_pidx    = head.pidx;
  assign rd_word    = head.word[lane];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q      <= '0;
      started_q   <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_final_q <= 1'b0;
      rsp_lane_q  <= '0;
    end else begin
      if (final_read) begin
        started_q <= 1'b0;
      end else if (issue) begin
        started_q <= 1'b1;
        left_q    <= left & ~(PORT_LANES'(1) << lane);
      end
      rsp_valid_q <= issue;
      rsp_final_q <= final_read;
      rsp_lane_q  <= lane;
    end
  end

  // Assemble the set from the read data
  value_set_t assembly_q;
  value_set_t assembled;

  always_comb begin
    assembled = assembly_q;
    assembled[rsp_lane_q] = rd_data;
  end

  always_ff @(posedge clk) begin
    if (rsp_valid_q) begin
      assembly_q <= rsp_final_q ? '0 : assembled;
    end
  end

  logic rsp_push_ready;

  tce_fifo #(
      .T    (value_set_t),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (rsp_valid_q && rsp_final_q),
      .in_ready (rsp_push_ready),
      .in_data  (assembled),
      .out_valid(pop_valid),
      .out_ready(pop_ready),
      .out_data (pop_data),
      .count    (rsp_count)
  );

  assign empty = (req_count == '0) && (rsp_count == '0) && !rsp_valid_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  set_not_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_mask != '0);

  response_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid_q && rsp_final_q |-> rsp_push_ready);
`endif

endmodule
