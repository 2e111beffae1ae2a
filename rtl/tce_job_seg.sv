// Segment table walk and storage
module tce_job_seg
  import tce_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start,
    input  logic              abandon,
    input  ctx_t              walk_ctx,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the carrier and the user ranges are walked
    input  ctx_cfg_t          job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              done,
    output logic        [8:0] count,
    input  logic              rd_a_valid,
    input  seg_rd_req_t       rd_a_req,
    output seg_entry_t        rd_a_entry,
    input  logic              rd_b_valid,
    input  seg_rd_req_t       rd_b_req,
    output seg_entry_t        rd_b_entry
);

  localparam int unsigned SEG_WIDTH = $bits(seg_entry_t);
  localparam int unsigned SEG_DEPTH = NUM_CTX * (2 ** SEG_W);
  localparam int unsigned SEG_ADDR_W = $clog2(SEG_DEPTH);
  localparam int unsigned END_W = PRB_W + 1;
  localparam int unsigned POS_W = 5;
  localparam int unsigned GROUP_SIZE = 4;
  localparam int unsigned NUM_GROUPS = MAX_USERS / GROUP_SIZE;

  // Walk counter
  logic                                   walking_q;
  prb_t                                   prb_q;
  ctx_t                                   ctx_q;

  // Pipeline stages
  logic                                   m_valid_q;
  logic                                   m_last_q;
  prb_t                                   m_prb_q;
  logic       [ MAX_USERS-1:0][      2:0] m_layers_q;
  logic                                   p_valid_q;
  logic                                   p_last_q;
  prb_t                                   p_prb_q;
  logic       [ MAX_USERS-1:0][      2:0] p_layers_q;
  logic       [ MAX_USERS-1:0][POS_W-1:0] p_pre_q;
  logic       [NUM_GROUPS-1:0][POS_W-1:0] p_total_q;
  logic                                   o_valid_q;
  logic                                   o_last_q;
  prb_t                                   o_prb_q;
  logic       [ MAX_USERS-1:0][      2:0] o_layers_q;
  logic       [ MAX_USERS-1:0][POS_W-1:0] o_pos_q;
  logic                                   e_valid_q;
  logic                                   e_last_q;
  seg_entry_t                             e_entry_q;
  logic                                   s_valid_q;
  logic                                   s_last_q;
  seg_entry_t                             s_entry_q;

  // Segment state
  logic                                   open_q;
  seg_entry_t                             open_entry_q;
  seg_t                                   open_index_q;
  logic       [           8:0]            count_q;
  logic                                   done_q;
  logic                                   wr_en_q;
  logic       [SEG_ADDR_W-1:0]            wr_addr_q;
  seg_entry_t                             wr_data_q;

  logic                                   walk_last;
  logic                                   extend;

  // Step through the carrier's PRBs
  assign walk_last = (9'(prb_q) + 9'd1 >= 9'(job.carrier_prb));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q <= 1'b0;
      prb_q     <= '0;
      ctx_q     <= '0;
    end else if (abandon) begin
      walking_q <= 1'b0;
    end else if (start) begin
      walking_q <= (job.carrier_prb != '0);
      prb_q     <= '0;
      ctx_q     <= walk_ctx;
    end else if (walking_q) begin
      prb_q <= prb_q + prb_t'(1);
      if (walk_last) begin
        walking_q <= 1'b0;
      end
    end
  end

  // Find the users on the PRB
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid_q  <= 1'b0;
      m_last_q   <= 1'b0;
      m_prb_q    <= '0;
      m_layers_q <= '0;
    end else begin
      m_valid_q <= walking_q && !abandon;
      m_last_q  <= walking_q && walk_last;
      m_prb_q   <= prb_q;
      for (int u = 0; u < MAX_USERS; u++) begin
        logic [END_W-1:0] prb_end;
        prb_end = END_W'(job.users[u].prb_start) + END_W'(job.users[u].prb_count);
        m_layers_q[u] <= (job.users[u].valid && (job.users[u].prb_start <= prb_q)
            && (END_W'(prb_q) < prb_end)) ? job.users[u].layers : 3'd0;
      end
    end
  end

  // Prefix sums of layers within groups of four users
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid_q  <= 1'b0;
      p_last_q   <= 1'b0;
      p_prb_q    <= '0;
      p_layers_q <= '0;
      p_pre_q    <= '0;
      p_total_q  <= '0;
    end else begin
      p_valid_q  <= m_valid_q && !abandon;
      p_last_q   <= m_last_q;
      p_prb_q    <= m_prb_q;
      p_layers_q <= m_layers_q;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        logic [POS_W-1:0] sum;
        sum = '0;
        for (int i = 0; i < GROUP_SIZE; i++) begin
          p_pre_q[g*GROUP_SIZE+i] <= sum;
          sum = sum + POS_W'(m_layers_q[g*GROUP_SIZE+i]);
        end
        p_total_q[g] <= sum;
      end
    end
  end

  // Layer position of each user on the PRB
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o_valid_q  <= 1'b0;
      o_last_q   <= 1'b0;
      o_prb_q    <= '0;
      o_layers_q <= '0;
      o_pos_q    <= '0;
    end else begin
      logic [POS_W-1:0] base;
      o_valid_q  <= p_valid_q && !abandon;
      o_last_q   <= p_last_q;
      o_prb_q    <= p_prb_q;
      o_layers_q <= p_layers_q;
      base = '0;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int i = 0; i < GROUP_SIZE; i++) begin
          o_pos_q[g*GROUP_SIZE+i] <= base + p_pre_q[g*GROUP_SIZE+i];
        end
        base = base + p_total_q[g];
      end
    end
  end

  // Fill the layer entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid_q <= 1'b0;
      e_last_q  <= 1'b0;
      e_entry_q <= '0;
    end else begin
      seg_entry_t entry;
      entry           = '0;
      entry.prb_first = o_prb_q;
      entry.prb_count = 2'd1;
      for (int l = 0; l < MAX_LAYERS; l++) begin
        for (int u = 0; u < MAX_USERS; u++) begin
          if ((o_layers_q[u] != '0) && (o_pos_q[u] <= POS_W'(l))
              && (POS_W'(l) < o_pos_q[u] + POS_W'(o_layers_q[u]))) begin
            entry.layer_valid[l] = 1'b1;
            entry.layer_user[l]  = entry.layer_user[l] | user_t'(u);
            entry.layer_port[l]  = entry.layer_port[l] | port_t'(POS_W'(l) - o_pos_q[u]);
          end
        end
      end
      for (int u = 0; u < MAX_USERS; u++) begin
        if ((o_layers_q[u] != '0) && (o_pos_q[u] == '0)) begin
          entry.sym_first = entry.sym_first | job.users[u].sym_first;
          entry.sym_last  = entry.sym_last | job.users[u].sym_last;
        end
      end
      e_valid_q <= o_valid_q && !abandon;
      e_last_q  <= o_last_q;
      e_entry_q <= entry;
    end
  end

  // Sort the layer entries by comb offset and effective shift, with unused
  // entries last, so that the order does not follow the descriptor's
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_valid_q <= 1'b0;
      s_last_q  <= 1'b0;
      s_entry_q <= '0;
    end else begin
      seg_entry_t       entry;
      logic       [6:0] key   [MAX_LAYERS];
      entry = e_entry_q;
      for (int l = 0; l < MAX_LAYERS; l++) begin
        key[l] = entry.layer_valid[l] ?
            {1'b0, job.users[entry.layer_user[l]].comb_offset,
             job.users[entry.layer_user[l]].cshift[entry.layer_port[l]][2:0]
             + {job.users[entry.layer_user[l]].cover_code[entry.layer_port[l]], 2'b00}} : 7'h7F;
      end
      for (int round = 0; round < MAX_LAYERS; round++) begin
        for (int l = round & 1; l < MAX_LAYERS - 1; l += 2) begin
          if (key[l] > key[l+1]) begin
            logic  [6:0] key_swap;
            logic        valid_swap;
            user_t       user_swap;
            port_t       port_swap;
            key_swap               = key[l];
            key[l]                 = key[l+1];
            key[l+1]               = key_swap;
            valid_swap             = entry.layer_valid[l];
            entry.layer_valid[l]   = entry.layer_valid[l+1];
            entry.layer_valid[l+1] = valid_swap;
            user_swap              = entry.layer_user[l];
            entry.layer_user[l]    = entry.layer_user[l+1];
            entry.layer_user[l+1]  = user_swap;
            port_swap              = entry.layer_port[l];
            entry.layer_port[l]    = entry.layer_port[l+1];
            entry.layer_port[l+1]  = port_swap;
          end
        end
      end
      s_valid_q <= e_valid_q && !abandon;
      s_last_q  <= e_last_q;
      s_entry_q <= entry;
    end
  end

  // Extend or open a segment
  assign extend = open_q && s_entry_q.prb_first[0]
      && (open_entry_q.prb_first == s_entry_q.prb_first - prb_t'(1))
      && (open_entry_q.layer_valid == s_entry_q.layer_valid)
      && (open_entry_q.layer_user == s_entry_q.layer_user)
      && (open_entry_q.layer_port == s_entry_q.layer_port);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= 1'b0;
      open_entry_q <= '0;
      open_index_q <= '0;
      count_q      <= '0;
      done_q       <= 1'b0;
      wr_en_q      <= 1'b0;
      wr_addr_q    <= '0;
      wr_data_q    <= '0;
    end else begin
      done_q  <= s_valid_q && s_last_q && !abandon;
      wr_en_q <= 1'b0;
      if (start || abandon) begin
        open_q  <= 1'b0;
        count_q <= '0;
      end else if (s_valid_q) begin
        if (s_entry_q.layer_valid == '0) begin
          open_q <= 1'b0;
        end else if (extend) begin
          seg_entry_t entry;
          entry           = open_entry_q;
          entry.prb_count = 2'd2;
          open_q    <= 1'b0;
          wr_en_q   <= 1'b1;
          wr_addr_q <= {ctx_q, open_index_q};
          wr_data_q <= entry;
        end else begin
          open_q       <= 1'b1;
          open_entry_q <= s_entry_q;
          open_index_q <= seg_t'(count_q);
          count_q      <= count_q + 9'd1;
          wr_en_q      <= 1'b1;
          wr_addr_q    <= {ctx_q, seg_t'(count_q)};
          wr_data_q    <= s_entry_q;
        end
      end
    end
  end

  assign done  = done_q;
  assign count = count_q;

  // Table copies, one per read port
  logic [SEG_WIDTH-1:0] rd_a_data;
  logic [SEG_WIDTH-1:0] rd_b_data;

  tce_ram_1r1w #(
      .WIDTH(SEG_WIDTH),
      .DEPTH(SEG_DEPTH)
  ) u_table_a (
      .clk    (clk),
      .wr_en  (wr_en_q),
      .wr_addr(wr_addr_q),
      .wr_data(wr_data_q),
      .rd_en  (rd_a_valid),
      .rd_addr({rd_a_req.ctx, rd_a_req.seg}),
      .rd_data(rd_a_data)
  );

  tce_ram_1r1w #(
      .WIDTH(SEG_WIDTH),
      .DEPTH(SEG_DEPTH)
  ) u_table_b (
      .clk    (clk),
      .wr_en  (wr_en_q),
      .wr_addr(wr_addr_q),
      .wr_data(wr_data_q),
      .rd_en  (rd_b_valid),
      .rd_addr({rd_b_req.ctx, rd_b_req.seg}),
      .rd_data(rd_b_data)
  );

  assign rd_a_entry = seg_entry_t'(rd_a_data);
  assign rd_b_entry = seg_entry_t'(rd_b_data);

  // Assertions
`ifndef SYNTHESIS
  count_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= 9'(MAX_SEG));

  no_start_while_walking_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> !walking_q && !m_valid_q && !p_valid_q && !o_valid_q && !e_valid_q && !s_valid_q);

  entries_packed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    e_valid_q |-> (e_entry_q.layer_valid == 4'b0000) || (e_entry_q.layer_valid == 4'b0001)
    || (e_entry_q.layer_valid == 4'b0011) || (e_entry_q.layer_valid == 4'b0111)
    || (e_entry_q.layer_valid == 4'b1111));
`endif

endmodule
