// Open stream count
module tce_finterp_open
  import tce_pkg::*;
  import tce_finterp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_CTX-1:0] ctx_flush,

    input logic step,
    input ctx_t ctx,
    input logic first,
    input logic last,

    output logic [NUM_CTX-1:0] open
);

  logic [NUM_CTX-1:0][OPEN_W-1:0] open_q;

  // Count the streams that have their first position and not their last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      for (int index = 0; index < NUM_CTX; index++) begin
        if (ctx_flush[index]) begin
          open_q[index] <= '0;
        end else if (step && (ctx == ctx_t'(index))) begin
          if (first && !last) begin
            open_q[index] <= open_q[index] + OPEN_W'(1);
          end else if (!first && last) begin
            open_q[index] <= open_q[index] - OPEN_W'(1);
          end
        end
      end
    end
  end

  always_comb begin
    for (int index = 0; index < NUM_CTX; index++) begin
      open[index] = open_q[index] != '0;
    end
  end

`ifndef SYNTHESIS
  open_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && !ctx_flush[ctx] && !first && last |-> open_q[ctx] != '0);
`endif

endmodule
