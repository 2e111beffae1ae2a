// Bundle averaging front end
module tce_finterp_avg
  import tce_pkg::*;
  import tce_finterp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_CTX-1:0] ctx_flush,

    input  logic    in_valid,
    output logic    in_ready,
    input  ls_est_t in_item,
    input  logic    in_average,

    output logic    out_valid,
    input  logic    out_ready,
    output ls_est_t out_item,

    output logic [NUM_CTX-1:0] busy
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned SUM_W = 20;
  localparam int unsigned RECIP_W = 18;
  localparam int unsigned PROD_W = SUM_W + RECIP_W;
  localparam int unsigned FRAC_BITS = 16;
  localparam int unsigned MAX_COUNT = 12;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef sum_t [MAX_ANT-1:0][1:0] sum_vec_t;

  // Open bundle of a stream
  typedef struct packed {
    bundle_t  bundle;
    sc_t      first_pos;
    sc_t      last_pos;
    count_t   count;
    logic     emitted;
    logic     fault;
    sum_vec_t total;
  } avg_state_t;

  localparam int unsigned STATE_W = $bits(avg_state_t);

  // Position, flags and tags of the points of a token
  typedef struct packed {
    ctx_t  ctx;
    user_t user;
    port_t port;
    pidx_t pidx;
    sym_t  sym;
    sc_t   pos_lo;
    sc_t   pos_hi;
    logic  two;
    logic  first;
    logic  last;
    logic  fault;
  } point_tag_t;

  // Closed bundle, or one estimate passed through with a count of one
  typedef struct packed {
    point_tag_t tag;
    count_t     count;
    sum_vec_t   total;
  } token_t;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef prod_t [MAX_ANT-1:0][1:0] prod_vec_t;

  // Reciprocal table, AVG_RECIP[n] = floor(65536 / n)
  typedef logic [RECIP_W-1:0] recip_table_t[1<<COUNT_W];

  function automatic recip_table_t make_recip_table();
    recip_table_t table_value;
    table_value[0] = '0;
    for (int n = 1; n < (1 << COUNT_W); n++) begin
      table_value[n] = RECIP_W'(65536 / n);
    end
    return table_value;
  endfunction

  localparam recip_table_t AVG_RECIP = make_recip_table();

  // Pipeline control
  logic advance;
  logic pipe_en;
  logic out_valid_q;
  logic second_q;

  assign advance = !out_valid_q || out_ready || ctx_flush[out_item.ctx];
  assign pipe_en = advance && !second_q;

  // --------------------------------------------------------------------------
  // Stage A: stream state and bundle close
  // --------------------------------------------------------------------------
  logic             in_ready_q;
  logic             a_valid_q;
  ls_est_t          a_item_q;
  logic             a_average_q;
  bundle_t          a_bundle_q;
  logic             a_phase_q;
  avg_state_t       a_prev;
  avg_state_t       a_cur;
  token_t           a_close_prev;
  token_t           a_close_cur;
  token_t           a_pass;
  token_t           a_token;
  logic             a_has_prev_close;
  logic             a_has_cur_close;
  logic       [1:0] a_tokens;
  logic             a_kill;
  logic             a_issue;
  logic             a_leave;
  logic             a_writes;
  logic             accept;

  logic             t_valid_q;
  logic             t_free;

  assign a_kill   = a_valid_q && ctx_flush[a_item_q.ctx];
  assign accept   = in_valid && in_ready;
  assign in_ready = in_ready_q && (!a_valid_q || a_leave);

  // Hold the input off during reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q <= 1'b0;
    end else begin
      in_ready_q <= 1'b1;
    end
  end

  // Update the open bundle
  always_comb begin
    logic same_bundle;
    same_bundle = !a_item_q.first && (a_prev.bundle == a_bundle_q);

    a_cur.bundle = a_bundle_q;
    a_cur.last_pos = a_item_q.sc;
    if (same_bundle) begin
      a_cur.first_pos = a_prev.first_pos;
      a_cur.count     = a_prev.count + count_t'(1);
      a_cur.emitted   = a_prev.emitted;
      a_cur.fault     = a_prev.fault || a_item_q.fault;
      for (int ant = 0; ant < MAX_ANT; ant++) begin
        a_cur.total[ant][0] = a_prev.total[ant][0] + sum_t'(a_item_q.h[ant].re);
        a_cur.total[ant][1] = a_prev.total[ant][1] + sum_t'(a_item_q.h[ant].im);
      end
    end else begin
      a_cur.first_pos = a_item_q.sc;
      a_cur.count     = count_t'(1);
      a_cur.emitted   = !a_item_q.first;
      a_cur.fault     = a_item_q.fault;
      for (int ant = 0; ant < MAX_ANT; ant++) begin
        a_cur.total[ant][0] = sum_t'(a_item_q.h[ant].re);
        a_cur.total[ant][1] = sum_t'(a_item_q.h[ant].im);
      end
    end

    a_has_prev_close = a_average_q && !a_item_q.first && !same_bundle;
    a_has_cur_close  = a_average_q && a_item_q.last;
  end

  // Token of a closed bundle
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the tags of the item and the bundle fields of the state are read
  function automatic token_t bundle_token(ls_est_t item, avg_state_t state, logic last);
    token_t token;
    token.tag.ctx    = item.ctx;
    token.tag.user   = item.user;
    token.tag.port   = item.port;
    token.tag.pidx   = item.pidx;
    token.tag.sym    = item.sym;
    token.tag.pos_lo = state.first_pos;
    token.tag.pos_hi = state.last_pos;
    token.tag.two    = state.count != count_t'(1);
    token.tag.first  = !state.emitted;
    token.tag.last   = last;
    token.tag.fault  = state.fault;
    token.count      = state.count;
    token.total      = state.total;
    return token;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Form the tokens
  always_comb begin
    a_close_prev      = bundle_token(a_item_q, a_prev, 1'b0);
    a_close_cur       = bundle_token(a_item_q, a_cur, 1'b1);

    a_pass            = a_close_prev;
    a_pass.tag.pos_lo = a_item_q.sc;
    a_pass.tag.pos_hi = a_item_q.sc;
    a_pass.tag.two    = 1'b0;
    a_pass.tag.first  = a_item_q.first;
    a_pass.tag.last   = a_item_q.last;
    a_pass.tag.fault  = a_item_q.fault;
    a_pass.count      = count_t'(1);
    for (int ant = 0; ant < MAX_ANT; ant++) begin
      a_pass.total[ant][0] = sum_t'(a_item_q.h[ant].re);
      a_pass.total[ant][1] = sum_t'(a_item_q.h[ant].im);
    end

    if (!a_average_q) begin
      a_tokens = 2'd1;
      a_token  = a_pass;
    end else begin
      a_tokens = 2'(a_has_prev_close) + 2'(a_has_cur_close);
      a_token  = (a_has_prev_close && !a_phase_q) ? a_close_prev : a_close_cur;
    end
  end

  // Send one token a cycle, the second one a cycle later
  assign a_issue = a_valid_q && !a_kill && (a_tokens != 2'd0) && t_free;
  assign a_leave = a_valid_q && (a_kill || (a_tokens == 2'd0)
      || (a_issue && (a_phase_q || (a_tokens == 2'd1))));
  assign a_writes = a_leave && !a_kill && a_average_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
      a_phase_q <= 1'b0;
    end else if (in_ready) begin
      a_valid_q <= in_valid && !ctx_flush[in_item.ctx];
      a_phase_q <= 1'b0;
    end else if (a_issue) begin
      a_phase_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      a_item_q    <= in_item;
      a_average_q <= in_average;
      a_bundle_q  <= bundle_of(in_item.sc);
    end
  end

  // Stream state, written as each averaging item leaves stage A
  tce_finterp_state #(
      .WIDTH(STATE_W)
  ) u_state (
      .clk    (clk),
      .rst_n  (rst_n),
      .step   (in_ready),
      .rd_en  (accept),
      .rd_key (stream_key(in_item.user, in_item.port)),
      .wr_en  (a_writes),
      .wr_key (stream_key(a_item_q.user, a_item_q.port)),
      .wr_data(a_cur),
      .rd_data(a_prev)
  );

  // --------------------------------------------------------------------------
  // Stage T: token register
  // --------------------------------------------------------------------------
  token_t t_token_q;
  logic   t_kill;

  assign t_kill = t_valid_q && ctx_flush[t_token_q.tag.ctx];
  assign t_free = !t_valid_q || pipe_en || t_kill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_valid_q <= 1'b0;
    end else if (t_free) begin
      t_valid_q <= a_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (a_issue) begin
      t_token_q <= a_token;
    end
  end

  // --------------------------------------------------------------------------
  // Stage M1: products with the reciprocal
  // --------------------------------------------------------------------------
  logic       m1_valid_q;
  point_tag_t m1_tag_q;
  prod_vec_t  m1_prod_q;
  logic       m2_valid_q;
  point_tag_t m2_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m1_valid_q <= 1'b0;
      m2_valid_q <= 1'b0;
    end else begin
      m1_valid_q <= stage_valid(
          pipe_en, m1_valid_q, ctx_flush[m1_tag_q.ctx], t_valid_q, ctx_flush[t_token_q.tag.ctx]
      );
      m2_valid_q <= stage_valid(
          pipe_en, m2_valid_q, ctx_flush[m2_tag_q.ctx], m1_valid_q, ctx_flush[m1_tag_q.ctx]
      );
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      m1_tag_q <= t_token_q.tag;
      for (int ant = 0; ant < MAX_ANT; ant++) begin
        for (int part = 0; part < 2; part++) begin
          m1_prod_q[ant][part] <= prod_t'(t_token_q.total[ant][part])
              * prod_t'({1'b0, AVG_RECIP[t_token_q.count]});
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage M2: rounded mean
  // --------------------------------------------------------------------------
  cplx16_t [MAX_ANT-1:0] m2_mean_q;
  prod_t                 m1_rounded[MAX_ANT][2];

  // The floor reciprocal keeps every mean inside 16 bits, so no saturation
  always_comb begin
    for (int ant = 0; ant < MAX_ANT; ant++) begin
      for (int part = 0; part < 2; part++) begin
        m1_rounded[ant][part] = (m1_prod_q[ant][part] + prod_t'(1 << (FRAC_BITS - 1))) >>> FRAC_BITS;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_en) begin
      m2_tag_q <= m1_tag_q;
      for (int ant = 0; ant < MAX_ANT; ant++) begin
        m2_mean_q[ant].re <= 16'(m1_rounded[ant][0]);
        m2_mean_q[ant].im <= 16'(m1_rounded[ant][1]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output: one or two points a token
  // --------------------------------------------------------------------------
  ls_est_t out_q;
  sc_t     second_pos_q;
  logic    second_last_q;
  ls_est_t m2_point;

  always_comb begin
    m2_point       = '0;
    m2_point.ctx   = m2_tag_q.ctx;
    m2_point.user  = m2_tag_q.user;
    m2_point.port  = m2_tag_q.port;
    m2_point.pidx  = m2_tag_q.pidx;
    m2_point.sym   = m2_tag_q.sym;
    m2_point.sc    = m2_tag_q.pos_lo;
    m2_point.first = m2_tag_q.first;
    m2_point.last  = m2_tag_q.last && !m2_tag_q.two;
    m2_point.fault = m2_tag_q.fault;
    m2_point.h     = m2_mean_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      second_q    <= 1'b0;
    end else if (advance) begin
      if (second_q) begin
        out_valid_q <= !ctx_flush[out_q.ctx];
        second_q    <= 1'b0;
      end else begin
        out_valid_q <= m2_valid_q && !ctx_flush[m2_tag_q.ctx];
        second_q    <= m2_valid_q && !ctx_flush[m2_tag_q.ctx] && m2_tag_q.two;
      end
    end else if (ctx_flush[out_q.ctx]) begin
      out_valid_q <= 1'b0;
      second_q    <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      if (second_q) begin
        out_q.sc    <= second_pos_q;
        out_q.first <= 1'b0;
        out_q.last  <= second_last_q;
      end else begin
        out_q         <= m2_point;
        second_pos_q  <= m2_tag_q.pos_hi;
        second_last_q <= m2_tag_q.last;
      end
    end
  end

  // A transfer of a context is withheld in its flush cycle
  assign out_valid = out_valid_q && !ctx_flush[out_q.ctx];
  assign out_item  = out_q;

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
      t_valid_q, t_token_q.tag.ctx
  ) | ctx_mask(
      m1_valid_q, m1_tag_q.ctx
  ) | ctx_mask(
      m2_valid_q, m2_tag_q.ctx
  ) | ctx_mask(
      out_valid_q, out_q.ctx
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  out_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> (out_valid && $stable(
      out_item
  )) || ctx_flush[out_item.ctx]);

  count_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      a_valid_q && !a_kill && a_average_q |-> 32'(a_cur.count) <= MAX_COUNT);

  order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      a_valid_q && !a_kill && a_average_q && !a_item_q.first |-> a_item_q.sc > a_prev.last_pos);

  second_point_a :
  assert property (@(posedge clk) disable iff (!rst_n) second_q |-> out_valid_q);
`endif

endmodule
