// RAM wrapper checker, behavioral and macro views side by side
module prims_ram_check #(
    parameter string       NAME    = "ram",
    parameter bit          IS_1R1W = 1'b0,
    parameter int unsigned WIDTH   = 40,
    parameter int unsigned DEPTH   = 300,
    parameter int unsigned CYCLES  = 20000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned VIEWS = 2;

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // Shared stimulus
  logic              wr_en;
  addr_t             wr_addr;
  word_t             wr_data;
  logic              rd_en;
  addr_t             rd_addr;
  word_t [VIEWS-1:0] rdata;

  word_t             model        [DEPTH];
  bit                known        [DEPTH];
  bit                expect_valid;
  word_t             expect_word;
  int                checked;
  int                collisions;

  // Views under test
  if (IS_1R1W) begin : g_1r1w
    tce_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_behavioral (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rdata[0])
    );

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
        .rd_data(rdata[1])
    );
  end else begin : g_sp
    logic  en;
    logic  we;
    addr_t addr;
    word_t wdata;

    // One port, writes first
    assign en = wr_en || rd_en;
    assign we = wr_en;
    assign addr = wr_en ? wr_addr : rd_addr;
    assign wdata = wr_data;

    tce_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_behavioral (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata[0])
    );

    tce_ram_sp_macro #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_macro (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata[1])
    );
  end

  task automatic report(string message);
    errors++;
    if (errors <= 10) $display("[%0t] %s: ERROR %s", $time, NAME, message);
  endtask

  // Draw an address, often from a small set to make repeats and collisions
  function automatic addr_t pick_addr();
    if ($urandom_range(0, 3) == 0) return addr_t'($urandom_range(0, 7));
    return addr_t'($urandom_range(0, DEPTH - 1));
  endfunction

  initial begin
    wr_en        = 1'b0;
    rd_en        = 1'b0;
    wr_addr      = '0;
    rd_addr      = '0;
    wr_data      = '0;
    done         = 1'b0;
    errors       = 0;
    checked      = 0;
    collisions   = 0;
    expect_valid = 1'b0;
    expect_word  = '0;
    foreach (known[index]) known[index] = 1'b0;
    wait (start);
    $display("[%0t] %s: start, %0d x %0d", $time, NAME, DEPTH, WIDTH);
    for (int step = 0; step < CYCLES; step++) begin
      @(posedge clk);
      #1;

      // Compare read data of the previous cycle
      if (expect_valid) begin
        for (int view = 0; view < VIEWS; view++) begin
          if (rdata[view] !== expect_word) begin
            report($sformatf("view %0d read %h, expected %h", view, rdata[view], expect_word));
          end
        end
        checked++;
      end

      // Drive one cycle of traffic
      wr_en = $urandom_range(0, 99) < 45;
      rd_en = $urandom_range(0, 99) < 55;
      wr_addr = pick_addr();
      rd_addr = pick_addr();
      wr_data = word_t'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
      if (!IS_1R1W && wr_en) rd_en = 1'b0;
      if (IS_1R1W && $urandom_range(0, 9) == 0) rd_addr = wr_addr;

      // A read returns the word before this cycle's write
      expect_valid = rd_en && known[rd_addr];
      expect_word  = model[rd_addr];
      if (IS_1R1W && wr_en && rd_en && wr_addr == rd_addr && known[rd_addr]) collisions++;
      if (wr_en) begin
        model[wr_addr] = wr_data;
        known[wr_addr] = 1'b1;
      end
      if (step % 5000 == 4999) begin
        $display("[%0t] %s: %0d cycles, %0d reads checked", $time, NAME, step + 1, checked);
      end
    end
    if (checked < int'(CYCLES / 5)) report($sformatf("only %0d reads checked", checked));
    if (IS_1R1W && collisions < 10) report($sformatf("only %0d collisions", collisions));
    $display("[%0t] %s: done, %0d reads checked, %0d collisions, %0d errors", $time, NAME, checked,
             collisions, errors);
    done = 1'b1;
  end

endmodule
