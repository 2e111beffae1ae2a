// Estimate merge in front of the statistics
module tce_fsmooth_merge
  import tce_pkg::*;
#(
    parameter type est_t  = tce_pkg::chan_est_t,
    parameter type pair_t = tce_pkg::chan_pair_t,
    parameter type pass_t = tce_pkg::fs_pass_t
) (
    input logic clk,
    input logic rst_n,

    // Only the carrier size and the PRB ranges and layers of the users are read
    /* verilator lint_off UNUSEDSIGNAL */
    input ctx_cfg_t [NUM_CTX-1:0] ctx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [NUM_CTX-1:0] ctx_flush,

    input  logic  fs_pass_valid,
    output logic  fs_pass_ready,
    input  pass_t fs_pass,

    input  logic interp_valid,
    output logic interp_ready,
    input  est_t interp,

    input  logic  smooth_valid,
    output logic  smooth_ready,
    input  pair_t smooth,

    output logic  chan_est_valid,
    input  logic  chan_est_ready,
    output pair_t chan_est,

    output logic [NUM_CTX-1:0] busy
);

  localparam int unsigned PASS_DEPTH = 4;
  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned WINDOW = 7;
  localparam int unsigned SLOTS = 8;
  localparam int unsigned WINDOW_SLOT_W = $clog2(SLOTS);
  localparam int unsigned NEED_W = 10;
  localparam int unsigned GEN_W = 2;
  localparam int unsigned HELD_W = 4;
  localparam int unsigned PRB_EXT_W = PRB_W + 1;
  localparam int unsigned DROP_W = 17;

  // floor(sc / 12) is (sc x 2731) >> 15 for every subcarrier of the carrier
  localparam int unsigned PRB_RECIP = 2731;
  localparam int unsigned PRB_SHIFT = 15;

  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [NEED_W-1:0] need_t;
  typedef logic [PRB_EXT_W-1:0] prb_ext_t;
  typedef logic [DROP_W-1:0] drop_t;

  typedef struct packed {
    gen_t  gen;
    pass_t pass;
  } pass_entry_t;

  typedef struct packed {
    gen_t gen;
    est_t est;
  } est_entry_t;

  typedef struct packed {
    gen_t  gen;
    pair_t est;
  } pair_entry_t;

  typedef struct packed {
    prb_ext_t prb;
    need_t interp_need;
    need_t interp_got;
    need_t smooth_need;
    need_t smooth_got;
  } prb_count_t;

  // Count the flushes of each context
  gen_t [NUM_CTX-1:0] gen_q;

  tce_flush_generation #(
      .WIDTH(GEN_W)
  ) u_generation (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (ctx_flush),
      .generation(gen_q)
  );

  function automatic logic is_live(gen_t gen, ctx_t ctx, gen_t [NUM_CTX-1:0] current,
                                   logic [NUM_CTX-1:0] flush);
    return (gen == current[ctx]) && !flush[ctx];
  endfunction

  function automatic prb_ext_t prb_of(sc_t sc);
    logic [SC_W+11:0] scaled;
    scaled = (SC_W + 12)'(sc) * (SC_W + 12)'(PRB_RECIP);
    return prb_ext_t'(scaled >> PRB_SHIFT);
  endfunction

  // --------------------------------------------------------------------------
  // Input queues
  // --------------------------------------------------------------------------
  // The queue levels are not needed, every queue is read at its head
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(PASS_DEPTH+1)-1:0] pass_count;
  logic        [  $clog2(IN_DEPTH+1)-1:0] interp_count;
  logic        [  $clog2(IN_DEPTH+1)-1:0] smooth_count;
  /* verilator lint_on UNUSEDSIGNAL */

  pass_entry_t                            pass_in;
  logic                                   pass_head_valid;
  logic                                   pass_pop;
  pass_entry_t                            pass_head;
  logic                                   pass_head_live;

  assign pass_in.gen  = gen_q[fs_pass.ctx];
  assign pass_in.pass = fs_pass;

  tce_fifo #(
      .T    (pass_entry_t),
      .DEPTH(PASS_DEPTH)
  ) u_pass_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (fs_pass_valid),
      .in_ready (fs_pass_ready),
      .in_data  (pass_in),
      .out_valid(pass_head_valid),
      .out_ready(pass_pop),
      .out_data (pass_head),
      .count    (pass_count)
  );

  assign pass_head_live = is_live(pass_head.gen, pass_head.pass.ctx, gen_q, ctx_flush);

  est_entry_t  interp_in;
  logic        interp_head_valid;
  logic        interp_pop;
  est_entry_t  interp_head;
  pair_entry_t smooth_in;
  logic        smooth_head_valid;
  logic        smooth_pop;
  pair_entry_t smooth_head;

  assign interp_in.gen = gen_q[interp.ctx];
  assign interp_in.est = interp;
  assign smooth_in.gen = gen_q[smooth.est[0].ctx];
  assign smooth_in.est = smooth;

  tce_fifo #(
      .T    (est_entry_t),
      .DEPTH(IN_DEPTH)
  ) u_interp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (interp_valid),
      .in_ready (interp_ready),
      .in_data  (interp_in),
      .out_valid(interp_head_valid),
      .out_ready(interp_pop),
      .out_data (interp_head),
      .count    (interp_count)
  );

  tce_fifo #(
      .T    (pair_entry_t),
      .DEPTH(IN_DEPTH)
  ) u_smooth_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (smooth_valid),
      .in_ready (smooth_ready),
      .in_data  (smooth_in),
      .out_valid(smooth_head_valid),
      .out_ready(smooth_pop),
      .out_data (smooth_head),
      .count    (smooth_count)
  );

  // --------------------------------------------------------------------------
  // Running pass
  // --------------------------------------------------------------------------
  logic                           running_q;
  gen_t                           run_gen_q;
  pass_t                          pass_q;
  logic       [        SLOTS-1:0] slot_valid_q;
  logic       [WINDOW_SLOT_W-1:0] head_idx_q;
  logic       [WINDOW_SLOT_W-1:0] tail_idx_q;
  logic       [  WINDOW_SLOT_W:0] used_q;
  prb_ext_t                       gen_prb_q;
  prb_ext_t                       end_prb_q;
  prb_count_t [        SLOTS-1:0] window_q;
  logic                           run_live;
  logic                           head_done;
  logic                           generate_now;

  assign run_live = running_q && is_live(run_gen_q, pass_q.ctx, gen_q, ctx_flush);
  assign pass_pop = pass_head_valid && (!pass_head_live || !running_q);

  // Counts of the next PRB to enter the window, estimates to be sent only
  need_t interp_need;
  need_t smooth_need;

  always_comb begin
    logic [6:0] interp_layers;
    logic [6:0] smooth_layers;
    interp_layers = '0;
    smooth_layers = '0;
    for (int user = 0; user < MAX_USERS; user++) begin
      prb_ext_t       start;
      prb_ext_t       stop;
      logic     [2:0] layers;
      logic           covers;
      start  = PRB_EXT_W'(ctx_cfg[pass_q.ctx].users[user].prb_start);
      stop   = start + PRB_EXT_W'(ctx_cfg[pass_q.ctx].users[user].prb_count);
      layers = ctx_cfg[pass_q.ctx].users[user].layers;
      covers = (start <= gen_prb_q) && (gen_prb_q < stop);
      if (covers && pass_q.users[user] && !pass_q.dft[user]) begin
        interp_layers = interp_layers + 7'(layers);
      end
      if (covers && pass_q.dft[user]) begin
        smooth_layers = smooth_layers + 7'(layers);
      end
    end
    interp_need = NEED_W'(interp_layers) * NEED_W'(SC_PER_PRB);
    smooth_need = NEED_W'(smooth_layers) * NEED_W'(SC_PER_PRB);
  end

  // Estimates to be dropped in the whole pass. They are taken as they come,
  // outside the window, so that a DFT-smoothed user's linear estimates never
  // pace the smoothed ones. The pass still ends only once all are in.
  drop_t interp_drop_need_q;
  drop_t smooth_drop_need_q;
  drop_t interp_drop_got_q;
  drop_t smooth_drop_got_q;
  logic  drops_done;

  always_ff @(posedge clk) begin
    drop_t interp_total;
    drop_t smooth_total;
    interp_total = '0;
    smooth_total = '0;
    for (int user = 0; user < MAX_USERS; user++) begin
      drop_t size;
      size = DROP_W'(ctx_cfg[pass_q.ctx].users[user].layers)
           * DROP_W'(ctx_cfg[pass_q.ctx].users[user].prb_count) * DROP_W'(SC_PER_PRB);
      if (pass_q.users[user] && pass_q.dft[user]) interp_total = interp_total + size;
      if (pass_q.smoothed[user] && !pass_q.dft[user]) smooth_total = smooth_total + size;
    end
    interp_drop_need_q <= interp_total;
    smooth_drop_need_q <= smooth_total;
  end

  assign drops_done = (interp_drop_got_q == interp_drop_need_q)
                   && (smooth_drop_got_q == smooth_drop_need_q);

  // The window holds the next seven PRBs that owe an estimate. PRBs that
  // owe none are passed over at one a cycle and take no slot.
  logic empty_prb;
  logic window_full;

  assign empty_prb = (interp_need == '0) && (smooth_need == '0);
  assign window_full = used_q == (WINDOW_SLOT_W + 1)'(WINDOW);
  assign generate_now = run_live && (gen_prb_q < end_prb_q) && (empty_prb || !window_full);
  assign head_done = run_live && slot_valid_q[head_idx_q]
      && (window_q[head_idx_q].interp_got == window_q[head_idx_q].interp_need)
      && (window_q[head_idx_q].smooth_got == window_q[head_idx_q].smooth_need);

  // Taking an estimate: its PRB is in the window and still owes one
  logic     interp_live;
  logic     smooth_live;
  prb_ext_t interp_prb;
  prb_ext_t smooth_prb;
  logic     interp_hit;
  logic     smooth_hit;
  logic     interp_send;
  logic     smooth_send;
  logic     interp_take;
  logic     smooth_take;
  logic     interp_drop;
  logic     smooth_drop;
  logic     interp_mine;
  logic     smooth_mine;
  logic     out_free;
  need_t    smooth_size;

  assign interp_live = interp_head_valid && is_live(
      interp_head.gen, interp_head.est.ctx, gen_q, ctx_flush
  );
  assign smooth_live = smooth_head_valid && is_live(
      smooth_head.gen, smooth_head.est.est[0].ctx, gen_q, ctx_flush
  );
  assign interp_prb = prb_of(interp_head.est.sc);
  assign smooth_prb = prb_of(smooth_head.est.est[0].sc);
  assign smooth_size = smooth_head.est.two ? NEED_W'(2) : NEED_W'(1);

  logic [WINDOW_SLOT_W-1:0] interp_slot;
  logic [WINDOW_SLOT_W-1:0] smooth_slot;
  logic                     interp_found;
  logic                     smooth_found;

  // Find the slot of each head estimate's PRB
  always_comb begin
    interp_slot  = '0;
    smooth_slot  = '0;
    interp_found = 1'b0;
    smooth_found = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_valid_q[slot] && (window_q[slot].prb == interp_prb)) begin
        interp_slot  = WINDOW_SLOT_W'(slot);
        interp_found = 1'b1;
      end
      if (slot_valid_q[slot] && (window_q[slot].prb == smooth_prb)) begin
        smooth_slot  = WINDOW_SLOT_W'(slot);
        smooth_found = 1'b1;
      end
    end
  end

  assign interp_mine = interp_live && run_live && (interp_head.est.ctx == pass_q.ctx)
      && (interp_head.est.pidx == pass_q.pidx);
  assign smooth_mine = smooth_live && run_live && (smooth_head.est.est[0].ctx == pass_q.ctx)
      && (smooth_head.est.est[0].pidx == pass_q.pidx);
  assign interp_hit = interp_mine
      && interp_found
      && (window_q[interp_slot].interp_got < window_q[interp_slot].interp_need);
  assign smooth_hit = smooth_mine
      && smooth_found
      && (window_q[smooth_slot].smooth_got < window_q[smooth_slot].smooth_need);

  assign interp_send = !pass_q.dft[interp_head.est.user];
  assign smooth_send = pass_q.dft[smooth_head.est.est[0].user];
  assign interp_drop = interp_mine && !interp_send;
  assign smooth_drop = smooth_mine && !smooth_send;
  assign smooth_take = smooth_send && smooth_hit && out_free;
  assign interp_take = interp_send && interp_hit && out_free && !smooth_take;
  assign interp_pop = interp_take || interp_drop || (interp_head_valid && !interp_live);
  assign smooth_pop = smooth_take || smooth_drop || (smooth_head_valid && !smooth_live);

  // Pass control and the PRB window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q         <= 1'b0;
      run_gen_q         <= '0;
      pass_q            <= '0;
      slot_valid_q      <= '0;
      head_idx_q        <= '0;
      tail_idx_q        <= '0;
      used_q            <= '0;
      gen_prb_q         <= '0;
      end_prb_q         <= '0;
      window_q          <= '0;
      interp_drop_got_q <= '0;
      smooth_drop_got_q <= '0;
    end else begin
      if (running_q && !run_live) begin
        running_q <= 1'b0;
      end else if (!running_q) begin
        if (pass_head_valid && pass_head_live) begin
          running_q         <= 1'b1;
          run_gen_q         <= pass_head.gen;
          pass_q            <= pass_head.pass;
          slot_valid_q      <= '0;
          head_idx_q        <= '0;
          tail_idx_q        <= '0;
          used_q            <= '0;
          gen_prb_q         <= '0;
          end_prb_q         <= PRB_EXT_W'(ctx_cfg[pass_head.pass.ctx].carrier_prb);
          interp_drop_got_q <= '0;
          smooth_drop_got_q <= '0;
        end
      end else begin
        if (generate_now && !empty_prb) begin
          window_q[tail_idx_q] <= '{
              prb: gen_prb_q,
              interp_need: interp_need,
              interp_got: '0,
              smooth_need: smooth_need,
              smooth_got: '0
          };
          slot_valid_q[tail_idx_q] <= 1'b1;
          tail_idx_q <= tail_idx_q + WINDOW_SLOT_W'(1);
        end
        if (generate_now) begin
          gen_prb_q <= gen_prb_q + PRB_EXT_W'(1);
        end
        if (interp_take) begin
          window_q[interp_slot].interp_got <= window_q[interp_slot].interp_got + NEED_W'(1);
        end
        if (smooth_take) begin
          window_q[smooth_slot].smooth_got <= window_q[smooth_slot].smooth_got + smooth_size;
        end
        if (interp_drop) interp_drop_got_q <= interp_drop_got_q + DROP_W'(1);
        if (smooth_drop) smooth_drop_got_q <= smooth_drop_got_q + DROP_W'(smooth_size);
        if (head_done) begin
          slot_valid_q[head_idx_q] <= 1'b0;
          head_idx_q <= head_idx_q + WINDOW_SLOT_W'(1);
        end
        used_q <= used_q + (WINDOW_SLOT_W + 1)'(generate_now && !empty_prb)
            - (WINDOW_SLOT_W + 1)'(head_done);
        if ((gen_prb_q == end_prb_q) && (used_q == '0) && drops_done) begin
          running_q <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output register
  // --------------------------------------------------------------------------
  logic  out_valid_q;
  pair_t out_q;

  assign out_free = !out_valid_q || chan_est_ready || ctx_flush[out_q.est[0].ctx];
  assign chan_est_valid = out_valid_q && !ctx_flush[out_q.est[0].ctx];
  assign chan_est = out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else begin
      if (smooth_take) begin
        out_valid_q <= 1'b1;
        out_q       <= smooth_head.est;
      end else if (interp_take) begin
        out_valid_q  <= 1'b1;
        out_q        <= '0;
        out_q.est[0] <= interp_head.est;
      end else if (out_free) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Context activity
  // --------------------------------------------------------------------------
  logic [NUM_CTX-1:0][HELD_W-1:0] queued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (ctx_flush[ctx]) begin
          queued_q[ctx] <= '0;
        end else begin
          queued_q[ctx] <= queued_q[ctx]
              + HELD_W'(fs_pass_valid && fs_pass_ready && (fs_pass.ctx == ctx_t'(ctx)))
              - HELD_W'(pass_pop && pass_head_live && (pass_head.pass.ctx == ctx_t'(ctx)));
        end
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      busy[ctx] = !ctx_flush[ctx] && ((queued_q[ctx] != '0)
          || (running_q && (pass_q.ctx == ctx_t'(ctx)) && (run_gen_q == gen_q[ctx]))
          || (interp_live && (interp_head.est.ctx == ctx_t'(ctx)))
          || (smooth_live && (smooth_head.est.est[0].ctx == ctx_t'(ctx)))
          || (out_valid_q && (out_q.est[0].ctx == ctx_t'(ctx))));
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  window_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      running_q |-> used_q <= (WINDOW_SLOT_W + 1)'(WINDOW));

  interp_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      interp_take |-> window_q[interp_slot].interp_got
      < window_q[interp_slot].interp_need);

  smooth_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      smooth_take |-> window_q[smooth_slot].smooth_got + smooth_size
      <= window_q[smooth_slot].smooth_need);

  drops_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      running_q && (gen_prb_q == end_prb_q) && (used_q == '0)
      |-> interp_drop_got_q <= interp_drop_need_q && smooth_drop_got_q <= smooth_drop_need_q);

  pair_in_one_prb_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      smooth_head_valid && smooth_head.est.two
      |-> prb_of(
      smooth_head.est.est[1].sc
  ) == smooth_prb && smooth_head.est.est[1].sc == smooth_head.est.est[0].sc + sc_t'(1));

  chan_est_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_est_valid && !chan_est_ready |=> $stable(
      chan_est
  ) || !chan_est_valid);
`endif

endmodule
