// Segments with slot sums
module tce_stats_seen
  import tce_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  ctx_cfg_t [NUM_CTX-1:0] ctx_cfg,
    input  logic     [NUM_CTX-1:0] ctx_flush,
    input  ctx_t                   rd_ctx,
    input  seg_t                   rd_seg,
    output logic                   seen,
    input  logic                   set,
    input  ctx_t                   set_ctx,
    input  seg_t                   set_seg
);

  localparam int unsigned NUM_SEG = 1 << SEG_W;

  logic   [NUM_CTX-1:0][NUM_SEG-1:0] seen_q;
  epoch_t [NUM_CTX-1:0]              epoch_q;
  logic   [NUM_CTX-1:0]              clear;
  logic                              set_q;
  ctx_t                              set_ctx_q;
  seg_t                              set_seg_q;

  // Clear a context for every job
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      clear[c] = ctx_flush[c] || !ctx_cfg[c].valid || (epoch_q[c] != ctx_cfg[c].epoch);
    end
  end

  // Register the set, so that the segment decode starts at a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_q <= 1'b0;
    end else begin
      set_q <= set && !clear[set_ctx];
    end
  end

  always_ff @(posedge clk) begin
    set_ctx_q <= set_ctx;
    set_seg_q <= set_seg;
  end

  // Set a segment when its sums are written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q  <= '0;
      epoch_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        epoch_q[c] <= ctx_cfg[c].epoch;
        for (int s = 0; s < NUM_SEG; s++) begin
          if (clear[c]) begin
            seen_q[c][s] <= 1'b0;
          end else if (set_q && (set_ctx_q == ctx_t'(c)) && (set_seg_q == seg_t'(s))) begin
            seen_q[c][s] <= 1'b1;
          end
        end
      end
    end
  end

  // Read port, with a set still in flight
  assign seen = seen_q[rd_ctx][rd_seg] || (set_q && (set_ctx_q == rd_ctx) && (set_seg_q == rd_seg));

endmodule
