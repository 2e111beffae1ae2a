// User geometry table
module tce_ls_users
  import tce_pkg::*;
  import tce_ls_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // Only the allocation, comb, code and store fields of the users are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_cfg_t [NUM_CTX-1:0] ctx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output ctx_geo_t [NUM_CTX-1:0] geo
);

  function automatic sc_t alloc_base(prb_t prb);
    return sc_t'({prb, 3'b000}) + sc_t'({prb, 2'b00});
  endfunction

  // The context entries are static while a context is in use, so the derived
  // values are simply registered every cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geo <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        for (int user = 0; user < MAX_USERS; user++) begin
          geo[ctx][user].inside_ok <= ctx_cfg[ctx].valid && ctx_cfg[ctx].users[user].valid
              && (ctx_cfg[ctx].users[user].reject == REJ_NONE);
          geo[ctx][user].first_sc <= alloc_base(ctx_cfg[ctx].users[user].prb_start);
          geo[ctx][user].end_sc <= alloc_base(
              ctx_cfg[ctx].users[user].prb_start
          ) + alloc_base(
              ctx_cfg[ctx].users[user].prb_count
          );
          geo[ctx][user].first_pilot <= alloc_base(
              ctx_cfg[ctx].users[user].prb_start
          ) + ((sc_t'(ctx_cfg[ctx].users[user].comb_offset) - alloc_base(
              ctx_cfg[ctx].users[user].prb_start
          )) & (sc_t'(comb_factor(
              ctx_cfg[ctx].users[user].comb
          )) - sc_t'(1)));
          geo[ctx][user].comb_mask <= sc_t'(comb_factor(ctx_cfg[ctx].users[user].comb)) - sc_t'(1);
          geo[ctx][user].comb_log2 <= comb_log2(ctx_cfg[ctx].users[user].comb);
          geo[ctx][user].offset <= ctx_cfg[ctx].users[user].comb_offset;
          geo[ctx][user].count <= ctx_cfg[ctx].users[user].pilot_count;
          geo[ctx][user].last_block <=
              SC_W'((ctx_cfg[ctx].users[user].pilot_count - COUNT_W'(1)) >> 2);
          geo[ctx][user].multi <= ctx_cfg[ctx].users[user].group_multi;
          geo[ctx][user].layers <= ctx_cfg[ctx].users[user].layers;
          for (int port = 0; port < MAX_PORTS; port++) begin
            geo[ctx][user].shift[port] <= ctx_cfg[ctx].users[user].cshift[port][2:0]
                + {ctx_cfg[ctx].users[user].cover_code[port], 2'b00};
          end
          geo[ctx][user].base <= word_t'(ctx_cfg[ctx].users[user].pilot_base);
        end
      end
    end
  end

endmodule
