// Linear interpolation core
module tce_finterp_lin
  import tce_pkg::*;
  import tce_finterp_pkg::*;
#(
    // Streams are sized for the fixed limits, so no build field is needed
    /* verilator lint_off UNUSEDPARAM */
    parameter tce_cfg_t CFG = TCE_CFG
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    input ctx_cfg_t [NUM_CTX-1:0] ctx_cfg,
    input logic     [NUM_CTX-1:0] ctx_flush,

    input  logic    ls_est_valid,
    output logic    ls_est_ready,
    input  ls_est_t ls_est,

    output logic      chan_est_valid,
    input  logic      chan_est_ready,
    output chan_est_t chan_est,

    output logic               sat_event,
    output logic [NUM_CTX-1:0] busy
);

  localparam int unsigned SPAN_W = 6;
  localparam int unsigned RECIP_W = 17;
  localparam int unsigned OFFSET_W = SC_W + 1;
  localparam int unsigned FRAC_W = 24;
  localparam int unsigned DIFF_W = 17;
  localparam int unsigned PROD_W = DIFF_W + FRAC_W;
  localparam int unsigned FRAC_BITS = 16;
  localparam int signed MAX_OFFSET = 63;

  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef diff_t [MAX_ANT-1:0][1:0] diff_vec_t;

  // Stream state: the last position seen and whether it was the first
  typedef struct packed {
    sc_t                   pos;
    logic                  only_first;
    logic                  fault;
    cplx16_t [MAX_ANT-1:0] h;
  } stream_state_t;

  localparam int unsigned STATE_W = $bits(stream_state_t);

  // Range to be sent for one stream
  typedef struct packed {
    ctx_t                  ctx;
    user_t                 user;
    port_t                 port;
    pidx_t                 pidx;
    sym_t                  sym;
    sc_t                   alloc_first;
    sc_t                   alloc_last;
    sc_t                   lo;
    sc_t                   hi;
    sc_t                   p0;
    logic [SPAN_W-1:0]     span;
    logic                  hold;
    logic                  fault;
    cplx16_t [MAX_ANT-1:0] h0;
    diff_vec_t             diff;
  } job_t;

  // One output in flight
  typedef struct packed {
    est_tag_t              tag;
    cplx16_t [MAX_ANT-1:0] h0;
  } out_tag_t;

  // Reciprocal table, RECIP[n] = floor(65536 / n + 1/2)
  typedef logic [RECIP_W-1:0] recip_table_t[1<<SPAN_W];

  function automatic recip_table_t make_recip_table();
    recip_table_t table_value;
    table_value[0] = '0;
    for (int n = 1; n < (1 << SPAN_W); n++) begin
      table_value[n] = RECIP_W'((2 * 65536 + n) / (2 * n));
    end
    return table_value;
  endfunction

  localparam recip_table_t RECIP = make_recip_table();

  // Pipeline control
  logic advance;
  logic out_valid_q;

  assign advance = !out_valid_q || chan_est_ready;

  // --------------------------------------------------------------------------
  // Stage A: input and state read
  // --------------------------------------------------------------------------
  logic          in_ready_q;
  logic          a_valid_q;
  ls_est_t       a_item_q;
  logic          a_leave;
  logic          a_accept;
  logic          a_kill;
  stream_state_t a_prev;
  stream_state_t a_new_state;

  logic          a_needs_job;
  logic          j_valid_q;
  logic          j_take;
  logic          j_free;

  assign a_kill = a_valid_q && ctx_flush[a_item_q.ctx];
  assign a_accept = ls_est_valid && ls_est_ready;

  // A first position that is not last opens the stream and sends nothing
  assign a_needs_job = !(a_item_q.first && !a_item_q.last);
  assign a_leave = a_valid_q && (a_kill || !a_needs_job || j_free);
  assign ls_est_ready = in_ready_q && (!a_valid_q || a_leave);

  // Hold the input off during reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q <= 1'b0;
    end else begin
      in_ready_q <= 1'b1;
    end
  end

  assign a_new_state.pos = a_item_q.sc;
  assign a_new_state.only_first = a_item_q.first;
  assign a_new_state.fault = a_item_q.fault;
  assign a_new_state.h = a_item_q.h;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
    end else if (ls_est_ready) begin
      a_valid_q <= ls_est_valid && !ctx_flush[ls_est.ctx];
    end
  end

  always_ff @(posedge clk) begin
    if (a_accept) begin
      a_item_q <= ls_est;
    end
  end

  // Stream state, written as each item leaves stage A
  tce_finterp_state #(
      .WIDTH(STATE_W)
  ) u_state (
      .clk    (clk),
      .rst_n  (rst_n),
      .step   (ls_est_ready),
      .rd_en  (a_accept),
      .rd_key (stream_key(ls_est.user, ls_est.port)),
      .wr_en  (a_leave && !a_kill),
      .wr_key (stream_key(a_item_q.user, a_item_q.port)),
      .wr_data(a_new_state),
      .rd_data(a_prev)
  );

  // --------------------------------------------------------------------------
  // Stage J: range setup
  // --------------------------------------------------------------------------
  job_t j_job_q;
  job_t a_job;
  prb_t a_prb_start;
  prb_t a_prb_count;
  logic j_kill;

  assign a_prb_start = ctx_cfg[a_item_q.ctx].users[a_item_q.user].prb_start;
  assign a_prb_count = ctx_cfg[a_item_q.ctx].users[a_item_q.user].prb_count;

  always_comb begin
    a_job             = '0;
    a_job.ctx         = a_item_q.ctx;
    a_job.user        = a_item_q.user;
    a_job.port        = a_item_q.port;
    a_job.pidx        = a_item_q.pidx;
    a_job.sym         = a_item_q.sym;
    a_job.alloc_first = alloc_base(a_prb_start);
    a_job.alloc_last  = alloc_base(a_prb_start) + alloc_base(a_prb_count) - sc_t'(1);
    a_job.hold        = a_item_q.first;
    a_job.p0          = a_item_q.first ? a_item_q.sc : a_prev.pos;
    a_job.span        = SPAN_W'(a_item_q.sc - a_job.p0);
    a_job.fault       = a_item_q.fault || (!a_item_q.first && a_prev.fault);
    a_job.lo          = (a_item_q.first || a_prev.only_first) ? a_job.alloc_first : a_prev.pos;
    a_job.hi          = a_item_q.last ? a_job.alloc_last : a_item_q.sc - sc_t'(1);
    for (int ant = 0; ant < MAX_ANT; ant++) begin
      if (a_item_q.first) begin
        a_job.h0[ant]      = a_item_q.h[ant];
        a_job.diff[ant][0] = '0;
        a_job.diff[ant][1] = '0;
      end else begin
        a_job.h0[ant]      = a_prev.h[ant];
        a_job.diff[ant][0] = diff_t'(a_item_q.h[ant].re) - diff_t'(a_prev.h[ant].re);
        a_job.diff[ant][1] = diff_t'(a_item_q.h[ant].im) - diff_t'(a_prev.h[ant].im);
      end
    end
  end

  assign j_kill = j_valid_q && ctx_flush[j_job_q.ctx];
  assign j_free = !j_valid_q || j_take || j_kill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      j_valid_q <= 1'b0;
    end else if (j_free) begin
      j_valid_q <= a_leave && !a_kill && a_needs_job;
    end
  end

  always_ff @(posedge clk) begin
    if (j_free && a_leave && a_needs_job) begin
      j_job_q <= a_job;
    end
  end

  // --------------------------------------------------------------------------
  // Stage E0: subcarrier sequencer
  // --------------------------------------------------------------------------
  logic e0_valid_q;
  // The range start is used only when the job is loaded
  /* verilator lint_off UNUSEDSIGNAL */
  job_t e0_job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  sc_t  e0_sc_q;
  logic e0_kill;
  logic e0_done;

  assign e0_kill = e0_valid_q && ctx_flush[e0_job_q.ctx];
  assign e0_done = !e0_valid_q || e0_kill || (advance && (e0_sc_q == e0_job_q.hi));
  assign j_take  = j_valid_q && !j_kill && e0_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e0_valid_q <= 1'b0;
    end else if (e0_done) begin
      e0_valid_q <= j_take;
    end
  end

  always_ff @(posedge clk) begin
    if (j_take) begin
      e0_job_q <= j_job_q;
      e0_sc_q  <= j_job_q.lo;
    end else if (e0_valid_q && advance) begin
      e0_sc_q <= e0_sc_q + sc_t'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Stage E1: fraction
  // --------------------------------------------------------------------------
  typedef logic signed [PROD_W-1:0] prod_t;

  logic                            e1_valid_q;
  out_tag_t                        e1_tag_q;
  diff_vec_t                       e1_diff_q;
  logic signed [  FRAC_W-1:0]      e1_frac_q;
  out_tag_t                        e0_tag;
  logic signed [OFFSET_W-1:0]      e0_offset;
  logic signed [  FRAC_W-1:0]      e0_frac_full;
  logic                            e2_valid_q;
  out_tag_t                        e2_tag_q;
  prod_t       [ MAX_ANT-1:0][1:0] e2_prod_q;

  assign e0_tag.tag.ctx = e0_job_q.ctx;
  assign e0_tag.tag.user = e0_job_q.user;
  assign e0_tag.tag.port = e0_job_q.port;
  assign e0_tag.tag.pidx = e0_job_q.pidx;
  assign e0_tag.tag.sym = e0_job_q.sym;
  assign e0_tag.tag.sc = e0_sc_q;
  assign e0_tag.tag.first = (e0_sc_q == e0_job_q.alloc_first);
  assign e0_tag.tag.last = (e0_sc_q == e0_job_q.alloc_last);
  assign e0_tag.tag.fault = e0_job_q.fault;
  assign e0_tag.h0 = e0_job_q.h0;

  // A held stream uses offset zero, its difference is zero anyway
  assign e0_offset = e0_job_q.hold ? '0 : $signed({1'b0, e0_sc_q}) - $signed({1'b0, e0_job_q.p0});
  assign e0_frac_full = e0_offset * $signed({1'b0, RECIP[e0_job_q.span]});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
    end else begin
      e1_valid_q <= stage_valid(
          advance, e1_valid_q, ctx_flush[e1_tag_q.tag.ctx], e0_valid_q, ctx_flush[e0_job_q.ctx]
      );
      e2_valid_q <= stage_valid(
          advance, e2_valid_q, ctx_flush[e2_tag_q.tag.ctx], e1_valid_q, ctx_flush[e1_tag_q.tag.ctx]
      );
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      e1_tag_q  <= e0_tag;
      e1_diff_q <= e0_job_q.diff;
      e1_frac_q <= e0_frac_full;
    end
  end

  // --------------------------------------------------------------------------
  // Stage E2: products
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (advance) begin
      e2_tag_q <= e1_tag_q;
      for (int ant = 0; ant < MAX_ANT; ant++) begin
        for (int part = 0; part < 2; part++) begin
          e2_prod_q[ant][part] <= prod_t'(e1_diff_q[ant][part]) * prod_t'(e1_frac_q);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage E3: round, add and saturate
  // --------------------------------------------------------------------------
  localparam int unsigned STEP_W = PROD_W - FRAC_BITS;
  localparam int unsigned SUM_W = STEP_W + 1;

  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  chan_est_t e3_out;
  logic      e3_sat;

  always_comb begin
    logic        [MAX_ANT-1:0][1:0] sat_flags;
    cplx16_t     [MAX_ANT-1:0]      h;
    step_t                          step;
    sum_t                           total;
    logic signed [       15:0]      base;
    logic        [       16:0]      limited;
    for (int ant = 0; ant < MAX_ANT; ant++) begin
      for (int part = 0; part < 2; part++) begin
        step = step_t'((e2_prod_q[ant][part] + prod_t'(1 << (FRAC_BITS - 1))) >>> FRAC_BITS);
        base = (part == 0) ? e2_tag_q.h0[ant].re : e2_tag_q.h0[ant].im;
        total = sum_t'(base) + sum_t'(step);
        limited = saturate16(SAT_IN_W'(total));
        sat_flags[ant][part] = limited[16];
        if (part == 0) begin
          h[ant].re = limited[15:0];
        end else begin
          h[ant].im = limited[15:0];
        end
      end
    end
    e3_out = tagged_est(e2_tag_q.tag, h);
    e3_sat = |sat_flags;
  end

  tce_finterp_output u_output (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctx_flush(ctx_flush),
      .advance  (advance),
      .in_valid (e2_valid_q),
      .in_est   (e3_out),
      .in_sat   (e3_sat),
      .held     (out_valid_q),
      .out_valid(chan_est_valid),
      .out_ready(chan_est_ready),
      .out_est  (chan_est),
      .sat_event(sat_event)
  );

  // --------------------------------------------------------------------------
  // Open streams and busy
  // --------------------------------------------------------------------------
  logic [NUM_CTX-1:0] open;

  tce_finterp_open u_open (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctx_flush(ctx_flush),
      .step     (a_leave && !a_kill),
      .ctx      (a_item_q.ctx),
      .first    (a_item_q.first),
      .last     (a_item_q.last),
      .open     (open)
  );

  assign busy = open | ctx_mask(
      a_valid_q, a_item_q.ctx
  ) | ctx_mask(
      j_valid_q, j_job_q.ctx
  ) | ctx_mask(
      e0_valid_q, e0_job_q.ctx
  ) | ctx_mask(
      e1_valid_q, e1_tag_q.tag.ctx
  ) | ctx_mask(
      e2_valid_q, e2_tag_q.tag.ctx
  ) | ctx_mask(
      out_valid_q, chan_est.ctx
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  ls_est_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) ls_est_valid |-> !$isunknown(ls_est.ctx));

  span_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      a_valid_q && !a_kill && a_needs_job && !a_item_q.first
      |-> (a_item_q.sc > a_prev.pos) && (32'(a_item_q.sc - a_prev.pos) < (1 << SPAN_W)));

  offset_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      e0_valid_q |-> (32'(e0_offset) <= MAX_OFFSET) && (32'(e0_offset) >= -MAX_OFFSET));

  position_in_alloc_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      a_valid_q && !a_kill && a_needs_job
      |-> (a_item_q.sc >= a_job.alloc_first) && (a_item_q.sc <= a_job.alloc_last));
`endif

endmodule
