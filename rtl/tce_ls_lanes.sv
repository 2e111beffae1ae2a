// Pilot RE lane decode
module tce_ls_lanes
  import tce_pkg::*;
  import tce_ls_pkg::*;
(
    // Only the allocation, comb and code fields of the users are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_cfg_t                  cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [ MAX_USERS-1:0] take_part,
    input  sc_t                       sc,
    output lane_t    [PORT_LANES-1:0] lanes,
    output logic                      allocated
);

  localparam int unsigned LANE_COUNT_W = 4;

  // Only the allocation, comb and code fields of the users are read, through
  // whole-entry copies
  /* verilator lint_off UNUSEDSIGNAL */

  logic [MAX_USERS-1:0]                   user_hit;
  logic [MAX_USERS-1:0]                   user_inside;
  logic [MAX_USERS-1:0][        SC_W-1:0] user_k;
  logic [MAX_USERS-1:0][LANE_COUNT_W-1:0] lane_base;

  function automatic sc_t alloc_base(prb_t prb);
    return sc_t'({prb, 3'b000}) + sc_t'({prb, 2'b00});
  endfunction

  // Pilot RE test per user
  always_comb begin
    for (int user = 0; user < MAX_USERS; user++) begin
      user_cfg_t       entry;
      sc_t             first_sc;
      sc_t             end_sc;
      sc_t             first_pilot;
      sc_t             comb_mask;
      logic      [2:0] comb_log2_value;
      entry = cfg.users[user];
      comb_log2_value = comb_log2(entry.comb);
      comb_mask = sc_t'(comb_factor(entry.comb)) - sc_t'(1);
      first_sc = alloc_base(entry.prb_start);
      end_sc = first_sc + alloc_base(entry.prb_count);
      first_pilot = first_sc + ((sc_t'(entry.comb_offset) - first_sc) & comb_mask);
      user_k[user] = (sc - first_pilot) >> comb_log2_value;
      user_inside[user] = cfg.valid && entry.valid && (entry.reject == REJ_NONE)
          && (sc >= first_sc) && (sc < end_sc);
      user_hit[user] = user_inside[user] && take_part[user]
          && ((sc & comb_mask) == sc_t'(entry.comb_offset))
          && (COUNT_W'(user_k[user]) < entry.pilot_count);
    end
  end

  assign allocated = |user_inside;

  // First lane of each user
  always_comb begin
    logic [LANE_COUNT_W-1:0] running;
    running = '0;
    for (int user = 0; user < MAX_USERS; user++) begin
      lane_base[user] = running;
      running = running + (user_hit[user] ? LANE_COUNT_W'(cfg.users[user].layers) : '0);
    end
  end

  // Lane fields
  always_comb begin
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      lanes[lane] = '0;
      for (int user = 0; user < MAX_USERS; user++) begin
        user_cfg_t               entry;
        logic      [COUNT_W-1:0] count;
        logic      [   SC_W-1:0] k;
        logic      [   SC_W-1:0] block;
        logic      [   SC_W-1:0] last_block;
        logic      [        2:0] shift;
        port_t                   port;
        entry      = cfg.users[user];
        count      = entry.pilot_count;
        k          = user_k[user];
        block      = k >> 2;
        last_block = SC_W'((count - COUNT_W'(1)) >> 2);
        port       = port_t'(LANE_COUNT_W'(lane) - lane_base[user]);
        shift      = entry.cshift[port][2:0] + {entry.cover_code[port], 2'b00};
        if (user_hit[user] && (LANE_COUNT_W'(lane) >= lane_base[user])
            && (LANE_COUNT_W'(lane) < lane_base[user] + LANE_COUNT_W'(entry.layers))) begin
          lanes[lane].valid        = 1'b1;
          lanes[lane].user         = user_t'(user);
          lanes[lane].port         = port;
          lanes[lane].multi        = entry.group_multi;
          lanes[lane].comb_log2    = comb_log2(entry.comb);
          lanes[lane].k            = k;
          lanes[lane].code         = 3'(shift * k[2:0]);
          lanes[lane].word         = word_t'(entry.pilot_base) + word_t'(k);
          lanes[lane].reg_add      = block < last_block;
          lanes[lane].reg_clear    = (block < last_block) && (k[1:0] == 2'd0);
          lanes[lane].reg_end      = (block < last_block) && (k[1:0] == 2'd3);
          lanes[lane].tail_add     = COUNT_W'(k) + COUNT_W'(4) >= count;
          lanes[lane].tail_clear   = COUNT_W'(k) + COUNT_W'(4) == count;
          lanes[lane].tail_end     = COUNT_W'(k) + COUNT_W'(1) == count;
          lanes[lane].block_parity = block[0];
          lanes[lane].last_parity  = last_block[0];
          lanes[lane].slot_open    = entry.group_multi && (k == '0);
          lanes[lane].slot_close   = entry.group_multi && (COUNT_W'(k) + COUNT_W'(1) == count);
          if (entry.group_multi) begin
            lanes[lane].emit_first = ((block == '0) && (k[1:0] == 2'd3) && (block < last_block))
                || ((COUNT_W'(k) + COUNT_W'(1) == count) && (last_block == '0));
            lanes[lane].emit_last = COUNT_W'(k) + COUNT_W'(1) == count;
          end else begin
            lanes[lane].emit_first = k == '0;
            lanes[lane].emit_last  = COUNT_W'(k) + COUNT_W'(1) == count;
          end
        end
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
