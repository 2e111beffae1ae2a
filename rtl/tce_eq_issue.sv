// Equalizer ring read issue
module tce_eq_issue
  import tce_pkg::*;
  import tce_eq_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         job_valid,
    output logic                         job_pop,
    input  read_job_t                    job,
    input  logic         [NUM_SLOTS-1:0] slot_ready,
    input  logic                         credit_return,
    output logic                         rd_req_valid,
    input  logic                         rd_req_ready,
    output ring_rd_req_t                 rd_req,
    output logic                         tag_push,
    output re_tag_t                      tag
);

  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);

  logic [   NRE_W-1:0] offset_q;
  logic [CREDIT_W-1:0] used_q;
  logic                credit_ok;
  logic                last_re;

  assign credit_ok = (used_q < CREDIT_W'(CREDITS));
  assign last_re = (offset_q == job.num_re - NRE_W'(1));

  // Read one RE a cycle, or pass the end marker on
  assign rd_req_valid = job_valid && !job.is_end && slot_ready[job.slot] && credit_ok;
  assign rd_req.rslot = job.rslot;
  assign rd_req.sc = job.sc_first + sc_t'(offset_q);

  assign tag_push = (job_valid && job.is_end && credit_ok) || (rd_req_valid && rd_req_ready);
  assign job_pop  = (job_valid && job.is_end && credit_ok) || (rd_req_valid && rd_req_ready && last_re);

  always_comb begin
    tag        = '0;
    tag.is_end = job.is_end;
    tag.slot   = job.slot;
    tag.ctx    = job.ctx;
    tag.epoch  = job.epoch;
    tag.rslot  = job.rslot;
    tag.sym    = job.sym;
    tag.sc     = rd_req.sc;
    tag.last   = last_re;
  end

  // Walk the segment's REs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= '0;
    end else if (rd_req_valid && rd_req_ready) begin
      offset_q <= last_re ? '0 : offset_q + NRE_W'(1);
    end
  end

  // Count tags until their results leave the RE FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else begin
      used_q <= used_q + CREDIT_W'(tag_push) - CREDIT_W'(credit_return);
    end
  end

`ifndef SYNTHESIS
  // Assertions
  req_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req
  ));

  credit_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(used_q) <= CREDITS);

  segment_not_empty_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && !job.is_end |-> (job.num_re != '0));
`endif

endmodule
