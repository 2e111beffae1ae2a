// DFT smoothing per-port edge extension
module tce_fsmooth_ext
  import tce_pkg::*;
  import tce_fsmooth_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            start,
    input logic                            abort,
    input pilot_idx_t                      base,
    input pilot_idx_t                      pilots,
    input logic       [          2:0]      comb_shift,
    input sc_ext_t                         first_index,
    input logic       [  FS_PT_W-1:0]      points,
    input logic       [     PORT_W:0]      num_ports,
    input logic       [MAX_PORTS-1:0][2:0] shifts,
    input phase_t     [MAX_PORTS-1:0]      steps,

    output logic    [FS_BANKS-1:0]                  buf_rd_en,
    output logic    [FS_BANKS-1:0][FS_IN_ROW_W-1:0] buf_rd_addr,
    input  cplx16_t [FS_BANKS-1:0][    MAX_ANT-1:0] buf_rd_data,

    input  logic    [FS_BANKS-1:0]                   ext_rd_en,
    input  logic    [FS_BANKS-1:0][FS_EXT_ROW_W-1:0] ext_rd_addr,
    output cplx16_t [FS_BANKS-1:0][     MAX_ANT-1:0] ext_rd_data,

    output logic busy,
    output logic sat_event
);

  localparam int unsigned SUM_W = 18;
  localparam int unsigned TURN_W = 19;
  localparam int unsigned ACC_W = 21;
  localparam int unsigned PROD_W = SUM_W + 16;
  localparam int unsigned DIST_W = 11;
  localparam int unsigned STAGES = 5;

  typedef enum logic [2:0] {
    EXT_IDLE   = 3'd0,
    EXT_POINT  = 3'd1,
    EXT_READ   = 3'd2,
    EXT_LATCH  = 3'd3,
    EXT_SPREAD = 3'd4,
    EXT_ISSUE  = 3'd5,
    EXT_DRAIN  = 3'd6
  } ext_state_e;

  typedef logic signed [FS_SC_EXT_W-1:0] index_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [TURN_W-1:0] turn_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [DIST_W-1:0] dist_t;

  typedef struct packed {
    sum_t im;
    sum_t re;
  } csum_t;

  typedef struct packed {
    turn_t im;
    turn_t re;
  } cturn_t;

  typedef struct packed {
    acc_t im;
    acc_t re;
  } cacc_t;

  // Multiply by j^quarter, exactly
  function automatic cturn_t quarter_turn(cturn_t value, logic [1:0] quarter);
    cturn_t result;
    unique case (quarter)
      2'd0: result = value;
      2'd1: begin
        result.re = -value.im;
        result.im = value.re;
      end
      2'd2: begin
        result.re = -value.re;
        result.im = -value.im;
      end
      default: begin
        result.re = value.im;
        result.im = -value.re;
      end
    endcase
    return result;
  endfunction

  function automatic logic signed [15:0] saturate(acc_t value);
    acc_t rounded;
    rounded = (value + acc_t'(2)) >>> 2;
    if (rounded > acc_t'(32767)) begin
      return 16'sd32767;
    end else if (rounded < -acc_t'(32768)) begin
      return -16'sd32768;
    end
    return 16'(rounded);
  endfunction

  function automatic logic saturates(acc_t value);
    acc_t rounded;
    rounded = (value + acc_t'(2)) >>> 2;
    return (rounded > acc_t'(32767)) || (rounded < -acc_t'(32768));
  endfunction

  ext_state_e                                     state_q;
  logic                                           upper_q;
  logic                                           loaded_q;
  index_t                                         point_q;
  index_t                                         point_end_q;
  index_t                                         block_first_q;
  index_t                                         block_next_q;
  dist_t                                          dist_q;
  logic        [     PORT_W:0]                    port_q;
  pilot_idx_t                                     base_q;
  index_t                                         pilots_q;
  logic        [          2:0]                    comb_shift_q;
  index_t                                         first_index_q;
  logic        [  FS_PT_W-1:0]                    points_q;
  logic        [     PORT_W:0]                    num_ports_q;
  logic        [MAX_PORTS-1:0][              1:0] shifts_q;
  phase_t      [MAX_PORTS-1:0]                    steps_q;
  cplx16_t     [ FS_BANKS-1:0][      MAX_ANT-1:0] block_q;
  logic        [ FS_BANKS-1:0][              1:0] bank_sel_q;
  csum_t       [MAX_PORTS-1:0][      MAX_ANT-1:0] despread_q;

  // Point pipeline
  logic        [     STAGES:1]                    valid_q;
  logic        [   STAGES-1:1]                    first_q;
  logic        [     STAGES:1]                    last_q;
  logic        [   STAGES-1:1]                    bypass_q;
  logic        [   STAGES-1:1][              1:0] code_q;
  logic        [     STAGES:1][FS_EXT_ADDR_W-1:0] addr_q;
  csum_t       [          4:1][      MAX_ANT-1:0] value_q;
  phase_t                                         step1_q;
  dist_t                                          dist1_q;
  phase_t                                         angle2_q;
  logic signed [         15:0]                    cos3_q;
  logic signed [         15:0]                    sin3_q;
  logic signed [         15:0]                    cos_value;
  logic signed [         15:0]                    sin_value;
  prod_t       [  MAX_ANT-1:0][              3:0] prod4_q;
  cacc_t       [  MAX_ANT-1:0]                    acc_q;
  logic                                           write_now;

  logic                                           issue;
  logic                                           point_done;
  logic                                           edge_done;
  index_t                                         mirror;
  index_t                                         block_index;
  index_t                                         block_first;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= EXT_IDLE;
      upper_q  <= 1'b0;
      loaded_q <= 1'b0;
      port_q   <= '0;
    end else if (abort) begin
      state_q  <= EXT_IDLE;
      loaded_q <= 1'b0;
    end else begin
      unique case (state_q)
        EXT_IDLE: begin
          if (start) begin
            upper_q  <= !first_index[FS_SC_EXT_W-1];
            loaded_q <= 1'b0;
            state_q  <= EXT_POINT;
          end
        end
        EXT_POINT: begin
          port_q <= '0;
          if (loaded_q && (block_first == block_first_q)) begin
            state_q <= EXT_ISSUE;
          end else begin
            state_q <= EXT_READ;
          end
        end
        EXT_READ: begin
          state_q <= EXT_LATCH;
        end
        EXT_LATCH: begin
          port_q  <= '0;
          state_q <= EXT_SPREAD;
        end
        EXT_SPREAD: begin
          port_q <= port_q + (PORT_W + 1)'(1);
          if (port_q + (PORT_W + 1)'(1) == num_ports_q) begin
            loaded_q <= 1'b1;
            port_q   <= '0;
            state_q  <= EXT_ISSUE;
          end
        end
        EXT_ISSUE: begin
          port_q <= port_q + (PORT_W + 1)'(1);
          if (point_done) begin
            port_q <= '0;
            if (!edge_done) begin
              state_q <= EXT_POINT;
            end else if (!upper_q && (first_index_q + index_t'(points_q) > pilots_q)) begin
              upper_q  <= 1'b1;
              loaded_q <= 1'b0;
              state_q  <= EXT_POINT;
            end else begin
              state_q <= EXT_DRAIN;
            end
          end
        end
        EXT_DRAIN: begin
          if (valid_q == '0) begin
            state_q <= EXT_IDLE;
          end
        end
        default: begin
          state_q <= EXT_IDLE;
        end
      endcase
    end
  end

  assign issue = (state_q == EXT_ISSUE);
  assign point_done = issue && (port_q + (PORT_W + 1)'(1) == num_ports_q);
  assign edge_done = (point_q + index_t'(1) == point_end_q);

  // Take the job and step the points of each edge
  always_ff @(posedge clk) begin
    if (state_q == EXT_IDLE && start) begin
      base_q        <= base;
      pilots_q      <= index_t'(pilots);
      comb_shift_q  <= comb_shift;
      first_index_q <= first_index;
      points_q      <= points;
      num_ports_q   <= num_ports;
      for (int p = 0; p < MAX_PORTS; p++) begin
        shifts_q[p] <= shifts[p][2:1];
      end
      steps_q <= steps;
      if (first_index[FS_SC_EXT_W-1]) begin
        point_q     <= first_index;
        point_end_q <= index_t'(0);
      end else begin
        point_q     <= index_t'(pilots);
        point_end_q <= first_index + index_t'(points);
      end
    end else if (point_done) begin
      if (!edge_done) begin
        point_q <= point_q + index_t'(1);
      end else begin
        point_q     <= pilots_q;
        point_end_q <= first_index_q + index_t'(points_q);
      end
    end
  end

  // Find the edge block of the point and its distance from the block centre
  always_comb begin
    index_t last_pilot;
    last_pilot = pilots_q - index_t'(1);
    if (!upper_q) begin
      mirror = -point_q;
      if (mirror > last_pilot) begin
        mirror = last_pilot;
      end
      block_index = mirror >>> 2;
      block_first = block_index <<< 2;
      if (block_first > pilots_q - index_t'(4)) begin
        block_first = pilots_q - index_t'(4);
      end
    end else begin
      mirror = (last_pilot <<< 1) - point_q;
      if (mirror < 0) begin
        mirror = '0;
      end
      block_index = (last_pilot - mirror) >>> 2;
      block_first = pilots_q - index_t'(4) - (block_index <<< 2);
      if (block_first < 0) begin
        block_first = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == EXT_POINT) begin
      block_next_q <= block_first;
    end
    if (state_q == EXT_READ) begin
      block_first_q <= block_next_q;
    end
    if (state_q == EXT_POINT) begin
      dist_q <= dist_t'(((point_q - block_first) <<< comb_shift_q)
          - ((index_t'(3) <<< comb_shift_q) >>> 1));
    end
  end

  // Read the four pilots of the block, one from each bank
  pilot_idx_t [FS_BANKS-1:0] block_address;

  always_comb begin
    buf_rd_en   = '0;
    buf_rd_addr = '0;
    for (int i = 0; i < FS_BANKS; i++) begin
      block_address[i] = base_q + pilot_idx_t'(block_next_q) + pilot_idx_t'(i);
      if (state_q == EXT_READ) begin
        buf_rd_en[block_address[i][1:0]]   = 1'b1;
        buf_rd_addr[block_address[i][1:0]] = block_address[i][FS_PILOT_W-1:2];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == EXT_READ) begin
      for (int i = 0; i < FS_BANKS; i++) begin
        bank_sel_q[i] <= block_address[i][1:0];
      end
    end
    if (state_q == EXT_LATCH) begin
      for (int i = 0; i < FS_BANKS; i++) begin
        block_q[i] <= buf_rd_data[bank_sel_q[i]];
      end
    end
  end

  // Despread one port a cycle over the block
  always_ff @(posedge clk) begin
    if (state_q == EXT_SPREAD) begin
      for (int a = 0; a < MAX_ANT; a++) begin
        csum_t total;
        total = '0;
        for (int i = 0; i < FS_BANKS; i++) begin
          cturn_t sample;
          cturn_t turned;
          logic [1:0] quarter;
          sample.re = turn_t'(block_q[i][a].re);
          sample.im = turn_t'(block_q[i][a].im);
          quarter = 2'd0 - 2'(shifts_q[port_q[PORT_W-1:0]] * 2'(block_first_q + index_t'(i)));
          turned = quarter_turn(sample, quarter);
          total.re = total.re + sum_t'(turned.re);
          total.im = total.im + sum_t'(turned.im);
        end
        despread_q[port_q[PORT_W-1:0]][a] <= total;
      end
    end
  end

  // Stage 1: take the port's despread sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (abort) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], issue};
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      logic [FS_EXT_ADDR_W-1:0] address;
      index_t offset;
      offset = point_q - first_index_q;
      if (!upper_q) begin
        address = FS_EXT_ADDR_W'(offset);
      end else begin
        address = FS_EXT_ADDR_W'(FS_EXT_HALF) + FS_EXT_ADDR_W'(index_t'(points_q) - index_t'(1) - offset);
      end
      value_q[1]  <= despread_q[port_q[PORT_W-1:0]];
      step1_q     <= steps_q[port_q[PORT_W-1:0]];
      dist1_q     <= dist_q;
      code_q[1]   <= 2'(shifts_q[port_q[PORT_W-1:0]] * 2'(point_q));
      first_q[1]  <= (port_q == '0);
      last_q[1]   <= point_done;
      bypass_q[1] <= (steps_q[port_q[PORT_W-1:0]] == '0);
      addr_q[1]   <= address;
    end
    value_q[4:2]         <= value_q[3:1];
    code_q[STAGES-1:2]   <= code_q[STAGES-2:1];
    first_q[STAGES-1:2]  <= first_q[STAGES-2:1];
    last_q[STAGES:2]     <= last_q[STAGES-1:1];
    bypass_q[STAGES-1:2] <= bypass_q[STAGES-2:1];
    addr_q[STAGES:2]     <= addr_q[STAGES-1:1];
  end

  // Stage 2: ramp angle from the block centre
  always_ff @(posedge clk) begin
    angle2_q <= phase_t'(step1_q * phase_t'(dist1_q));
  end

  // Stage 3: cos and sin
  tce_phase_trig u_trig (
      .theta    (angle2_q),
      .cos_value(cos_value),
      .sin_value(sin_value)
  );

  always_ff @(posedge clk) begin
    cos3_q <= cos_value;
    sin3_q <= sin_value;
  end

  // Stage 4: products of the rotation
  always_ff @(posedge clk) begin
    for (int a = 0; a < MAX_ANT; a++) begin
      prod4_q[a][0] <= prod_t'(value_q[3][a].re) * prod_t'(cos3_q);
      prod4_q[a][1] <= prod_t'(value_q[3][a].im) * prod_t'(sin3_q);
      prod4_q[a][2] <= prod_t'(value_q[3][a].im) * prod_t'(cos3_q);
      prod4_q[a][3] <= prod_t'(value_q[3][a].re) * prod_t'(sin3_q);
    end
  end

  // Stage 5: round, re-spread and sum over the ports
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int a = 0; a < MAX_ANT; a++) begin
        cturn_t turned;
        cturn_t spread;
        if (bypass_q[4]) begin
          turned.re = turn_t'(value_q[4][a].re);
          turned.im = turn_t'(value_q[4][a].im);
        end else begin
          turned.re = turn_t'((prod4_q[a][0] - prod4_q[a][1] + prod_t'(1 << 14)) >>> 15);
          turned.im = turn_t'((prod4_q[a][2] + prod4_q[a][3] + prod_t'(1 << 14)) >>> 15);
        end
        spread = quarter_turn(turned, code_q[4]);
        if (first_q[4]) begin
          acc_q[a].re <= acc_t'(spread.re);
          acc_q[a].im <= acc_t'(spread.im);
        end else begin
          acc_q[a].re <= acc_q[a].re + acc_t'(spread.re);
          acc_q[a].im <= acc_q[a].im + acc_t'(spread.im);
        end
      end
    end
  end

  // Write the point in the cycle its last port is summed
  assign write_now = valid_q[STAGES] && last_q[STAGES] && !abort;

  // Keep the points of the job, bank by address modulo 4
  cplx16_t [MAX_ANT-1:0] write_data;
  logic                  write_sat;

  always_comb begin
    write_sat = 1'b0;
    for (int a = 0; a < MAX_ANT; a++) begin
      write_data[a].re = saturate(acc_q[a].re);
      write_data[a].im = saturate(acc_q[a].im);
      write_sat = write_sat || saturates(acc_q[a].re) || saturates(acc_q[a].im);
    end
  end

  assign sat_event = write_now && write_sat;

  for (genvar b = 0; b < FS_BANKS; b++) begin : g_bank
    tce_ram_1r1w #(
        .WIDTH(MAX_ANT * 32),
        .DEPTH(FS_EXT_ROWS)
    ) u_points (
        .clk    (clk),
        .wr_en  (write_now && (addr_q[STAGES][1:0] == 2'(b))),
        .wr_addr(addr_q[STAGES][FS_EXT_ADDR_W-1:2]),
        .wr_data(write_data),
        .rd_en  (ext_rd_en[b]),
        .rd_addr(ext_rd_addr[b]),
        .rd_data(ext_rd_data[b])
    );
  end

  assign busy = (state_q != EXT_IDLE) || (valid_q != '0);

  // Check invariants
`ifndef SYNTHESIS
  start_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_q == EXT_IDLE);

  several_ports_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (num_ports > (PORT_W + 1)'(1)) && (32'(num_ports) <= MAX_PORTS));

  even_shifts_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (shifts[0] == '0) && (shifts[1][0] == 1'b0) && (shifts[2][0] == 1'b0)
      && (shifts[3][0] == 1'b0) && (points[2:0] == '0));

  block_inside_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == EXT_READ) |-> (block_next_q >= 0) && (block_next_q + index_t'(4) <= pilots_q));

  lower_points_fit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && first_index[FS_SC_EXT_W-1] |-> -first_index <= index_t'(FS_EXT_HALF));

  upper_points_fit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> first_index + index_t'(points) - index_t'(pilots) <= index_t'(FS_EXT_HALF));

  distance_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == EXT_ISSUE) |-> (dist_q < dist_t'(512)) && (dist_q > -dist_t'(512)));
`endif

endmodule
