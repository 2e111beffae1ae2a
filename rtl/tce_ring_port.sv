// Sample ring read port
module tce_ring_port
  import tce_pkg::*;
#(
    parameter tce_cfg_t    CFG        = TCE_CFG,
    parameter int unsigned NUM_BANKS  = 32,
    parameter int unsigned BANK_DEPTH = 2048,
    parameter bit          MIRROR     = 1'b0
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       run,
    input  logic                                                       req_valid,
    output logic                                                       req_ready,
    input  ring_rd_req_t                                               req,
    input  logic                                                       req_silent,
    output logic                                                       pend_valid,
    output logic                                                       pend_issue,
    output ring_rd_req_t                                               pend_req,
    output logic         [ $clog2(NUM_BANKS)-1:0]                      pend_bank,
    output logic         [$clog2(BANK_DEPTH)-1:0]                      pend_row,
    input  logic                                                       grant,
    input  logic         [  CFG.num_antennas-1:0][NUM_BANKS-1:0][38:0] ram_rdata,
    input  logic                                                       mirror_take,
    input  logic         [  CFG.num_antennas-1:0][         38:0]       mirror_rdata,
    output logic                                                       rsp_valid,
    input  logic                                                       rsp_ready,
    output ring_rd_rsp_t                                               rsp,
    output logic         [                   3:0]                      corr_count,
    output logic         [                   3:0]                      uncorr_count
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned SC_MAX = SC_PER_PRB * CFG.max_prb;
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned ROW_W = $clog2(BANK_DEPTH);
  localparam int unsigned CODE_W = 39;
  localparam int unsigned RSP_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(RSP_DEPTH + 1);

  logic                                   req_fire;
  logic         [ BANK_W-1:0]             req_bank;
  logic         [  ROW_W-1:0]             req_row;
  logic                                   q_valid_q;
  ring_rd_req_t                           q_req_q;
  logic         [ BANK_W-1:0]             q_bank_q;
  logic         [  ROW_W-1:0]             q_row_q;
  logic                                   q_silent_q;
  logic                                   r_valid_q;
  logic         [ BANK_W-1:0]             r_bank_q;
  logic                                   r_counted_q;
  logic                                   d_valid_q;
  logic                                   d_counted_q;
  logic         [NUM_ANT-1:0][CODE_W-1:0] d_code_q;
  logic         [NUM_ANT-1:0][      31:0] dec_data;
  logic         [NUM_ANT-1:0]             dec_corr;
  logic         [NUM_ANT-1:0]             dec_uncorr;
  logic         [NUM_ANT-1:0][      31:0] mirror_data;
  logic         [NUM_ANT-1:0]             mirror_good;
  logic         [NUM_ANT-1:0]             mirror_error;
  logic         [NUM_ANT-1:0]             use_mirror;
  logic         [NUM_ANT-1:0][      31:0] out_data;
  logic         [NUM_ANT-1:0]             out_corr;
  logic         [NUM_ANT-1:0]             out_uncorr;
  ring_rd_rsp_t                           rsp_in;
  logic                                   fifo_in_ready;
  logic         [COUNT_W-1:0]             fifo_count;
  logic                                   credit;

  // Accept a request into the address stage
  assign req_ready = run && (!q_valid_q || grant);
  assign req_fire  = req_valid && req_ready;

  tce_ring_addr #(
      .CFG       (CFG),
      .NUM_BANKS (NUM_BANKS),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_addr (
      .rslot(req.rslot),
      .sc   (req.sc),
      .bank (req_bank),
      .row  (req_row)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_valid_q  <= 1'b0;
      q_req_q    <= '0;
      q_bank_q   <= '0;
      q_row_q    <= '0;
      q_silent_q <= 1'b0;
    end else if (req_fire) begin
      q_valid_q  <= 1'b1;
      q_req_q    <= req;
      q_bank_q   <= req_bank;
      q_row_q    <= req_row;
      q_silent_q <= req_silent;
    end else if (grant) begin
      q_valid_q <= 1'b0;
    end
  end

  // Offer the read while the response queue has room for it
  assign credit = (32'(fifo_count) + 32'(r_valid_q) + 32'(d_valid_q)) < RSP_DEPTH;
  assign pend_valid = q_valid_q;
  assign pend_issue = q_valid_q && credit;
  assign pend_req = q_req_q;
  assign pend_bank = q_bank_q;
  assign pend_row = q_row_q;

  // Track the RAM access and capture its bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q   <= 1'b0;
      r_bank_q    <= '0;
      r_counted_q <= 1'b0;
      d_valid_q   <= 1'b0;
      d_counted_q <= 1'b0;
    end else begin
      r_valid_q   <= grant;
      r_counted_q <= grant && !q_silent_q;
      if (grant) begin
        r_bank_q <= q_bank_q;
      end
      d_valid_q   <= r_valid_q;
      d_counted_q <= r_counted_q;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid_q) begin
      for (int ant = 0; ant < NUM_ANT; ant++) begin
        d_code_q[ant] <= ram_rdata[ant][r_bank_q];
      end
    end
  end

  // Decode every antenna
  for (genvar ant = 0; ant < NUM_ANT; ant++) begin : g_dec
    tce_secded_dec u_dec (
        .code         (d_code_q[ant]),
        .data         (dec_data[ant]),
        .corrected    (dec_corr[ant]),
        .uncorrectable(dec_uncorr[ant])
    );
  end

  // Decode the mirror words read beside the main words
  if (MIRROR) begin : g_mirror
    logic                           r_mirror_q;
    logic                           d_mirror_q;
    logic [NUM_ANT-1:0][CODE_W-1:0] d_mirror_code_q;
    logic [NUM_ANT-1:0]             mirror_uncorr;
    logic [NUM_ANT-1:0]             mirror_corr;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        r_mirror_q <= 1'b0;
        d_mirror_q <= 1'b0;
      end else begin
        r_mirror_q <= grant && mirror_take;
        if (r_valid_q) begin
          d_mirror_q <= r_mirror_q;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (r_valid_q && r_mirror_q) begin
        d_mirror_code_q <= mirror_rdata;
      end
    end

    for (genvar ant = 0; ant < NUM_ANT; ant++) begin : g_dec_mirror
      tce_secded_dec u_dec (
          .code         (d_mirror_code_q[ant]),
          .data         (mirror_data[ant]),
          .corrected    (mirror_corr[ant]),
          .uncorrectable(mirror_uncorr[ant])
      );
    end

    assign mirror_good  = d_mirror_q ? ~mirror_uncorr : '0;
    assign mirror_error = d_mirror_q ? (mirror_corr | mirror_uncorr) : '0;
  end else begin : g_no_mirror
    logic unused_mirror;

    assign unused_mirror = mirror_take ^ (^mirror_rdata);
    assign mirror_data   = '0;
    assign mirror_good   = '0;
    assign mirror_error  = '0;
  end

  // Take the mirror word where the main word is uncorrectable
  assign use_mirror = dec_uncorr & mirror_good;

  // Flag a sample once, as corrected whenever either copy had an error and
  // the sample delivered is good, so an error of the mirror alone is seen
  always_comb begin
    for (int ant = 0; ant < NUM_ANT; ant++) begin
      out_data[ant]   = use_mirror[ant] ? mirror_data[ant] : dec_data[ant];
      out_corr[ant]   = dec_corr[ant] || use_mirror[ant] || (mirror_error[ant] && !dec_uncorr[ant]);
      out_uncorr[ant] = dec_uncorr[ant] && !use_mirror[ant];
    end
  end

  always_comb begin
    rsp_in = '0;
    for (int ant = 0; ant < NUM_ANT; ant++) begin
      rsp_in.sample[ant]        = out_data[ant];
      rsp_in.corrected[ant]     = out_corr[ant];
      rsp_in.uncorrectable[ant] = out_uncorr[ant];
    end
  end

  // Count error events of this cycle, skipping silent reads because their
  // requester reads the same words again later
  always_comb begin
    corr_count   = '0;
    uncorr_count = '0;
    if (d_valid_q && d_counted_q) begin
      for (int ant = 0; ant < NUM_ANT; ant++) begin
        corr_count   = corr_count + 4'(out_corr[ant]);
        uncorr_count = uncorr_count + 4'(out_uncorr[ant]);
      end
    end
  end

  // Queue responses in request order
  tce_fifo #(
      .T    (ring_rd_rsp_t),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (d_valid_q),
      .in_ready (fifo_in_ready),
      .in_data  (rsp_in),
      .out_valid(rsp_valid),
      .out_ready(rsp_ready),
      .out_data (rsp),
      .count    (fifo_count)
  );

`ifndef SYNTHESIS
  // Assertions
  grant_needs_offer_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> pend_issue);

  rsp_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid_q |-> fifo_in_ready);

  req_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> (32'(req.rslot) < CFG.ring_symbols) && (32'(req.sc) < SC_MAX));

  req_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req
  ));

  no_req_in_stop_a :
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !req_ready);
`endif

endmodule
