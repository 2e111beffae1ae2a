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

  // Clear a context for every job, set a segment when its sums are written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q  <= '0;
      epoch_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        epoch_q[c] <= ctx_cfg[c].epoch;
        for (int s = 0; s < NUM_SEG; s++) begin
          if (ctx_flush[c] || !ctx_cfg[c].valid || (epoch_q[c] != ctx_cfg[c].epoch)) begin
            seen_q[c][s] <= 1'b0;
          end else if (set && (set_ctx == ctx_t'(c)) && (set_seg == seg_t'(s))) begin
            seen_q[c][s] <= 1'b1;
          end
        end
      end
    end
  end

  // Read port
  assign seen = seen_q[rd_ctx][rd_seg];

endmodule
