// DFT smoothing input capture
module tce_fsmooth_in
  import tce_pkg::*;
  import tce_fsmooth_table_pkg::*;
  import tce_fsmooth_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input ctx_cfg_t [NUM_CTX-1:0] ctx_cfg,
    input logic     [NUM_CTX-1:0] ctx_flush,

    input  logic      seq_valid,
    output logic      seq_ready,
    input  comb_seq_t seq,

    input logic pass_done,
    input logic engines_clear,

    output logic                           pass_active,
    output ctx_t                           pass_ctx,
    output pidx_t                          pass_pidx,
    output sym_t                           pass_sym,
    output logic                           pass_abort,
    output fs_epoch_t                      epoch,
    output logic                           input_complete,
    output logic                           setup_idle,
    output logic           [       SC_W:0] in_position,
    output fs_group_info_t [FS_GROUPS-1:0] groups,
    output pilot_idx_t     [FS_GROUPS-1:0] received,

    output logic       [FS_SLOTS-1:0] holder_valid,
    output fs_holder_t [FS_SLOTS-1:0] holder,

    output logic              fallback_valid,
    output fsmooth_fallback_t fallback,

    input  logic    [FS_BANKS-1:0][FS_IN_ROW_W-1:0] buf_rd_addr,
    input  logic    [FS_BANKS-1:0]                  buf_rd_en,
    output cplx16_t [FS_BANKS-1:0][    MAX_ANT-1:0] buf_rd_data
);

  typedef enum logic [1:0] {
    SETUP_IDLE  = 2'd0,
    SETUP_BAND  = 2'd1,
    SETUP_PORTS = 2'd2,
    SETUP_SLOTS = 2'd3
  } setup_state_e;

  logic                                     live_q;
  logic                                     active_q;
  ctx_t                                     ctx_q;
  pidx_t                                    pidx_q;
  sym_t                                     sym_q;
  logic                                     complete_q;
  fs_epoch_t                                epoch_q;
  logic           [                 SC_W:0] position_q;
  logic           [           FS_GROUP_W:0] group_count_q;
  pilot_idx_t                               reserve_q;
  fs_group_info_t [          FS_GROUPS-1:0] group_q;
  pilot_idx_t     [          FS_GROUPS-1:0] received_q;
  group_t         [          MAX_USERS-1:0] user_group_q;
  logic                                     abort;
  logic                                     accept;
  user_t                                    lead;
  group_t                                   beat_group;
  pilot_idx_t                               beat_index;
  pilot_idx_t                               beat_address;
  // Users are read for their plan fields only
  /* verilator lint_off UNUSEDSIGNAL */
  user_cfg_t                                lead_cfg;
  user_cfg_t                                setup_cfg;
  band_t                                    setup_band;
  logic           [$clog2(FS_GROUPS+1)-1:0] setup_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Buffer write stage
  logic                                     wr_valid_q;
  pilot_idx_t                               wr_address_q;
  cplx16_t        [            MAX_ANT-1:0] wr_data_q;

  // Setup queue and state
  setup_state_e                             setup_state_q;
  logic                                     setup_push;
  logic                                     setup_room;
  logic                                     setup_pop;
  logic                                     setup_valid;
  group_t                                   setup_head;
  group_t                                   setup_group_q;
  logic           [          MAX_USERS-1:0] setup_users_q;
  user_t                                    setup_user;
  logic           [                 SC_W:0] holder_end_q  [FS_SLOTS];
  logic           [           FS_SLOTS-1:0] slot_free;
  oslot_t         [          MAX_PORTS-1:0] slot_pick;
  logic           [                    2:0] free_count;
  logic           [                    3:0] spacing;

  assign abort = active_q && ctx_flush[ctx_q];
  assign seq_ready = live_q && !complete_q && (ctx_flush == '0) && (active_q || engines_clear);
  assign accept = seq_valid && seq_ready;

  assign pass_active = active_q;
  assign pass_ctx = ctx_q;
  assign pass_pidx = pidx_q;
  assign pass_sym = sym_q;
  assign pass_abort = abort;
  assign epoch = epoch_q;
  assign input_complete = complete_q;
  assign in_position = position_q;
  assign groups = group_q;
  assign received = received_q;
  assign setup_idle = (setup_state_q == SETUP_IDLE) && !setup_valid;

  // Open the input one cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Find the lead user and the group of a beat
  always_comb begin
    lead = '0;
    for (int u = MAX_USERS - 1; u >= 0; u--) begin
      if (seq.users[u]) begin
        lead = user_t'(u);
      end
    end
    beat_group = seq.first ? group_t'(group_count_q) : user_group_q[lead];
    beat_index = seq.first ? '0 : received_q[beat_group];
    beat_address = (seq.first ? reserve_q : group_q[beat_group].base) + beat_index;
    lead_cfg = ctx_cfg[seq.ctx].users[lead];
  end

  // Track the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      ctx_q         <= '0;
      pidx_q        <= '0;
      sym_q         <= '0;
      complete_q    <= 1'b0;
      epoch_q       <= '0;
      position_q    <= '0;
      group_count_q <= '0;
      reserve_q     <= '0;
    end else if (abort || pass_done) begin
      active_q      <= 1'b0;
      complete_q    <= 1'b0;
      position_q    <= '0;
      group_count_q <= '0;
      reserve_q     <= '0;
      if (abort) begin
        epoch_q <= epoch_q + fs_epoch_t'(1);
      end
    end else if (accept && (active_q || seq.first)) begin
      active_q   <= 1'b1;
      ctx_q      <= seq.ctx;
      pidx_q     <= seq.pidx;
      sym_q      <= seq.sym;
      position_q <= (SC_W + 1)'(seq.sc) + (SC_W + 1)'(1);
      if (seq.pass_last) begin
        complete_q <= 1'b1;
      end
      if (seq.first) begin
        group_count_q <= group_count_q + (FS_GROUP_W + 1)'(1);
        reserve_q     <= reserve_q + pilot_idx_t'(lead_cfg.pilot_count);
      end
    end
  end

  // Record each beat in its group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q      <= '0;
      received_q   <= '0;
      user_group_q <= '0;
    end else if (abort || pass_done) begin
      for (int g = 0; g < FS_GROUPS; g++) begin
        group_q[g].valid <= 1'b0;
        group_q[g].ready <= 1'b0;
      end
    end else begin
      if (accept && (active_q || seq.first)) begin
        received_q[beat_group] <= beat_index + pilot_idx_t'(1);
        if (seq.first) begin
          group_q[beat_group]          <= '0;
          group_q[beat_group].valid    <= 1'b1;
          group_q[beat_group].users    <= seq.users;
          group_q[beat_group].base     <= reserve_q;
          group_q[beat_group].first_sc <= seq.sc;
          group_q[beat_group].fault    <= seq.fault;
          group_q[beat_group].complete <= seq.last;
          for (int u = 0; u < MAX_USERS; u++) begin
            if (seq.users[u]) begin
              user_group_q[u] <= beat_group;
            end
          end
        end else begin
          group_q[beat_group].fault    <= group_q[beat_group].fault || seq.fault;
          group_q[beat_group].complete <= seq.last;
        end
        if (seq.last) begin
          group_q[beat_group].pilots <= beat_index + pilot_idx_t'(1);
        end
      end

      // Fill in the plan of a group
      if (setup_state_q == SETUP_BAND) begin
        group_q[setup_group_q].comb <= setup_cfg.comb;
        group_q[setup_group_q].alloc_first <= (SC_W + 1)'(setup_cfg.prb_start) * (SC_W + 1)'(SC_PER_PRB);
        group_q[setup_group_q].alloc_end <=
            ((SC_W + 1)'(setup_cfg.prb_start) + (SC_W + 1)'(setup_cfg.prb_count))
            * (SC_W + 1)'(SC_PER_PRB);
        group_q[setup_group_q].band <= setup_band;
        group_q[setup_group_q].fallback <= (setup_band.count == 3'd0);
      end
      if (setup_state_q == SETUP_PORTS) begin
        for (int l = 0; l < MAX_LAYERS; l++) begin
          if (32'(l) < 32'(setup_cfg.layers)) begin
            group_q[setup_group_q].ports[2'(group_q[setup_group_q].num_ports+3'(l))].user <= setup_user;
            group_q[setup_group_q].ports[2'(group_q[setup_group_q].num_ports+3'(l))].port <= port_t'(l);
            group_q[setup_group_q].ports[2'(group_q[setup_group_q].num_ports+3'(l))].shift <=
                3'(setup_cfg.cshift[l]) + {setup_cfg.cover_code[l], 2'b00};
          end
        end
        group_q[setup_group_q].num_ports <= group_q[setup_group_q].num_ports + setup_cfg.layers;
      end
      if (setup_state_q == SETUP_SLOTS) begin
        for (int p = 0; p < MAX_PORTS; p++) begin
          group_q[setup_group_q].ports[p].slot <= slot_pick[p];
        end
        group_q[setup_group_q].spacing <= spacing;
        group_q[setup_group_q].ready   <= 1'b1;
      end
    end
  end

  // Write the pilot buffer, four banks by address
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= accept && (active_q || seq.first) && !abort;
    end
  end

  always_ff @(posedge clk) begin
    wr_address_q <= beat_address;
    wr_data_q    <= seq.z;
  end

  for (genvar b = 0; b < FS_BANKS; b++) begin : g_bank
    tce_ram_1r1w #(
        .WIDTH(MAX_ANT * 32),
        .DEPTH(FS_IN_ROWS)
    ) u_pilot_ram (
        .clk    (clk),
        .wr_en  (wr_valid_q && (wr_address_q[1:0] == 2'(b))),
        .wr_addr(wr_address_q[FS_PILOT_W-1:2]),
        .wr_data(wr_data_q),
        .rd_en  (buf_rd_en[b]),
        .rd_addr(buf_rd_addr[b]),
        .rd_data(buf_rd_data[b])
    );
  end

  // Queue new groups for setup
  assign setup_push = accept && seq.first && !abort;

  tce_fifo #(
      .T    (group_t),
      .DEPTH(FS_GROUPS)
  ) u_setup_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort || pass_done),
      .in_valid (setup_push),
      .in_ready (setup_room),
      .in_data  (beat_group),
      .out_valid(setup_valid),
      .out_ready(setup_pop),
      .out_data (setup_head),
      .count    (setup_count)
  );

  assign setup_pop = (setup_state_q == SETUP_IDLE) && setup_valid;

  // Walk the users of a group, lowest first
  always_comb begin
    setup_user = '0;
    for (int u = MAX_USERS - 1; u >= 0; u--) begin
      if (setup_users_q[u]) begin
        setup_user = user_t'(u);
      end
    end
    setup_cfg = ctx_cfg[ctx_q].users[setup_user];
  end

  assign setup_band = band_lookup(setup_cfg.comb, setup_cfg.prb_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_state_q <= SETUP_IDLE;
      setup_group_q <= '0;
      setup_users_q <= '0;
    end else if (abort || pass_done) begin
      setup_state_q <= SETUP_IDLE;
    end else begin
      unique case (setup_state_q)
        SETUP_IDLE: begin
          if (setup_valid) begin
            setup_group_q <= setup_head;
            setup_users_q <= group_q[setup_head].users;
            setup_state_q <= SETUP_BAND;
          end
        end
        SETUP_BAND: begin
          setup_state_q <= SETUP_PORTS;
        end
        SETUP_PORTS: begin
          setup_users_q[setup_user] <= 1'b0;
          if ((setup_users_q & ~(MAX_USERS'(1) << setup_user)) == '0) begin
            setup_state_q <= SETUP_SLOTS;
          end
        end
        default: begin
          setup_state_q <= SETUP_IDLE;
        end
      endcase
    end
  end

  // Pick the lowest free output slots, in port order. Groups arrive in order
  // of allocation start, so this is first-fit over intervals.
  always_comb begin
    for (int s = 0; s < FS_SLOTS; s++) begin
      slot_free[s] = holder_end_q[s] <= group_q[setup_group_q].alloc_first;
    end
    slot_pick  = '0;
    free_count = '0;
    for (int s = 0; s < FS_SLOTS; s++) begin
      if (slot_free[s]) begin
        if (free_count < 3'(MAX_PORTS)) begin
          slot_pick[free_count[1:0]] = oslot_t'(s);
        end
        free_count = free_count + 3'd1;
      end
    end
  end

  // Find the closest pair of shifts
  always_comb begin
    spacing = 4'd8;
    for (int i = 0; i < MAX_PORTS; i++) begin
      for (int j = i + 1; j < MAX_PORTS; j++) begin
        logic [2:0] distance;
        logic [2:0] back;
        distance = group_q[setup_group_q].ports[i].shift - group_q[setup_group_q].ports[j].shift;
        back = 3'd0 - distance;
        if (32'(j) < 32'(group_q[setup_group_q].num_ports)) begin
          if ({1'b0, distance} < spacing) begin
            spacing = {1'b0, distance};
          end
          if ({1'b0, back} < spacing) begin
            spacing = {1'b0, back};
          end
        end
      end
    end
    if (spacing == 4'd0) begin
      spacing = 4'd1;
    end
  end

  // Hand the ports to their output slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < FS_SLOTS; s++) begin
        holder_end_q[s] <= '0;
      end
    end else if (abort || pass_done) begin
      for (int s = 0; s < FS_SLOTS; s++) begin
        holder_end_q[s] <= '0;
      end
    end else if ((setup_state_q == SETUP_SLOTS) && !group_q[setup_group_q].fallback) begin
      for (int p = 0; p < MAX_PORTS; p++) begin
        if (32'(p) < 32'(group_q[setup_group_q].num_ports)) begin
          holder_end_q[slot_pick[p]] <= group_q[setup_group_q].alloc_end;
        end
      end
    end
  end

  always_comb begin
    holder_valid = '0;
    holder       = '0;
    if ((setup_state_q == SETUP_SLOTS) && !group_q[setup_group_q].fallback && !abort) begin
      for (int p = 0; p < MAX_PORTS; p++) begin
        if (32'(p) < 32'(group_q[setup_group_q].num_ports)) begin
          holder_valid[slot_pick[p]]       = 1'b1;
          holder[slot_pick[p]].group       = setup_group_q;
          holder[slot_pick[p]].user        = group_q[setup_group_q].ports[p].user;
          holder[slot_pick[p]].port        = group_q[setup_group_q].ports[p].port;
          holder[slot_pick[p]].alloc_first = group_q[setup_group_q].alloc_first;
          holder[slot_pick[p]].alloc_end   = group_q[setup_group_q].alloc_end;
        end
      end
    end
  end

  // Report groups left to linear interpolation
  assign fallback_valid = (setup_state_q == SETUP_SLOTS) && group_q[setup_group_q].fallback && !abort;
  assign fallback.ctx = ctx_q;
  assign fallback.pidx = pidx_q;
  assign fallback.sym = sym_q;
  assign fallback.users = group_q[setup_group_q].users;

  // Check invariants
`ifndef SYNTHESIS
  seq_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_valid && !seq_ready && !(|ctx_flush) |=> (seq_valid && $stable(
      seq
  )) || ctx_flush[$past(
      seq.ctx
  )]);

  first_opens_pass_a :
  assert property (@(posedge clk) disable iff (!rst_n) accept && !active_q |-> seq.first);

  pass_tags_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && active_q |-> seq.ctx == ctx_q && seq.pidx == pidx_q && seq.sym == sym_q);

  group_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && seq.first |-> group_count_q < (FS_GROUP_W + 1)'(FS_GROUPS));

  buffer_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> 32'(beat_address) < FS_IN_ROWS * FS_BANKS);

  pilots_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && active_q |-> (SC_W + 1)'(seq.sc) >= position_q);

  setup_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) setup_push |-> setup_room);

  slots_suffice_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (setup_state_q == SETUP_SLOTS) && !group_q[setup_group_q].fallback
      |-> free_count >= group_q[setup_group_q].num_ports);

  ports_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (setup_state_q == SETUP_PORTS)
      |-> 32'(group_q[setup_group_q].num_ports) + 32'(setup_cfg.layers) <= MAX_PORTS);

  pilot_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && seq.last && (active_q || seq.first)
      |-> 32'(beat_index) + 1 == 32'(ctx_cfg[seq.ctx].users[lead].pilot_count));

  // Groups must reach their slots in order of allocation start, because the
  // lowest free slots then never need more than the ports on one PRB.
  logic [SC_W:0] setup_first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_first_q <= '0;
    end else if (abort || pass_done) begin
      setup_first_q <= '0;
    end else if (setup_state_q == SETUP_SLOTS) begin
      setup_first_q <= group_q[setup_group_q].alloc_first;
    end
  end

  slots_in_start_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (setup_state_q == SETUP_SLOTS) |-> group_q[setup_group_q].alloc_first >= setup_first_q);
`endif

endmodule
