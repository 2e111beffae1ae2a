// Handshake bits of the AXI ports
module tce_top_fields;
  import tce_pkg::*;

  // Give the position of the one set bit
  function automatic int lowest_set(input logic [4095:0] value);
    for (int position = 0; position < 4096; position++) begin
      if (value[position]) return position;
    end
    return -1;
  endfunction

  initial begin
    axi_req_t  req;
    axil_rsp_t rsp;

    // Set each field alone in the master's request
    req = '0;
    req.aw_valid = 1'b1;
    $display("field: m_axi_req aw_valid %0d", lowest_set(req));
    req = '0;
    req.w_valid = 1'b1;
    $display("field: m_axi_req w_valid %0d", lowest_set(req));
    req = '0;
    req.b_ready = 1'b1;
    $display("field: m_axi_req b_ready %0d", lowest_set(req));
    req = '0;
    req.ar_valid = 1'b1;
    $display("field: m_axi_req ar_valid %0d", lowest_set(req));
    req = '0;
    req.r_ready = 1'b1;
    $display("field: m_axi_req r_ready %0d", lowest_set(req));

    // Set each field alone in the register response
    rsp = '0;
    rsp.aw_ready = 1'b1;
    $display("field: s_axil_rsp aw_ready %0d", lowest_set(rsp));
    rsp = '0;
    rsp.w_ready = 1'b1;
    $display("field: s_axil_rsp w_ready %0d", lowest_set(rsp));
    rsp = '0;
    rsp.b_valid = 1'b1;
    $display("field: s_axil_rsp b_valid %0d", lowest_set(rsp));
    rsp = '0;
    rsp.ar_ready = 1'b1;
    $display("field: s_axil_rsp ar_ready %0d", lowest_set(rsp));
    rsp = '0;
    rsp.r_valid = 1'b1;
    $display("field: s_axil_rsp r_valid %0d", lowest_set(rsp));
    $finish;
  end

endmodule
