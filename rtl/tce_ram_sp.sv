// Single-port RAM wrapper
module tce_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);


`ifndef SYNTHESIS

  logic [WIDTH-1:0] mem[DEPTH];

  // Read data is defined only in the cycle after a read. Other cycles load X,
  // which becomes random data under --x-assign unique, to expose consumers
  // that sample late or during writes.
  always_ff @(posedge clk) begin
    if (en && we) begin
      mem[addr] <= wdata;
    end
    if (en && !we) begin
      rdata <= mem[addr];
    end else begin
      rdata <= 'x;
    end
  end

  // Check invariants from the second evaluation on. Verilator evaluates the
  // property once when the first reset falls, while the enable still comes
  // from flops with random power-up values.
  logic armed_q;

  initial armed_q = 1'b0;

  always @(posedge clk) begin
    armed_q <= 1'b1;
  end

  addr_in_range_a :
  assert property (@(posedge clk) armed_q && en |-> 32'(addr) < DEPTH);

`else

  localparam int unsigned MAX_FLOP_BITS = 4096;

  if (WIDTH * DEPTH > MAX_FLOP_BITS) begin : g_macro

    tce_ram_sp_macro #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macro (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

  end else begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    // Write or read
    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end

  end

`endif

endmodule
