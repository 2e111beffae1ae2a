// Behavioral DFT engine for the DFT smoothing testbench
module tce_dft
  import tce_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter tce_cfg_t CFG = TCE_CFG,
    /* verilator lint_on UNUSEDPARAM */
    parameter type in_t = dft_in_t,
    parameter type out_t = dft_out_t
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  in_t  in_beat,
    output logic out_valid,
    input  logic out_ready,
    output out_t out_beat,
    output logic busy
);

  // Model latency from the last input beat to the first output beat
  localparam int LATENCY = 24;

  typedef struct {
    out_t beat;
    longint unsigned due;
  } pending_t;

  real                             in_re      [$];
  real                             in_im      [$];
  logic                            inverse_q;
  int                              points_q;
  logic            [DFT_TAG_W-1:0] tag_q;
  pending_t                        queue      [$];
  longint unsigned                 cycle;
  int                              stall_seed;

  initial begin
    if (!$value$plusargs("engine_stall=%d", stall_seed)) begin
      stall_seed = 0;
    end
  end

  assign in_ready = rst_n && (queue.size() < 4096);
  assign busy = (queue.size() != 0) || (in_re.size() != 0);

  // Transform one block and queue its output beats
  task automatic transform();
    int n = points_q;
    real out_re[] = new[n];
    real out_im[] = new[n];
    real peak = 0.0;
    int exponent = 0;
    real sign = inverse_q ? 1.0 : -1.0;
    real twiddle_re[] = new[n];
    real twiddle_im[] = new[n];
    for (int k = 0; k < n; k++) begin
      twiddle_re[k] = $cos(2.0 * 3.14159265358979323846 * k / n);
      twiddle_im[k] = sign * $sin(2.0 * 3.14159265358979323846 * k / n);
    end
    for (int k = 0; k < n; k++) begin
      real sum_re = 0.0;
      real sum_im = 0.0;
      for (int m = 0; m < n; m++) begin
        if (in_re[m] != 0.0 || in_im[m] != 0.0) begin
          int w = int'((longint'(m) * longint'(k)) % longint'(n));
          sum_re += in_re[m] * twiddle_re[w] - in_im[m] * twiddle_im[w];
          sum_im += in_re[m] * twiddle_im[w] + in_im[m] * twiddle_re[w];
        end
      end
      out_re[k] = sum_re;
      out_im[k] = sum_im;
      if (sum_re > peak) peak = sum_re;
      if (-sum_re > peak) peak = -sum_re;
      if (sum_im > peak) peak = sum_im;
      if (-sum_im > peak) peak = -sum_im;
    end
    while (peak / (2.0 ** exponent) >= 32767.0) exponent++;
    for (int b = 0; b < n / DFT_LANES; b++) begin
      pending_t item;
      item.beat = '0;
      item.beat.tag = tag_q;
      item.beat.first = (b == 0);
      item.beat.last = (b == n / DFT_LANES - 1);
      item.beat.exp = bfp_exp_t'(exponent);
      for (int j = 0; j < DFT_LANES; j++) begin
        item.beat.x[j].re = 16'($rtoi(out_re[DFT_LANES*b+j] / (2.0 ** exponent) +
                                      (out_re[DFT_LANES*b+j] >= 0 ? 0.5 : -0.5)));
        item.beat.x[j].im = 16'($rtoi(out_im[DFT_LANES*b+j] / (2.0 ** exponent) +
                                      (out_im[DFT_LANES*b+j] >= 0 ? 0.5 : -0.5)));
      end
      item.due = cycle + longint'(n) / longint'(DFT_LANES) + longint'(LATENCY);
      queue.push_back(item);
    end
  endtask

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_re.delete();
      in_im.delete();
      queue.delete();
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (in_valid && in_ready) begin
        if (in_beat.first) begin
          in_re.delete();
          in_im.delete();
          inverse_q = in_beat.inverse;
          points_q  = int'(in_beat.points);
          tag_q     = in_beat.tag;
        end
        for (int j = 0; j < DFT_LANES; j++) begin
          in_re.push_back(real'(in_beat.x[j].re));
          in_im.push_back(real'(in_beat.x[j].im));
        end
        if (in_beat.last) begin
          if (in_re.size() != points_q) begin
            $display("FAIL engine model: %0d points for a %0d-point transform", in_re.size(),
                     points_q);
          end
          transform();
          in_re.delete();
          in_im.delete();
        end
      end
      if (out_valid && out_ready) begin
        void'(queue.pop_front());
      end
    end
  end

  assign out_valid = rst_n && (queue.size() != 0) && (queue[0].due <= cycle)
      && ((stall_seed == 0) || ((cycle * 7 + longint'(stall_seed)) % 5 != 0));
  assign out_beat = (queue.size() != 0) ? queue[0].beat : '0;

endmodule
