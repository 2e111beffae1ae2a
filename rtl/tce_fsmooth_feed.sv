// DFT smoothing transform feeder
module tce_fsmooth_feed
  import tce_pkg::*;
  import tce_fsmooth_table_pkg::*;
  import tce_fsmooth_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                               pass_active,
    input ctx_t                               pass_ctx,
    input logic                               pass_abort,
    input fs_epoch_t                          epoch,
    input fs_group_info_t   [  FS_GROUPS-1:0] groups,
    input pilot_idx_t       [  FS_GROUPS-1:0] received,
    input logic             [FS_WINDOW_W-1:0] window_len,
    input port_timing_tab_t                   port_timing,

    output logic    [FS_BANKS-1:0]                  buf_rd_en,
    output logic    [FS_BANKS-1:0][FS_IN_ROW_W-1:0] buf_rd_addr,
    input  cplx16_t [FS_BANKS-1:0][    MAX_ANT-1:0] buf_rd_data,

    output logic     [  FS_BANKS-1:0]               dly_rd_en,
    output dly_row_t [  FS_BANKS-1:0]               dly_rd_addr,
    input  cplx16_t  [FS_ENGINES-1:0][FS_BANKS-1:0] dly_rd_data,

    input logic         idft_done,
    input dly_quarter_t idft_job,

    input  logic    [$clog2(QUEUE_DEPTH+1)-1:0] engine_fill,
    output logic                                engine_push,
    output dft_in_t [           FS_ENGINES-1:0] engine_beat,

    input  logic      xform_room,
    output logic      xform_push,
    output fs_xform_t xform,

    output logic busy,
    output logic sat_event
);

  localparam int unsigned FWD_STAGES = 4;
  localparam int unsigned INFLIGHT_W = 4;
  localparam int unsigned PORT_STEPS = 6;

  typedef enum logic [2:0] {
    FEED_IDLE = 3'd0,
    FEED_JOB  = 3'd1,
    FEED_INV  = 3'd2,
    FEED_PORT = 3'd3,
    FEED_FWD  = 3'd4,
    FEED_EXT  = 3'd5
  } feed_state_e;

  typedef logic signed [FS_SC_EXT_W-1:0] index_t;
  typedef logic [FS_WINDOW_W-1:0] window_t;

  // Job whose IDFT is fed, waiting for its forward DFTs
  typedef struct packed {
    group_t             group;
    dly_quarter_t       quarter;
    logic               big;
    logic [FS_PT_W-1:0] points;
    logic [FS_NT_W-1:0] fwd_points;
    logic [2:0]         comb_shift;
    sc_ext_t            first_sc;
    logic [2:0]         start;
    logic [SC_W:0]      keep_first;
    logic [SC_W:0]      keep_end;
  } job_t;

  // Delay buffer row of one half of a job. A job of up to FS_PT_SMALL points
  // holds one quarter, a larger one two quarters in turn.
  function automatic dly_row_t half_row(dly_quarter_t quarter, logic big, logic half);
    dly_quarter_t second;
    second = quarter + dly_quarter_t'(1);
    if (!half) begin
      return dly_row_t'(quarter) * dly_row_t'(FS_DLY_QUARTER_ROWS);
    end else if (big) begin
      return dly_row_t'(second) * dly_row_t'(FS_DLY_QUARTER_ROWS);
    end
    return dly_row_t'(quarter) * dly_row_t'(FS_DLY_QUARTER_ROWS)
        + dly_row_t'(FS_DLY_QUARTER_ROWS / 2);
  endfunction

  feed_state_e                               state_q;
  logic                                      abort_pending_q;
  logic           [      FS_GROUPS-1:0]      job_ready;
  logic           [      FS_GROUPS-1:0][1:0] band_next_q;
  logic           [      FS_GROUPS-1:0]      band_done_q;
  logic                                      job_found;
  logic                                      job_start;
  logic                                      fwd_start;
  group_t                                    job_pick;

  // Job parameters
  group_t                                    group_q;
  logic           [                1:0]      band_q;
  // A job reads the plan fields of its group only
  /* verilator lint_off UNUSEDSIGNAL */
  fs_group_info_t                            info;
  fs_group_info_t                            fwd_info;
  logic           [               24:0]      length_prod_q;
  logic           [               29:0]      phase_prod_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [        FS_PT_W-1:0]      points_q;
  logic           [        FS_NT_W-1:0]      fwd_points_q;
  index_t                                    start_q;
  pilot_idx_t                                pilots_q;
  pilot_idx_t                                base_q;
  sc_ext_t                                   first_sc_q;
  logic           [             SC_W:0]      keep_first_q;
  logic           [             SC_W:0]      keep_end_q;
  logic           [                2:0]      comb_shift_q;
  dly_quarter_t                              quarter_q;
  logic                                      big_q;
  logic           [        FS_NT_W-1:0]      job_fwd_points_q;
  logic           [                2:0]      job_comb_shift_q;
  sc_ext_t                                   job_first_sc_q;
  logic           [             SC_W:0]      job_keep_first_q;
  logic           [             SC_W:0]      job_keep_end_q;

  // Jobs whose IDFT output is on its way to the delay buffer, oldest first
  logic                                      job_push;
  job_t                                      job_entry;
  logic                                      job_room;
  logic                                      job_waiting;
  job_t                                      job_head;
  logic                                      job_clear;
  // Only the queue's own checks use the count
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [ FS_DLY_QUARTER_W:0]      job_count;
  /* verilator lint_on UNUSEDSIGNAL */
  dly_quarter_t                              row_head_q;
  logic           [ FS_DLY_QUARTER_W:0]      quarters_used_q;
  logic           [ FS_DLY_QUARTER_W:0]      quarters_needed;
  logic           [FS_DLY_QUARTERS-1:0]      idft_ready_q;

  // Forward job
  group_t                                    fwd_group_q;
  dly_quarter_t                              fwd_quarter_q;
  logic                                      fwd_big_q;
  dly_row_t                                  fwd_row0_q;
  dly_row_t                                  fwd_row1_q;
  logic           [        FS_PT_W-1:0]      fwd_pt_q;

  // Transform walk
  logic                                      half_q;
  logic           [           PORT_W:0]      port_q;
  logic           [                9:0]      beat_q;
  logic           [                9:0]      beats;
  logic                                      issue;
  logic                                      transform_start;
  logic                                      transform_end;
  logic           [     INFLIGHT_W-1:0]      inflight_q;
  logic           [                2:0]      step_q;

  // Port window
  fs_port_t                                  port_info;
  phase_t                                    step_raw;
  phase_t                                    phase_step_q;
  logic           [      FS_WINDOW_W:0]      window_cap_q;
  window_t                                   window_pass_q;
  logic           [      FS_WINDOW_W:0]      window_q;
  logic           [               15:0]      neg_step_q;
  logic           [               15:0]      neg_comb_step_q;
  logic           [        FS_PT_W-1:0]      code_bins_q;
  logic           [                2:0]      code_phase_q;
  logic           [                2:0]      fwd_start_q;
  logic           [               27:0]      fwd_delay_prod_q;
  logic           [               27:0]      inv_delay_prod_q;
  logic           [        FS_NT_W-1:0]      length_q;
  logic           [        FS_NT_W-1:0]      fwd_delay_q;
  logic           [        FS_PT_W-1:0]      inv_delay_q;
  logic           [        FS_NT_W-1:0]      window_start_q;
  index_t                                    inv_start_q;
  logic           [        FS_PT_W-1:0]      inv_base_q;
  phase_t                                    phase_first_q;

  // Beat tags
  fs_tag_t                                   tag_fresh;
  fs_tag_t                                   tag_held_q;
  fs_tag_t                                   issue_tag;

  assign info = groups[group_q];
  assign fwd_info = groups[fwd_group_q];

  // Per-port extension
  logic                                      multi_q;
  logic                                      ext_needed;
  logic                                      ext_start;
  logic                                      ext_started_q;
  logic                                      ext_abort;
  logic                                      ext_busy;
  logic    [     PORT_W:0]                   ext_ports_q;
  logic    [MAX_PORTS-1:0][             2:0] ext_shifts_q;
  phase_t  [MAX_PORTS-1:0]                   ext_steps_q;
  logic    [ FS_BANKS-1:0]                   ext_buf_rd_en;
  logic    [ FS_BANKS-1:0][ FS_IN_ROW_W-1:0] ext_buf_rd_addr;
  logic    [ FS_BANKS-1:0]                   ext_rd_en;
  logic    [ FS_BANKS-1:0][FS_EXT_ROW_W-1:0] ext_rd_addr;
  cplx16_t [ FS_BANKS-1:0][     MAX_ANT-1:0] ext_rd_data;

  // Pick the lowest group among those with the lowest sub-band whose pilots
  // have arrived, so that the first sub-band of every group is done early
  always_comb begin
    job_found = 1'b0;
    job_pick  = '0;
    for (int g = 0; g < FS_GROUPS; g++) begin
      index_t need;
      need = index_t'($signed(groups[g].band.start[band_next_q[g]])) +
          index_t'(groups[g].band.points);
      job_ready[g] = groups[g].valid && groups[g].ready && !groups[g].fallback && !band_done_q[g]
          && (groups[g].complete || (index_t'(received[g]) >= need));
    end
    for (int b = FS_BANDS - 1; b >= 0; b--) begin
      for (int g = FS_GROUPS - 1; g >= 0; g--) begin
        if (job_ready[g] && (32'(band_next_q[g]) == b)) begin
          job_found = 1'b1;
          job_pick  = group_t'(g);
        end
      end
    end
  end

  // Take the window once per pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_pass_q <= FS_WINDOW_W'(FSMOOTH_WINDOW_RESET);
    end else if (!pass_active) begin
      window_pass_q <= window_len;
    end
  end

  // Sub-band bookkeeping per group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_next_q <= '0;
      band_done_q <= '0;
    end else if (!pass_active || pass_abort) begin
      band_next_q <= '0;
      band_done_q <= '0;
    end else if (job_start) begin
      band_next_q[job_pick] <= band_next_q[job_pick] + 2'd1;
      if (3'(band_next_q[job_pick]) + 3'd1 == groups[job_pick].band.count) begin
        band_done_q[job_pick] <= 1'b1;
      end
    end
  end

  // Start an IDFT whenever its job fits in the delay buffer, so that IDFTs
  // run ahead of the forward DFTs in the engines, and a forward DFT once the
  // IDFT of its job is in the delay buffer. The engines return transforms in
  // order, so an IDFT fed behind a forward DFT waits for all of its output.
  assign quarters_needed = (32'(groups[job_pick].band.points) > FS_PT_SMALL)
      ? (FS_DLY_QUARTER_W + 1)'(2) : (FS_DLY_QUARTER_W + 1)'(1);
  assign job_start = (state_q == FEED_IDLE) && job_found
      && (32'(quarters_used_q) + 32'(quarters_needed) <= FS_DLY_QUARTERS)
      && !abort_pending_q && !pass_abort && (inflight_q == '0);
  assign fwd_start = (state_q == FEED_IDLE) && !job_start && job_waiting
      && idft_ready_q[job_head.quarter] && !abort_pending_q && !pass_abort && (inflight_q == '0);

  // Walk the jobs
  assign beats = (state_q == FEED_FWD) ? 10'(fwd_points_q >> 2) : 10'(points_q >> 2);
  assign transform_start = issue && (beat_q == '0);
  assign transform_end = issue && (beat_q == beats - 10'd1);
  assign issue = ((state_q == FEED_INV) || (state_q == FEED_FWD))
      && (32'(engine_fill) + 32'(inflight_q) < QUEUE_DEPTH)
      && ((beat_q != '0) || (xform_room && !abort_pending_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= FEED_IDLE;
      abort_pending_q <= 1'b0;
      group_q         <= '0;
      band_q          <= '0;
      quarter_q       <= '0;
      big_q           <= 1'b0;
      half_q          <= 1'b0;
      port_q          <= '0;
      beat_q          <= '0;
      step_q          <= '0;
      row_head_q      <= '0;
      quarters_used_q <= '0;
      idft_ready_q    <= '0;
      fwd_group_q     <= '0;
      fwd_quarter_q   <= '0;
      fwd_big_q       <= 1'b0;
    end else begin
      if (pass_abort) begin
        abort_pending_q <= 1'b1;
      end
      if (idft_done) begin
        idft_ready_q[idft_job] <= 1'b1;
      end
      unique case (state_q)
        FEED_IDLE: begin
          if (abort_pending_q) begin
            abort_pending_q <= 1'b0;
            row_head_q      <= '0;
            quarters_used_q <= '0;
            idft_ready_q    <= '0;
          end else if (job_start) begin
            group_q <= job_pick;
            band_q <= band_next_q[job_pick];
            quarter_q <= row_head_q;
            big_q <= quarters_needed == (FS_DLY_QUARTER_W + 1)'(2);
            row_head_q <= row_head_q + dly_quarter_t'(quarters_needed);
            quarters_used_q <= quarters_used_q + quarters_needed;
            idft_ready_q[row_head_q] <= 1'b0;
            state_q <= FEED_JOB;
          end else if (fwd_start) begin
            fwd_group_q   <= job_head.group;
            fwd_quarter_q <= job_head.quarter;
            fwd_big_q     <= job_head.big;
            port_q        <= '0;
            step_q        <= '0;
            state_q       <= FEED_PORT;
          end
        end
        FEED_JOB: begin
          half_q  <= 1'b0;
          beat_q  <= '0;
          state_q <= (abort_pending_q || pass_abort) ? FEED_IDLE : FEED_EXT;
        end
        FEED_EXT: begin
          if (abort_pending_q || pass_abort) begin
            state_q <= FEED_IDLE;
          end else if (!ext_needed || (ext_started_q && !ext_busy)) begin
            state_q <= FEED_INV;
          end
        end
        FEED_INV, FEED_FWD: begin
          if (abort_pending_q && (beat_q == '0)) begin
            state_q <= FEED_IDLE;
          end else if (issue) begin
            beat_q <= transform_end ? '0 : beat_q + 10'd1;
            if (transform_end) begin
              half_q <= !half_q;
              if (abort_pending_q || pass_abort) begin
                state_q <= FEED_IDLE;
              end else if (half_q && (state_q == FEED_INV)) begin
                state_q <= FEED_IDLE;
              end else if (half_q) begin
                port_q <= port_q + (PORT_W + 1)'(1);
                step_q <= '0;
                if ((port_q + (PORT_W + 1)'(1)) == fwd_info.num_ports) begin
                  quarters_used_q <= quarters_used_q
                      - (fwd_big_q ? (FS_DLY_QUARTER_W + 1)'(2) : (FS_DLY_QUARTER_W + 1)'(1));
                  state_q <= FEED_IDLE;
                end else begin
                  state_q <= FEED_PORT;
                end
              end
            end
          end
        end
        FEED_PORT: begin
          step_q <= step_q + 3'd1;
          if (abort_pending_q || pass_abort) begin
            state_q <= FEED_IDLE;
          end else if (32'(step_q) == PORT_STEPS - 1) begin
            half_q  <= 1'b0;
            beat_q  <= '0;
            state_q <= FEED_FWD;
          end
        end
        default: begin
          state_q <= FEED_IDLE;
        end
      endcase
    end
  end

  // Queue the job once its IDFT is fed
  assign job_push = (state_q == FEED_INV) && issue && transform_end && half_q
      && !abort_pending_q && !pass_abort;
  assign job_clear = (state_q == FEED_IDLE) && abort_pending_q;

  always_comb begin
    job_entry            = '0;
    job_entry.group      = group_q;
    job_entry.quarter    = quarter_q;
    job_entry.big        = big_q;
    job_entry.points     = points_q;
    job_entry.fwd_points = job_fwd_points_q;
    job_entry.comb_shift = job_comb_shift_q;
    job_entry.first_sc   = job_first_sc_q;
    job_entry.start      = 3'(start_q);
    job_entry.keep_first = job_keep_first_q;
    job_entry.keep_end   = job_keep_end_q;
  end

  tce_fifo #(
      .T    (job_t),
      .DEPTH(FS_DLY_QUARTERS)
  ) u_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (job_clear),
      .in_valid (job_push),
      .in_ready (job_room),
      .in_data  (job_entry),
      .out_valid(job_waiting),
      .out_ready(fwd_start),
      .out_data (job_head),
      .count    (job_count)
  );

  // Take the forward job from the queue
  always_ff @(posedge clk) begin
    if (fwd_start) begin
      fwd_pt_q     <= job_head.points;
      fwd_points_q <= job_head.fwd_points;
      comb_shift_q <= job_head.comb_shift;
      first_sc_q   <= job_head.first_sc;
      fwd_start_q  <= job_head.start;
      keep_first_q <= job_head.keep_first;
      keep_end_q   <= job_head.keep_end;
      fwd_row0_q   <= half_row(job_head.quarter, job_head.big, 1'b0);
      fwd_row1_q   <= half_row(job_head.quarter, job_head.big, 1'b1);
    end
  end

  // Latch the sub-band of the job
  always_ff @(posedge clk) begin
    if (state_q == FEED_JOB) begin
      points_q <= info.band.points;
      job_fwd_points_q <= FS_NT_W'(info.band.points) << comb_log2(info.comb);
      job_comb_shift_q <= comb_log2(info.comb);
      start_q <= index_t'($signed(info.band.start[band_q]));
      pilots_q <= info.complete ? info.pilots : received[group_q];
      multi_q <= info.num_ports > 3'd1;
      base_q <= info.base;
      job_first_sc_q <= sc_ext_t'(info.first_sc) + (sc_ext_t'($signed(
          info.band.start[band_q]
      )) <<< comb_log2(
          info.comb
      ));
      job_keep_first_q <= (band_q == '0) ? info.alloc_first
          : info.alloc_first + (SC_W + 1)'(info.band.split[band_q-2'd1]);
      job_keep_end_q <= (3'(band_q) + 3'd1 == info.band.count) ? info.alloc_end
          : info.alloc_first + (SC_W + 1)'(info.band.split[band_q]);
    end
  end

  // Work out the window of one port
  assign port_info = fwd_info.ports[port_q[PORT_W-1:0]];
  // The producer removed the ramp of port 0 of the group's lowest user, which
  // is the group's first port, so each port keeps its difference to it
  phase_t port_step;
  phase_t lead_step;

  assign port_step = port_timing[pass_ctx][port_info.user][port_info.port].valid
      ? port_timing[pass_ctx][port_info.user][port_info.port].phase_step : '0;
  assign lead_step = port_timing[pass_ctx][fwd_info.ports[0].user][0].valid
      ? port_timing[pass_ctx][fwd_info.ports[0].user][0].phase_step : '0;
  assign step_raw = port_step - lead_step;

  // Shift relative to the group's first port, whose code the producer removed
  logic [2:0] code_rel;

  assign code_rel = port_info.shift - fwd_info.ports[0].shift;

  always_ff @(posedge clk) begin
    if (state_q == FEED_PORT) begin
      unique case (step_q)
        3'd0: begin
          phase_step_q    <= step_raw;
          window_cap_q    <= (FS_WINDOW_W + 1)'((13'd512 * 13'(fwd_info.spacing)) >> comb_shift_q);
          neg_step_q      <= 16'd0 - step_raw;
          neg_comb_step_q <= (16'd0 - step_raw) << comb_shift_q;
          code_bins_q     <= FS_PT_W'(code_rel) * (fwd_pt_q >> 3);
          code_phase_q    <= 3'(code_rel * fwd_start_q);
        end
        3'd1: begin
          window_q         <= ((FS_WINDOW_W + 1)'(window_pass_q) < window_cap_q)
              ? (FS_WINDOW_W + 1)'(window_pass_q) : window_cap_q;
          phase_prod_q <= 30'($signed(phase_step_q) * $signed(first_sc_q));
        end
        3'd2: begin
          length_prod_q    <= 25'(fwd_points_q) * 25'(window_q);
          fwd_delay_prod_q <= 28'(fwd_points_q) * 28'(neg_step_q);
          inv_delay_prod_q <= 28'(fwd_pt_q) * 28'(neg_comb_step_q);
          // Rotate back the code value at the sub-band's first pilot too
          phase_first_q    <= phase_t'(phase_prod_q) + phase_t'({code_phase_q, 13'd0});
        end
        3'd3: begin
          logic [FS_NT_W:0] fwd_round;
          logic [FS_PT_W:0] inv_round;
          length_q <= (length_prod_q[24:12] == '0) ? FS_NT_W'(1) : FS_NT_W'(length_prod_q[24:12]);
          fwd_round = (FS_NT_W + 1)'((fwd_delay_prod_q + 28'(1 << 15)) >> 16);
          inv_round = (FS_PT_W + 1)'((inv_delay_prod_q + 28'(1 << 15)) >> 16);
          fwd_delay_q <= (fwd_round >= (FS_NT_W + 1)'(fwd_points_q)) ? '0 : FS_NT_W'(fwd_round);
          inv_delay_q <= (inv_round >= (FS_PT_W + 1)'(fwd_pt_q)) ? '0 : FS_PT_W'(inv_round);
        end
        3'd4: begin
          index_t window_first;
          window_first = index_t'(fwd_delay_q) - index_t'(FS_NT_W'(length_q >> 2));
          window_start_q <= (window_first < 0) ? FS_NT_W'(window_first + index_t'(fwd_points_q))
              : FS_NT_W'(window_first);
          inv_start_q <= index_t'(inv_delay_q) - index_t'(FS_NT_W'(length_q >> 2)) - index_t'(code_bins_q);
        end
        default: begin
          index_t inv_start;
          inv_start = inv_start_q;
          if (inv_start < 0) begin
            inv_start = inv_start + index_t'(fwd_pt_q);
          end
          if (inv_start < 0) begin
            inv_start = inv_start + index_t'(fwd_pt_q);
          end
          inv_base_q <= FS_PT_W'(inv_start);
        end
      endcase
    end
  end

  // Build the extension points of a multi-port job before its IDFT
  always_ff @(posedge clk) begin
    if (state_q == FEED_JOB) begin
      for (int p = 0; p < MAX_PORTS; p++) begin
        phase_t step;
        phase_t lead;
        step = port_timing[pass_ctx][info.ports[p].user][info.ports[p].port].valid
            ? port_timing[pass_ctx][info.ports[p].user][info.ports[p].port].phase_step : '0;
        lead = port_timing[pass_ctx][info.ports[0].user][0].valid
            ? port_timing[pass_ctx][info.ports[0].user][0].phase_step : '0;
        ext_shifts_q[p] <= (32'(p) < 32'(info.num_ports)) ? info.ports[p].shift - info.ports[0].shift
            : '0;
        ext_steps_q[p] <= (32'(p) < 32'(info.num_ports)) ? step - lead : '0;
      end
      ext_ports_q <= (PORT_W + 1)'(info.num_ports);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext_started_q <= 1'b0;
    end else begin
      ext_started_q <= (state_q == FEED_EXT) && (ext_started_q || ext_start);
    end
  end

  // A job that starts before its group's last pilot has arrived ends below the
  // received count, so it has no upper extension and its lower edge blocks lie
  // below that count too. The received count then stands for the pilot count.
  assign ext_needed = multi_q
      && ((start_q < 0) || (start_q + index_t'(points_q) > index_t'(pilots_q)));
  assign ext_start = (state_q == FEED_EXT) && ext_needed && !ext_started_q
      && !abort_pending_q && !pass_abort;
  assign ext_abort = pass_abort || ((state_q == FEED_EXT) && abort_pending_q);

  tce_fsmooth_ext u_ext (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (ext_start),
      .abort      (ext_abort),
      .base       (base_q),
      .pilots     (pilots_q),
      .comb_shift (job_comb_shift_q),
      .first_index(start_q),
      .points     (points_q),
      .num_ports  (ext_ports_q),
      .shifts     (ext_shifts_q),
      .steps      (ext_steps_q),
      .buf_rd_en  (ext_buf_rd_en),
      .buf_rd_addr(ext_buf_rd_addr),
      .buf_rd_data(buf_rd_data),
      .ext_rd_en  (ext_rd_en),
      .ext_rd_addr(ext_rd_addr),
      .ext_rd_data(ext_rd_data),
      .busy       (ext_busy),
      .sat_event  (sat_event)
  );

  // Tag every beat of a transform as its first beat
  always_comb begin
    tag_fresh         = '0;
    tag_fresh.epoch   = epoch;
    tag_fresh.forward = (state_q == FEED_FWD);
    tag_fresh.half    = half_q;
    tag_fresh.port    = port_t'(port_q);
    tag_fresh.group   = (state_q == FEED_FWD) ? fwd_group_q : group_q;
    issue_tag         = (beat_q == '0) ? tag_fresh : tag_held_q;
  end

  always_ff @(posedge clk) begin
    if (transform_start) begin
      tag_held_q <= tag_fresh;
    end
  end

  // Count beats between issue and push
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + INFLIGHT_W'(issue) - INFLIGHT_W'(engine_push);
    end
  end

  // Read the pilots, extension points and IDFT output of each beat
  tce_fsmooth_read u_read (
      .clk            (clk),
      .rst_n          (rst_n),
      .issue          (issue),
      .inverse        (state_q == FEED_INV),
      .forward        (state_q == FEED_FWD),
      .transform_end  (transform_end),
      .index_clear    (state_q == FEED_JOB || state_q == FEED_PORT),
      .first_beat     (beat_q == '0),
      .last_beat      (beat_q == beats - 10'd1),
      .half           (half_q),
      .issue_tag      (issue_tag),
      .first_index    (start_q),
      .pilots         (pilots_q),
      .base           (base_q),
      .multi_port     (multi_q),
      .points         (points_q),
      .fwd_points     (fwd_points_q),
      .fwd_idft_points(fwd_pt_q),
      .window_start   (window_start_q),
      .window_length  (length_q),
      .idft_base      (inv_base_q),
      .fwd_row0       (fwd_row0_q),
      .fwd_row1       (fwd_row1_q),
      .ext_active     (state_q == FEED_EXT),
      .ext_buf_rd_en  (ext_buf_rd_en),
      .ext_buf_rd_addr(ext_buf_rd_addr),
      .ext_rd_en      (ext_rd_en),
      .ext_rd_addr    (ext_rd_addr),
      .ext_rd_data    (ext_rd_data),
      .buf_rd_en      (buf_rd_en),
      .buf_rd_addr    (buf_rd_addr),
      .buf_rd_data    (buf_rd_data),
      .dly_rd_en      (dly_rd_en),
      .dly_rd_addr    (dly_rd_addr),
      .dly_rd_data    (dly_rd_data),
      .engine_push    (engine_push),
      .engine_beat    (engine_beat)
  );

  // Describe each transform to the collector
  assign xform_push = transform_start;

  always_comb begin
    xform = '0;
    xform.forward = (state_q == FEED_FWD);
    xform.half = half_q;
    xform.job = (state_q == FEED_FWD) ? fwd_quarter_q : quarter_q;
    xform.dly_row = (state_q == FEED_FWD) ? half_row(fwd_quarter_q, fwd_big_q, half_q) :
        half_row(quarter_q, big_q, half_q);
    xform.job_last    = (state_q == FEED_FWD) && half_q
        && ((port_q + (PORT_W + 1)'(1)) == fwd_info.num_ports);
    xform.group = (state_q == FEED_FWD) ? fwd_group_q : group_q;
    xform.slot = port_info.slot;
    xform.beats = beats;
    xform.first_sc = first_sc_q;
    xform.keep_first = keep_first_q;
    xform.keep_end = keep_end_q;
    xform.phase_step = phase_step_q;
    xform.phase_first = phase_first_q;
    xform.recip = fwd_info.band.recip;
    xform.shift = fwd_info.band.shift;
  end

  assign busy = (state_q != FEED_IDLE) || (inflight_q != '0) || ext_busy;

  // Check invariants
`ifndef SYNTHESIS
  inflight_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(inflight_q) <= FWD_STAGES + 1);

  window_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == FEED_FWD) |-> 32'(length_q) <= 32'(fwd_pt_q));

  delay_buffer_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == FEED_JOB) |-> 32'(info.band.points) <= FS_PT_MAX);

  job_queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_room);

  quarters_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(quarters_used_q) <= FS_DLY_QUARTERS);

  job_fits_quarters_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == FEED_JOB) |-> 32'(info.band.points) <= (big_q ? FS_PT_MAX : FS_PT_SMALL));

  forward_size_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == FEED_FWD) |-> 32'(fwd_points_q) <= DFT_MAX_POINTS);
`endif

endmodule
