// Context flush generations
module tce_flush_generation
  import tce_pkg::*;
#(
    parameter int unsigned WIDTH = 2
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [NUM_CTX-1:0]            flush,
    output logic [NUM_CTX-1:0][WIDTH-1:0] generation
);

  // Step a context's generation at each flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (flush[ctx]) begin
          generation[ctx] <= generation[ctx] + WIDTH'(1);
        end
      end
    end
  end

endmodule
