// Ingress ring slot bitmap
module tce_ingress_rslots
  import tce_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic   [         NUM_CTX-1:0] ctx_valid,
    input  logic   [         NUM_CTX-1:0] ctx_flush,
    input  logic   [        MAX_RING-1:0] release_ls,
    input  logic   [        MAX_RING-1:0] release_eq,
    input  logic   [CFG.ring_symbols-1:0] self_free,
    input  logic   [CFG.ring_symbols-1:0] alloc_hot,
    input  ctx_t                          alloc_ctx,
    output logic   [CFG.ring_symbols-1:0] free,
    output logic                          alloc_found,
    output rslot_t                        alloc_index,
    output logic                          last_free
);

  localparam int unsigned RING = CFG.ring_symbols;

  logic [   RING-1:0] free_q;
  ctx_t [   RING-1:0] owner_q;
  logic [NUM_CTX-1:0] ctx_valid_q;

  assign free = free_q;

  // One free ring slot left
  assign last_free = (free_q != '0) && ((free_q & (free_q - 1'b1)) == '0);

  // Lowest free ring slot
  always_comb begin
    alloc_found = 1'b0;
    alloc_index = '0;
    for (int slot = RING - 1; slot >= 0; slot--) begin
      if (free_q[slot]) begin
        alloc_found = 1'b1;
        alloc_index = rslot_t'(slot);
      end
    end
  end

  // Keep the bitmap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q      <= '1;
      owner_q     <= '0;
      ctx_valid_q <= '0;
    end else begin
      ctx_valid_q <= ctx_valid;
      for (int slot = 0; slot < RING; slot++) begin
        if (release_ls[slot] || release_eq[slot] || self_free[slot] || ctx_flush[owner_q[slot]] ||
            (ctx_valid_q[owner_q[slot]] && !ctx_valid[owner_q[slot]])) begin
          free_q[slot] <= 1'b1;
        end
        if (alloc_hot[slot]) begin
          free_q[slot]  <= 1'b0;
          owner_q[slot] <= alloc_ctx;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  alloc_from_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_hot & ~free_q) == '0);

  one_alloc_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(alloc_hot));
`endif

endmodule
