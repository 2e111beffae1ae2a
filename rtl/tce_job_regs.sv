// Job register file
module tce_job_regs
  import tce_pkg::*;
#(
    parameter type axil_req_t = tce_pkg::axil_req_t,
    parameter type axil_rsp_t = tce_pkg::axil_rsp_t,
    parameter bit  REPORTS    = 1'b1,
    parameter bit  LMMSE      = 1'b1
) (
    input  logic                      clk,
    /* verilator lint_off SYNCASYNCNET */
    // The ready outputs are gated with the reset.
    input  logic                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection bits are ignored
    input  axil_req_t                 s_axil_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output axil_rsp_t                 s_axil_rsp,
    output logic                      irq,
    output tce_ctrl_t                 ctrl,
    input  tce_stat_t                 stat,
    input  logic      [  NUM_CTX-1:0] ctx_valid,
    input  logic      [  NUM_CTX-1:0] ctx_loaded,
    input  logic                      dma_idle,
    output logic                      srst_start,
    output logic                      srst_active,
    input  logic                      srst_done,
    input  logic                      queue_clear,
    output logic                      queue_valid,
    output addr_t                     queue_addr,
    input  logic                      queue_pop,
    output logic                      abort_valid,
    output slot_t                     abort_slot,
    output logic                      abort_whole,
    output logic      [MAX_USERS-1:0] abort_users,
    input  logic                      job_done,
    input  logic                      job_reject,
    input  logic                      job_status_load,
    input  logic      [         31:0] job_status,
    input  logic      [          3:0] job_reject_reason
);

  localparam int unsigned QUEUE_PTR_W = $clog2(DOORBELL_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(DOORBELL_DEPTH + 1);
  localparam int unsigned NUM_IRQ = 8;
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_SOFT_RESET = 1;
  localparam int unsigned ECC_ARM_BIT = 2;
  localparam int unsigned QUEUE_OVF_BIT = 16;
  localparam int unsigned ABORT_WHOLE_BIT = 8;

  // AXI4-Lite channel state
  logic                      aw_full_q;
  logic  [  AXIL_ADDR_W-1:0] aw_addr_q;
  logic                      w_full_q;
  logic  [             31:0] w_data_q;
  logic  [              3:0] w_strb_q;
  logic                      b_valid_q;
  logic                      r_valid_q;
  logic  [             31:0] r_data_q;
  logic                      aw_take;
  logic                      w_take;
  logic                      ar_take;
  logic                      wr_fire;
  logic  [             31:0] wr_mask;
  logic  [  AXIL_ADDR_W-1:0] wr_addr;

  // Register state
  logic                      enable_q;
  logic                      srst_q;
  logic  [      NUM_IRQ-1:0] irq_enable_q;
  logic  [      NUM_IRQ-1:0] irq_status_q;
  logic  [      NUM_IRQ-1:0] irq_set;
  logic  [             31:0] doorbell_lo_q;
  logic  [              7:0] doorbell_hi_q;
  logic                      queue_ovf_q;
  logic  [             31:0] symbol_period_q;
  logic  [             31:0] late_margin_q;
  logic  [             31:0] deadline_q;
  logic  [              3:0] retry_limit_q;
  slot_t                     timer_slot_q;
  logic                      timer_write_q;
  logic  [             31:0] rec_base_lo_q;
  logic  [              7:0] rec_base_hi_q;
  logic  [             15:0] rec_size_q;
  logic  [             15:0] rec_rd_ptr_q;
  logic  [              1:0] ecc_mode_q;
  logic  [              1:0] ecc_copy_q;
  logic  [             11:0] fsmooth_window_q;
  logic  [              2:0] est_default_q;
  logic  [             31:0] bank_addr_lo_q;
  logic  [              7:0] bank_addr_hi_q;
  logic                      bank_load_q;
  logic                      bank_ignored_clear_q;
  logic                      report_enable_q;
  logic                      ecc_armed_q;
  logic                      ecc_arm_pulse_q;
  sc_t                       ecc_sc_q;
  logic  [             31:0] job_status_q;
  logic  [              3:0] reject_reason_q;
  logic  [             31:0] jobs_done_q;
  logic  [             31:0] jobs_rej_q;
  logic                      irq_q;

  // Doorbell queue
  addr_t                     queue_q              [DOORBELL_DEPTH];
  logic  [  QUEUE_PTR_W-1:0] queue_wr_ptr_q;
  logic  [  QUEUE_PTR_W-1:0] queue_rd_ptr_q;
  logic  [QUEUE_COUNT_W-1:0] queue_count_q;
  logic                      queue_full;
  logic                      push_req;
  logic                      push;
  logic                      pop;
  logic                      push_dropped;

  logic  [             31:0] rd_value;

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Ready outputs are gated by the reset so that no request is taken in reset
  // and one can be taken in the first cycle after it.
  assign s_axil_rsp.aw_ready = rst_n && !aw_full_q;
  assign s_axil_rsp.w_ready = rst_n && !w_full_q;
  assign s_axil_rsp.ar_ready = rst_n && !r_valid_q;
  assign s_axil_rsp.b_valid = b_valid_q;
  assign s_axil_rsp.b_resp = AXI_RESP_OKAY;
  assign s_axil_rsp.r_valid = r_valid_q;
  assign s_axil_rsp.r_data = r_data_q;
  assign s_axil_rsp.r_resp = AXI_RESP_OKAY;

  assign aw_take = s_axil_req.aw_valid && s_axil_rsp.aw_ready;
  assign w_take = s_axil_req.w_valid && s_axil_rsp.w_ready;
  assign ar_take = s_axil_req.ar_valid && s_axil_rsp.ar_ready;
  assign wr_fire = aw_full_q && w_full_q && (!b_valid_q || s_axil_req.b_ready);
  assign wr_addr = aw_addr_q;
  assign wr_mask = {{8{w_strb_q[3]}}, {8{w_strb_q[2]}}, {8{w_strb_q[1]}}, {8{w_strb_q[0]}}};

  // Write channel holding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      aw_addr_q <= '0;
      w_full_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      b_valid_q <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_full_q <= 1'b1;
        aw_addr_q <= s_axil_req.aw_addr;
      end else if (wr_fire) begin
        aw_full_q <= 1'b0;
      end

      if (w_take) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axil_req.w_data;
        w_strb_q <= s_axil_req.w_strb;
      end else if (wr_fire) begin
        w_full_q <= 1'b0;
      end

      if (wr_fire) begin
        b_valid_q <= 1'b1;
      end else if (s_axil_req.b_ready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // Bias table and LMMSE gains of the estimator choice
  localparam int unsigned BIAS_INDEX_W = $clog2(EST_BIAS_WORDS);
  localparam int unsigned GAIN_INDEX_W = $clog2(EST_GAIN_WORDS);

  logic [EST_BIAS_WORDS-1:0][31:0] est_bias_q;
  logic [EST_GAIN_WORDS-1:0][31:0] est_gain_q;
  logic                            bias_rd_hit;
  logic                            gain_rd_hit;
  logic [  BIAS_INDEX_W-1:0]       bias_rd_index;
  logic [  GAIN_INDEX_W-1:0]       gain_rd_index;
  logic                            bias_wr_hit;
  logic                            gain_wr_hit;
  logic [  BIAS_INDEX_W-1:0]       bias_wr_index;
  logic [  GAIN_INDEX_W-1:0]       gain_wr_index;

  assign bias_rd_index = BIAS_INDEX_W'((s_axil_req.ar_addr - REG_EST_BIAS) >> 2);
  assign gain_rd_index = GAIN_INDEX_W'((s_axil_req.ar_addr - REG_EST_LMMSE_GAIN) >> 2);
  assign bias_rd_hit = (s_axil_req.ar_addr >= REG_EST_BIAS)
      && (s_axil_req.ar_addr < REG_EST_BIAS + AXIL_ADDR_W'(4 * EST_BIAS_WORDS))
      && (s_axil_req.ar_addr[1:0] == 2'b00);
  assign gain_rd_hit = (s_axil_req.ar_addr >= REG_EST_LMMSE_GAIN)
      && (s_axil_req.ar_addr < REG_EST_LMMSE_GAIN + AXIL_ADDR_W'(4 * EST_GAIN_WORDS))
      && (s_axil_req.ar_addr[1:0] == 2'b00);
  assign bias_wr_index = BIAS_INDEX_W'((wr_addr - REG_EST_BIAS) >> 2);
  assign gain_wr_index = GAIN_INDEX_W'((wr_addr - REG_EST_LMMSE_GAIN) >> 2);
  assign bias_wr_hit = (wr_addr >= REG_EST_BIAS)
      && (wr_addr < REG_EST_BIAS + AXIL_ADDR_W'(4 * EST_BIAS_WORDS)) && (wr_addr[1:0] == 2'b00);
  assign gain_wr_hit = (wr_addr >= REG_EST_LMMSE_GAIN)
      && (wr_addr < REG_EST_LMMSE_GAIN + AXIL_ADDR_W'(4 * EST_GAIN_WORDS))
      && (wr_addr[1:0] == 2'b00);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_bias_q <= tce_est_rule_pkg::BIAS_RESET;
      est_gain_q <= tce_est_rule_pkg::LMMSE_GAIN_RESET;
    end else if (wr_fire) begin
      if (bias_wr_hit)
        est_bias_q[bias_wr_index] <= merge(est_bias_q[bias_wr_index], w_data_q, wr_mask);
      if (gain_wr_hit)
        est_gain_q[gain_wr_index] <= merge(est_gain_q[gain_wr_index], w_data_q, wr_mask);
    end
  end

  // Read data
  always_comb begin
    rd_value = '0;
    case (s_axil_req.ar_addr)
      REG_ID:              rd_value = TCE_ID_VALUE;
      REG_CTRL:            rd_value = {30'd0, srst_q, enable_q};
      REG_STATUS: begin
        rd_value[NUM_CTX-1:0]       = ctx_valid;
        rd_value[NUM_CTX+1:NUM_CTX] = ctx_loaded;
        rd_value[4]                 = srst_q;
        rd_value[5]                 = dma_idle;
        rd_value[8+:QUEUE_COUNT_W]  = queue_count_q;
      end
      REG_IRQ_ENABLE:      rd_value = 32'(irq_enable_q);
      REG_IRQ_STATUS:      rd_value = 32'(irq_status_q);
      REG_DOORBELL_LO:     rd_value = doorbell_lo_q;
      REG_DOORBELL_HI:     rd_value = 32'(doorbell_hi_q);
      REG_QUEUE_STATUS: begin
        rd_value[QUEUE_COUNT_W-1:0] = queue_count_q;
        rd_value[8]                 = queue_full;
        rd_value[QUEUE_OVF_BIT]     = queue_ovf_q;
      end
      REG_SLOT_TIMER:      rd_value = 32'(timer_slot_q);
      REG_SYMBOL_PERIOD:   rd_value = symbol_period_q;
      REG_LATE_MARGIN:     rd_value = late_margin_q;
      REG_DEADLINE:        rd_value = deadline_q;
      REG_RETRY_LIMIT:     rd_value = 32'(retry_limit_q);
      REG_JOB_STATUS:      rd_value = job_status_q;
      REG_REJECT:          rd_value = 32'(reject_reason_q);
      REG_REC_BASE_LO:     rd_value = rec_base_lo_q;
      REG_REC_BASE_HI:     rd_value = 32'(rec_base_hi_q);
      REG_REC_SIZE:        rd_value = 32'(rec_size_q);
      REG_REC_WR_PTR:      rd_value = 32'(stat.rec_wr_ptr);
      REG_REC_RD_PTR:      rd_value = 32'(rec_rd_ptr_q);
      REG_CNT_ECC_CORR:    rd_value = stat.cnt_ecc_corr;
      REG_CNT_ECC_UNCORR:  rd_value = stat.cnt_ecc_uncorr;
      REG_CNT_SATURATE:    rd_value = stat.cnt_saturate;
      REG_CNT_DROPPED:     rd_value = stat.cnt_dropped;
      REG_CNT_IDLE:        rd_value = stat.cnt_idle;
      REG_CNT_REC_LOST:    rd_value = stat.cnt_rec_lost;
      REG_CNT_JOBS_DONE:   rd_value = jobs_done_q;
      REG_CNT_JOBS_REJ:    rd_value = jobs_rej_q;
      REG_CNT_DMA_ERR:     rd_value = stat.cnt_dma_err;
      REG_CNT_MIRROR_MISS: rd_value = stat.cnt_mirror_miss;
      REG_FSMOOTH_WINDOW:  rd_value = 32'(fsmooth_window_q);
      REG_EST_RULE:        rd_value = 32'(est_default_q);
      REG_BANK_ADDR_LO:    rd_value = LMMSE ? bank_addr_lo_q : '0;
      REG_BANK_ADDR_HI:    rd_value = LMMSE ? 32'(bank_addr_hi_q) : '0;
      REG_BANK_STATUS:     rd_value = LMMSE ? 32'(stat.bank_status) : '0;
      REG_REPORT_CTRL:     rd_value = 32'(report_enable_q);
      REG_CNT_REPORTS:     rd_value = stat.cnt_reports;
      REG_CNT_REPORT_DROP: rd_value = stat.cnt_report_drop;
      REG_ECC_INJECT: begin
        rd_value[1:0]         = ecc_mode_q;
        rd_value[ECC_ARM_BIT] = ecc_armed_q;
        rd_value[5:4]         = ecc_copy_q;
        rd_value[16+:SC_W]    = ecc_sc_q;
      end
      default:             rd_value = '0;
    endcase
    if (bias_rd_hit) rd_value = est_bias_q[bias_rd_index];
    if (gain_rd_hit) rd_value = est_gain_q[gain_rd_index];
  end

  // Read channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
    end else if (ar_take) begin
      r_valid_q <= 1'b1;
      r_data_q  <= rd_value;
    end else if (s_axil_req.r_ready) begin
      r_valid_q <= 1'b0;
    end
  end

  // Control and configuration registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q             <= 1'b0;
      irq_enable_q         <= '0;
      doorbell_lo_q        <= '0;
      doorbell_hi_q        <= '0;
      symbol_period_q      <= SYMBOL_PERIOD_RESET;
      late_margin_q        <= LATE_MARGIN_RESET;
      deadline_q           <= DEADLINE_RESET;
      retry_limit_q        <= RETRY_LIMIT_RESET[3:0];
      timer_slot_q         <= '1;
      timer_write_q        <= 1'b0;
      rec_base_lo_q        <= '0;
      rec_base_hi_q        <= '0;
      rec_size_q           <= '0;
      rec_rd_ptr_q         <= '0;
      ecc_mode_q           <= '0;
      ecc_copy_q           <= '0;
      fsmooth_window_q     <= FSMOOTH_WINDOW_RESET;
      est_default_q        <= EST_RULE_RESET[2:0];
      bank_addr_lo_q       <= '0;
      bank_addr_hi_q       <= '0;
      bank_load_q          <= 1'b0;
      bank_ignored_clear_q <= 1'b0;
      ecc_armed_q          <= 1'b0;
      ecc_arm_pulse_q      <= 1'b0;
      ecc_sc_q             <= '0;
      report_enable_q      <= 1'b0;
    end else begin
      timer_write_q        <= 1'b0;
      ecc_arm_pulse_q      <= 1'b0;
      bank_load_q          <= 1'b0;
      bank_ignored_clear_q <= 1'b0;
      if (wr_fire) begin
        case (wr_addr)
          REG_CTRL: begin
            if (w_strb_q[0]) begin
              enable_q <= w_data_q[CTRL_ENABLE];
            end
          end
          REG_IRQ_ENABLE: begin
            irq_enable_q <= NUM_IRQ'(merge(32'(irq_enable_q), w_data_q, wr_mask));
          end
          REG_DOORBELL_LO: begin
            doorbell_lo_q <= merge(doorbell_lo_q, w_data_q, wr_mask) & 32'hFFFF_FFF0;
          end
          REG_DOORBELL_HI: begin
            if (w_strb_q[0]) begin
              doorbell_hi_q <= w_data_q[7:0];
            end
          end
          REG_SLOT_TIMER: begin
            if (w_strb_q[0]) begin
              timer_slot_q  <= w_data_q[SLOT_W-1:0];
              timer_write_q <= 1'b1;
            end
          end
          REG_SYMBOL_PERIOD: symbol_period_q <= merge(symbol_period_q, w_data_q, wr_mask);
          REG_LATE_MARGIN:   late_margin_q <= merge(late_margin_q, w_data_q, wr_mask);
          REG_DEADLINE:      deadline_q <= merge(deadline_q, w_data_q, wr_mask);
          REG_RETRY_LIMIT: begin
            if (w_strb_q[0]) begin
              retry_limit_q <= w_data_q[3:0];
            end
          end
          REG_REC_BASE_LO: begin
            rec_base_lo_q <= merge(rec_base_lo_q, w_data_q, wr_mask) & 32'hFFFF_FFF0;
          end
          REG_REC_BASE_HI: begin
            if (w_strb_q[0]) begin
              rec_base_hi_q <= w_data_q[7:0];
            end
          end
          REG_REC_SIZE:      rec_size_q <= 16'(merge(32'(rec_size_q), w_data_q, wr_mask));
          REG_REC_RD_PTR:    rec_rd_ptr_q <= 16'(merge(32'(rec_rd_ptr_q), w_data_q, wr_mask));
          REG_ECC_INJECT: begin
            if (w_strb_q[0]) begin
              ecc_mode_q      <= w_data_q[1:0];
              ecc_copy_q      <= w_data_q[5:4];
              ecc_armed_q     <= w_data_q[ECC_ARM_BIT];
              ecc_arm_pulse_q <= w_data_q[ECC_ARM_BIT];
            end
            if (w_strb_q[2]) begin
              ecc_sc_q[7:0] <= w_data_q[23:16];
            end
            if (w_strb_q[3]) begin
              ecc_sc_q[SC_W-1:8] <= w_data_q[16+SC_W-1:24];
            end
          end
          REG_FSMOOTH_WINDOW: begin
            fsmooth_window_q <= 12'(merge(32'(fsmooth_window_q), w_data_q, wr_mask));
          end
          REG_REPORT_CTRL: begin
            if (w_strb_q[0]) report_enable_q <= w_data_q[0] && REPORTS;
          end
          REG_EST_RULE: begin
            if (w_strb_q[0]) est_default_q <= w_data_q[2:0];
          end
          REG_BANK_ADDR_LO: begin
            if (LMMSE) begin
              bank_addr_lo_q <= merge(bank_addr_lo_q, w_data_q, wr_mask) & 32'hFFFF_FFF0;
            end
          end
          REG_BANK_ADDR_HI: begin
            if (LMMSE && w_strb_q[0]) begin
              bank_addr_hi_q <= w_data_q[7:0];
            end
          end
          REG_BANK_CTRL: begin
            bank_load_q <= LMMSE && w_strb_q[0] && w_data_q[0];
          end
          REG_BANK_STATUS: begin
            bank_ignored_clear_q <= LMMSE && w_strb_q[0] && w_data_q[3];
          end
          default:           ;
        endcase
      end
    end
  end

  // Soft reset bit
  assign srst_start = wr_fire && (wr_addr == REG_CTRL) && w_strb_q[0]
      && w_data_q[CTRL_SOFT_RESET] && !srst_q;
  assign srst_active = srst_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srst_q <= 1'b0;
    end else if (srst_start) begin
      srst_q <= 1'b1;
    end else if (srst_done) begin
      srst_q <= 1'b0;
    end
  end

  // Abort request
  assign abort_valid  = wr_fire && (wr_addr == REG_ABORT);
  assign abort_slot   = w_data_q[SLOT_W-1:0];
  assign abort_whole  = w_data_q[ABORT_WHOLE_BIT];
  assign abort_users  = w_data_q[16+:MAX_USERS];

  // Push and pop the doorbell queue
  assign queue_full   = (queue_count_q == QUEUE_COUNT_W'(DOORBELL_DEPTH));
  assign push_req     = wr_fire && (wr_addr == REG_DOORBELL_HI) && !srst_q;
  assign pop          = queue_pop && (queue_count_q != '0) && !queue_clear;
  assign push         = push_req && (!queue_full || pop) && !queue_clear;
  assign push_dropped = push_req && queue_full && !pop && !queue_clear;
  assign queue_valid  = (queue_count_q != '0);
  assign queue_addr   = queue_q[queue_rd_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_ptr_q <= '0;
      queue_rd_ptr_q <= '0;
      queue_count_q  <= '0;
    end else if (queue_clear) begin
      queue_wr_ptr_q <= '0;
      queue_rd_ptr_q <= '0;
      queue_count_q  <= '0;
    end else begin
      if (push) begin
        queue_wr_ptr_q <= queue_wr_ptr_q + QUEUE_PTR_W'(1);
      end
      if (pop) begin
        queue_rd_ptr_q <= queue_rd_ptr_q + QUEUE_PTR_W'(1);
      end
      queue_count_q <= queue_count_q + QUEUE_COUNT_W'(push) - QUEUE_COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < DOORBELL_DEPTH; i++) begin
        queue_q[i] <= '0;
      end
    end else if (push) begin
      queue_q[queue_wr_ptr_q] <= {w_data_q[7:0], doorbell_lo_q[31:4], 4'd0};
    end
  end

  // Interrupt status
  always_comb begin
    irq_set                 = '0;
    irq_set[IRQ_RECORD]     = stat.irq_record;
    irq_set[IRQ_REC_FULL]   = stat.irq_rec_full;
    irq_set[IRQ_REC_LOST]   = stat.irq_rec_lost;
    irq_set[IRQ_JOB_DONE]   = job_done;
    irq_set[IRQ_JOB_REJECT] = job_reject;
    irq_set[IRQ_QUEUE_OVF]  = push_dropped;
    irq_set[IRQ_SOFT_RESET] = srst_done;
    irq_set[IRQ_DMA_ERROR]  = stat.irq_dma_error;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      queue_ovf_q  <= 1'b0;
      irq_q        <= 1'b0;
    end else begin
      if (wr_fire && (wr_addr == REG_IRQ_STATUS)) begin
        irq_status_q <= (irq_status_q & ~(w_data_q[NUM_IRQ-1:0] & wr_mask[NUM_IRQ-1:0])) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end

      if (push_dropped) begin
        queue_ovf_q <= 1'b1;
      end else if (wr_fire && (wr_addr == REG_QUEUE_STATUS) && w_strb_q[2]
                   && w_data_q[QUEUE_OVF_BIT]) begin
        queue_ovf_q <= 1'b0;
      end

      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // Job outcome and counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_status_q    <= '0;
      reject_reason_q <= '0;
      jobs_done_q     <= '0;
      jobs_rej_q      <= '0;
    end else begin
      if (job_status_load) begin
        job_status_q    <= job_status;
        reject_reason_q <= job_reject_reason;
      end
      if (job_done && (jobs_done_q != '1)) begin
        jobs_done_q <= jobs_done_q + 32'd1;
      end
      if (job_reject && (jobs_rej_q != '1)) begin
        jobs_rej_q <= jobs_rej_q + 32'd1;
      end
    end
  end

  // Fields seen by the other units
  always_comb begin
    ctrl                    = '0;
    ctrl.enable             = enable_q;
    ctrl.symbol_period      = symbol_period_q;
    ctrl.late_margin        = late_margin_q;
    ctrl.deadline           = deadline_q;
    ctrl.retry_limit        = retry_limit_q;
    ctrl.timer_slot         = timer_slot_q;
    ctrl.timer_slot_write   = timer_write_q;
    ctrl.rec_base           = {rec_base_hi_q, rec_base_lo_q[31:4], 4'd0};
    ctrl.rec_size           = rec_size_q;
    ctrl.rec_rd_ptr         = rec_rd_ptr_q;
    ctrl.ecc_inject_mode    = ecc_mode_q;
    ctrl.ecc_inject_copy    = ecc_copy_q;
    ctrl.fsmooth_window     = fsmooth_window_q;
    ctrl.ecc_inject_sc      = ecc_sc_q;
    ctrl.ecc_inject_arm     = ecc_arm_pulse_q;
    ctrl.est_default        = est_policy_e'(est_default_q);
    ctrl.est_lmmse_gain     = est_gain_q;
    ctrl.est_bias           = est_bias_q;
    ctrl.bank_addr          = {bank_addr_hi_q, bank_addr_lo_q[31:4], 4'd0};
    ctrl.bank_load          = bank_load_q;
    ctrl.bank_ignored_clear = bank_ignored_clear_q;
    ctrl.report_enable      = report_enable_q;
  end

  // Assertions
`ifndef SYNTHESIS
  b_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_valid_q && !s_axil_req.b_ready |=> b_valid_q);

  r_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_valid_q && !s_axil_req.r_ready |=> r_valid_q && $stable(
      r_data_q
  ));

  queue_count_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_count_q <= QUEUE_COUNT_W'(DOORBELL_DEPTH));

  queue_pointers_agree_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    QUEUE_PTR_W'(queue_wr_ptr_q - queue_rd_ptr_q) == QUEUE_PTR_W'(queue_count_q));

  no_pop_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_valid);
`endif

endmodule
