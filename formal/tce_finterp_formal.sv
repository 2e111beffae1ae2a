// Interpolator flush properties
module tce_finterp_formal
  import tce_pkg::*;
#(
    parameter int unsigned BOUND = 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input ctx_cfg_t [NUM_CTX-1:0] ctx_cfg,
    input logic     [NUM_CTX-1:0] ctx_flush,
    input logic                   ls_est_valid,
    input ls_est_t                ls_est,
    input logic                   chan_est_ready
);

  localparam int unsigned COUNT_W = 8;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  logic                          ls_est_ready;
  logic                          chan_est_valid;
  // Only the context of an estimate matters here
  /* verilator lint_off UNUSEDSIGNAL */
  chan_est_t                     chan_est;
  logic                          sat_event;
  est_choice_tab_t               est_choice;
  bank_status_t                  bank_status;
  logic                          bank_req_valid;
  dma_req_t                      bank_req;
  logic                          bank_rsp_ready;
  logic                          rec_valid;
  rec_event_t                    rec_event;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [NUM_CTX-1:0] busy;

  // The proof covers the linear and averaging paths. The build without LMMSE
  // banks and without measurements leaves out the bank store and the
  // selection, whose state would not fit the proof.
  tce_finterp #(
      .CFG         (TCE_CFG_REDUCED),
      .MEAS_SUPPORT(1'b0)
  ) u_finterp (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_cfg       (ctx_cfg),
      .ctx_flush     (ctx_flush),
      .ls_est_valid  (ls_est_valid),
      .ls_est_ready  (ls_est_ready),
      .ls_est        (ls_est),
      .chan_est_valid(chan_est_valid),
      .chan_est_ready(chan_est_ready),
      .chan_est      (chan_est),
      .est_meas      ('0),
      .ctrl          ('0),
      .est_choice    (est_choice),
      .bank_status   (bank_status),
      .bank_req_valid(bank_req_valid),
      .bank_req_ready(1'b0),
      .bank_req      (bank_req),
      .bank_rsp_valid(1'b0),
      .bank_rsp_ready(bank_rsp_ready),
      .bank_rsp      ('0),
      .rec_valid     (rec_valid),
      .rec_ready     (1'b1),
      .rec_event     (rec_event),
      .sat_event     (sat_event),
      .busy          (busy)
  );

  // --------------------------------------------------------------------------
  // Flush history of each context
  // --------------------------------------------------------------------------
  logic [NUM_CTX-1:0]              quiet_q;
  logic [NUM_CTX-1:0][COUNT_W-1:0] since_flush_q;
  logic [NUM_CTX-1:0]              accepted;
  logic [NUM_CTX-1:0]              accepted_q;
  logic [NUM_CTX-1:0]              flush_q;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      accepted[ctx] = ls_est_valid && ls_est_ready && (ls_est.ctx == ctx_t'(ctx));
    end
  end

  // Count cycles since the last flush with no input of the context since
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q       <= '0;
      since_flush_q <= '0;
      accepted_q    <= '0;
      flush_q       <= '0;
    end else begin
      accepted_q <= accepted;
      flush_q    <= ctx_flush;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (ctx_flush[ctx]) begin
          quiet_q[ctx]       <= 1'b1;
          since_flush_q[ctx] <= COUNT_W'(1);
        end else begin
          if (accepted[ctx]) begin
            quiet_q[ctx] <= 1'b0;
          end
          if (since_flush_q[ctx] != '1) begin
            since_flush_q[ctx] <= since_flush_q[ctx] + 1'b1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  logic    ls_est_valid_q;
  logic    ls_est_ready_q;
  ls_est_t ls_est_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_est_valid_q <= 1'b0;
      ls_est_ready_q <= 1'b0;
      ls_est_q       <= '0;
    end else begin
      ls_est_valid_q <= ls_est_valid;
      ls_est_ready_q <= ls_est_ready;
      ls_est_q       <= ls_est;
    end
  end

  // A stalled estimate is held, unless its context was flushed
  input_held_m :
  assume property (@(posedge clk) disable iff (!rst_n)
    !(ls_est_valid_q && !ls_est_ready_q) || ctx_flush[ls_est_q.ctx] || flush_q[ls_est_q.ctx] ||
    (ls_est_valid && (ls_est == ls_est_q)));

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

  // Busy falls within the bound of a flush when nothing new arrived
  busy_low_after_flush_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (busy == '0) || !(quiet_q[0] && (32'(since_flush_q[0]) >= BOUND) && busy[0]) &&
                    !(quiet_q[1] && (32'(since_flush_q[1]) >= BOUND) && busy[1]));

  // No estimate of a flushed context leaves before a new input of it
  no_output_after_flush_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !chan_est_valid || !quiet_q[chan_est.ctx] || ctx_flush[chan_est.ctx]);

  no_output_in_flush_a :
  assert property (@(posedge clk) disable iff (!rst_n) !chan_est_valid || !ctx_flush[chan_est.ctx]);

  // Busy is raised the cycle after an input is accepted
  busy_after_accept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((accepted_q & ~flush_q & ~ctx_flush & ~busy) == '0));

  flush_seen_c :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_flush[0] && busy[0] && chan_est_valid);

endmodule
