// Linear interpolation core
module tce_finterp_lin
  import tce_pkg::*;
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

  localparam int unsigned KEY_W = USER_W + PORT_W;
  localparam int unsigned STREAMS = 1 << KEY_W;
  localparam int unsigned SPAN_W = 6;
  localparam int unsigned RECIP_W = 17;
  localparam int unsigned OFFSET_W = SC_W + 1;
  localparam int unsigned FRAC_W = 24;
  localparam int unsigned DIFF_W = 17;
  localparam int unsigned PROD_W = DIFF_W + FRAC_W;
  localparam int unsigned FRAC_BITS = 16;
  localparam int unsigned OPEN_W = KEY_W + 1;
  localparam int signed MAX_OFFSET = 63;

  typedef logic [KEY_W-1:0] key_t;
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
    ctx_t                  ctx;
    user_t                 user;
    port_t                 port;
    pidx_t                 pidx;
    sym_t                  sym;
    sc_t                   sc;
    logic                  first;
    logic                  last;
    logic                  fault;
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

  function automatic sc_t alloc_base(prb_t prb);
    return sc_t'({prb, 3'b000}) + sc_t'({prb, 2'b00});
  endfunction

  // Pipeline control
  logic advance;
  logic out_valid_q;

  assign advance = !out_valid_q || chan_est_ready;

  // --------------------------------------------------------------------------
  // Stage A: input and state read
  // --------------------------------------------------------------------------
  logic                        in_ready_q;
  logic                        a_fresh_q;
  stream_state_t               a_prev_hold_q;
  logic                        a_valid_q;
  ls_est_t                     a_item_q;
  logic                        a_bypass_q;
  stream_state_t               a_bypass_state_q;
  logic                        a_leave;
  logic                        a_accept;
  logic                        a_kill;
  logic          [STATE_W-1:0] state_rd_data;
  stream_state_t               a_prev;
  stream_state_t               a_new_state;
  key_t                        in_key;
  key_t                        a_key;

  logic                        a_needs_job;
  logic                        j_valid_q;
  logic                        j_take;
  logic                        j_free;

  assign in_key = {ls_est.user, ls_est.port};
  assign a_key = {a_item_q.user, a_item_q.port};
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

  // The RAM output is valid only in the first cycle, so it is kept
  assign a_prev = a_bypass_q ? a_bypass_state_q :
      a_fresh_q ? stream_state_t'(state_rd_data) : a_prev_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_fresh_q <= 1'b0;
    end else begin
      a_fresh_q <= a_accept;
    end
  end

  always_ff @(posedge clk) begin
    a_prev_hold_q <= a_prev;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q  <= 1'b0;
      a_bypass_q <= 1'b0;
    end else if (ls_est_ready) begin
      a_valid_q  <= ls_est_valid && !ctx_flush[ls_est.ctx];
      a_bypass_q <= a_leave && !a_kill && (a_key == in_key);
    end
  end

  always_ff @(posedge clk) begin
    if (a_accept) begin
      a_item_q         <= ls_est;
      a_bypass_state_q <= a_new_state;
    end
  end

  // Stream state RAM, written as each item leaves stage A
  tce_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(STREAMS)
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (a_leave && !a_kill),
      .wr_addr(a_key),
      .wr_data(a_new_state),
      .rd_en  (a_accept),
      .rd_addr(in_key),
      .rd_data(state_rd_data)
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
  logic                       e1_valid_q;
  out_tag_t                   e1_tag_q;
  diff_vec_t                  e1_diff_q;
  logic signed [  FRAC_W-1:0] e1_frac_q;
  out_tag_t                   e0_tag;
  logic signed [OFFSET_W-1:0] e0_offset;
  logic signed [  FRAC_W-1:0] e0_frac_full;

  assign e0_tag.ctx = e0_job_q.ctx;
  assign e0_tag.user = e0_job_q.user;
  assign e0_tag.port = e0_job_q.port;
  assign e0_tag.pidx = e0_job_q.pidx;
  assign e0_tag.sym = e0_job_q.sym;
  assign e0_tag.sc = e0_sc_q;
  assign e0_tag.first = (e0_sc_q == e0_job_q.alloc_first);
  assign e0_tag.last = (e0_sc_q == e0_job_q.alloc_last);
  assign e0_tag.fault = e0_job_q.fault;
  assign e0_tag.h0 = e0_job_q.h0;

  // A held stream uses offset zero, its difference is zero anyway
  assign e0_offset = e0_job_q.hold ? '0 : $signed({1'b0, e0_sc_q}) - $signed({1'b0, e0_job_q.p0});
  assign e0_frac_full = e0_offset * $signed({1'b0, RECIP[e0_job_q.span]});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid_q <= 1'b0;
    end else if (advance) begin
      e1_valid_q <= e0_valid_q && !e0_kill;
    end else if (e1_valid_q && ctx_flush[e1_tag_q.ctx]) begin
      e1_valid_q <= 1'b0;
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
  typedef logic signed [PROD_W-1:0] prod_t;

  logic                        e2_valid_q;
  out_tag_t                    e2_tag_q;
  prod_t    [MAX_ANT-1:0][1:0] e2_prod_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_valid_q <= 1'b0;
    end else if (advance) begin
      e2_valid_q <= e1_valid_q && !ctx_flush[e1_tag_q.ctx];
    end else if (e2_valid_q && ctx_flush[e2_tag_q.ctx]) begin
      e2_valid_q <= 1'b0;
    end
  end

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

  // Saturate to 16 bits, the flag in bit 16
  function automatic logic [16:0] saturate16(sum_t value);
    if (value > sum_t'(32767)) begin
      return {1'b1, 16'h7fff};
    end else if (value < -sum_t'(32768)) begin
      return {1'b1, 16'h8000};
    end
    return {1'b0, value[15:0]};
  endfunction

  chan_est_t e3_out;
  logic      e3_sat;

  always_comb begin
    logic        [MAX_ANT-1:0][1:0] sat_flags;
    step_t                          step;
    sum_t                           total;
    logic signed [       15:0]      base;
    logic        [       16:0]      limited;
    e3_out.ctx   = e2_tag_q.ctx;
    e3_out.user  = e2_tag_q.user;
    e3_out.port  = e2_tag_q.port;
    e3_out.pidx  = e2_tag_q.pidx;
    e3_out.sym   = e2_tag_q.sym;
    e3_out.sc    = e2_tag_q.sc;
    e3_out.first = e2_tag_q.first;
    e3_out.last  = e2_tag_q.last;
    e3_out.fault = e2_tag_q.fault;
    for (int ant = 0; ant < MAX_ANT; ant++) begin
      for (int part = 0; part < 2; part++) begin
        step = step_t'((e2_prod_q[ant][part] + prod_t'(1 << (FRAC_BITS - 1))) >>> FRAC_BITS);
        base = (part == 0) ? e2_tag_q.h0[ant].re : e2_tag_q.h0[ant].im;
        total = sum_t'(base) + sum_t'(step);
        limited = saturate16(total);
        sat_flags[ant][part] = limited[16];
        if (part == 0) begin
          e3_out.h[ant].re = limited[15:0];
        end else begin
          e3_out.h[ant].im = limited[15:0];
        end
      end
    end
    e3_sat = |sat_flags;
  end

  chan_est_t out_q;
  logic      out_sat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_sat_q   <= 1'b0;
    end else if (advance) begin
      out_valid_q <= e2_valid_q && !ctx_flush[e2_tag_q.ctx];
      out_sat_q   <= e2_valid_q && e3_sat;
    end else if (out_valid_q && ctx_flush[out_q.ctx]) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      out_q <= e3_out;
    end
  end

  // A transfer of a context is withheld in its flush cycle
  assign chan_est_valid = out_valid_q && !ctx_flush[out_q.ctx];
  assign chan_est       = out_q;

  // Count the saturation once, when the output leaves
  assign sat_event      = chan_est_valid && chan_est_ready && out_sat_q;

  // --------------------------------------------------------------------------
  // Open streams and busy
  // --------------------------------------------------------------------------
  logic [NUM_CTX-1:0][OPEN_W-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (ctx_flush[ctx]) begin
          open_q[ctx] <= '0;
        end else if (a_leave && !a_kill && (a_item_q.ctx == ctx_t'(ctx))) begin
          if (a_item_q.first && !a_item_q.last) begin
            open_q[ctx] <= open_q[ctx] + OPEN_W'(1);
          end else if (!a_item_q.first && a_item_q.last) begin
            open_q[ctx] <= open_q[ctx] - OPEN_W'(1);
          end
        end
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      busy[ctx] = (open_q[ctx] != '0)
          || (a_valid_q && (a_item_q.ctx == ctx_t'(ctx)))
          || (j_valid_q && (j_job_q.ctx == ctx_t'(ctx)))
          || (e0_valid_q && (e0_job_q.ctx == ctx_t'(ctx)))
          || (e1_valid_q && (e1_tag_q.ctx == ctx_t'(ctx)))
          || (e2_valid_q && (e2_tag_q.ctx == ctx_t'(ctx)))
          || (out_valid_q && (out_q.ctx == ctx_t'(ctx)));
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  chan_est_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_est_valid && !chan_est_ready
      |=> (chan_est_valid && $stable(
      chan_est
  )) || ctx_flush[chan_est.ctx]);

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

  open_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      a_leave && !a_kill && !a_item_q.first && a_item_q.last
      |-> open_q[a_item_q.ctx] != '0);
`endif

endmodule
