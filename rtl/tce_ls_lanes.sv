// Pilot RE lane decode
module tce_ls_lanes
  import tce_pkg::*;
  import tce_ls_pkg::*;
#(
    parameter type T = logic
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input ctx_geo_t [NUM_CTX-1:0]                                    geo,
    input logic     [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] take_part,

    input logic  in_valid,
    input ctx_t  in_ctx,
    input pidx_t in_pidx,
    input sc_t   in_sc,
    input T      in_data,

    output logic                   out_valid,
    output T                       out_data,
    output lane_t [PORT_LANES-1:0] out_lanes,
    output logic                   out_allocated,
    output logic                   mid_valid,
    output ctx_t                   mid_ctx
);

  localparam int unsigned BASE_W = 7;

  // --------------------------------------------------------------------------
  // Stage 1: pilot RE test per user
  // --------------------------------------------------------------------------
  logic                                      s1_valid_q;
  T                                          s1_data_q;
  logic  [MAX_USERS-1:0]                     s1_hit_q;
  logic                                      s1_allocated_q;
  lane_t [MAX_USERS-1:0]                     s1_pre_q;
  logic  [MAX_USERS-1:0][MAX_PORTS-1:0][2:0] s1_code_q;
  logic  [MAX_USERS-1:0][          2:0]      s1_layers_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid;
    end
  end

  // Select the context once, so that each user reads its own entry only
  ctx_geo_t                 in_geo;
  logic     [MAX_USERS-1:0] in_part;

  assign in_geo  = geo[in_ctx];
  assign in_part = take_part[in_ctx][in_pidx];

  always_ff @(posedge clk) begin
    logic any_inside;
    any_inside = 1'b0;
    s1_data_q <= in_data;
    for (int user = 0; user < MAX_USERS; user++) begin
      user_geo_t            entry;
      logic                 in_alloc;
      logic      [SC_W-1:0] k;
      logic      [SC_W-1:0] block;
      logic                 last;
      lane_t                pre;
      entry      = in_geo[user];
      in_alloc   = entry.inside_ok && (in_sc >= entry.first_sc) && (in_sc < entry.end_sc);
      k          = (in_sc - entry.first_pilot) >> entry.comb_log2;
      block      = k >> 2;
      last       = COUNT_W'(k) + COUNT_W'(1) == entry.count;
      any_inside = any_inside || in_alloc;
      s1_hit_q[user] <= in_alloc && in_part[user]
          && ((in_sc & entry.comb_mask) == sc_t'(entry.offset)) && (COUNT_W'(k) < entry.count);
      s1_layers_q[user] <= entry.layers;
      for (int port = 0; port < MAX_PORTS; port++) begin
        s1_code_q[user][port] <= 3'(entry.shift[port] * k[2:0]);
      end

      // Lane fields of the user, placed on its ports in stage 2
      pre              = '0;
      pre.multi        = entry.multi;
      pre.comb_log2    = entry.comb_log2;
      pre.k            = k;
      pre.word         = entry.base + word_t'(k);
      pre.reg_add      = block < entry.last_block;
      pre.reg_clear    = (block < entry.last_block) && (k[1:0] == 2'd0);
      pre.reg_end      = (block < entry.last_block) && (k[1:0] == 2'd3);
      pre.tail_add     = COUNT_W'(k) + COUNT_W'(4) >= entry.count;
      pre.tail_clear   = COUNT_W'(k) + COUNT_W'(4) == entry.count;
      pre.tail_end     = last;
      pre.block_parity = block[0];
      pre.last_parity  = entry.last_block[0];
      pre.slot_open    = entry.multi && (k == '0);
      pre.slot_close   = entry.multi && last;
      if (entry.multi) begin
        pre.emit_first = ((block == '0) && (k[1:0] == 2'd3) && (block < entry.last_block))
            || (last && (entry.last_block == '0));
      end else begin
        pre.emit_first = k == '0;
      end
      pre.emit_last = last;
      s1_pre_q[user] <= pre;
    end
    s1_allocated_q <= any_inside;
  end

  // --------------------------------------------------------------------------
  // Stage 2: lane placement
  // --------------------------------------------------------------------------
  ctx_t s1_ctx_q;

  always_ff @(posedge clk) begin
    s1_ctx_q <= in_ctx;
  end

  assign mid_valid = s1_valid_q;
  assign mid_ctx   = s1_ctx_q;

  logic [MAX_USERS-1:0][BASE_W-1:0] lane_base;

  // Exclusive prefix sum of the layers of the users present, in log depth
  always_comb begin
    logic [MAX_USERS-1:0][BASE_W-1:0] own;
    logic [MAX_USERS-1:0][BASE_W-1:0] level;
    logic [MAX_USERS-1:0][BASE_W-1:0] next;
    for (int user = 0; user < MAX_USERS; user++) begin
      own[user] = s1_hit_q[user] ? BASE_W'(s1_layers_q[user]) : '0;
    end
    level = own;
    for (int step = 1; step < MAX_USERS; step = step * 2) begin
      next = level;
      for (int user = step; user < MAX_USERS; user++) begin
        next[user] = level[user] + level[user-step];
      end
      level = next;
    end
    for (int user = 0; user < MAX_USERS; user++) begin
      lane_base[user] = level[user] - own[user];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    out_data      <= s1_data_q;
    out_allocated <= s1_allocated_q;
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      lane_t placed;
      placed = '0;
      for (int user = 0; user < MAX_USERS; user++) begin
        logic [BASE_W-1:0] offset;
        offset = BASE_W'(lane) - lane_base[user];
        if (s1_hit_q[user] && (BASE_W'(lane) >= lane_base[user])
            && (offset < BASE_W'(s1_layers_q[user]))) begin
          placed       = s1_pre_q[user];
          placed.valid = 1'b1;
          placed.user  = user_t'(user);
          placed.port  = port_t'(offset);
          placed.code  = s1_code_q[user][port_t'(offset)];
        end
      end
      out_lanes[lane] <= placed;
    end
  end

endmodule
