// Equalizer output queue
module tce_eq_outq #(
    parameter type         T      = logic [7:0],
    parameter int unsigned DEPTH  = 8,
    parameter int unsigned WRITES = 4
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic [$clog2(WRITES+1)-1:0] in_count,
    input  T     [          WRITES-1:0] in_data,
    output logic [ $clog2(DEPTH+1)-1:0] free,
    output logic                        out_valid,
    input  logic                        out_ready,
    output T                            out_data,
    output logic [ $clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned IN_W = $clog2(WRITES + 1);

  typedef logic [ADDR_W-1:0] addr_t;

  T                    mem_q    [DEPTH];
  logic  [COUNT_W-1:0] count_q;
  addr_t               wr_ptr_q;
  addr_t               rd_ptr_q;
  logic                live_q;
  logic                push;
  logic                pop;

  // Accept nothing until one cycle after reset
  assign free      = live_q ? COUNT_W'(DEPTH) - count_q : '0;
  assign push      = in_valid && (in_count != '0);
  assign pop       = out_valid && out_ready;
  assign out_valid = (count_q != '0);
  assign out_data  = mem_q[rd_ptr_q];
  assign count     = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Count entries and advance the pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      count_q <= count_q + (push ? COUNT_W'(in_count) : '0) - COUNT_W'(pop);
      if (push) begin
        wr_ptr_q <= wr_ptr_q + addr_t'(in_count);
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + addr_t'(1);
      end
    end
  end

  // Write up to WRITES entries from the write pointer on, which wraps because
  // DEPTH is a power of two
  always_ff @(posedge clk) begin
    for (int m = 0; m < WRITES; m++) begin
      if (push && (IN_W'(m) < in_count)) begin
        mem_q[addr_t'(wr_ptr_q+addr_t'(m))] <= in_data[m];
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  write_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && (in_count != '0) |-> COUNT_W'(in_count) <= free);

  count_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= DEPTH);

  out_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
`endif

endmodule
