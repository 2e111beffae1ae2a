// Primitive testbench
module tb_prims;

  localparam int unsigned NUM_STREAM = 4;
  localparam int unsigned NUM_RAM = 7;
  localparam longint WATCHDOG_CYCLES = 400000;

  logic                    clk;
  logic                    rst_n;
  string                   test;
  int                      errors;
  longint                  cycles;

  logic   [NUM_STREAM-1:0] stream_start;
  logic   [NUM_STREAM-1:0] stream_done;
  int                      stream_errors[NUM_STREAM];
  logic   [   NUM_RAM-1:0] ram_start;
  logic   [   NUM_RAM-1:0] ram_done;
  int                      ram_errors   [   NUM_RAM];

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Stream primitives
  prims_stream_check #(
      .NAME   ("fifo 16x5 flops"),
      .WIDTH  (16),
      .DEPTH  (5),
      .LATENCY(1)
  ) u_fifo_flops (
      .clk   (clk),
      .rst_n (rst_n),
      .start (stream_start[0]),
      .done  (stream_done[0]),
      .errors(stream_errors[0])
  );

  prims_stream_check #(
      .NAME   ("fifo 8x1 flops"),
      .WIDTH  (8),
      .DEPTH  (1),
      .LATENCY(1)
  ) u_fifo_single (
      .clk   (clk),
      .rst_n (rst_n),
      .start (stream_start[1]),
      .done  (stream_done[1]),
      .errors(stream_errors[1])
  );

  prims_stream_check #(
      .NAME   ("fifo 72x100 ram"),
      .WIDTH  (72),
      .DEPTH  (100),
      .LATENCY(3)
  ) u_fifo_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .start (stream_start[2]),
      .done  (stream_done[2]),
      .errors(stream_errors[2])
  );

  prims_stream_check #(
      .NAME   ("skid 33"),
      .IS_SKID(1'b1),
      .WIDTH  (33),
      .DEPTH  (2),
      .LATENCY(1)
  ) u_skid (
      .clk   (clk),
      .rst_n (rst_n),
      .start (stream_start[3]),
      .done  (stream_done[3]),
      .errors(stream_errors[3])
  );

  // RAM wrappers
  prims_ram_check #(
      .NAME ("sp 300x40"),
      .WIDTH(40),
      .DEPTH(300)
  ) u_sp_300x40 (
      .clk   (clk),
      .start (ram_start[0]),
      .done  (ram_done[0]),
      .errors(ram_errors[0])
  );

  prims_ram_check #(
      .NAME ("sp 3000x100"),
      .WIDTH(100),
      .DEPTH(3000)
  ) u_sp_3000x100 (
      .clk   (clk),
      .start (ram_start[1]),
      .done  (ram_done[1]),
      .errors(ram_errors[1])
  );

  prims_ram_check #(
      .NAME ("sp 2048x39"),
      .WIDTH(39),
      .DEPTH(2048)
  ) u_sp_2048x39 (
      .clk   (clk),
      .start (ram_start[2]),
      .done  (ram_done[2]),
      .errors(ram_errors[2])
  );

  prims_ram_check #(
      .NAME ("sp 100x256"),
      .WIDTH(256),
      .DEPTH(100)
  ) u_sp_100x256 (
      .clk   (clk),
      .start (ram_start[3]),
      .done  (ram_done[3]),
      .errors(ram_errors[3])
  );

  prims_ram_check #(
      .NAME   ("1r1w 200x70"),
      .IS_1R1W(1'b1),
      .WIDTH  (70),
      .DEPTH  (200)
  ) u_1r1w_200x70 (
      .clk   (clk),
      .start (ram_start[4]),
      .done  (ram_done[4]),
      .errors(ram_errors[4])
  );

  prims_ram_check #(
      .NAME   ("1r1w 32x46"),
      .IS_1R1W(1'b1),
      .WIDTH  (46),
      .DEPTH  (32)
  ) u_1r1w_32x46 (
      .clk   (clk),
      .start (ram_start[5]),
      .done  (ram_done[5]),
      .errors(ram_errors[5])
  );

  prims_ram_check #(
      .NAME   ("1r1w 64x64"),
      .IS_1R1W(1'b1),
      .WIDTH  (64),
      .DEPTH  (64)
  ) u_1r1w_64x64 (
      .clk   (clk),
      .start (ram_start[6]),
      .done  (ram_done[6]),
      .errors(ram_errors[6])
  );

  // SECDED pair
  logic [31:0] secded_data;
  logic [38:0] secded_code;
  logic [38:0] secded_error;
  logic [31:0] secded_out;
  logic        secded_corrected;
  logic        secded_uncorrectable;

  tce_secded_enc u_secded_enc (
      .data(secded_data),
      .code(secded_code)
  );

  tce_secded_dec u_secded_dec (
      .code         (secded_code ^ secded_error),
      .data         (secded_out),
      .corrected    (secded_corrected),
      .uncorrectable(secded_uncorrectable)
  );

  // Reset synchronizer
  logic sync_rst_n;
  logic sync_out_n;

  tce_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (sync_rst_n),
      .rst_sync_n(sync_out_n)
  );

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("[%0t] ERROR %s", $time, message);
  endtask

  // Columns of the parity-check matrix, from their definition: the 7-bit
  // values of weight three in ascending order, less 0x07, 0x38 and 0x43.
  function automatic logic [6:0] model_column(int bit_index);
    int found = 0;
    for (int value = 0; value < 128; value++) begin
      if ($countones(value) == 3 && value != 'h07 && value != 'h38 && value != 'h43) begin
        if (found == bit_index) return 7'(value);
        found++;
      end
    end
    return '0;
  endfunction

  function automatic logic [38:0] model_encode(logic [31:0] data);
    logic [6:0] check = '0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (data[bit_index]) check ^= model_column(bit_index);
    end
    return {check, data};
  endfunction

  task automatic check_decode(logic [31:0] data, logic [38:0] error, int flips);
    secded_data  = data;
    secded_error = error;
    #1;
    if (secded_code !== model_encode(data)) begin
      fail($sformatf("encode %h gave %h, expected %h", data, secded_code, model_encode(data)));
    end
    case (flips)
      0: begin
        if (secded_out !== data || secded_corrected || secded_uncorrectable) begin
          fail($sformatf(
               "clean word %h decoded as %h c%0b u%0b",
               data,
               secded_out,
               secded_corrected,
               secded_uncorrectable
               ));
        end
      end
      1: begin
        if (secded_out !== data || !secded_corrected || secded_uncorrectable) begin
          fail($sformatf(
               "single error %h on %h decoded as %h c%0b u%0b",
               error,
               data,
               secded_out,
               secded_corrected,
               secded_uncorrectable
               ));
        end
      end
      default: begin
        if (secded_corrected || !secded_uncorrectable) begin
          fail($sformatf(
               "double error %h on %h gave c%0b u%0b",
               error,
               data,
               secded_corrected,
               secded_uncorrectable
               ));
        end
      end
    endcase
  endtask

  // Every single and double error on each word
  task automatic run_secded();
    int words = 0;
    int cases = 0;
    logic [31:0] data;
    for (int word = 0; word < 300; word++) begin
      case (word)
        0: data = '0;
        1: data = '1;
        2: data = 32'hAAAA_AAAA;
        3: data = 32'h5555_5555;
        default: data = $urandom;
      endcase
      check_decode(data, '0, 0);
      for (int first = 0; first < 39; first++) begin
        check_decode(data, 39'(1) << first, 1);
        for (int second = first + 1; second < 39; second++) begin
          check_decode(data, (39'(1) << first) | (39'(1) << second), 2);
          cases++;
        end
        cases++;
      end
      words++;
      if (words % 100 == 0)
        $display("[%0t] secded: %0d words, %0d error cases", $time, words, cases);
    end
  endtask

  // Reset synchronizer: immediate assertion, release on the second edge
  task automatic run_reset_sync();
    sync_rst_n = 1'b1;
    repeat (4) @(posedge clk);
    for (int trial = 0; trial < 200; trial++) begin
      int edges;
      repeat ($urandom_range(1, 9)) #1;
      sync_rst_n = 1'b0;
      #0.1;
      if (sync_out_n !== 1'b0) fail("rst_sync_n not asserted with rst_n");
      repeat ($urandom_range(1, 4)) @(posedge clk);
      repeat ($urandom_range(1, 9)) #1;
      sync_rst_n = 1'b1;
      edges = 0;
      while (sync_out_n !== 1'b1 && edges < 5) begin
        @(posedge clk);
        #0.1;
        edges++;
      end
      if (edges != 2) fail($sformatf("rst_sync_n released after %0d edges", edges));
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end
    $display("[%0t] reset_sync: 200 assert and release trials", $time);
  endtask

  // Reset under traffic, released between edges
  task automatic reset_pulses(int count);
    for (int pulse = 0; pulse < count; pulse++) begin
      repeat ($urandom_range(500, 3000)) @(posedge clk);
      #3;
      rst_n = 1'b0;
      repeat ($urandom_range(1, 3)) @(posedge clk);
      #3;
      rst_n = 1'b1;
    end
  endtask

  task automatic finish();
    foreach (stream_errors[index]) errors += stream_errors[index];
    foreach (ram_errors[index]) errors += ram_errors[index];
    if (errors == 0) $display("PASS prims_%s", test);
    else $display("FAIL prims_%s (%0d errors)", test, errors);
    $finish;
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL prims_%s (watchdog after %0d cycles)", test, cycles);
      $finish;
    end
  end

  initial begin
    errors       = 0;
    cycles       = 0;
    rst_n        = 1'b0;
    sync_rst_n   = 1'b0;
    stream_start = '0;
    ram_start    = '0;
    secded_data  = '0;
    secded_error = '0;
    if (!$value$plusargs("test=%s", test)) test = "all";
    $display("[%0t] tb_prims: test %s", $time, test);
    repeat (3) @(posedge clk);
    #3;
    rst_n = 1'b1;

    if (test == "fifo" || test == "all") begin
      stream_start[2:0] = '1;
      reset_pulses(5);
      wait (&stream_done[2:0]);
    end
    if (test == "skid" || test == "all") begin
      stream_start[3] = 1'b1;
      reset_pulses(5);
      wait (stream_done[3]);
    end
    if (test == "ram" || test == "all") begin
      ram_start = '1;
      wait (&ram_done);
    end
    if (test == "secded" || test == "all") run_secded();
    if (test == "reset" || test == "all") run_reset_sync();
    if (!(test inside {"fifo", "skid", "ram", "secded", "reset", "all"}))
      fail({"unknown test ", test});
    finish();
  end

endmodule
