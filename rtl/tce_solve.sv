// Segment weight solver
module tce_solve
  import tce_pkg::*;
  import tce_solve_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic       [NUM_CTX-1:0] ctx_flush,
    input  logic                     seg_rec_valid,
    output logic                     seg_rec_ready,
    input  seg_rec_t                 seg_rec,
    output logic                     wt_rec_valid,
    input  logic                     wt_rec_ready,
    output wt_rec_t                  wt_rec,
    input  ctx_cfg_t   [NUM_CTX-1:0] ctx_cfg,
    output logic                     rec_valid,
    input  logic                     rec_ready,
    output rec_event_t               rec_event,
    output logic                     sat_event,
    output logic       [NUM_CTX-1:0] busy
);

  localparam int unsigned ENGINES = engine_count(CFG.num_antennas);
  localparam int unsigned ENG_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;
  localparam int unsigned REC_DEPTH = 4;
  localparam int unsigned LCOUNT_W = $clog2(MAX_LAYERS + 1);
  localparam int unsigned RES_AW = SEGS_W + 2;
  localparam int unsigned FRONT_CYCLES = 3;

  typedef logic [ENG_W-1:0] eng_t;

  typedef enum logic [1:0] {
    MODE_MRC,
    MODE_MMSE,
    MODE_IRC
  } mode_e;

  // Tags copied from the segment record to the weight record
  typedef struct packed {
    ctx_t                    ctx;
    pidx_t                   pidx;
    sym_t                    sym;
    seg_t                    seg;
    seg_entry_t              entry;
    phase_t [MAX_LAYERS-1:0] phase_step;
    logic [MAX_LAYERS-1:0]   layer_fault;
    logic                    last;
  } seg_tag_t;

  // Status of a candidate
  typedef struct packed {
    logic                      sat;
    logic [MAX_LAYERS-1:0]     dead;
    layer_exp_t                w_exp;
    mant_t [MAX_LAYERS-1:0]    nv_mant;
    bfp_exp_t [MAX_LAYERS-1:0] nv_exp;
  } cand_status_t;

  typedef cplx16_t [MAX_ANT-1:0] wrow_t;

  // --------------------------------------------------------------------------
  // Segment mode from the users of the valid layers
  // --------------------------------------------------------------------------
  mode_e seg_mode;

  always_comb begin
    logic irc_any;
    logic mmse_any;
    irc_any  = 1'b0;
    mmse_any = 1'b0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      if (seg_rec.entry.layer_valid[l]) begin
        unique case (ctx_cfg[seg_rec.ctx].users[seg_rec.entry.layer_user[l]].rx_mode)
          RX_MMSE_IRC: begin
            irc_any  = 1'b1;
            mmse_any = 1'b1;
          end
          RX_MMSE: mmse_any = 1'b1;
          default: ;
        endcase
      end
    end
    if (irc_any && CFG.en_irc) seg_mode = MODE_IRC;
    else if (mmse_any) seg_mode = MODE_MMSE;
    else seg_mode = MODE_MRC;
  end

  // --------------------------------------------------------------------------
  // Segment table
  // --------------------------------------------------------------------------
  logic     [SEGS-1:0]                 entry_valid_q;
  logic     [SEGS-1:0]                 entry_drop_q;
  logic     [SEGS-1:0]                 entry_ctx_q;
  logic     [SEGS-1:0]                 entry_empty_q;
  logic     [SEGS-1:0][           1:0] entry_mode_q;
  logic     [SEGS-1:0][           2:0] entry_done_q;
  logic     [SEGS-1:0][           2:0] entry_fail_q;
  logic     [SEGS-1:0][MAX_LAYERS-1:0] entry_layers_q;
  seg_idx_t                            tail_q;
  seg_idx_t                            head_q;

  // --------------------------------------------------------------------------
  // Front end and dispatch
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    FE_IDLE,
    FE_PREP,
    FE_DISPATCH,
    FE_LOAD,
    FE_START
  } fe_state_e;

  fe_state_e                   fe_state_q;
  logic       [           1:0] fe_wait_q;
  logic       [           1:0] fe_cand_q;
  mode_e                       fe_mode_q;
  logic                        fe_ctx_q;
  logic       [MAX_LAYERS-1:0] fe_valid_q;
  logic                        alive_q;
  logic                        accept;
  thread_in_t [           2:0] fe_thread;
  sexp_t      [           1:0] fe_frame;
  logic       [           1:0] fe_no_diag;

  assign seg_rec_ready = alive_q && fe_state_q == FE_IDLE && !entry_valid_q[tail_q];
  assign accept = seg_rec_valid && seg_rec_ready;

  tce_solve_front #(
      .CFG(CFG)
  ) u_front (
      .clk        (clk),
      .start      (accept),
      .h_mean     (seg_rec.h_mean),
      .h_exp      (seg_rec.h_exp),
      .noise_mant (seg_rec.noise_mant),
      .noise_exp  (seg_rec.noise_exp),
      .cov        (seg_rec.cov),
      .cov_exp    (seg_rec.cov_exp),
      .layer_valid(seg_rec.entry.layer_valid),
      .irc        (seg_mode == MODE_IRC),
      .thread     (fe_thread),
      .cov_frame  (fe_frame),
      .no_diag    (fe_no_diag)
  );

  // Find a free slot
  logic      [ENGINES-1:0][SLOTS-1:0] eng_free;
  logic                               slot_found;
  eng_t                               slot_eng;
  slot_idx_t                          slot_idx;

  always_comb begin
    slot_found = 1'b0;
    slot_eng   = '0;
    slot_idx   = '0;
    for (int e = ENGINES - 1; e >= 0; e--) begin
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (eng_free[e][s]) begin
          slot_found = 1'b1;
          slot_eng   = eng_t'(e);
          slot_idx   = slot_idx_t'(s);
        end
      end
    end
  end

  thread_ctx_t              start_ctx;

  eng_t                     fe_eng_q;
  slot_idx_t                fe_slot_q;
  logic        [       3:0] fe_entry_q;

  // Register the loading and shift of the candidate a cycle ahead. The
  // dispatch spends a cycle in FE_DISPATCH before every load, so both are in
  // place for the first word, and the rounders no longer follow the frame
  // logic of the front end in the same cycle.
  logic        [LOAD_W-1:0] load_q;
  amount_t                  load_shift_q;

  always_ff @(posedge clk) begin
    load_q       <= fe_thread[fe_cand_q].load;
    load_shift_q <= amount_of(int'(fe_thread[fe_cand_q].kr));
  end

  // Form the thread input word being loaded: a column of the loaded covariance
  // of the pass, rounded to its frame, or a channel row
  in_word_t load_word;

  always_comb begin
    int                      j;
    amount_t                 n;
    cplx24_t                 x;
    logic signed [PRE_W-1:0] re;
    logic signed [PRE_W-1:0] im;
    j = int'(fe_entry_q[2:0]);
    n = load_shift_q;
    load_word = '0;
    for (int e = 0; e < MAX_ANT; e++) begin
      x  = (e >= j) ? fe_thread[CAND_MRC].cov[(8*j-(j*(j-1))/2+(e-j))%COV_ENTRIES] : '0;
      re = '0;
      im = '0;
      if (e == j) begin
        if (fe_thread[fe_cand_q].irc) re = (x.re < 0) ? '0 : PRE_W'(x.re);
        else re = PRE_W'(fe_thread[fe_cand_q].noise_mant);
        re = re + PRE_W'(load_q);
      end else if (e > j && fe_thread[fe_cand_q].irc) begin
        re = PRE_W'(x.re);
        im = -PRE_W'(x.im);
      end
      if (!fe_entry_q[3]) begin
        load_word[e].re = BASE_W'(lim(rnd_any(re, n), BASE_W));
        load_word[e].im = BASE_W'(lim(rnd_any(im, n), BASE_W));
      end else begin
        load_word[e].re = BASE_W'(fe_thread[CAND_MRC].hn[fe_entry_q[1:0]][e].re);
        load_word[e].im = BASE_W'(fe_thread[CAND_MRC].hn[fe_entry_q[1:0]][e].im);
      end
    end
  end

  // Register the word ahead of the engines
  logic      [ENGINES-1:0] load_we_q;
  slot_idx_t               load_slot_q [ENGINES];
  logic      [        3:0] load_entry_q[ENGINES];
  in_word_t                load_word_q;

  // Give each engine a strobe and address of its own, loaded only for its own
  // writes. This keeps synthesis from merging the copies back into one net
  // that fans out to every engine.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_we_q <= '0;
    else
      for (int e = 0; e < ENGINES; e++)
      load_we_q[e] <= fe_state_q == FE_LOAD && fe_eng_q == eng_t'(e);
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      if (fe_state_q == FE_LOAD && fe_eng_q == eng_t'(e)) begin
        load_slot_q[e]  <= fe_slot_q;
        load_entry_q[e] <= fe_entry_q;
      end
    end
    load_word_q <= load_word;
  end

  always_comb begin
    logic pass;
    pass = fe_cand_q != 2'(CAND_MRC);
    start_ctx = '0;
    start_ctx.active = 1'b1;
    start_ctx.cand = fe_cand_q;
    start_ctx.seg = tail_q;
    start_ctx.valid = fe_valid_q;
    start_ctx.phase = pass ? PH_CHOL : PH_A;
    start_ctx.fail = pass && fe_no_diag[fe_cand_q[0]];
    start_ctx.ex = pass ? fe_frame[fe_cand_q[0]] : '0;
    start_ctx.eh = fe_thread[CAND_MRC].chan_exp;
    for (int a = 0; a < MAX_ANT; a++) start_ctx.ekr[a] = pass ? '0 : sexp_t'(-16);
    start_ctx.noise_mant = fe_thread[fe_cand_q].noise_mant;
    start_ctx.noise_exp  = fe_thread[fe_cand_q].noise_exp;
  end

  // Register the start of each engine
  logic                      start_next;
  logic        [ENGINES-1:0] start_q;
  slot_idx_t                 start_slot_q[ENGINES];
  thread_ctx_t               start_ctx_q [ENGINES];

  // Load the copy in the last load cycle, so that the thread starts in the
  // cycle of FE_START. Only the copy of the engine taking the thread loads.
  assign start_next = fe_state_q == FE_LOAD && fe_entry_q == 4'(IN_ROW + MAX_LAYERS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_q <= '0;
    else for (int e = 0; e < ENGINES; e++) start_q[e] <= start_next && fe_eng_q == eng_t'(e);
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      if (start_next && fe_eng_q == eng_t'(e)) begin
        start_slot_q[e] <= fe_slot_q;
        start_ctx_q[e]  <= start_ctx;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
      fe_state_q <= FE_IDLE;
      fe_wait_q <= '0;
      fe_cand_q <= '0;
      fe_mode_q <= MODE_MRC;
      fe_ctx_q <= '0;
      fe_valid_q <= '0;
      fe_eng_q <= '0;
      fe_slot_q <= '0;
      fe_entry_q <= '0;
      tail_q <= '0;
    end else begin
      alive_q <= 1'b1;
      unique case (fe_state_q)
        FE_IDLE: begin
          if (accept) begin
            fe_mode_q  <= seg_mode;
            fe_ctx_q   <= seg_rec.ctx;
            fe_valid_q <= seg_rec.entry.layer_valid;
            fe_wait_q  <= 2'(FRONT_CYCLES - 1);
            fe_cand_q  <= (seg_mode == MODE_MRC) ? 2'(CAND_MRC) : 2'(CAND_PASS0);
            if (seg_rec.entry.layer_valid == '0) begin
              tail_q <= tail_q + seg_idx_t'(1);
            end else begin
              fe_state_q <= FE_PREP;
            end
          end
        end
        FE_PREP: begin
          if (fe_wait_q == '0) fe_state_q <= FE_DISPATCH;
          else fe_wait_q <= fe_wait_q - 2'd1;
        end
        // Take a free slot and load its thread input, one word a cycle
        FE_DISPATCH: begin
          if (slot_found) begin
            fe_eng_q   <= slot_eng;
            fe_slot_q  <= slot_idx;
            fe_entry_q <= (fe_cand_q == 2'(CAND_MRC)) ? 4'(IN_ROW) : '0;
            fe_state_q <= FE_LOAD;
          end
        end
        FE_LOAD: begin
          if (fe_entry_q == 4'(IN_ROW + MAX_LAYERS - 1)) fe_state_q <= FE_START;
          else if (fe_entry_q == 4'(CFG.num_antennas - 1)) fe_entry_q <= 4'(IN_ROW);
          else fe_entry_q <= fe_entry_q + 4'd1;
        end
        FE_START: begin
          if (fe_cand_q == 2'(CAND_MRC)) begin
            fe_state_q <= FE_IDLE;
            tail_q <= tail_q + seg_idx_t'(1);
          end else begin
            fe_state_q <= FE_DISPATCH;
            fe_cand_q  <= fe_cand_q + 2'd1;
          end
        end
        default: fe_state_q <= FE_IDLE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Engines and the result bus
  // --------------------------------------------------------------------------
  logic      [ENGINES-1:0] res_valid;
  logic      [ENGINES-1:0] res_ready;
  res_word_t               res_word  [ENGINES];
  eng_t                    rr_q;

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    tce_solve_engine #(
        .CFG(CFG)
    ) u_engine (
        .clk       (clk),
        .rst_n     (rst_n),
        .start     (start_q[e]),
        .start_slot(start_slot_q[e]),
        .start_ctx (start_ctx_q[e]),
        .in_we     (load_we_q[e]),
        .in_slot   (load_slot_q[e]),
        .in_entry  (load_entry_q[e]),
        .in_word   (load_word_q),
        .free      (eng_free[e]),
        .res_valid (res_valid[e]),
        .res_ready (res_ready[e]),
        .res       (res_word[e])
    );
  end

  // Grant the bus round robin
  logic      bus_valid;
  res_word_t bus_word;
  eng_t      bus_eng;

  always_comb begin
    bus_valid = 1'b0;
    bus_eng   = rr_q;
    for (int n = ENGINES - 1; n >= 0; n--) begin
      eng_t e;
      e = eng_t'((int'(rr_q) + n) % ENGINES);
      if (res_valid[e]) begin
        bus_valid = 1'b1;
        bus_eng   = e;
      end
    end
    res_ready = '0;
    if (bus_valid) res_ready[bus_eng] = 1'b1;
    bus_word = res_word[bus_eng];
  end

  // Register the granted word. The segment index of the word fans out to the
  // write address of every result RAM and to the decode of the table, so it
  // leaves a register rather than the round-robin choice.
  logic      bus_valid_q;
  res_word_t bus_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bus_valid_q <= 1'b0;
    else bus_valid_q <= bus_valid;
  end

  always_ff @(posedge clk) begin
    if (bus_valid) bus_word_q <= bus_word;
  end

  // Store the results
  logic         [RES_AW-1:0] res_wr_addr;
  cand_status_t              bus_status;

  assign res_wr_addr = {bus_word_q.seg, bus_word_q.cand};
  assign bus_status = '{
          sat: bus_word_q.sat,
          dead: bus_word_q.dead,
          w_exp: bus_word_q.w_exp,
          nv_mant: bus_word_q.nv_mant,
          nv_exp: bus_word_q.nv_exp
      };

  logic     [RES_AW-1:0] res_rd_addr;
  logic                  res_rd;
  seg_tag_t              in_tag;

  assign in_tag = '{
          ctx: seg_rec.ctx,
          pidx: seg_rec.pidx,
          sym: seg_rec.sym,
          seg: seg_rec.seg,
          entry: seg_rec.entry,
          phase_step: seg_rec.phase_step,
          layer_fault: seg_rec.layer_fault,
          last: seg_rec.last
      };
  wrow_t        [MAX_LAYERS-1:0] rd_rows;
  cand_status_t                  rd_status;
  seg_tag_t                      rd_tag;

  for (genvar l = 0; l < MAX_LAYERS; l++) begin : g_wrow
    tce_ram_1r1w #(
        .WIDTH($bits(wrow_t)),
        .DEPTH(SEGS * 4)
    ) u_wrow (
        .clk    (clk),
        .wr_en  (bus_valid_q && !bus_word_q.status && bus_word_q.layer == 2'(l)),
        .wr_addr(res_wr_addr),
        .wr_data(bus_word_q.w),
        .rd_en  (res_rd),
        .rd_addr(res_rd_addr),
        .rd_data(rd_rows[l])
    );
  end

  tce_ram_1r1w #(
      .WIDTH($bits(cand_status_t)),
      .DEPTH(SEGS * 4)
  ) u_status (
      .clk    (clk),
      .wr_en  (bus_valid_q && bus_word_q.status),
      .wr_addr(res_wr_addr),
      .wr_data(bus_status),
      .rd_en  (res_rd),
      .rd_addr(res_rd_addr),
      .rd_data(rd_status)
  );

  tce_ram_1r1w #(
      .WIDTH($bits(seg_tag_t)),
      .DEPTH(SEGS)
  ) u_tag (
      .clk    (clk),
      .wr_en  (accept),
      .wr_addr(tail_q),
      .wr_data(in_tag),
      .rd_en  (res_rd),
      .rd_addr(head_q),
      .rd_data(rd_tag)
  );

  // --------------------------------------------------------------------------
  // Selection and emission in order
  // --------------------------------------------------------------------------
  logic                     head_ready;
  logic                     head_drop;
  logic    [           1:0] head_cand;
  logic                     read_q;
  logic    [           1:0] read_cand_q;
  logic                     read_empty_q;
  logic                     read_fallback_q;
  logic                     read_mrc_q;
  logic                     read_drop_q;
  logic                     out_valid_q;
  wt_rec_t                  out_q;
  logic                     out_take;
  logic                     rec_in_ready;
  logic    [MAX_LAYERS-1:0] emit_fallback;
  logic                     emit;

  assign out_take = out_valid_q && wt_rec_ready;

  always_comb begin
    logic [2:0] need;
    unique case (entry_mode_q[head_q])
      2'(MODE_MRC): need = 3'b100;
      default: need = 3'b111;
    endcase
    head_ready = entry_valid_q[head_q] &&
        (entry_empty_q[head_q] || (entry_done_q[head_q] & need) == need);
    head_drop = entry_drop_q[head_q] || ctx_flush[entry_ctx_q[head_q]];
    if (entry_mode_q[head_q] == 2'(MODE_MRC)) head_cand = 2'(CAND_MRC);
    else if (!entry_fail_q[head_q][CAND_PASS0]) head_cand = 2'(CAND_PASS0);
    else if (!entry_fail_q[head_q][CAND_PASS1]) head_cand = 2'(CAND_PASS1);
    else head_cand = 2'(CAND_MRC);
  end

  // Read one record at a time, once the output and the event queue are free
  assign res_rd = head_ready && !head_drop && !read_q && !out_valid_q && rec_in_ready;
  assign res_rd_addr = {head_q, head_cand};

  always_comb begin
    emit_fallback = '0;
    if (!read_empty_q && read_mrc_q) emit_fallback = rd_status.dead & rd_tag.entry.layer_valid;
    else if (!read_empty_q && read_fallback_q) emit_fallback = rd_tag.entry.layer_valid;
  end

  assign emit = read_q && !read_drop_q && !ctx_flush[rd_tag.ctx];

  // Build the fallback event
  rec_event_t fallback_event;

  always_comb begin
    logic [LCOUNT_W-1:0] count;
    logic                found;
    fallback_event = '0;
    fallback_event.code = REC_FALLBACK;
    fallback_event.ctx = rd_tag.ctx;
    fallback_event.slot = ctx_cfg[rd_tag.ctx].slot;
    fallback_event.sym = rd_tag.sym;
    count = '0;
    found = 1'b0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      if (emit_fallback[l]) begin
        count = count + LCOUNT_W'(1);
        if (!found) fallback_event.user = rd_tag.entry.layer_user[l];
        found = 1'b1;
      end
    end
    fallback_event.count = 32'(count);
  end

  logic [$clog2(REC_DEPTH+1)-1:0] rec_count;

  tce_fifo #(
      .T    (rec_event_t),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (emit && emit_fallback != '0),
      .in_ready (rec_in_ready),
      .in_data  (fallback_event),
      .out_valid(rec_valid),
      .out_ready(rec_ready),
      .out_data (rec_event),
      .count    (rec_count)
  );

  // --------------------------------------------------------------------------
  // Table bookkeeping
  // --------------------------------------------------------------------------
  logic release_head;

  assign release_head = res_rd || (head_ready && head_drop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      entry_drop_q <= '0;
      entry_ctx_q <= '0;
      entry_empty_q <= '0;
      entry_mode_q <= '0;
      entry_done_q <= '0;
      entry_fail_q <= '0;
      entry_layers_q <= '0;
      head_q <= '0;
      read_q <= 1'b0;
      read_cand_q <= '0;
      read_empty_q <= 1'b0;
      read_fallback_q <= 1'b0;
      read_mrc_q <= 1'b0;
      read_drop_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      // Drop held segments on a flush
      for (int s = 0; s < SEGS; s++) begin
        if (entry_valid_q[s] && ctx_flush[entry_ctx_q[s]]) entry_drop_q[s] <= 1'b1;
      end

      // Open an entry
      if (accept) begin
        entry_valid_q[tail_q] <= 1'b1;
        entry_drop_q[tail_q] <= ctx_flush[seg_rec.ctx];
        entry_ctx_q[tail_q] <= seg_rec.ctx;
        entry_empty_q[tail_q] <= seg_rec.entry.layer_valid == '0;
        entry_mode_q[tail_q] <= 2'(seg_mode);
        entry_done_q[tail_q] <= '0;
        entry_fail_q[tail_q] <= '0;
        entry_layers_q[tail_q] <= seg_rec.entry.layer_valid;
      end

      // Record the end of a candidate
      if (bus_valid_q && bus_word_q.status) begin
        entry_done_q[bus_word_q.seg][bus_word_q.cand] <= 1'b1;
        entry_fail_q[bus_word_q.seg][bus_word_q.cand] <= bus_word_q.fail;
      end

      // Release the head entry
      if (release_head) begin
        entry_valid_q[head_q] <= 1'b0;
        head_q <= head_q + seg_idx_t'(1);
      end

      read_q <= res_rd;
      if (res_rd) begin
        read_cand_q <= head_cand;
        read_empty_q <= entry_empty_q[head_q];
        read_mrc_q <= head_cand == 2'(CAND_MRC) && entry_mode_q[head_q] == 2'(MODE_MRC);
        read_fallback_q <= head_cand == 2'(CAND_MRC) && entry_mode_q[head_q] != 2'(MODE_MRC);
        read_drop_q <= 1'b0;
      end else if (read_q) begin
        read_drop_q <= 1'b0;
      end

      // Output register
      if (emit) begin
        out_valid_q <= 1'b1;
      end else if (out_take || (out_valid_q && ctx_flush[out_q.ctx])) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      out_q.ctx <= rd_tag.ctx;
      out_q.pidx <= rd_tag.pidx;
      out_q.sym <= rd_tag.sym;
      out_q.seg <= rd_tag.seg;
      out_q.entry <= rd_tag.entry;
      out_q.phase_step <= rd_tag.phase_step;
      out_q.layer_fault <= rd_tag.layer_fault;
      out_q.last <= rd_tag.last;
      out_q.fallback <= emit_fallback != '0;
      if (read_empty_q) begin
        out_q.w <= '0;
        out_q.w_exp <= '0;
        out_q.nv_mant <= '0;
        out_q.nv_exp <= '0;
      end else begin
        out_q.w <= rd_rows;
        out_q.w_exp <= rd_status.w_exp;
        out_q.nv_mant <= rd_status.nv_mant;
        out_q.nv_exp <= rd_status.nv_exp;
      end
    end
  end

  assign wt_rec_valid = out_valid_q;
  assign wt_rec = out_q;

  // --------------------------------------------------------------------------
  // Saturation and busy
  // --------------------------------------------------------------------------
  logic [NUM_CTX-1:0] sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_event <= 1'b0;
      sent_q <= '0;
      rr_q <= '0;
    end else begin
      sat_event <= emit && !read_empty_q && rd_status.sat;
      for (int c = 0; c < NUM_CTX; c++) begin
        sent_q[c] <= out_take && (out_q.ctx == ctx_t'(c));
      end
      if (bus_valid) rr_q <= (bus_eng == eng_t'(ENGINES - 1)) ? '0 : bus_eng + eng_t'(1);
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = sent_q[c] || (out_valid_q && out_q.ctx == ctx_t'(c)) ||
          (read_q && rd_tag.ctx == ctx_t'(c));
      for (int s = 0; s < SEGS; s++) begin
        if (entry_valid_q[s] && entry_ctx_q[s] == ctx_t'(c)) busy[c] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  seg_rec_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_rec_valid && !seg_rec_ready |=> seg_rec_valid || ctx_flush[$past(
      seg_rec.ctx
  )]);

  wt_rec_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    wt_rec_valid && !wt_rec_ready && !ctx_flush[wt_rec.ctx]
    |=> wt_rec_valid && $stable(
      wt_rec
  ));

  no_output_after_flush_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_flush[wt_rec.ctx] && wt_rec_valid |=> !wt_rec_valid);

  result_for_open_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n) bus_valid |-> entry_valid_q[bus_word.seg]);

  stored_for_open_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    bus_valid_q |-> entry_valid_q[bus_word_q.seg] && !entry_done_q[bus_word_q.seg][bus_word_q.cand]);

  emit_into_free_output_a :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> !out_valid_q);

  rec_queue_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rec_count) <= REC_DEPTH);

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_entry = ^{entry_layers_q, read_cand_q, fe_mode_q, fe_ctx_q};
`endif

endmodule
