// Equalizer context bookkeeping
module tce_eq_ctx
  import tce_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // Only the valid flag and the epoch of a context are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_cfg_t [NUM_CTX-1:0] ctx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [NUM_CTX-1:0] ctx_flush,
    input  logic                   symq_push,
    input  ctx_t                   symq_ctx,
    input  logic                   end_done,
    input  ctx_t                   end_done_ctx,
    input  logic     [NUM_CTX-1:0] pack_busy,
    input  logic     [NUM_CTX-1:0] write_busy,
    input  logic     [NUM_CTX-1:0] flush_busy,
    output logic     [NUM_CTX-1:0] ctx_dead,
    output epoch_t   [NUM_CTX-1:0] ctx_epoch,
    output logic     [NUM_CTX-1:0] busy
);

  localparam int unsigned SYMCNT_W = 6;

  logic [NUM_CTX-1:0]               flushed_q;
  logic [NUM_CTX-1:0][SYMCNT_W-1:0] symcnt_q;

  // Mark a flushed context until it is released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_flush[c]) begin
          flushed_q[c] <= 1'b1;
        end else if (!ctx_cfg[c].valid) begin
          flushed_q[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_dead[c]  = !ctx_cfg[c].valid || flushed_q[c] || ctx_flush[c];
      ctx_epoch[c] = ctx_cfg[c].epoch;
    end
  end

  // Count each context's data symbols until their end markers are packed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symcnt_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (ctx_dead[c]) begin
          symcnt_q[c] <= '0;
        end else begin
          symcnt_q[c] <= symcnt_q[c]
              + SYMCNT_W'(symq_push && (symq_ctx == ctx_t'(c)))
              - SYMCNT_W'(end_done && (end_done_ctx == ctx_t'(c)));
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = (!ctx_dead[c] && ((symcnt_q[c] != '0) || pack_busy[c])) || write_busy[c]
          || flush_busy[c];
    end
  end

`ifndef SYNTHESIS
  // Assertions
  end_of_queued_symbol_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_done && !ctx_dead[end_done_ctx] |-> (symcnt_q[end_done_ctx] != '0));

  symbol_count_no_wrap_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    symq_push && !ctx_dead[symq_ctx] |-> (symcnt_q[symq_ctx] != '1));
`endif

endmodule
