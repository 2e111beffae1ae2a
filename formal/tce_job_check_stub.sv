// Descriptor check stand-in for the job proofs
module tce_job_check
  import tce_pkg::*;
#(
    // The stand-in keeps the port list of the real check
    /* verilator lint_off UNUSEDPARAM */
    parameter tce_cfg_t          CFG           = tce_pkg::TCE_CFG,
    parameter bit                IRC_SUPPORT   = 1'b1,
    parameter logic        [7:0] EST_SUPPORT   = 8'b0001_1111,
    parameter int unsigned       LAYER_SUPPORT = CFG.num_layers
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            start,
    input  addr_t                                           start_addr,
    input  ctx_t                                            start_ctx,
    input  logic                                            abandon,
    input  logic                                            forget,
    output logic                                            idle,
    output logic                                            owed,
    output logic                                            desc_req_valid,
    input  logic                                            desc_req_ready,
    output dma_req_t                                        desc_req,
    input  logic                                            desc_rsp_valid,
    output logic                                            desc_rsp_ready,
    input  dma_rd_rsp_t                                     desc_rsp,
    output logic                                            seg_start,
    input  logic                                            seg_done,
    input  logic        [          8:0]                     seg_count,
    output logic                                            commit,
    output ctx_t                                            job_ctx,
    output ctx_cfg_t                                        job,
    output logic        [MAX_USERS-1:0][MAX_PILOT_SYMS-1:0] job_pidx,
    output logic                                            rec_valid,
    input  logic                                            rec_ready,
    output rec_event_t                                      rec_event,
    output logic                                            job_reject,
    output logic                                            status_load,
    output logic        [         31:0]                     status,
    output logic        [          3:0]                     reject_reason
);

  // Undriven choices, left free by the solver
  logic                                         finish;
  logic                                         accept;
  ctx_cfg_t                                     any_job;
  logic     [MAX_USERS-1:0][MAX_PILOT_SYMS-1:0] any_pidx;

  logic                                         busy_q;
  addr_t                                        addr_q;
  ctx_t                                         ctx_q;

  // Take one job at a time and finish it at a free time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      addr_q <= '0;
      ctx_q  <= '0;
    end else if (forget || abandon) begin
      busy_q <= 1'b0;
    end else if (!busy_q && start) begin
      busy_q <= 1'b1;
      addr_q <= start_addr;
      ctx_q  <= start_ctx;
    end else if (busy_q && finish) begin
      busy_q <= 1'b0;
    end
  end

  // The loaded job carries its descriptor address as its identifier, and two
  // users with a free pilot set keep the proof small
  always_comb begin
    job            = '0;
    job.slot       = any_job.slot;
    job.pilot_mask = any_job.pilot_mask;
    job.causal     = any_job.causal;
    job.num_users  = 5'd2;
    job.job_id     = addr_q[35:4];
    job_pidx       = '0;
    for (int user = 0; user < 2; user++) begin
      job.users[user].valid       = any_job.users[user].valid;
      job.users[user].pilot_count = any_job.users[user].pilot_count;
      job_pidx[user]              = any_pidx[user];
    end
  end

  assign idle           = !busy_q;
  assign owed           = 1'b0;
  assign desc_req_valid = 1'b0;
  assign desc_req       = '0;
  assign desc_rsp_ready = 1'b1;
  assign seg_start      = 1'b0;
  assign commit         = busy_q && finish && accept && !abandon && !forget;
  assign job_ctx        = ctx_q;
  assign rec_valid      = 1'b0;
  assign rec_event      = '0;
  assign job_reject     = busy_q && finish && !accept && !abandon && !forget;
  assign status_load    = commit || job_reject;
  assign status         = '0;
  assign reject_reason  = '0;

endmodule
