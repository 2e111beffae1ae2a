// LS arithmetic and despreading
module tce_ls_calc
  import tce_pkg::*;
  import tce_ls_pkg::*;
#(
    parameter int unsigned NLANE          = PORT_LANES,
    parameter int unsigned NANT           = GROUP_ANT,
    parameter int unsigned NGROUP         = MAX_GROUPS,
    parameter bit          FULL_PILOT_SAT = 1'b1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [NUM_CTX-1:0] ctx_flush,

    input logic                  in_valid,
    input calc_tag_t             in_tag,
    input cplx16_t   [ NANT-1:0] in_y,
    input lane_t     [NLANE-1:0] in_lanes,
    input cplx16_t   [NLANE-1:0] in_pilot,
    input cplx16_t   [NLANE-1:0] in_pilot_ramp,

    output logic                              out_valid,
    output calc_tag_t                         out_tag,
    output lane_t     [  NLANE-1:0]           out_lanes,
    output cplx16_t   [  NLANE-1:0]           out_pilot_full,
    output logic      [  NLANE-1:0]           out_emit,
    output cplx16_t   [  NLANE-1:0][NANT-1:0] out_h,
    output sc_t       [  NLANE-1:0]           out_pos,
    output logic      [  NLANE-1:0]           out_fault,
    output seq_t      [  NLANE-1:0]           out_apply_ptr,
    output seq_t      [  NLANE-1:0]           out_write_ptr,
    output logic                              out_sat,
    output logic      [NUM_CTX-1:0]           busy
);

  localparam int unsigned STAGES = 6;
  localparam int unsigned GROUP_W = (NGROUP > 1) ? $clog2(NGROUP) : 1;
  localparam int unsigned SLOT_INDEX_W = $clog2(DESPREAD_SLOTS);

  // Each stage copies the lane record and reads only the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [ACC_W-1:0] acc_part_t;

  typedef struct packed {
    acc_part_t im;
    acc_part_t re;
  } acc_t;

  // Running sum of one despreading block
  typedef struct packed {
    logic            fault;
    acc_t [NANT-1:0] total;
  } block_t;

  // Stage valid flags, tags and lanes
  logic      [STAGES-1:0]            valid_q;
  calc_tag_t [STAGES-1:0]            tag_q;
  lane_t     [STAGES-1:0][NLANE-1:0] lanes_q;

  // Full pilot values and saturation from stage 2 on
  cplx16_t   [STAGES-1:2][NLANE-1:0] pilot_full_q;
  logic      [STAGES-1:2]            sat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= in_valid && !ctx_flush[in_tag.ctx];
      for (int stage = 1; stage < STAGES; stage++) begin
        valid_q[stage] <= valid_q[stage-1] && !ctx_flush[tag_q[stage-1].ctx];
      end
    end
  end

  always_ff @(posedge clk) begin
    tag_q[0]   <= in_tag;
    lanes_q[0] <= in_lanes;
    for (int stage = 1; stage < STAGES; stage++) begin
      tag_q[stage]   <= tag_q[stage-1];
      lanes_q[stage] <= lanes_q[stage-1];
    end
    for (int stage = 3; stage < STAGES; stage++) begin
      pilot_full_q[stage] <= pilot_full_q[stage-1];
    end
    for (int stage = 3; stage < STAGES - 1; stage++) begin
      sat_q[stage] <= sat_q[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 0: input register
  // --------------------------------------------------------------------------
  cplx16_t [ NANT-1:0] y0_q;
  cplx16_t [NLANE-1:0] pilot0_q;
  cplx16_t [NLANE-1:0] pilot_ramp0_q;

  always_ff @(posedge clk) begin
    y0_q          <= in_y;
    pilot0_q      <= in_pilot;
    pilot_ramp0_q <= in_pilot_ramp;
  end

  // --------------------------------------------------------------------------
  // Stage 1: conjugate products and pilot code products
  // --------------------------------------------------------------------------
  product_t [NLANE-1:0][NANT-1:0][3:0] prod1_q;
  rot_t     [NLANE-1:0]                pilot_rot1_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NLANE; lane++) begin
      for (int ant = 0; ant < NANT; ant++) begin
        prod1_q[lane][ant][0] <= product_t'(y0_q[ant].re) * product_t'(pilot_ramp0_q[lane].re);
        prod1_q[lane][ant][1] <= product_t'(y0_q[ant].im) * product_t'(pilot_ramp0_q[lane].im);
        prod1_q[lane][ant][2] <= product_t'(y0_q[ant].im) * product_t'(pilot_ramp0_q[lane].re);
        prod1_q[lane][ant][3] <= product_t'(y0_q[ant].re) * product_t'(pilot_ramp0_q[lane].im);
      end
      // p W[m] is p conj(W[-m])
      pilot_rot1_q[lane] <= rotate(pilot0_q[lane], 3'(-lanes_q[0][lane].code));
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: z and the full pilot value
  // --------------------------------------------------------------------------
  cplx16_t [NLANE-1:0][NANT-1:0] z2_q;

  always_ff @(posedge clk) begin
    rounded_t rounded;
    logic     sat;
    sat = 1'b0;
    for (int lane = 0; lane < NLANE; lane++) begin
      for (int ant = 0; ant < NANT; ant++) begin
        rounded = round_cplx(
          acc_part_t'(prod1_q[lane][ant][0]) + acc_part_t'(prod1_q[lane][ant][1]),
          acc_part_t'(prod1_q[lane][ant][2]) - acc_part_t'(prod1_q[lane][ant][3]),
          15
        );
        z2_q[lane][ant] <= rounded.value;
        sat = sat || (rounded.sat && lanes_q[1][lane].valid);
      end
      rounded =
          round_cplx(acc_part_t'(pilot_rot1_q[lane].re), acc_part_t'(pilot_rot1_q[lane].im), 15);
      pilot_full_q[2][lane] <= rounded.value;
      sat = sat || (rounded.sat && lanes_q[1][lane].valid && FULL_PILOT_SAT);
    end
    sat_q[2] <= sat && valid_q[1];
  end

  // --------------------------------------------------------------------------
  // Stage 3: code removal
  // --------------------------------------------------------------------------
  rot_t [NLANE-1:0][NANT-1:0] rot3_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NLANE; lane++) begin
      for (int ant = 0; ant < NANT; ant++) begin
        rot3_q[lane][ant] <= rotate(z2_q[lane][ant], lanes_q[2][lane].code);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: despread slots and accumulation
  // --------------------------------------------------------------------------
  logic  [DESPREAD_SLOTS-1:0]                   slot_used_q;
  logic  [DESPREAD_SLOTS-1:0]                   slot_closing_q;
  user_t [DESPREAD_SLOTS-1:0]                   slot_user_q;
  port_t [DESPREAD_SLOTS-1:0]                   slot_port_q;
  seq_t  [DESPREAD_SLOTS-1:0][             1:0] slot_ptr_q;

  logic  [DESPREAD_SLOTS-1:0]                   slot_used_next;
  logic  [DESPREAD_SLOTS-1:0]                   slot_closing_next;
  user_t [DESPREAD_SLOTS-1:0]                   slot_user_next;
  port_t [DESPREAD_SLOTS-1:0]                   slot_port_next;
  logic  [         NLANE-1:0][SLOT_INDEX_W-1:0] lane_slot;
  logic  [         NLANE-1:0]                   lane_slot_found;
  logic  [       GROUP_W-1:0]                   group4;
  logic                                         stage4_live;
  logic                                         slot_valid;

  assign group4 = (NGROUP > 1) ? GROUP_W'(tag_q[3].group) : '0;
  assign stage4_live = valid_q[3] && !ctx_flush[tag_q[3].ctx];
  assign slot_valid = valid_q[2];

  // Slot lookup and allocation, one stage ahead of the sums to keep the
  // search and the accumulator add in separate cycles. The search ignores
  // ctx_flush to keep that input off its chain of lanes. A flushed item takes
  // the clearing branch of the register below and leaves no lane for the
  // sums, so nothing it found is used.
  always_comb begin
    slot_used_next    = slot_used_q;
    slot_closing_next = slot_closing_q;
    slot_user_next    = slot_user_q;
    slot_port_next    = slot_port_q;
    lane_slot         = '0;
    lane_slot_found   = '0;
    if (slot_valid && tag_q[2].new_sym) begin
      slot_used_next    = '0;
      slot_closing_next = '0;
    end else if (slot_valid && tag_q[2].new_sc) begin
      slot_used_next    = slot_used_q & ~slot_closing_q;
      slot_closing_next = '0;
    end
    for (int lane = 0; lane < NLANE; lane++) begin
      lane_t entry;
      entry = lanes_q[2][lane];
      if (entry.valid && entry.multi) begin
        for (int slot = 0; slot < DESPREAD_SLOTS; slot++) begin
          if (slot_used_next[slot] && (slot_user_next[slot] == entry.user)
              && (slot_port_next[slot] == entry.port) && !lane_slot_found[lane]) begin
            lane_slot[lane]       = SLOT_INDEX_W'(slot);
            lane_slot_found[lane] = 1'b1;
          end
        end
        if (!lane_slot_found[lane] && entry.slot_open && slot_valid && tag_q[2].new_sc) begin
          for (int slot = 0; slot < DESPREAD_SLOTS; slot++) begin
            if (!slot_used_next[slot] && !lane_slot_found[lane]) begin
              lane_slot[lane]       = SLOT_INDEX_W'(slot);
              lane_slot_found[lane] = 1'b1;
              slot_used_next[slot]  = 1'b1;
              slot_user_next[slot]  = entry.user;
              slot_port_next[slot]  = entry.port;
            end
          end
        end
        if (lane_slot_found[lane] && entry.slot_close && slot_valid) begin
          slot_closing_next[lane_slot[lane]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_used_q    <= '0;
      slot_closing_q <= '0;
      slot_user_q    <= '0;
      slot_port_q    <= '0;
    end else if (slot_valid && ctx_flush[tag_q[2].ctx]) begin
      slot_used_q    <= '0;
      slot_closing_q <= '0;
    end else if (slot_valid) begin
      slot_used_q    <= slot_used_next;
      slot_closing_q <= slot_closing_next;
      slot_user_q    <= slot_user_next;
      slot_port_q    <= slot_port_next;
    end
  end

  logic [NLANE-1:0][SLOT_INDEX_W-1:0] lane_slot_q;
  logic [NLANE-1:0]                   lane_slot_found_q;

  always_ff @(posedge clk) begin
    lane_slot_q       <= lane_slot;
    lane_slot_found_q <= lane_slot_found;
  end

  // Add a lane to a block sum, or start the block with it
  function automatic block_t block_add(block_t held, logic clear, logic fault,
                                       rot_t [NANT-1:0] value);
    block_t result;
    result.fault = fault || (!clear && held.fault);
    for (int ant = 0; ant < NANT; ant++) begin
      result.total[ant].re = (clear ? '0 : held.total[ant].re) + acc_part_t'(value[ant].re);
      result.total[ant].im = (clear ? '0 : held.total[ant].im) + acc_part_t'(value[ant].im);
    end
    return result;
  endfunction

  // Sums of each parity, where a lane adds to the regular block, the tail
  // block or both, and the two never share a parity
  block_t [DESPREAD_SLOTS-1:0][NGROUP-1:0] even_sum_q;
  block_t [DESPREAD_SLOTS-1:0][NGROUP-1:0] odd_sum_q;

  block_t [               1:0][ NLANE-1:0] parity_next;
  logic   [               1:0][ NLANE-1:0] parity_add;
  logic   [         NLANE-1:0]             lane_write;
  block_t [               1:0][ NLANE-1:0] held;
  seq_t   [               1:0][ NLANE-1:0] held_ptr;

  // Read the sums and pointers of each lane's slot
  always_comb begin
    for (int lane = 0; lane < NLANE; lane++) begin
      held[0][lane]     = even_sum_q[lane_slot_q[lane]][group4];
      held[1][lane]     = odd_sum_q[lane_slot_q[lane]][group4];
      held_ptr[0][lane] = slot_ptr_q[lane_slot_q[lane]][0];
      held_ptr[1][lane] = slot_ptr_q[lane_slot_q[lane]][1];
    end
  end

  always_comb begin
    for (int lane = 0; lane < NLANE; lane++) begin
      lane_t entry;
      entry = lanes_q[3][lane];
      lane_write[lane] = stage4_live && entry.valid && entry.multi && lane_slot_found_q[lane];
      for (int parity = 0; parity < 2; parity++) begin
        logic tail;
        logic clear;
        tail = entry.tail_add && (entry.last_parity == 1'(parity));
        clear = tail ? entry.tail_clear : entry.reg_clear;
        parity_add[parity][lane] = tail || (entry.reg_add && (entry.block_parity == 1'(parity)));
        parity_next[parity][lane] =
            block_add(held[parity][lane], clear, tag_q[3].re_fault, rot3_q[lane]);
      end
    end
  end

  // Write each sum and pointer from the lane that holds its slot. Every entry
  // compares its own index, so no write is indexed across the array.
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DESPREAD_SLOTS; slot++) begin
      for (int lane = 0; lane < NLANE; lane++) begin
        lane_t entry;
        logic  hit;
        entry = lanes_q[3][lane];
        hit   = lane_write[lane] && (lane_slot_q[lane] == SLOT_INDEX_W'(slot));
        for (int parity = 0; parity < 2; parity++) begin
          if (hit && (entry.k[1:0] == 2'd0) && (entry.block_parity == 1'(parity))) begin
            slot_ptr_q[slot][parity] <= tag_q[3].seq;
          end
        end
        for (int group = 0; group < NGROUP; group++) begin
          if (hit && (group4 == GROUP_W'(group))) begin
            if (parity_add[0][lane]) begin
              even_sum_q[slot][group] <= parity_next[0][lane];
            end
            if (parity_add[1][lane]) begin
              odd_sum_q[slot][group] <= parity_next[1][lane];
            end
          end
        end
      end
    end
  end

  // Block sums that complete on this RE
  typedef struct packed {
    logic emit;
    logic fault;
    seq_t apply_ptr;
    seq_t write_ptr;
  } lane_result_t;

  acc_t         [NLANE-1:0][NANT-1:0] acc4_q;
  rot_t         [NLANE-1:0][NANT-1:0] rot4_q;
  lane_result_t [NLANE-1:0]           result4_q;

  always_ff @(posedge clk) begin
    rot4_q <= rot3_q;
    for (int lane = 0; lane < NLANE; lane++) begin
      lane_t  entry;
      logic   parity;
      block_t ending;
      entry  = lanes_q[3][lane];
      parity = entry.reg_end ? entry.block_parity : entry.last_parity;
      ending = parity_next[parity][lane];
      result4_q[lane].emit <= entry.valid && (!entry.multi || entry.reg_end || entry.tail_end);
      acc4_q[lane] <= ending.total;
      if (entry.multi) begin
        result4_q[lane].fault <= ending.fault;
        // A block whose first applicable pilot is this RE has no pointer stored yet
        result4_q[lane].write_ptr <= ((entry.k[1:0] == 2'd0) && (parity == entry.block_parity))
            ? tag_q[3].seq : held_ptr[parity][lane];
        result4_q[lane].apply_ptr <= (entry.k[1:0] == 2'd0) ? tag_q[3].seq
            : held_ptr[entry.block_parity][lane];
      end else begin
        result4_q[lane].fault <= tag_q[3].re_fault;
        result4_q[lane].write_ptr <= tag_q[3].seq;
        result4_q[lane].apply_ptr <= tag_q[3].seq;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5: rounding
  // --------------------------------------------------------------------------
  cplx16_t      [NLANE-1:0][NANT-1:0] h5_q;
  sc_t          [NLANE-1:0]           pos5_q;
  lane_result_t [NLANE-1:0]           result5_q;

  always_ff @(posedge clk) begin
    rounded_t rounded;
    logic     sat;
    sat = sat_q[4];
    result5_q <= result4_q;
    for (int lane = 0; lane < NLANE; lane++) begin
      lane_t entry;
      entry = lanes_q[4][lane];
      // Block centre is 3D/2 below the last pilot of the block
      pos5_q[lane] <= entry.multi ? tag_q[4].sc - (sc_t'(3) << entry.comb_log2 >> 1) : tag_q[4].sc;
      for (int ant = 0; ant < NANT; ant++) begin
        if (entry.multi) begin
          rounded = round_cplx(acc4_q[lane][ant].re, acc4_q[lane][ant].im, 17);
        end else begin
          rounded =
              round_cplx(acc_part_t'(rot4_q[lane][ant].re), acc_part_t'(rot4_q[lane][ant].im), 15);
        end
        h5_q[lane][ant] <= rounded.value;
        sat = sat || (rounded.sat && result4_q[lane].emit);
      end
    end
    sat_q[5] <= sat && valid_q[4];
  end

  /* verilator lint_on UNUSEDSIGNAL */

  assign out_valid      = valid_q[5];
  assign out_tag        = tag_q[5];
  assign out_lanes      = lanes_q[5];
  assign out_pilot_full = pilot_full_q[5];
  assign out_h          = h5_q;
  assign out_pos        = pos5_q;

  always_comb begin
    for (int lane = 0; lane < NLANE; lane++) begin
      out_emit[lane]      = result5_q[lane].emit;
      out_fault[lane]     = result5_q[lane].fault;
      out_apply_ptr[lane] = result5_q[lane].apply_ptr;
      out_write_ptr[lane] = result5_q[lane].write_ptr;
    end
  end
  assign out_sat = sat_q[5] && valid_q[5];

  // Busy per context
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      busy[ctx] = 1'b0;
      for (int stage = 0; stage < STAGES; stage++) begin
        busy[ctx] = busy[ctx] || (valid_q[stage] && (tag_q[stage].ctx == ctx_t'(ctx)));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  generate
    for (genvar lane = 0; lane < NLANE; lane++) begin : g_lane_checks
      multi_lane_has_slot_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          stage4_live && lanes_q[3][lane].valid && lanes_q[3][lane].multi
          |-> lane_slot_found_q[lane]);
    end
  endgenerate
`endif

endmodule
