// Synchronous FIFO
module tce_fifo #(
    parameter type         T     = logic [7:0],
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  T                           in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output T                           out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned WIDTH = $bits(T);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned MAX_FLOP_BITS = 4096;
  localparam bit USE_RAM = (DEPTH > 1) && ((WIDTH * DEPTH) > MAX_FLOP_BITS);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_q;
  logic [ ADDR_W-1:0] wr_ptr_q;
  logic [ ADDR_W-1:0] rd_ptr_q;
  logic               rd_advance;
  logic               live_q;

  // Accept nothing in reset or in a flush cycle
  assign in_ready = live_q && !flush && (count_q != FULL_COUNT);
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign count = count_q;

  // Open the input one cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Count entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (flush) begin
      count_q <= '0;
    end else if (push && !pop) begin
      count_q <= count_q + COUNT_W'(1);
    end else if (pop && !push) begin
      count_q <= count_q - COUNT_W'(1);
    end
  end

  // Advance the pointers
  logic [ADDR_W-1:0] wr_ptr_next;
  logic [ADDR_W-1:0] rd_ptr_next;

  always_comb begin
    wr_ptr_next = wr_ptr_q;
    rd_ptr_next = rd_ptr_q;
    if (flush) begin
      wr_ptr_next = '0;
      rd_ptr_next = '0;
    end else begin
      if (push) begin
        wr_ptr_next = (wr_ptr_q == LAST_ADDR) ? '0 : wr_ptr_q + ADDR_W'(1);
      end
      if (rd_advance) begin
        rd_ptr_next = (rd_ptr_q == LAST_ADDR) ? '0 : rd_ptr_q + ADDR_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_next;
      rd_ptr_q <= rd_ptr_next;
    end
  end

  if (!USE_RAM) begin : g_flops

    T mem_q[DEPTH];

    assign out_valid  = !flush && (count_q != '0);
    assign out_data   = mem_q[rd_ptr_q];
    assign rd_advance = pop;

    // Write entry
    always_ff @(posedge clk) begin
      if (push) begin
        mem_q[wr_ptr_q] <= in_data;
      end
    end

  end else begin : g_ram

    // The RAM has one cycle of read latency, so a two-entry output stage is
    // kept full ahead of the consumer to sustain one pop a cycle.
    localparam int unsigned STAGE_DEPTH = 2;

    logic [    COUNT_W-1:0]            ram_count_q;
    logic [            1:0]            stage_count_q;
    logic                              rd_pending_q;
    logic [            1:0]            stage_claimed;
    logic                              rd_en;
    logic [      WIDTH-1:0]            rd_data;

    // Keep the stage packed. Yosys infers a memory from an unpacked stage, and
    // a stage of a wide type then fails the 4,096-bit memory check.
    logic [STAGE_DEPTH-1:0][WIDTH-1:0] stage_q;

    assign out_valid = !flush && (stage_count_q != '0);
    assign out_data = T'(stage_q[0]);

    // Prefetch into the output stage
    assign stage_claimed = stage_count_q + 2'(rd_pending_q) - 2'(pop);
    assign rd_en = !flush && (ram_count_q != '0) && (stage_claimed < 2'(STAGE_DEPTH));
    assign rd_advance = rd_en;

    // Drive the RAM addresses from copies of the pointers without reset. An
    // ASAP7 flop with asynchronous reset has only an inverted output, and the
    // inverter behind it could not drive the address pins of every tile in
    // time. The copies are loaded in the first cycle after reset, before the
    // first push or read.
    logic [ADDR_W-1:0] wr_addr_q;
    logic [ADDR_W-1:0] rd_addr_q;

    always_ff @(posedge clk) begin
      wr_addr_q <= wr_ptr_next;
      rd_addr_q <= rd_ptr_next;
    end

    tce_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (push),
        .wr_addr(wr_addr_q),
        .wr_data(in_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr_q),
        .rd_data(rd_data)
    );

    // Track RAM and stage occupancy
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ram_count_q   <= '0;
        stage_count_q <= '0;
        rd_pending_q  <= 1'b0;
      end else if (flush) begin
        ram_count_q   <= '0;
        stage_count_q <= '0;
        rd_pending_q  <= 1'b0;
      end else begin
        ram_count_q   <= ram_count_q + COUNT_W'(push) - COUNT_W'(rd_en);
        stage_count_q <= stage_count_q + 2'(rd_pending_q) - 2'(pop);
        rd_pending_q  <= rd_en;
      end
    end

    // Shift the stage and land read data behind the remaining entries
    always_ff @(posedge clk) begin
      if (pop) begin
        stage_q[0] <= stage_q[1];
      end
      if (rd_pending_q) begin
        if (stage_count_q - 2'(pop) == 2'd0) begin
          stage_q[0] <= rd_data;
        end else begin
          stage_q[1] <= rd_data;
        end
      end
    end

`ifndef SYNTHESIS
    stage_bounded_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (stage_count_q + 2'(rd_pending_q)) <= 2'(STAGE_DEPTH));

    count_sum_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      count_q == ram_count_q + COUNT_W'(stage_count_q) + COUNT_W'(rd_pending_q));

    addr_copies_a :
    assert property (@(posedge clk) disable iff (!rst_n)
      (push |-> wr_addr_q == wr_ptr_q) and (rd_en |-> rd_addr_q == rd_ptr_q));
`endif

  end

`ifndef SYNTHESIS
  // Check invariants
  if ((2 ** COUNT_W) - 1 > DEPTH) begin : g_count_check
    count_bounded_a :
    assert property (@(posedge clk) disable iff (!rst_n) count_q <= FULL_COUNT);
  end

  no_push_when_full_a :
  assert property (@(posedge clk) disable iff (!rst_n) (count_q == FULL_COUNT) |-> !in_ready);

  no_pop_when_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n) (count_q == '0) |-> !out_valid);

  flush_empties_a :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> (count_q == '0));

  out_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> flush || (out_valid && $stable(
      out_data
  )));
`endif

endmodule
