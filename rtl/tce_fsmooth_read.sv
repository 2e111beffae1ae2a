// DFT smoothing beat reads
module tce_fsmooth_read
  import tce_pkg::*;
  import tce_fsmooth_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    issue,
    input logic    inverse,
    input logic    forward,
    input logic    transform_end,
    input logic    index_clear,
    input logic    first_beat,
    input logic    last_beat,
    input logic    half,
    input fs_tag_t issue_tag,

    input logic signed [FS_SC_EXT_W-1:0] first_index,
    input pilot_idx_t                    pilots,
    input pilot_idx_t                    base,
    input logic                          multi_port,
    input logic        [    FS_PT_W-1:0] points,
    input logic        [    FS_NT_W-1:0] fwd_points,
    input logic        [    FS_PT_W-1:0] fwd_idft_points,
    input logic        [    FS_NT_W-1:0] window_start,
    input logic        [    FS_NT_W-1:0] window_length,
    input logic        [    FS_PT_W-1:0] idft_base,
    input dly_row_t                      fwd_row0,
    input dly_row_t                      fwd_row1,

    input  logic                                     ext_active,
    input  logic    [FS_BANKS-1:0]                   ext_buf_rd_en,
    input  logic    [FS_BANKS-1:0][ FS_IN_ROW_W-1:0] ext_buf_rd_addr,
    output logic    [FS_BANKS-1:0]                   ext_rd_en,
    output logic    [FS_BANKS-1:0][FS_EXT_ROW_W-1:0] ext_rd_addr,
    input  cplx16_t [FS_BANKS-1:0][     MAX_ANT-1:0] ext_rd_data,

    output logic    [FS_BANKS-1:0]                  buf_rd_en,
    output logic    [FS_BANKS-1:0][FS_IN_ROW_W-1:0] buf_rd_addr,
    input  cplx16_t [FS_BANKS-1:0][    MAX_ANT-1:0] buf_rd_data,

    output logic     [  FS_BANKS-1:0]               dly_rd_en,
    output dly_row_t [  FS_BANKS-1:0]               dly_rd_addr,
    input  cplx16_t  [FS_ENGINES-1:0][FS_BANKS-1:0] dly_rd_data,

    output logic                     engine_push,
    output dft_in_t [FS_ENGINES-1:0] engine_beat
);

  localparam int unsigned IDFT_STAGES = 3;
  localparam int unsigned FWD_STAGES = 4;

  typedef logic signed [FS_SC_EXT_W-1:0] index_t;

  index_t                                         index_q;
  index_t                                         total_last;

  // IDFT pipeline
  logic       [ IDFT_STAGES:1]                    inv_valid_q;
  logic       [ IDFT_STAGES:1]                    inv_first_q;
  logic       [ IDFT_STAGES:1]                    inv_last_q;
  logic       [ IDFT_STAGES:1]                    inv_half_q;
  fs_tag_t    [ IDFT_STAGES:1]                    inv_tag_q;
  index_t     [  FS_BANKS-1:0]                    inv_index1_q;
  pilot_idx_t [  FS_BANKS-1:0]                    inv_mirror2_q;
  logic       [  FS_BANKS-1:0][              1:0] inv_sel3_q;
  logic       [  FS_BANKS-1:0]                    inv_ext2_q;
  logic       [  FS_BANKS-1:0][FS_EXT_ADDR_W-1:0] inv_ext_addr2_q;
  logic       [  FS_BANKS-1:0]                    inv_ext3_q;
  logic       [  FS_BANKS-1:0][              1:0] inv_ext_sel3_q;

  // Forward pipeline
  logic       [  FWD_STAGES:1]                    fwd_valid_q;
  logic       [  FWD_STAGES:1]                    fwd_first_q;
  logic       [  FWD_STAGES:1]                    fwd_last_q;
  logic       [           2:1]                    fwd_half_q;
  fs_tag_t    [  FWD_STAGES:1]                    fwd_tag_q;
  index_t     [  FS_BANKS-1:0]                    fwd_offset1_q;
  logic       [  FS_BANKS-1:0][      FS_NT_W-1:0] fwd_delay2_q;
  logic       [  FS_BANKS-1:0]                    fwd_inside2_q;
  logic       [  FS_BANKS-1:0]                    fwd_inside3_q;
  logic       [  FS_BANKS-1:0][              1:0] fwd_sel3_q;
  cplx16_t    [FS_ENGINES-1:0][     FS_BANKS-1:0] fwd_value4_q;

  // Mark the last pilot received for the job
  assign total_last = index_t'(pilots) - index_t'(1);

  // Step the first pilot index of each beat
  always_ff @(posedge clk) begin
    if (issue) begin
      index_q <= transform_end ? '0 : index_q + index_t'(FS_BANKS);
    end else if (index_clear) begin
      index_q <= '0;
    end
  end

  // IDFT stage 1: pilot indices of the beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_valid_q <= '0;
    end else begin
      inv_valid_q <= {inv_valid_q[IDFT_STAGES-1:1], issue && inverse};
    end
  end

  always_ff @(posedge clk) begin
    inv_first_q <= {inv_first_q[IDFT_STAGES-1:1], first_beat};
    inv_last_q  <= {inv_last_q[IDFT_STAGES-1:1], last_beat};
    inv_half_q  <= {inv_half_q[IDFT_STAGES-1:1], half};
    inv_tag_q   <= {inv_tag_q[IDFT_STAGES-1:1], issue_tag};
    for (int j = 0; j < FS_BANKS; j++) begin
      inv_index1_q[j] <= first_index + index_q + index_t'(j);
    end
  end

  // IDFT stage 2: mirror indices outside the allocation, then add the base
  always_ff @(posedge clk) begin
    for (int j = 0; j < FS_BANKS; j++) begin
      index_t mirrored;
      index_t last_pilot;
      last_pilot = index_t'(pilots) - index_t'(1);
      if (inv_index1_q[j] < 0) begin
        mirrored = -inv_index1_q[j];
        if (mirrored > last_pilot) begin
          mirrored = last_pilot;
        end
      end else if (inv_index1_q[j] > last_pilot) begin
        mirrored = (last_pilot <<< 1) - inv_index1_q[j];
        if (mirrored < 0) begin
          mirrored = '0;
        end
      end else begin
        mirrored = inv_index1_q[j];
      end
      inv_mirror2_q[j] <= base + pilot_idx_t'(mirrored);
      inv_ext2_q[j] <= multi_port && ((inv_index1_q[j] < 0) || (inv_index1_q[j] > total_last));
      inv_ext_addr2_q[j] <= (inv_index1_q[j] < 0) ? FS_EXT_ADDR_W'(inv_index1_q[j] - first_index)
          : FS_EXT_ADDR_W'(FS_EXT_HALF) + FS_EXT_ADDR_W'(index_t'(points) - index_t'(1)
          - (inv_index1_q[j] - first_index));
    end
  end

  // IDFT stage 3: read the four banks, or the builder's block while it runs
  always_comb begin
    buf_rd_en   = '0;
    buf_rd_addr = '0;
    ext_rd_en   = '0;
    ext_rd_addr = '0;
    if (inv_valid_q[2]) begin
      for (int j = 0; j < FS_BANKS; j++) begin
        buf_rd_en[inv_mirror2_q[j][1:0]]   = 1'b1;
        buf_rd_addr[inv_mirror2_q[j][1:0]] = inv_mirror2_q[j][FS_PILOT_W-1:2];
        if (inv_ext2_q[j]) begin
          ext_rd_en[inv_ext_addr2_q[j][1:0]]   = 1'b1;
          ext_rd_addr[inv_ext_addr2_q[j][1:0]] = inv_ext_addr2_q[j][FS_EXT_ADDR_W-1:2];
        end
      end
    end else if (ext_active) begin
      buf_rd_en   = ext_buf_rd_en;
      buf_rd_addr = ext_buf_rd_addr;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < FS_BANKS; j++) begin
      inv_sel3_q[j]     <= inv_mirror2_q[j][1:0];
      inv_ext3_q[j]     <= inv_ext2_q[j];
      inv_ext_sel3_q[j] <= inv_ext_addr2_q[j][1:0];
    end
  end

  // Forward stage 1: offset of each point from the window start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid_q <= '0;
    end else begin
      fwd_valid_q <= {fwd_valid_q[FWD_STAGES-1:1], issue && forward};
    end
  end

  always_ff @(posedge clk) begin
    fwd_first_q <= {fwd_first_q[FWD_STAGES-1:1], first_beat};
    fwd_last_q  <= {fwd_last_q[FWD_STAGES-1:1], last_beat};
    fwd_half_q  <= {fwd_half_q[1], half};
    fwd_tag_q   <= {fwd_tag_q[FWD_STAGES-1:1], issue_tag};
    for (int j = 0; j < FS_BANKS; j++) begin
      fwd_offset1_q[j] <= index_q + index_t'(j) - index_t'(window_start);
    end
  end

  // Forward stage 2: wrap the offset and test it against the window
  always_ff @(posedge clk) begin
    for (int j = 0; j < FS_BANKS; j++) begin
      index_t offset;
      offset = fwd_offset1_q[j];
      if (offset < 0) begin
        offset = offset + index_t'(fwd_points);
      end
      fwd_delay2_q[j]  <= FS_NT_W'(offset);
      fwd_inside2_q[j] <= offset < index_t'(window_length);
    end
  end

  // Forward stage 3: read the IDFT output inside the window
  logic [FS_BANKS-1:0][FS_NT_W:0] fwd_position;

  always_comb begin
    dly_rd_en   = '0;
    dly_rd_addr = '0;
    for (int j = 0; j < FS_BANKS; j++) begin
      fwd_position[j] = (FS_NT_W + 1)'(idft_base) + (FS_NT_W + 1)'(fwd_delay2_q[j]);
      if (fwd_position[j] >= (FS_NT_W + 1)'(fwd_idft_points)) begin
        fwd_position[j] = fwd_position[j] - (FS_NT_W + 1)'(fwd_idft_points);
      end
      if (fwd_valid_q[2] && fwd_inside2_q[j]) begin
        dly_rd_en[fwd_position[j][1:0]] = 1'b1;
        dly_rd_addr[fwd_position[j][1:0]] = dly_row_t'(fwd_position[j] >> 2)
            + (fwd_half_q[2] ? fwd_row1 : fwd_row0);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < FS_BANKS; j++) begin
      fwd_sel3_q[j]    <= fwd_position[j][1:0];
      fwd_inside3_q[j] <= fwd_inside2_q[j];
    end
  end

  // Forward stage 4: zero the points outside the window
  always_ff @(posedge clk) begin
    for (int e = 0; e < FS_ENGINES; e++) begin
      for (int j = 0; j < FS_BANKS; j++) begin
        fwd_value4_q[e][j] <= fwd_inside3_q[j] ? dly_rd_data[e][fwd_sel3_q[j]] : '0;
      end
    end
  end

  // Push the beat to the four engines
  always_comb begin
    engine_push = inv_valid_q[IDFT_STAGES] || fwd_valid_q[FWD_STAGES];
    for (int e = 0; e < FS_ENGINES; e++) begin
      engine_beat[e] = '0;
      if (fwd_valid_q[FWD_STAGES]) begin
        engine_beat[e].inverse = 1'b0;
        engine_beat[e].points  = DFT_SIZE_W'(fwd_points);
        engine_beat[e].tag     = fwd_tag_q[FWD_STAGES];
        engine_beat[e].first   = fwd_first_q[FWD_STAGES];
        engine_beat[e].last    = fwd_last_q[FWD_STAGES];
        engine_beat[e].x       = fwd_value4_q[e];
      end else begin
        engine_beat[e].inverse = 1'b1;
        engine_beat[e].points  = DFT_SIZE_W'(points);
        engine_beat[e].tag     = inv_tag_q[IDFT_STAGES];
        engine_beat[e].first   = inv_first_q[IDFT_STAGES];
        engine_beat[e].last    = inv_last_q[IDFT_STAGES];
        for (int j = 0; j < FS_BANKS; j++) begin
          engine_beat[e].x[j] = inv_ext3_q[j]
              ? ext_rd_data[inv_ext_sel3_q[j]][inv_half_q[IDFT_STAGES] ? e + FS_ENGINES : e]
              : buf_rd_data[inv_sel3_q[j]][inv_half_q[IDFT_STAGES] ? e + FS_ENGINES : e];
        end
      end
    end
  end

  // Check invariants
`ifndef SYNTHESIS
  one_pipeline_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(inv_valid_q[IDFT_STAGES] && fwd_valid_q[FWD_STAGES]));
`endif

endmodule
