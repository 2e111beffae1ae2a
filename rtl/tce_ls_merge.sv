// Lane merge in RE then lane order
module tce_ls_merge
  import tce_ls_pkg::*;
#(
    parameter type         T     = logic [7:0],
    parameter int unsigned DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [PORT_LANES-1:0] in_mask,
    input T     [PORT_LANES-1:0] in_data,

    output logic out_valid,
    input  logic out_ready,
    output T     out_data,

    output logic [$clog2(DEPTH+1)-1:0] free,
    output logic                       empty
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned LANE_W = $clog2(PORT_LANES);

  typedef logic [PORT_LANES-1:0] mask_t;

  logic  [PORT_LANES-1:0]              lane_in_ready;
  logic  [PORT_LANES-1:0]              lane_out_valid;
  logic  [PORT_LANES-1:0]              lane_pop;
  T      [PORT_LANES-1:0]              lane_data;
  logic  [PORT_LANES-1:0][LEVEL_W-1:0] lane_count;
  logic                                order_in_ready;
  logic                                order_valid;
  logic                                order_pop;
  mask_t                               order_mask;
  logic  [   LEVEL_W-1:0]              order_count;
  mask_t                               done_q;
  mask_t                               left;
  logic  [    LANE_W-1:0]              lane;

  for (genvar index = 0; index < PORT_LANES; index++) begin : g_lane
    tce_fifo #(
        .T    (T),
        .DEPTH(DEPTH)
    ) u_lane_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (in_mask[index]),
        .in_ready (lane_in_ready[index]),
        .in_data  (in_data[index]),
        .out_valid(lane_out_valid[index]),
        .out_ready(lane_pop[index]),
        .out_data (lane_data[index]),
        .count    (lane_count[index])
    );
  end

  tce_fifo #(
      .T    (mask_t),
      .DEPTH(DEPTH)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (in_mask != '0),
      .in_ready (order_in_ready),
      .in_data  (in_mask),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_mask),
      .count    (order_count)
  );

  // Serve the lanes of the oldest RE in order
  assign left = order_mask & ~done_q;

  always_comb begin
    lane = '0;
    for (int index = PORT_LANES - 1; index >= 0; index--) begin
      if (left[index]) begin
        lane = LANE_W'(index);
      end
    end
  end

  assign out_valid = order_valid && lane_out_valid[lane];
  assign out_data  = lane_data[lane];
  assign lane_pop  = (out_valid && out_ready) ? (PORT_LANES'(1) << lane) : '0;
  assign order_pop = out_valid && out_ready && ((left & ~(PORT_LANES'(1) << lane)) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else if (order_pop) begin
      done_q <= '0;
    end else if (out_valid && out_ready) begin
      done_q <= done_q | (PORT_LANES'(1) << lane);
    end
  end

  // Room left in the fullest queue
  always_comb begin
    free = LEVEL_W'(DEPTH) - order_count;
    for (int index = 0; index < PORT_LANES; index++) begin
      if (LEVEL_W'(DEPTH) - lane_count[index] < free) begin
        free = LEVEL_W'(DEPTH) - lane_count[index];
      end
    end
  end

  assign empty = order_count == '0;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((in_mask & ~lane_in_ready) == '0) && ((in_mask == '0) || order_in_ready));

`endif

endmodule
