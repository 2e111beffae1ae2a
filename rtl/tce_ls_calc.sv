// LS arithmetic and despreading
module tce_ls_calc
  import tce_pkg::*;
  import tce_ls_pkg::*;
#(
    parameter int unsigned NANT           = GROUP_ANT,
    parameter int unsigned NGROUP         = MAX_GROUPS,
    parameter bit          FULL_PILOT_SAT = 1'b1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [NUM_CTX-1:0] ctx_flush,

    input logic                       in_valid,
    input calc_tag_t                  in_tag,
    input cplx16_t   [      NANT-1:0] in_y,
    input lane_t     [PORT_LANES-1:0] in_lanes,
    input cplx16_t   [PORT_LANES-1:0] in_pilot,
    input cplx16_t   [PORT_LANES-1:0] in_pilot_ramp,

    output logic                                 out_valid,
    output calc_tag_t                            out_tag,
    output cplx16_t   [      NANT-1:0]           out_y,
    output lane_t     [PORT_LANES-1:0]           out_lanes,
    output cplx16_t   [PORT_LANES-1:0]           out_pilot_full,
    output logic      [PORT_LANES-1:0]           out_emit,
    output cplx16_t   [PORT_LANES-1:0][NANT-1:0] out_h,
    output sc_t       [PORT_LANES-1:0]           out_pos,
    output logic      [PORT_LANES-1:0]           out_fault,
    output seq_t      [PORT_LANES-1:0]           out_apply_ptr,
    output seq_t      [PORT_LANES-1:0]           out_write_ptr,
    output logic                                 out_sat,
    output logic      [   NUM_CTX-1:0]           busy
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

  // Stage valid flags and tags
  logic      [    STAGES-1:0]                 valid_q;
  calc_tag_t [    STAGES-1:0]                 tag_q;
  lane_t     [    STAGES-1:0][PORT_LANES-1:0] lanes_q;

  // --------------------------------------------------------------------------
  // Stage 0: input register
  // --------------------------------------------------------------------------
  cplx16_t   [      NANT-1:0]                 y0_q;
  cplx16_t   [PORT_LANES-1:0]                 pilot0_q;
  cplx16_t   [PORT_LANES-1:0]                 pilot_ramp0_q;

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
    tag_q[0]      <= in_tag;
    lanes_q[0]    <= in_lanes;
    y0_q          <= in_y;
    pilot0_q      <= in_pilot;
    pilot_ramp0_q <= in_pilot_ramp;
    for (int stage = 1; stage < STAGES; stage++) begin
      tag_q[stage]   <= tag_q[stage-1];
      lanes_q[stage] <= lanes_q[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: conjugate products and pilot code products
  // --------------------------------------------------------------------------
  product_t [PORT_LANES-1:0][NANT-1:0][3:0] prod1_q;
  cplx16_t  [      NANT-1:0]                y1_q;
  rot_t     [PORT_LANES-1:0]                pilot_rot1_q;

  always_ff @(posedge clk) begin
    y1_q <= y0_q;
    for (int lane = 0; lane < PORT_LANES; lane++) begin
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
  cplx16_t [PORT_LANES-1:0][NANT-1:0] z2_q;
  cplx16_t [      NANT-1:0]           y2_q;
  cplx16_t [PORT_LANES-1:0]           pilot_full2_q;
  logic                               sat2_q;

  always_ff @(posedge clk) begin
    logic [16:0] part;
    logic        sat;
    sat = 1'b0;
    y2_q <= y1_q;
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      for (int ant = 0; ant < NANT; ant++) begin
        part =
            round_sat(acc_part_t'(prod1_q[lane][ant][0]) + acc_part_t'(prod1_q[lane][ant][1]), 15);
        z2_q[lane][ant].re <= part[15:0];
        sat = sat || (part[16] && lanes_q[1][lane].valid);
        part =
            round_sat(acc_part_t'(prod1_q[lane][ant][2]) - acc_part_t'(prod1_q[lane][ant][3]), 15);
        z2_q[lane][ant].im <= part[15:0];
        sat = sat || (part[16] && lanes_q[1][lane].valid);
      end
      part = round_sat(acc_part_t'(pilot_rot1_q[lane].re), 15);
      pilot_full2_q[lane].re <= part[15:0];
      sat  = sat || (part[16] && lanes_q[1][lane].valid && FULL_PILOT_SAT);
      part = round_sat(acc_part_t'(pilot_rot1_q[lane].im), 15);
      pilot_full2_q[lane].im <= part[15:0];
      sat = sat || (part[16] && lanes_q[1][lane].valid && FULL_PILOT_SAT);
    end
    sat2_q <= sat && valid_q[1];
  end

  // --------------------------------------------------------------------------
  // Stage 3: code removal
  // --------------------------------------------------------------------------
  rot_t    [PORT_LANES-1:0][NANT-1:0] rot3_q;
  cplx16_t [      NANT-1:0]           y3_q;
  cplx16_t [PORT_LANES-1:0]           pilot_full3_q;
  logic                               sat3_q;

  always_ff @(posedge clk) begin
    y3_q          <= y2_q;
    pilot_full3_q <= pilot_full2_q;
    sat3_q        <= sat2_q;
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      for (int ant = 0; ant < NANT; ant++) begin
        rot3_q[lane][ant] <= rotate(z2_q[lane][ant], lanes_q[2][lane].code);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: despread slots and accumulation
  // --------------------------------------------------------------------------
  logic  [DESPREAD_SLOTS-1:0]                                         slot_used_q;
  logic  [DESPREAD_SLOTS-1:0]                                         slot_closing_q;
  user_t [DESPREAD_SLOTS-1:0]                                         slot_user_q;
  port_t [DESPREAD_SLOTS-1:0]                                         slot_port_q;
  seq_t  [DESPREAD_SLOTS-1:0][             1:0]                       slot_ptr_q;
  acc_t  [DESPREAD_SLOTS-1:0][             1:0][NGROUP-1:0][NANT-1:0] acc_q;
  logic  [DESPREAD_SLOTS-1:0][             1:0][NGROUP-1:0]           acc_fault_q;

  logic  [DESPREAD_SLOTS-1:0]                                         slot_used_next;
  logic  [DESPREAD_SLOTS-1:0]                                         slot_closing_next;
  user_t [DESPREAD_SLOTS-1:0]                                         slot_user_next;
  port_t [DESPREAD_SLOTS-1:0]                                         slot_port_next;
  logic  [    PORT_LANES-1:0][SLOT_INDEX_W-1:0]                       lane_slot;
  logic  [    PORT_LANES-1:0]                                         lane_slot_found;
  logic  [       GROUP_W-1:0]                                         group4;
  logic                                                               stage4_live;
  logic                                                               slot_live;

  assign group4 = (NGROUP > 1) ? GROUP_W'(tag_q[3].group) : '0;
  assign stage4_live = valid_q[3] && !ctx_flush[tag_q[3].ctx];
  assign slot_live = valid_q[2] && !ctx_flush[tag_q[2].ctx];

  // Slot lookup and allocation, one stage ahead of the sums to keep the
  // search and the accumulator add in separate cycles
  always_comb begin
    slot_used_next    = slot_used_q;
    slot_closing_next = slot_closing_q;
    slot_user_next    = slot_user_q;
    slot_port_next    = slot_port_q;
    lane_slot         = '0;
    lane_slot_found   = '0;
    if (slot_live && tag_q[2].new_sym) begin
      slot_used_next    = '0;
      slot_closing_next = '0;
    end else if (slot_live && tag_q[2].new_sc) begin
      slot_used_next    = slot_used_q & ~slot_closing_q;
      slot_closing_next = '0;
    end
    for (int lane = 0; lane < PORT_LANES; lane++) begin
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
        if (!lane_slot_found[lane] && entry.slot_open && slot_live && tag_q[2].new_sc) begin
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
        if (lane_slot_found[lane] && entry.slot_close && slot_live) begin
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
    end else if (valid_q[2] && ctx_flush[tag_q[2].ctx]) begin
      slot_used_q    <= '0;
      slot_closing_q <= '0;
    end else if (slot_live) begin
      slot_used_q    <= slot_used_next;
      slot_closing_q <= slot_closing_next;
      slot_user_q    <= slot_user_next;
      slot_port_q    <= slot_port_next;
    end
  end

  logic [PORT_LANES-1:0][SLOT_INDEX_W-1:0] lane_slot_q;
  logic [PORT_LANES-1:0]                   lane_slot_found_q;

  always_ff @(posedge clk) begin
    lane_slot_q       <= lane_slot;
    lane_slot_found_q <= lane_slot_found;
  end

  // Accumulate, and capture the value of each block that ends here
  acc_t    [PORT_LANES-1:0][NANT-1:0] acc4_q;
  logic    [PORT_LANES-1:0]           emit4_q;
  logic    [PORT_LANES-1:0]           fault4_q;
  seq_t    [PORT_LANES-1:0]           apply4_q;
  seq_t    [PORT_LANES-1:0]           write4_q;
  rot_t    [PORT_LANES-1:0][NANT-1:0] rot4_q;
  cplx16_t [      NANT-1:0]           y4_q;
  cplx16_t [PORT_LANES-1:0]           pilot_full4_q;
  logic                               sat4_q;

  // Pointers and fault flags are data, written before they are read
  always_ff @(posedge clk) begin
    if (stage4_live) begin
      for (int lane = 0; lane < PORT_LANES; lane++) begin
        lane_t entry;
        logic  own_parity;
        entry      = lanes_q[3][lane];
        own_parity = entry.block_parity;
        if (entry.valid && entry.multi && lane_slot_found_q[lane]) begin
          if (entry.k[1:0] == 2'd0) begin
            slot_ptr_q[lane_slot_q[lane]][own_parity] <= tag_q[3].seq;
          end
          if (entry.reg_add) begin
            acc_fault_q[lane_slot_q[lane]][own_parity][group4] <= tag_q[3].re_fault
                || (!entry.reg_clear && acc_fault_q[lane_slot_q[lane]][own_parity][group4]);
          end
          if (entry.tail_add) begin
            acc_fault_q[lane_slot_q[lane]][entry.last_parity][group4] <= tag_q[3].re_fault
                || (!entry.tail_clear
                    && acc_fault_q[lane_slot_q[lane]][entry.last_parity][group4]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage4_live) begin
      for (int lane = 0; lane < PORT_LANES; lane++) begin
        lane_t entry;
        entry = lanes_q[3][lane];
        if (entry.valid && entry.multi && lane_slot_found_q[lane]) begin
          for (int ant = 0; ant < NANT; ant++) begin
            if (entry.reg_add) begin
              acc_q[lane_slot_q[lane]][entry.block_parity][group4][ant].re <=
                  (entry.reg_clear ? '0 :
                   acc_q[lane_slot_q[lane]][entry.block_parity][group4][ant].re)
                  + acc_part_t'(rot3_q[lane][ant].re);
              acc_q[lane_slot_q[lane]][entry.block_parity][group4][ant].im <=
                  (entry.reg_clear ? '0 :
                   acc_q[lane_slot_q[lane]][entry.block_parity][group4][ant].im)
                  + acc_part_t'(rot3_q[lane][ant].im);
            end
            if (entry.tail_add) begin
              acc_q[lane_slot_q[lane]][entry.last_parity][group4][ant].re <=
                  (entry.tail_clear ? '0 :
                   acc_q[lane_slot_q[lane]][entry.last_parity][group4][ant].re)
                  + acc_part_t'(rot3_q[lane][ant].re);
              acc_q[lane_slot_q[lane]][entry.last_parity][group4][ant].im <=
                  (entry.tail_clear ? '0 :
                   acc_q[lane_slot_q[lane]][entry.last_parity][group4][ant].im)
                  + acc_part_t'(rot3_q[lane][ant].im);
            end
          end
        end
      end
    end
  end

  // Block sums that complete on this RE
  always_ff @(posedge clk) begin
    y4_q          <= y3_q;
    pilot_full4_q <= pilot_full3_q;
    sat4_q        <= sat3_q;
    rot4_q        <= rot3_q;
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      lane_t entry;
      logic  parity;
      logic  clear;
      entry  = lanes_q[3][lane];
      parity = entry.reg_end ? entry.block_parity : entry.last_parity;
      clear  = entry.reg_end ? entry.reg_clear : entry.tail_clear;
      emit4_q[lane] <= entry.valid && (!entry.multi || entry.reg_end || entry.tail_end);
      if (entry.multi) begin
        fault4_q[lane] <= tag_q[3].re_fault
            || (!clear && acc_fault_q[lane_slot_q[lane]][parity][group4]);
        // A block whose first applicable pilot is this RE has no pointer stored yet
        write4_q[lane] <= ((entry.k[1:0] == 2'd0) && (parity == entry.block_parity))
            ? tag_q[3].seq : slot_ptr_q[lane_slot_q[lane]][parity];
        apply4_q[lane] <= (entry.k[1:0] == 2'd0) ? tag_q[3].seq
            : slot_ptr_q[lane_slot_q[lane]][entry.block_parity];
      end else begin
        fault4_q[lane] <= tag_q[3].re_fault;
        write4_q[lane] <= tag_q[3].seq;
        apply4_q[lane] <= tag_q[3].seq;
      end
      for (int ant = 0; ant < NANT; ant++) begin
        acc4_q[lane][ant].re <= (clear ? '0 : acc_q[lane_slot_q[lane]][parity][group4][ant].re)
            + acc_part_t'(rot3_q[lane][ant].re);
        acc4_q[lane][ant].im <= (clear ? '0 : acc_q[lane_slot_q[lane]][parity][group4][ant].im)
            + acc_part_t'(rot3_q[lane][ant].im);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5: rounding
  // --------------------------------------------------------------------------
  cplx16_t [PORT_LANES-1:0][NANT-1:0] h5_q;
  logic    [PORT_LANES-1:0]           emit5_q;
  logic    [PORT_LANES-1:0]           fault5_q;
  seq_t    [PORT_LANES-1:0]           apply5_q;
  seq_t    [PORT_LANES-1:0]           write5_q;
  sc_t     [PORT_LANES-1:0]           pos5_q;
  cplx16_t [      NANT-1:0]           y5_q;
  cplx16_t [PORT_LANES-1:0]           pilot_full5_q;
  logic                               sat5_q;

  always_ff @(posedge clk) begin
    logic [16:0] part;
    logic        sat;
    sat = sat4_q;
    y5_q          <= y4_q;
    pilot_full5_q <= pilot_full4_q;
    emit5_q       <= emit4_q;
    fault5_q      <= fault4_q;
    apply5_q      <= apply4_q;
    write5_q      <= write4_q;
    for (int lane = 0; lane < PORT_LANES; lane++) begin
      lane_t entry;
      entry = lanes_q[4][lane];
      // Block centre is 3D/2 below the last pilot of the block
      pos5_q[lane] <= entry.multi ? tag_q[4].sc - (sc_t'(3) << entry.comb_log2 >> 1) : tag_q[4].sc;
      for (int ant = 0; ant < NANT; ant++) begin
        if (entry.multi) begin
          part = round_sat(acc4_q[lane][ant].re, 17);
        end else begin
          part = round_sat(acc_part_t'(rot4_q[lane][ant].re), 15);
        end
        h5_q[lane][ant].re <= part[15:0];
        sat = sat || (part[16] && emit4_q[lane]);
        if (entry.multi) begin
          part = round_sat(acc4_q[lane][ant].im, 17);
        end else begin
          part = round_sat(acc_part_t'(rot4_q[lane][ant].im), 15);
        end
        h5_q[lane][ant].im <= part[15:0];
        sat = sat || (part[16] && emit4_q[lane]);
      end
    end
    sat5_q <= sat && valid_q[4];
  end

  /* verilator lint_on UNUSEDSIGNAL */

  assign out_valid      = valid_q[5];
  assign out_tag        = tag_q[5];
  assign out_y          = y5_q;
  assign out_lanes      = lanes_q[5];
  assign out_pilot_full = pilot_full5_q;
  assign out_emit       = emit5_q;
  assign out_h          = h5_q;
  assign out_pos        = pos5_q;
  assign out_fault      = fault5_q;
  assign out_apply_ptr  = apply5_q;
  assign out_write_ptr  = write5_q;
  assign out_sat        = sat5_q && valid_q[5];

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
    for (genvar lane = 0; lane < PORT_LANES; lane++) begin : g_lane_checks
      multi_lane_has_slot_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          stage4_live && lanes_q[3][lane].valid && lanes_q[3][lane].multi
          |-> lane_slot_found_q[lane]);
    end
  endgenerate
`endif

endmodule
