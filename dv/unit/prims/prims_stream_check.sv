// Stream primitive checker
module prims_stream_check #(
    parameter string       NAME    = "fifo",
    parameter bit          IS_SKID = 1'b0,
    parameter int unsigned WIDTH   = 16,
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned LATENCY = 1,
    parameter int unsigned CYCLES  = 20000
) (
    input  logic clk,
    input  logic rst_n,
    input  logic start,
    output logic done,
    output int   errors
);

  typedef logic [WIDTH-1:0] data_t;
  typedef struct {
    data_t  data;
    longint cycle;
  } entry_t;

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic                 flush;
  logic                 in_valid;
  logic                 in_ready;
  data_t                in_data;
  logic                 out_valid;
  logic                 out_ready;
  data_t                out_data;
  logic   [COUNT_W-1:0] count;

  entry_t               model     [$];
  longint               cycle;
  int                   pushes;
  int                   pops;
  int                   flushes;
  int                   resets;
  bit                   live;

  // Device under test
  if (IS_SKID) begin : g_skid
    tce_skid #(
        .T(data_t)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data)
    );
    assign count = COUNT_W'(model.size());
  end else begin : g_fifo
    tce_fifo #(
        .T    (data_t),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end

  task automatic report(string message);
    errors++;
    if (errors <= 10) $display("[%0t] %s: ERROR %s", $time, NAME, message);
  endtask

  // Check state after each edge
  task automatic check_after_edge();
    if (32'(count) != model.size()) begin
      report($sformatf("count %0d, expected %0d", count, model.size()));
    end
    if (out_valid && model.size() == 0) report("out_valid while empty");
    if (!out_valid && model.size() != 0 && cycle - model[0].cycle >= longint'(LATENCY)) begin
      report($sformatf("head not shown %0d cycles after its push", cycle - model[0].cycle));
    end
  endtask

  // Check the handshake before the edge and update the model
  task automatic check_before_edge();
    bit expect_ready;
    if (!rst_n) begin
      model.delete();
      if (in_ready) report("in_ready in reset");
      if (out_valid) report("out_valid in reset");
      return;
    end
    expect_ready = live && !flush && model.size() < DEPTH;
    if (in_ready !== expect_ready) begin
      report($sformatf(
             "in_ready %0b, expected %0b (live %0b, level %0d)",
             in_ready,
             expect_ready,
             live,
             model.size()
             ));
    end
    if (flush) begin
      if (out_valid) report("out_valid in a flush cycle");
      model.delete();
      flushes++;
      return;
    end
    if (out_valid && out_ready) begin
      if (model.size() == 0) begin
        report("pop while empty");
      end else begin
        if (out_data !== model[0].data) begin
          report($sformatf("out_data %h, expected %h", out_data, model[0].data));
        end
        void'(model.pop_front());
        pops++;
      end
    end
    if (in_valid && in_ready) begin
      model.push_back('{data: in_data, cycle: cycle});
      pushes++;
    end
  endtask

  // Drive random traffic in phases of different load
  initial begin
    int in_percent;
    int out_percent;
    int flush_permille;
    flush          = 1'b0;
    in_valid       = 1'b0;
    in_data        = '0;
    out_ready      = 1'b0;
    done           = 1'b0;
    errors         = 0;
    cycle          = 0;
    pushes         = 0;
    pops           = 0;
    flushes        = 0;
    resets         = 0;
    live           = 1'b0;
    in_percent     = 50;
    out_percent    = 50;
    flush_permille = 0;
    wait (start);
    live = rst_n;
    $display("[%0t] %s: start, depth %0d, width %0d", $time, NAME, DEPTH, WIDTH);
    for (int step = 0; step < CYCLES; step++) begin
      @(posedge clk);
      #1;
      cycle++;
      if (step % 250 == 0) begin
        in_percent = $urandom_range(0, 4) * 25;
        out_percent = $urandom_range(0, 4) * 25;
        flush_permille = IS_SKID ? 0 : $urandom_range(0, 1) * 10;
      end
      check_after_edge();

      // Drive inputs for this cycle
      in_valid  = !rst_n || ($urandom_range(0, 99) < in_percent);
      in_data   = data_t'({$urandom, $urandom, $urandom});
      out_ready = $urandom_range(0, 99) < out_percent;
      flush     = $urandom_range(0, 999) < flush_permille;

      // Sample late in the cycle, after any reset edge
      #6;
      check_before_edge();
      live = rst_n;
      if (!rst_n) resets++;
      if (step % 5000 == 4999) begin
        $display("[%0t] %s: %0d cycles, %0d pushes, %0d pops, %0d flush cycles", $time, NAME,
                 step + 1, pushes, pops, flushes);
      end
    end
    if (pushes < int'(CYCLES / 8) || pops < int'(CYCLES / 8)) begin
      report($sformatf("too little traffic, %0d pushes, %0d pops", pushes, pops));
    end
    $display("[%0t] %s: done, %0d pushes, %0d pops, %0d errors", $time, NAME, pushes, pops, errors);
    done = 1'b1;
  end

endmodule
