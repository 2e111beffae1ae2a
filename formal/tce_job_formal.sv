// Job ordering, release and flush properties
module tce_job_formal
  import tce_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input axil_req_t                               s_axil_req,
    input tce_stat_t                               stat,
    input logic                                    desc_req_ready,
    input logic                                    desc_rsp_valid,
    input dma_rd_rsp_t                             desc_rsp,
    input logic                                    pilot_req_ready,
    input logic                                    pilot_done_valid,
    input pilot_done_t                             pilot_done,
    input logic        [NUM_BUSY-1:0][NUM_CTX-1:0] unit_busy,
    input logic                                    slot_tick,
    input logic                                    sym_event_valid,
    input sym_event_t                              sym_event,
    input logic                                    abort_ingress_valid,
    input abort_req_t                              abort_ingress,
    input logic                                    abort_ls_valid,
    input abort_req_t                              abort_ls,
    input logic                                    flush_req_valid,
    input ctx_t                                    flush_req_ctx,
    input logic                                    flush_oldest,
    input logic                                    seg_rd_a_valid,
    input seg_rd_req_t                             seg_rd_a_req,
    input logic                                    seg_rd_b_valid,
    input seg_rd_req_t                             seg_rd_b_req,
    input logic                                    rec_ready,
    input logic                                    dma_idle
);

  localparam int unsigned ABORT_WHOLE_BIT = 8;
  localparam int unsigned OUTSTANDING_W = 6;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------

  // Outputs that no property here reads
  /* verilator lint_off UNUSEDSIGNAL */
  axil_rsp_t                                                   s_axil_rsp;
  logic                                                        irq;
  tce_ctrl_t                                                   ctrl;
  logic                                                        desc_req_valid;
  dma_req_t                                                    desc_req;
  logic                                                        desc_rsp_ready;
  dma_req_t                                                    pilot_req;
  logic       [NUM_CTX-1:0][     MAX_USERS-1:0]                user_abort;
  logic       [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] pilot_ready;
  seg_entry_t                                                  seg_rd_a_entry;
  seg_entry_t                                                  seg_rd_b_entry;
  logic                                                        rec_valid;
  rec_event_t                                                  rec_event;
  logic                                                        dma_quiesce;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                        pilot_req_valid;
  ctx_cfg_t   [NUM_CTX-1:0]                                    ctx_cfg;
  logic       [NUM_CTX-1:0]                                    ctx_flush;

  tce_job u_job (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_req         (s_axil_req),
      .s_axil_rsp         (s_axil_rsp),
      .irq                (irq),
      .ctrl               (ctrl),
      .stat               (stat),
      .desc_req_valid     (desc_req_valid),
      .desc_req_ready     (desc_req_ready),
      .desc_req           (desc_req),
      .desc_rsp_valid     (desc_rsp_valid),
      .desc_rsp_ready     (desc_rsp_ready),
      .desc_rsp           (desc_rsp),
      .pilot_req_valid    (pilot_req_valid),
      .pilot_req_ready    (pilot_req_ready),
      .pilot_req          (pilot_req),
      .pilot_done_valid   (pilot_done_valid),
      .pilot_done         (pilot_done),
      .ctx_cfg            (ctx_cfg),
      .ctx_flush          (ctx_flush),
      .user_abort         (user_abort),
      .pilot_ready        (pilot_ready),
      .unit_busy          (unit_busy),
      .slot_tick          (slot_tick),
      .sym_event_valid    (sym_event_valid),
      .sym_event          (sym_event),
      .abort_ingress_valid(abort_ingress_valid),
      .abort_ingress      (abort_ingress),
      .abort_ls_valid     (abort_ls_valid),
      .abort_ls           (abort_ls),
      .flush_req_valid    (flush_req_valid),
      .flush_req_ctx      (flush_req_ctx),
      .flush_oldest       (flush_oldest),
      .seg_rd_a_valid     (seg_rd_a_valid),
      .seg_rd_a_req       (seg_rd_a_req),
      .seg_rd_a_entry     (seg_rd_a_entry),
      .seg_rd_b_valid     (seg_rd_b_valid),
      .seg_rd_b_req       (seg_rd_b_req),
      .seg_rd_b_entry     (seg_rd_b_entry),
      .rec_valid          (rec_valid),
      .rec_ready          (rec_ready),
      .rec_event          (rec_event),
      .dma_quiesce        (dma_quiesce),
      .dma_idle           (dma_idle)
  );

  // --------------------------------------------------------------------------
  // Register writes, with the address and data taken together
  // --------------------------------------------------------------------------
  logic         write_take;
  logic         abort_taken_q;
  logic         abort_whole_q;
  slot_t        abort_slot_q;
  logic         b_valid_q;
  logic         lo_written_q;
  logic  [31:4] last_lo_q;

  assign write_take = s_axil_req.aw_valid && s_axil_rsp.aw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_taken_q <= 1'b0;
      abort_whole_q <= 1'b0;
      abort_slot_q  <= '0;
      b_valid_q     <= 1'b0;
      lo_written_q  <= 1'b0;
      last_lo_q     <= '0;
    end else begin
      b_valid_q <= s_axil_rsp.b_valid;
      if (write_take) begin
        abort_taken_q <= (s_axil_req.aw_addr == REG_ABORT);
        abort_whole_q <= s_axil_req.w_data[ABORT_WHOLE_BIT];
        abort_slot_q  <= s_axil_req.w_data[SLOT_W-1:0];
        if (s_axil_req.aw_addr == REG_DOORBELL_LO) begin
          lo_written_q <= 1'b1;
          last_lo_q    <= s_axil_req.w_data[31:4];
        end else if (s_axil_req.aw_addr == REG_DOORBELL_HI) begin
          lo_written_q <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Context history
  // --------------------------------------------------------------------------
  logic       [NUM_CTX-1:0]                    valid_q;
  logic       [NUM_CTX-1:0]                    flushed_q;
  logic       [NUM_CTX-1:0]                    busy_q;
  logic       [NUM_CTX-1:0]                    busy_qq;
  logic       [NUM_CTX-1:0]                    busy_now;
  logic       [NUM_CTX-1:0]                    loaded_any_q;
  logic       [       31:0]                    last_job_q;
  logic                                        job_seen_q;
  logic       [NUM_CTX-1:0]                    flush_owed_q;
  logic       [NUM_CTX-1:0][OUTSTANDING_W-1:0] outstanding_q;
  logic       [NUM_CTX-1:0]                    rose;
  logic       [NUM_CTX-1:0]                    fell;
  // Only the context of a pilot read is followed
  /* verilator lint_off UNUSEDSIGNAL */
  pilot_tag_t                                  request_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  assign request_tag = pilot_tag_t'(pilot_req.tag);

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      busy_now[ctx] = 1'b0;
      for (int unit = 0; unit < NUM_BUSY; unit++) begin
        busy_now[ctx] = busy_now[ctx] || unit_busy[unit][ctx];
      end
      rose[ctx] = ctx_cfg[ctx].valid && !valid_q[ctx];
      fell[ctx] = !ctx_cfg[ctx].valid && valid_q[ctx];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q       <= '0;
      flushed_q     <= '0;
      busy_q        <= '0;
      busy_qq       <= '0;
      loaded_any_q  <= '0;
      last_job_q    <= '0;
      job_seen_q    <= 1'b0;
      flush_owed_q  <= '0;
      outstanding_q <= '0;
    end else begin
      busy_q  <= busy_now;
      busy_qq <= busy_q;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        valid_q[ctx] <= ctx_cfg[ctx].valid;
        if (!ctx_cfg[ctx].valid) begin
          flushed_q[ctx] <= 1'b0;
        end else if (ctx_flush[ctx]) begin
          flushed_q[ctx] <= 1'b1;
        end
        if (rose[ctx]) begin
          loaded_any_q[ctx] <= 1'b1;
        end

        // Watchdog and ring-full flushes owed to a live context
        flush_owed_q[ctx] <= ctx_cfg[ctx].valid && !flushed_q[ctx] && !ctx_flush[ctx] &&
            ((flush_req_valid && (flush_req_ctx == ctx_t'(ctx))));

        // Pilot reads in flight
        outstanding_q[ctx] <= outstanding_q[ctx]
            + OUTSTANDING_W'(pilot_req_valid && pilot_req_ready && (request_tag.ctx == ctx_t'(ctx)))
            - OUTSTANDING_W'(pilot_done_valid && (pilot_done.ctx == ctx_t'(ctx)));
      end
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (rose[ctx]) begin
          last_job_q <= ctx_cfg[ctx].job_id;
          job_seen_q <= 1'b1;
        end
      end
    end
  end

  // Contexts that a whole-slot abort written now must flush
  logic [NUM_CTX-1:0] ctx_cfg_valid;
  logic [NUM_CTX-1:0] abort_match_q;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ctx_cfg_valid[ctx] = ctx_cfg[ctx].valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_match_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        abort_match_q[ctx] <= ctx_cfg[ctx].valid && !flushed_q[ctx] && !ctx_flush[ctx] &&
            (ctx_cfg[ctx].slot == abort_slot_q);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                   aw_ready;
    logic                   aw_valid;
    logic [AXIL_ADDR_W-1:0] aw_addr;
    logic [31:0]            w_data;
    logic [3:0]             w_strb;
  } write_t;

  write_t axil_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_q <= '0;
    end else begin
      axil_q <= '{
          aw_ready: s_axil_rsp.aw_ready,
          aw_valid: s_axil_req.aw_valid,
          aw_addr: s_axil_req.aw_addr,
          w_data: s_axil_req.w_data,
          w_strb: s_axil_req.w_strb
      };
    end
  end

  // Address and data together, held until taken
  write_together_m :
  assume property (@(posedge clk) disable iff (!rst_n)
    (s_axil_req.aw_valid == s_axil_req.w_valid) &&
    (!(axil_q.aw_valid && !axil_q.aw_ready) ||
     (s_axil_req.aw_valid && (s_axil_req.aw_addr == axil_q.aw_addr) &&
      (s_axil_req.w_data == axil_q.w_data) && (s_axil_req.w_strb == axil_q.w_strb))));

  // Doorbells come as a rising low word, then a zero high word
  doorbell_order_m :
  assume property (@(posedge clk) disable iff (!rst_n)
    !write_take || (s_axil_req.w_strb == 4'hF) &&
    ((s_axil_req.aw_addr != REG_DOORBELL_LO) || (s_axil_req.w_data[31:4] > last_lo_q)) &&
    ((s_axil_req.aw_addr != REG_DOORBELL_HI) || (lo_written_q && (s_axil_req.w_data == '0))));

  // Pilot completions only for reads in flight
  pilot_done_owed_m :
  assume property (@(posedge clk) disable iff (!rst_n)
    !pilot_done_valid || (outstanding_q[pilot_done.ctx] != '0));

  // Reads change no state, so they are left out
  no_reads_m :
  assume property (@(posedge clk) disable iff (!rst_n) !s_axil_req.ar_valid);

`ifdef FORMAL
  logic initial_q = 1'b1;

  always_ff @(posedge clk) begin
    initial_q <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge clk) initial_q ^ rst_n);
`endif

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // Contexts load in doorbell order, each job once
  load_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !job_seen_q || ((!rose[0] || (ctx_cfg[0].job_id > last_job_q)) &&
                    (!rose[1] || (ctx_cfg[1].job_id > last_job_q))));

  one_load_a_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(rose[0] && rose[1]));

  // No release while a unit is busy or a pilot read is in flight
  release_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((fell & (busy_q | busy_qq)) == '0) &&
    (!fell[0] || (outstanding_q[0] == '0)) && (!fell[1] || (outstanding_q[1] == '0)));

  // A watchdog flush reaches ctx_flush in the next cycle
  watchdog_flush_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((flush_owed_q & ~ctx_flush & ctx_cfg_valid) == '0));

  // A whole-slot abort reaches ctx_flush with its write response
  abort_flush_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(s_axil_rsp.b_valid && !b_valid_q && abort_taken_q && abort_whole_q) ||
    ((abort_match_q & ~ctx_flush & ctx_cfg_valid) == '0));

  // Coverage
  second_load_c :
  cover property (@(posedge clk) disable iff (!rst_n) job_seen_q && (rose != '0));

  abort_flush_c :
  cover property (@(posedge clk) disable iff (!rst_n)
    s_axil_rsp.b_valid && !b_valid_q && abort_taken_q && abort_whole_q && (ctx_flush != '0));

  release_c :
  cover property (@(posedge clk) disable iff (!rst_n) (fell != '0) && (loaded_any_q != '0));

endmodule
