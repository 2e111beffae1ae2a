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
    output ctx_geo_t [NUM_CTX-1:0] geo,
    output sc_t      [NUM_CTX-1:0] last_sc,
    output logic     [NUM_CTX-1:0] any_user
);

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

  // Highest subcarrier of any accepted user, as a registered tree of groups of
  // four because a chain of sixteen compares does not fit a cycle
  localparam int unsigned GROUPS = MAX_USERS / 4;

  sc_t  [NUM_CTX-1:0][GROUPS-1:0] group_last_q;
  logic [NUM_CTX-1:0][GROUPS-1:0] group_any_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_last_q <= '0;
      group_any_q  <= '0;
      last_sc      <= '0;
      any_user     <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        sc_t  best;
        logic any;
        for (int group = 0; group < GROUPS; group++) begin
          best = '0;
          any  = 1'b0;
          for (int member = 0; member < 4; member++) begin
            if (geo[ctx][4*group+member].inside_ok) begin
              any = 1'b1;
              if (geo[ctx][4*group+member].end_sc - sc_t'(1) > best) begin
                best = geo[ctx][4*group+member].end_sc - sc_t'(1);
              end
            end
          end
          group_last_q[ctx][group] <= best;
          group_any_q[ctx][group]  <= any;
        end
        best = '0;
        for (int group = 0; group < GROUPS; group++) begin
          if (group_any_q[ctx][group] && (group_last_q[ctx][group] > best)) begin
            best = group_last_q[ctx][group];
          end
        end
        last_sc[ctx]  <= best;
        any_user[ctx] <= |group_any_q[ctx];
      end
    end
  end

endmodule
