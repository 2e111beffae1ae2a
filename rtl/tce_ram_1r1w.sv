// Two-port RAM wrapper, one read and one write
module tce_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    // A buffer of up to 4,096 bits is flops unless it asks for macros. Only
    // the synthesis view reads this.
    /* verilator lint_off UNUSEDPARAM */
    parameter bit          MACRO = (WIDTH * DEPTH > 4096)
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);


  // A read of the address written in the same cycle returns the old word in
  // every view.

`ifndef SYNTHESIS

  logic [WIDTH-1:0] mem[DEPTH];

  // Read data is defined only in the cycle after a read. Other cycles load X,
  // which becomes random data under --x-assign unique.
  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end else begin
      rd_data <= 'x;
    end
  end

  // Check invariants from the second evaluation on. Verilator evaluates the
  // properties once when the first reset falls, while the enables still come
  // from flops with random power-up values.
  logic armed_q;

  initial armed_q = 1'b0;

  always @(posedge clk) begin
    armed_q <= 1'b1;
  end

  wr_addr_in_range_a :
  assert property (@(posedge clk) armed_q && wr_en |-> 32'(wr_addr) < DEPTH);

  rd_addr_in_range_a :
  assert property (@(posedge clk) armed_q && rd_en |-> 32'(rd_addr) < DEPTH);

`else

  if (MACRO || (WIDTH * DEPTH > 4096)) begin : g_macro

    tce_ram_1r1w_macro #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macro (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );

  end else begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    // Write, and read the old word
    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

  end

`endif

endmodule
