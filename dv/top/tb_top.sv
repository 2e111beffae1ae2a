// Tornio-CE top-level testbench
// The clock starts from a declared value, which only a testbench may do.
/* verilator lint_off PROCASSINIT */
// Tests read only some fields of the records and estimates they look at, and
// mix int and field widths on purpose.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_top;
  import tce_pkg::*;
  import tce_tb_pkg::*;

  logic clk = 1'b0;

  always #1356ps clk = ~clk;

  tce_tb_if vif (.clk(clk));

  tce_top u_top (
      .clk             (clk),
      .rst_n           (vif.rst_n),
      .slot_tick       (vif.slot_tick),
      .s_axis_iq_tvalid(vif.iq_tvalid),
      .s_axis_iq_tready(vif.iq_tready),
      .s_axis_iq_tdata (vif.iq_tdata),
      .s_axis_iq_tuser (vif.iq_tuser),
      .s_axis_iq_tlast (vif.iq_tlast),
      .m_axis_eq_tvalid(vif.eq_tvalid),
      .m_axis_eq_tready(vif.eq_tready),
      .m_axis_eq_tdata (vif.eq_tdata),
      .m_axis_eq_tkeep (vif.eq_tkeep),
      .m_axis_eq_tid   (vif.eq_tid),
      .m_axis_eq_tuser (vif.eq_tuser),
      .m_axis_eq_tlast (vif.eq_tlast),
      .m_axi_req       (vif.axi_req),
      .m_axi_rsp       (vif.axi_rsp),
      .s_axil_req      (vif.axil_req),
      .s_axil_rsp      (vif.axil_rsp),
      .irq             (vif.irq)
  );

  // Probe the estimate stream into tce_stats
  assign vif.est_valid  = u_top.chan_est_valid;
  assign vif.est_ready  = u_top.chan_est_ready;
  assign vif.est        = u_top.chan_est;

  // Probe the estimator choice table of tce_finterp
  assign vif.est_choice = u_top.u_finterp.est_choice;

  // Probe the slot of each context, which names the slot of a choice entry
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx_slot
    assign vif.ctx_slot[c] = 8'(u_top.u_finterp.ctx_cfg[c].slot);
  end

  tb_env env;
  tb_release_suite suite;

  initial begin
    automatic string test;
    automatic longint unsigned seed = 1;
    // Start high so that the first reset has a falling edge
    vif.rst_n = 1'b1;
    #1ns vif.rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "clean";
    void'($value$plusargs("seed=%d", seed));
    env = new(vif, test, 64'(seed));
    env.start();
    suite = new(env);
    suite.run_test(test);
    env.finish();
  end

  // ------------------------------------------------------------------
  // Port assertions
  // ------------------------------------------------------------------

  // Outputs held low in reset
  // Checked from the second edge in reset, because at the first edge the
  // flops still hold their random start-up state in simulation.
  int unsigned reset_edges = 0;

  always @(posedge clk) begin
    if (vif.rst_n) reset_edges <= 0;
    else if (reset_edges < 2) reset_edges <= reset_edges + 1;
  end

  a_reset_quiet :
  assert property (@(posedge clk) !vif.rst_n && reset_edges >= 2
      |-> !vif.iq_tready && !vif.eq_tvalid && !vif.irq && !vif.axi_req.ar_valid &&
      !vif.axi_req.aw_valid && !vif.axi_req.w_valid && !vif.axil_rsp.aw_ready &&
      !vif.axil_rsp.w_ready && !vif.axil_rsp.ar_ready && !vif.axil_rsp.b_valid &&
      !vif.axil_rsp.r_valid)
  else tb_error("an output is active in reset");

  // Output stream held while stalled
  a_eq_stable :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
                   vif.eq_tvalid && !vif.eq_tready |=> vif.eq_tvalid && $stable(
      vif.eq_tdata
  ) && $stable(
      vif.eq_tkeep
  ) && $stable(
      vif.eq_tid
  ) && $stable(
      vif.eq_tuser
  ) && $stable(
      vif.eq_tlast
  ))
  else tb_error("m_axis_eq changed while stalled");

  // AXI4 master requests held while stalled
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
                   vif.axi_req.ar_valid && !vif.axi_rsp.ar_ready |=> vif.axi_req.ar_valid &&
                   $stable(
      vif.axi_req.ar
  ))
  else tb_error("m_axi AR changed while stalled");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
                   vif.axi_req.aw_valid && !vif.axi_rsp.aw_ready |=> vif.axi_req.aw_valid &&
                   $stable(
      vif.axi_req.aw
  ))
  else tb_error("m_axi AW changed while stalled");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
                   vif.axi_req.w_valid && !vif.axi_rsp.w_ready |=> vif.axi_req.w_valid &&
                   $stable(
      vif.axi_req.w
  ))
  else tb_error("m_axi W changed while stalled");

  // AXI4-Lite responses held while stalled
  a_b_stable :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
                   vif.axil_rsp.b_valid && !vif.axil_req.b_ready |=> vif.axil_rsp.b_valid &&
                   $stable(
      vif.axil_rsp.b_resp
  ))
  else tb_error("s_axil B changed while stalled");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
                   vif.axil_rsp.r_valid && !vif.axil_req.r_ready |=> vif.axil_rsp.r_valid &&
                   $stable(
      vif.axil_rsp.r_data
  ))
  else tb_error("s_axil R changed while stalled");

  // Estimate stream held while stalled
  // A flush of the estimate's context in the stall cycle or the next may drop
  // it, as for every tagged stream between units.
  logic [NUM_CTX-1:0] est_flush_q;
  ctx_t               est_ctx_q;

  always @(posedge clk) begin
    est_flush_q <= u_top.ctx_flush;
    est_ctx_q   <= vif.est.est[0].ctx;
  end

  a_est_stable :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
                   vif.est_valid && !vif.est_ready |=> est_flush_q[est_ctx_q] ||
                   u_top.ctx_flush[est_ctx_q] || (vif.est_valid && $stable(
      vif.est
  )))
  else tb_error("chan_est changed while stalled");

endmodule
