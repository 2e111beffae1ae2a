// Top-level testbench signals
// Testbench signals are driven from classes, which lint does not see.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off PROCASSINIT */
// Not every field of the AXI structs is checked by the testbench.
/* verilator lint_off UNUSEDSIGNAL */
interface tce_tb_if
  import tce_pkg::*;
(
    input logic clk
);

  logic                    rst_n;
  logic                    slot_tick;

  logic                    iq_tvalid;
  logic                    iq_tready;
  logic            [127:0] iq_tdata;
  logic            [ 15:0] iq_tuser;
  logic                    iq_tlast;

  logic                    eq_tvalid;
  logic                    eq_tready;
  logic            [127:0] eq_tdata;
  logic            [ 15:0] eq_tkeep;
  logic            [  3:0] eq_tid;
  logic            [ 63:0] eq_tuser;
  logic                    eq_tlast;

  axi_req_t                axi_req;
  axi_rsp_t                axi_rsp;

  axil_req_t               axil_req;
  axil_rsp_t               axil_rsp;

  logic                    irq;

  // Estimate stream probe
  logic                    est_valid;
  logic                    est_ready;
  chan_pair_t              est;

  // Estimator choice probe
  est_choice_tab_t         est_choice;
  logic            [  7:0] ctx_slot   [NUM_CTX];

  // Count every cycle from time zero
  longint unsigned         cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

endinterface
