// Per-bundle LMMSE filter
module tce_finterp_lmmse
  import tce_pkg::*;
  import tce_finterp_pkg::*;
#(
    parameter tce_cfg_t CFG = tce_pkg::TCE_CFG
) (
    input logic clk,
    input logic rst_n,

    input ctx_cfg_t [NUM_CTX-1:0] ctx_cfg,
    input logic     [NUM_CTX-1:0] ctx_flush,

    input  logic                      in_valid,
    output logic                      in_ready,
    input  ls_est_t                   in_item,
    input  logic    [EST_CLASS_W-1:0] in_bank,

    input logic                   bank_wr_en,
    input logic [BANK_ADDR_W-1:0] bank_wr_addr,
    input logic [ BANK_ROW_W-1:0] bank_wr_data,

    output logic      out_valid,
    input  logic      out_ready,
    output chan_est_t out_est,

    output logic stream_done,
    output ctx_t stream_done_ctx,

    output logic               sat_event,
    output logic               idle,
    output logic [NUM_CTX-1:0] busy
);

  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);
  localparam int unsigned JOBS = 4;
  localparam int unsigned JOB_W = $clog2(JOBS);
  localparam int unsigned TAPS = 12;
  localparam int unsigned K_W = 5;
  localparam int unsigned TAP_W = 4;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned FRAC_BITS = 14;
  localparam int unsigned ROWS_PER_BANK = 72;
  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned BUFFERS = SLOTS + JOBS;
  localparam int unsigned BUFFER_W = $clog2(BUFFERS);
  localparam int unsigned TAP_WORD_W = NUM_ANT * $bits(cplx16_t);

  typedef logic [K_W-1:0] k_t;
  typedef logic [BUFFER_W-1:0] buffer_t;
  typedef logic [TAP_WORD_W-1:0] tap_word_t;

  // Bundle being collected for one stream
  typedef struct packed {
    logic                   valid;
    logic                   open;
    ctx_t                   ctx;
    user_t                  user;
    port_t                  port;
    logic [EST_CLASS_W-1:0] bank;
    bundle_t                bundle;
    buffer_t                buffer;
    logic                   fault;
  } slot_t;

  // Closed bundle waiting for the filter
  typedef struct packed {
    logic                   live;
    ctx_t                   ctx;
    user_t                  user;
    port_t                  port;
    pidx_t                  pidx;
    sym_t                   sym;
    logic [EST_CLASS_W-1:0] bank;
    comb_e                  comb;
    logic [2:0]             offset;
    sc_t                    alloc_first;
    sc_t                    alloc_last;
    sc_t                    base;
    k_t                     k_lo;
    k_t                     k_hi;
    buffer_t                buffer;
    logic                   fault;
  } job_t;

  function automatic sc_t bundle_base(bundle_t bundle);
    return sc_t'({bundle, 4'b0000}) + sc_t'({bundle, 3'b000});
  endfunction

  // Job queue state
  job_t [ JOBS-1:0] job_q;
  logic [  JOB_W:0] job_count;
  logic [JOB_W-1:0] wr_ptr_q;
  logic [JOB_W-1:0] issue_ptr_q;
  logic [JOB_W-1:0] free_ptr_q;
  logic [  JOB_W:0] issued_q;
  logic             jobs_free;
  logic             pop;
  logic             f0_active;
  logic             f0_done;
  k_t               f0_k_q;
  logic             r_valid_q;
  logic [JOB_W-1:0] r_idx_q;

  // Pipeline control
  logic             advance;
  logic             out_valid_q;

  assign advance = !out_valid_q || out_ready || ctx_flush[out_est.ctx];

  // --------------------------------------------------------------------------
  // Collection slots
  // --------------------------------------------------------------------------
  slot_t     [      SLOTS-1:0] slot_q;
  logic                        in_ready_q;
  logic                        i_valid_q;
  ls_est_t                     i_item_q;
  logic      [EST_CLASS_W-1:0] i_bank_q;
  logic                        i_phase_q;
  logic      [ SLOT_IDX_W-1:0] i_slot;
  logic                        i_found;
  logic      [ SLOT_IDX_W-1:0] free_slot;
  logic                        free_found;
  logic                        i_kill;
  bundle_t                     i_bundle;
  logic      [      TAP_W-1:0] i_tap;
  logic                        close_old;
  logic                        close_new;
  logic                        push;
  logic                        i_write;
  logic                        i_leave;
  job_t                        push_job;
  logic                        i_opens;
  buffer_t                     i_buffer;
  buffer_t                     free_buffer;
  logic                        buffer_found;
  logic      [    BUFFERS-1:0] buffer_used_q;
  logic      [       TAPS-1:0] tap_wr_en;
  /* verilator lint_off UNUSEDSIGNAL */

  // A few fields of the user entry are read here

  user_cfg_t                   i_user;

  /* verilator lint_on UNUSEDSIGNAL */

  assign i_kill   = i_valid_q && ctx_flush[i_item_q.ctx];
  assign in_ready = in_ready_q && (!i_valid_q || i_leave);

  // Hold the input off during reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q <= 1'b0;
    end else begin
      in_ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i_valid_q <= 1'b0;
      i_phase_q <= 1'b0;
    end else if (in_ready) begin
      i_valid_q <= in_valid && !ctx_flush[in_item.ctx];
      i_phase_q <= 1'b0;
    end else if (push && !i_leave) begin
      i_phase_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      i_item_q <= in_item;
      i_bank_q <= in_bank;
    end
  end

  // Find the stream's slot, or a free one for a new stream
  always_comb begin
    i_found    = 1'b0;
    i_slot     = '0;
    free_found = 1'b0;
    free_slot  = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (slot_q[s].valid && (slot_q[s].ctx == i_item_q.ctx) && (slot_q[s].user == i_item_q.user)
          && (slot_q[s].port == i_item_q.port)) begin
        i_found = 1'b1;
        i_slot  = SLOT_IDX_W'(s);
      end
      if (!slot_q[s].valid) begin
        free_found = 1'b1;
        free_slot  = SLOT_IDX_W'(s);
      end
    end
    if (i_item_q.first) begin
      i_slot = free_slot;
    end
  end

  assign i_user   = ctx_cfg[i_item_q.ctx].users[i_item_q.user];
  assign i_bundle = bundle_of(i_item_q.sc);

  // Tap index of the estimate, (j - offset) / D inside the bundle
  always_comb begin
    sc_t inside_offset;
    inside_offset = i_item_q.sc - bundle_base(i_bundle) - sc_t'(i_user.comb_offset);
    i_tap = TAP_W'(inside_offset >> comb_log2(i_user.comb));
  end

  // A bundle opens on a stream's first estimate and on the first estimate
  // past the slot's bundle, and takes a free tap buffer
  assign i_opens = i_item_q.first || close_old || !slot_q[i_slot].open;

  always_comb begin
    buffer_found = 1'b0;
    free_buffer  = '0;
    for (int b = BUFFERS - 1; b >= 0; b--) begin
      if (!buffer_used_q[b]) begin
        buffer_found = 1'b1;
        free_buffer  = buffer_t'(b);
      end
    end
  end

  assign i_buffer = i_opens ? free_buffer : slot_q[i_slot].buffer;

  // Write the estimate to its tap and the taps above it, and to every tap
  // when it opens the bundle
  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      tap_wr_en[tap] = i_write && (i_opens || (TAP_W'(tap) >= i_tap));
    end
  end

  assign close_old = !i_item_q.first && slot_q[i_slot].open && (slot_q[i_slot].bundle != i_bundle);
  assign close_new = i_item_q.last;

  // One push a cycle: the old bundle first, then the last one of the stream
  always_comb begin
    logic first_phase;
    first_phase = !i_phase_q;
    push = 1'b0;
    i_write = 1'b0;
    if (i_valid_q && !i_kill && jobs_free) begin
      if (first_phase) begin
        push    = close_old || close_new;
        i_write = 1'b1;
      end else begin
        push = 1'b1;
      end
    end
  end

  assign i_leave = i_valid_q && (i_kill || (jobs_free && (i_phase_q || !(close_old && close_new))));

  // Push the slot's bundle when it closes before the new estimate, or on the
  // second cycle of a stream whose last estimate opened a new bundle
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the bank, bundle, fault and open fields are read here
    slot_t src;
    /* verilator lint_on UNUSEDSIGNAL */
    src = slot_q[i_slot];
    push_job.live = 1'b1;
    push_job.ctx = i_item_q.ctx;
    push_job.user = i_item_q.user;
    push_job.port = i_item_q.port;
    push_job.pidx = i_item_q.pidx;
    push_job.sym = i_item_q.sym;
    push_job.comb = i_user.comb;
    push_job.offset = i_user.comb_offset;
    push_job.alloc_first = alloc_base(i_user.prb_start);
    push_job.alloc_last = alloc_base(i_user.prb_start) + alloc_base(i_user.prb_count) - sc_t'(1);
    if (i_phase_q || close_old) begin
      push_job.bank   = src.bank;
      push_job.base   = bundle_base(src.bundle);
      push_job.buffer = src.buffer;
      push_job.fault  = src.fault;
    end else begin
      push_job.bank   = i_item_q.first ? i_bank_q : src.bank;
      push_job.base   = bundle_base(i_bundle);
      push_job.buffer = i_buffer;
      push_job.fault  = i_item_q.fault || (!i_opens && src.fault);
    end
    push_job.k_lo = (push_job.alloc_first > push_job.base) ?
        k_t'(push_job.alloc_first - push_job.base) : '0;
    push_job.k_hi = (push_job.alloc_last < push_job.base + sc_t'(BUNDLE_SC - 1)) ?
        k_t'(push_job.alloc_last - push_job.base) : k_t'(BUNDLE_SC - 1);
  end

  // Update the slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_q[s].valid && ctx_flush[slot_q[s].ctx]) begin
          slot_q[s].valid <= 1'b0;
          slot_q[s].open  <= 1'b0;
        end
      end
      if (i_write) begin
        slot_q[i_slot].valid  <= !close_new;
        slot_q[i_slot].open   <= !close_new;
        slot_q[i_slot].ctx    <= i_item_q.ctx;
        slot_q[i_slot].user   <= i_item_q.user;
        slot_q[i_slot].port   <= i_item_q.port;
        slot_q[i_slot].bundle <= i_bundle;
        slot_q[i_slot].buffer <= i_buffer;
        if (i_item_q.first) begin
          slot_q[i_slot].bank <= i_bank_q;
        end
        if (i_opens) begin
          slot_q[i_slot].fault <= i_item_q.fault;
        end else begin
          slot_q[i_slot].fault <= slot_q[i_slot].fault || i_item_q.fault;
        end
        if (close_old && close_new) begin
          slot_q[i_slot].valid <= 1'b1;
          slot_q[i_slot].open  <= 1'b1;
        end
      end else if (push && i_phase_q) begin
        slot_q[i_slot].valid <= 1'b0;
        slot_q[i_slot].open  <= 1'b0;
      end
    end
  end

  // Hold a tap buffer from its bundle's first estimate until its job leaves
  // the queue, or until a flush drops its slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_used_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_q[s].valid && ctx_flush[slot_q[s].ctx]) begin
          buffer_used_q[slot_q[s].buffer] <= 1'b0;
        end
      end
      if (pop) begin
        buffer_used_q[job_q[free_ptr_q].buffer] <= 1'b0;
      end
      if (i_write && i_opens) begin
        buffer_used_q[free_buffer] <= 1'b1;
      end
    end
  end

  assign stream_done = i_valid_q && !i_kill && i_leave && i_item_q.last;
  assign stream_done_ctx = i_item_q.ctx;

  // --------------------------------------------------------------------------
  // Job queue
  // --------------------------------------------------------------------------

  assign jobs_free = (job_count != (JOB_W + 1)'(JOBS));
  assign f0_active = (issued_q != job_count);

  // Free a job once every output has passed the row read
  assign pop = (issued_q != '0) && !(r_valid_q && (r_idx_q == free_ptr_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_count   <= '0;
      issued_q    <= '0;
      wr_ptr_q    <= '0;
      issue_ptr_q <= '0;
      free_ptr_q  <= '0;
      f0_k_q      <= '0;
    end else begin
      job_count <= job_count + (JOB_W + 1)'(push) - (JOB_W + 1)'(pop);
      issued_q  <= issued_q + (JOB_W + 1)'(f0_done) - (JOB_W + 1)'(pop);
      if (push) begin
        wr_ptr_q <= wr_ptr_q + JOB_W'(1);
      end
      if (pop) begin
        free_ptr_q <= free_ptr_q + JOB_W'(1);
      end
      if (f0_done) begin
        issue_ptr_q <= issue_ptr_q + JOB_W'(1);
        f0_k_q      <= job_q[issue_ptr_q+JOB_W'(1)].k_lo;
      end else if (f0_active && advance) begin
        f0_k_q <= f0_k_q + k_t'(1);
      end
      if (push && !f0_active) begin
        f0_k_q <= push_job.k_lo;
      end else if (push && f0_done && (issued_q + (JOB_W + 1)'(1) == job_count)) begin
        f0_k_q <= push_job.k_lo;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < JOBS; j++) begin
        job_q[j].live <= 1'b0;
      end
    end else begin
      for (int j = 0; j < JOBS; j++) begin
        if (job_q[j].live && ctx_flush[job_q[j].ctx]) begin
          job_q[j].live <= 1'b0;
        end
      end
      if (push) begin
        job_q[wr_ptr_q] <= push_job;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tap store
  // --------------------------------------------------------------------------
  // One RAM a tap, one word a buffer, so that a bundle's taps are read in
  // one cycle. The writes are registered, and each tap keeps its own copy of
  // the write address, which loads only when that tap is written, because a
  // shared address would drive every macro of the store without a buffer.
  logic      [ TAPS-1:0] tap_wr_en_q;
  buffer_t   [ TAPS-1:0] tap_wr_buffer_q;
  tap_word_t             tap_wr_data_q;
  buffer_t               tap_rd_buffer_q;
  tap_word_t [ TAPS-1:0] tap_rd_data;
  buffer_t               tap_rd_buffer_next;
  logic      [ TAPS-1:0] tap_match_q;
  logic      [ TAPS-1:0] tap_bypass_q;
  tap_word_t             tap_bypass_data_q;
  logic      [JOB_W-1:0] issue_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_wr_en_q <= '0;
    end else begin
      tap_wr_en_q <= tap_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    for (int tap = 0; tap < TAPS; tap++) begin
      if (tap_wr_en[tap]) begin
        tap_wr_buffer_q[tap] <= i_buffer;
      end
    end
    if (i_write) begin
      tap_wr_data_q <= tap_word_t'(i_item_q.h);
    end
  end

  // Read the buffer of the job at F0 in every cycle, and take a write of
  // that buffer in the same cycle from the write register
  assign issue_next = f0_done ? issue_ptr_q + JOB_W'(1) : issue_ptr_q;

  assign tap_rd_buffer_next = (push && (wr_ptr_q == issue_next)) ? push_job.buffer
      : job_q[issue_next].buffer;

  // Compare the write and read buffers a cycle ahead, because the read
  // address register drives every macro of the store without a buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_rd_buffer_q <= '0;
      tap_match_q     <= '0;
      tap_bypass_q    <= '0;
    end else begin
      tap_rd_buffer_q <= tap_rd_buffer_next;
      for (int tap = 0; tap < TAPS; tap++) begin
        tap_match_q[tap] <= tap_wr_en[tap] && (i_buffer == tap_rd_buffer_next);
      end
      tap_bypass_q <= tap_match_q;
    end
  end

  always_ff @(posedge clk) begin
    tap_bypass_data_q <= tap_wr_data_q;
  end

  for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap
    tce_ram_1r1w #(
        .WIDTH(TAP_WORD_W),
        .DEPTH(BUFFERS),
        .MACRO(1'b1)
    ) u_tap_ram (
        .clk    (clk),
        .wr_en  (tap_wr_en_q[tap]),
        .wr_addr(tap_wr_buffer_q[tap]),
        .wr_data(tap_wr_data_q),
        .rd_en  (1'b1),
        .rd_addr(tap_rd_buffer_q),
        .rd_data(tap_rd_data[tap])
    );
  end

  // --------------------------------------------------------------------------
  // Stage F0: output counter and row read
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */

  // The filter stages read the rest of the job

  job_t                   f0_job;

  /* verilator lint_on UNUSEDSIGNAL */
  logic                   f0_live;
  logic                   f0_issue;
  logic [BANK_ADDR_W-1:0] f0_addr;
  logic [ BANK_ROW_W-1:0] bank_rd_data;

  assign f0_job   = job_q[issue_ptr_q];
  assign f0_live  = f0_job.live && !ctx_flush[f0_job.ctx];
  assign f0_issue = f0_active && f0_live && advance;

  // A flushed job is skipped at once
  assign f0_done  = f0_active && (!f0_live || (advance && (f0_k_q == f0_job.k_hi)));

  always_comb begin
    logic [BANK_ADDR_W-1:0] bank_row;
    logic [BANK_ADDR_W-1:0] comb_row;
    bank_row = BANK_ADDR_W'(f0_job.bank) * BANK_ADDR_W'(ROWS_PER_BANK);
    comb_row = BANK_ADDR_W'(f0_job.comb) * BANK_ADDR_W'(BUNDLE_SC);
    f0_addr  = bank_row + comb_row + BANK_ADDR_W'(f0_k_q);
  end

  tce_ram_1r1w #(
      .WIDTH(BANK_ROW_W),
      .DEPTH(BANK_ROWS)
  ) u_bank_ram (
      .clk    (clk),
      .wr_en  (bank_wr_en),
      .wr_addr(bank_wr_addr),
      .wr_data(bank_wr_data),
      .rd_en  (f0_issue),
      .rd_addr(f0_addr),
      .rd_data(bank_rd_data)
  );

  // --------------------------------------------------------------------------
  // Stage R: coefficient row
  // --------------------------------------------------------------------------
  est_tag_t                  r_tag_q;
  logic                      r_fresh_q;
  logic     [BANK_ROW_W-1:0] r_hold_q;
  logic     [BANK_ROW_W-1:0] r_row;
  est_tag_t                  f0_tag;

  assign f0_tag.ctx   = f0_job.ctx;
  assign f0_tag.user  = f0_job.user;
  assign f0_tag.port  = f0_job.port;
  assign f0_tag.pidx  = f0_job.pidx;
  assign f0_tag.sym   = f0_job.sym;
  assign f0_tag.sc    = f0_job.base + sc_t'(f0_k_q);
  assign f0_tag.first = (f0_job.base + sc_t'(f0_k_q)) == f0_job.alloc_first;
  assign f0_tag.last  = (f0_job.base + sc_t'(f0_k_q)) == f0_job.alloc_last;
  assign f0_tag.fault = f0_job.fault;

  // The RAM word is valid only in the cycle after the read, so it is kept
  assign r_row = r_fresh_q ? bank_rd_data : r_hold_q;

  always_ff @(posedge clk) begin
    r_hold_q <= r_row;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_fresh_q <= 1'b0;
    end else begin
      r_fresh_q <= f0_issue;
      r_valid_q <= stage_valid(advance, r_valid_q, ctx_flush[r_tag_q.ctx], f0_issue, 1'b0);
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      r_tag_q <= f0_tag;
      r_idx_q <= issue_ptr_q;
    end
  end

  // --------------------------------------------------------------------------
  // Stages P and S: products and partial sums, one filter an antenna
  // --------------------------------------------------------------------------
  typedef logic signed [COEF_W-1:0] coef_t;

  logic                             p_valid_q;
  est_tag_t                         p_tag_q;
  coef_t    [   TAPS-1:0]           r_coef;
  cplx16_t  [MAX_ANT-1:0][TAPS-1:0] r_taps;
  logic                             s_valid_q;
  est_tag_t                         s_tag_q;
  cplx16_t  [MAX_ANT-1:0]           h;
  logic     [MAX_ANT-1:0][     1:0] sat_flags;
  /* verilator lint_off UNUSEDSIGNAL */

  // Only the comb factor and offset are read here

  job_t                             r_job;

  /* verilator lint_on UNUSEDSIGNAL */

  assign r_job = job_q[r_idx_q];

  // Pick the columns of the comb offset, zero past the bundle's taps
  always_comb begin
    int unsigned step;
    step = 1 << comb_log2(r_job.comb);
    for (int tap = 0; tap < TAPS; tap++) begin
      int unsigned column;
      column = int'(r_job.offset) + step * tap;
      if (column < BUNDLE_SC) begin
        r_coef[tap] = r_row[COEF_W*column+:COEF_W];
      end else begin
        r_coef[tap] = '0;
      end
    end
  end

  // Take the taps read for this output, or keep those of a held output
  tap_word_t [TAPS-1:0] r_words;
  tap_word_t [TAPS-1:0] r_words_hold_q;

  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      if (!r_fresh_q) begin
        r_words[tap] = r_words_hold_q[tap];
      end else if (tap_bypass_q[tap]) begin
        r_words[tap] = tap_bypass_data_q;
      end else begin
        r_words[tap] = tap_rd_data[tap];
      end
    end
  end

  always_ff @(posedge clk) begin
    r_words_hold_q <= r_words;
  end

  always_comb begin
    r_taps = '0;
    for (int ant = 0; ant < NUM_ANT; ant++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        r_taps[ant][tap] = r_words[tap][ant*$bits(cplx16_t)+:$bits(cplx16_t)];
      end
    end
  end

  for (genvar ant = 0; ant < MAX_ANT; ant++) begin : g_mac
    tce_finterp_mac #(
        .TAPS     (TAPS),
        .COEF_W   (COEF_W),
        .FRAC_BITS(FRAC_BITS)
    ) u_mac (
        .clk      (clk),
        .advance  (advance),
        .coef     (r_coef),
        .taps     (r_taps[ant]),
        .h        (h[ant]),
        .saturated(sat_flags[ant])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid_q <= 1'b0;
      s_valid_q <= 1'b0;
    end else begin
      p_valid_q <= stage_valid(
          advance, p_valid_q, ctx_flush[p_tag_q.ctx], r_valid_q, ctx_flush[r_tag_q.ctx]
      );
      s_valid_q <= stage_valid(
          advance, s_valid_q, ctx_flush[s_tag_q.ctx], p_valid_q, ctx_flush[p_tag_q.ctx]
      );
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      p_tag_q <= r_tag_q;
      s_tag_q <= p_tag_q;
    end
  end

  // --------------------------------------------------------------------------
  // Stage O: total, rounding and saturation
  // --------------------------------------------------------------------------
  chan_est_t o_est;
  logic      o_sat;

  assign o_est = tagged_est(s_tag_q, h);
  assign o_sat = |sat_flags;

  tce_finterp_output u_output (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctx_flush(ctx_flush),
      .advance  (advance),
      .in_valid (s_valid_q),
      .in_est   (o_est),
      .in_sat   (o_sat),
      .held     (out_valid_q),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_est  (out_est),
      .sat_event(sat_event)
  );

  // --------------------------------------------------------------------------
  // Busy and idle
  // --------------------------------------------------------------------------
  logic [ JOBS-1:0] job_used;
  logic [SLOTS-1:0] slot_used;

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      job_used[j] = (JOB_W + 1)'(JOB_W'(JOB_W'(j) - free_ptr_q)) < job_count;
    end
    for (int s = 0; s < SLOTS; s++) begin
      slot_used[s] = slot_q[s].valid;
    end
  end

  always_comb begin
    busy = ctx_mask(i_valid_q, i_item_q.ctx) | ctx_mask(r_valid_q, r_tag_q.ctx) |
        ctx_mask(p_valid_q, p_tag_q.ctx) | ctx_mask(s_valid_q, s_tag_q.ctx) |
        ctx_mask(out_valid_q, out_est.ctx);
    for (int s = 0; s < SLOTS; s++) begin
      busy = busy | ctx_mask(slot_q[s].valid, slot_q[s].ctx);
    end
    for (int j = 0; j < JOBS; j++) begin
      busy = busy | ctx_mask(job_used[j] && job_q[j].live, job_q[j].ctx);
    end
  end

  assign idle = !i_valid_q && (job_count == '0) && !r_valid_q && !p_valid_q && !s_valid_q
      && !out_valid_q && (slot_used == '0);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  slot_found_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_valid_q && !i_kill |-> (i_item_q.first ? free_found : i_found));

  single_port_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_valid_q && !i_kill |-> !i_user.group_multi);

  buffer_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) i_write && i_opens |-> buffer_found);

  buffer_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_write && !i_opens |-> buffer_used_q[slot_q[i_slot].buffer]);

  tap_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_valid_q && !i_kill |-> (32'(i_tap) << comb_log2(
      i_user.comb
  )) < BUNDLE_SC);
`endif

endmodule
