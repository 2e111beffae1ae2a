// Record job queue with several push ports
module tce_ingress_jobq #(
    parameter type         T     = logic [7:0],
    parameter int unsigned DEPTH = 32,
    parameter int unsigned PUSH  = 3
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic [           PUSH-1:0] push_valid,
    input  T     [           PUSH-1:0] push_data,
    output logic [$clog2(DEPTH+1)-1:0] free,
    output logic                       lost,
    output logic                       out_valid,
    input  logic                       out_ready,
    output T                           out_data
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [COUNT_W-1:0]            count_q;
  logic [  PTR_W-1:0]            head_q;
  logic [  PTR_W-1:0]            tail_q;
  T                              mem_q   [DEPTH];
  logic [   PUSH-1:0]            accept;
  logic [   PUSH-1:0][PTR_W-1:0] slot;
  logic [COUNT_W-1:0]            pushed;
  logic                          pop;

  assign free = COUNT_W'(DEPTH) - count_q;
  assign out_valid = (count_q != '0);
  assign out_data = mem_q[head_q];
  assign pop = out_valid && out_ready;

  // Place each push behind the earlier ones while room lasts
  always_comb begin
    pushed = '0;
    lost   = 1'b0;
    for (int port = 0; port < PUSH; port++) begin
      slot[port]   = tail_q + PTR_W'(pushed);
      accept[port] = push_valid[port] && (pushed < free);
      if (accept[port]) begin
        pushed = pushed + COUNT_W'(1);
      end
      if (push_valid[port] && !accept[port]) begin
        lost = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      count_q <= count_q + pushed - COUNT_W'(pop);
      tail_q  <= tail_q + PTR_W'(pushed);
      if (pop) begin
        head_q <= head_q + PTR_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < PUSH; port++) begin
      if (accept[port]) begin
        mem_q[slot[port]] <= push_data[port];
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  depth_power_of_two_a :
  assert property (@(posedge clk) (DEPTH & (DEPTH - 1)) == 0);

  count_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= DEPTH);

  out_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
`endif

endmodule
