// Equalizer weight store
module tce_eq_wstore
  import tce_pkg::*;
  import tce_eq_pkg::*;
#(
    parameter tce_cfg_t CFG = tce_pkg::TCE_CFG
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  ctx_cfg_t [NUM_CTX-1:0]                              ctx_cfg,
    input  logic     [NUM_CTX-1:0]                              ctx_dead,
    input  logic                                                wt_rec_valid,
    output logic                                                wt_rec_ready,
    // The layer faults have no output flag, and the segment entry is read
    // again from the segment table, so those record fields are not stored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wt_rec_t                                             wt_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                rd_valid,
    output logic                                                rd_ready,
    input  ctx_t                                                rd_ctx,
    input  pidx_t                                               rd_pidx,
    input  seg_t                                                rd_seg,
    output wt_word_t                                            rd_data,
    output logic     [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][SEG_W:0] seg_count,
    output logic     [NUM_CTX-1:0]                              write_busy
);

  localparam int unsigned SEGS = (CFG.max_prb + 1) / 2 + 2 * CFG.max_users;
  localparam int unsigned DEPTH = NUM_CTX * MAX_PILOT_SYMS * SEGS;
  localparam int unsigned RAM_ADDR_W = $clog2(DEPTH);
  localparam int unsigned WIDTH = $bits(wt_word_t);
  localparam int unsigned COUNT_W = SEG_W + 1;
  localparam int unsigned BANK_WORDS = 128;
  localparam int unsigned WORD_W = $clog2(BANK_WORDS);
  localparam int unsigned BANKS = (DEPTH + BANK_WORDS - 1) / BANK_WORDS;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  logic                                                       write;
  logic                                                       ram_en;
  logic     [RAM_ADDR_W-1:0]                                  ram_addr;
  logic     [RAM_ADDR_W-1:0]                                  wr_addr;
  logic     [RAM_ADDR_W-1:0]                                  rd_addr;
  wt_word_t                                                   wr_word;
  logic     [    BANK_W-1:0]                                  ram_bank;
  logic     [    WORD_W-1:0]                                  ram_word;
  logic     [     BANKS-1:0]                                  bank_en_q;
  logic     [     BANKS-1:0]                                  bank_we_q;
  logic     [     BANKS-1:0][        WORD_W-1:0]              bank_word_q;
  wt_word_t                                                   wdata_q;
  logic     [    BANK_W-1:0]                                  rd_bank_q;
  logic     [    BANK_W-1:0]                                  out_bank_q;
  logic     [     BANKS-1:0][         WIDTH-1:0]              bank_rdata;
  epoch_t   [   NUM_CTX-1:0]                                  epoch_q;
  logic     [   NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][COUNT_W-1:0] count_q;

  function automatic logic [RAM_ADDR_W-1:0] word_addr(ctx_t ctx, pidx_t pidx, seg_t seg);
    logic [RAM_ADDR_W-1:0] row;
    row = RAM_ADDR_W'({ctx, pidx});
    return row * RAM_ADDR_W'(SEGS) + RAM_ADDR_W'(seg);
  endfunction

  // Accept every record out of reset, keep those of live contexts
  assign wt_rec_ready = rst_n;
  assign write = wt_rec_valid && wt_rec_ready && !ctx_dead[wt_rec.ctx];

  // Pack the stored word
  always_comb begin
    wr_word               = '0;
    wr_word.w             = wt_rec.w;
    wr_word.w_exp         = wt_rec.w_exp;
    wr_word.nv_mant       = wt_rec.nv_mant;
    wr_word.nv_exp        = wt_rec.nv_exp;
    wr_word.phase_step    = wt_rec.phase_step;
    wr_word.fallback      = wt_rec.fallback;
    wr_word.layer_missing = wt_rec.layer_fault != '0;
  end

  // Share the port, writes first
  assign wr_addr  = word_addr(wt_rec.ctx, wt_rec.pidx, wt_rec.seg);
  assign rd_addr  = word_addr(rd_ctx, rd_pidx, rd_seg);
  assign rd_ready = !(wt_rec_valid && wt_rec_ready);
  assign ram_en   = (wt_rec_valid && wt_rec_ready) ? write : rd_valid;
  assign ram_addr = (wt_rec_valid && wt_rec_ready) ? wr_addr : rd_addr;

  assign ram_bank = BANK_W'(ram_addr >> WORD_W);
  assign ram_word = WORD_W'(ram_addr);

  // Register the port in front of the banks, with the word address once per
  // bank. Each copy loads only for accesses to its own bank, so synthesis
  // keeps the copies apart. A single address drove every macro of the store
  // and, unbuffered before placement, took about 6.7 ns.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_en_q <= '0;
      bank_we_q <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        bank_en_q[b] <= ram_en && (ram_bank == BANK_W'(b));
        bank_we_q[b] <= write && (ram_bank == BANK_W'(b));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (ram_en && (ram_bank == BANK_W'(b))) begin
        bank_word_q[b] <= ram_word;
      end
    end
    if (write) begin
      wdata_q <= wr_word;
    end
    rd_bank_q  <= ram_bank;
    out_bank_q <= rd_bank_q;
  end

  // Store banks
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    tce_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(BANK_WORDS)
    ) u_ram (
        .clk  (clk),
        .en   (bank_en_q[b]),
        .we   (bank_we_q[b]),
        .addr (bank_word_q[b]),
        .wdata(wdata_q),
        .rdata(bank_rdata[b])
    );
  end

  assign rd_data = wt_word_t'(bank_rdata[out_bank_q]);

  // Track the segments written for each context and pilot index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q    <= '0;
      count_q    <= '0;
      write_busy <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        write_busy[c] <= write && (wt_rec.ctx == ctx_t'(c));
        if (!ctx_cfg[c].valid || (ctx_cfg[c].epoch != epoch_q[c])) begin
          epoch_q[c] <= ctx_cfg[c].epoch;
          for (int p = 0; p < MAX_PILOT_SYMS; p++) begin
            count_q[c][p] <= '0;
            if (write && (wt_rec.ctx == ctx_t'(c)) && (wt_rec.pidx == pidx_t'(p))) begin
              count_q[c][p] <= COUNT_W'(wt_rec.seg) + COUNT_W'(1);
            end
          end
        end else begin
          for (int p = 0; p < MAX_PILOT_SYMS; p++) begin
            if (write && (wt_rec.ctx == ctx_t'(c)) && (wt_rec.pidx == pidx_t'(p))
                && (COUNT_W'(wt_rec.seg) >= count_q[c][p])) begin
              count_q[c][p] <= COUNT_W'(wt_rec.seg) + COUNT_W'(1);
            end
          end
        end
      end
    end
  end

  assign seg_count = count_q;

`ifndef SYNTHESIS
  // Assertions
  segment_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) wt_rec_valid |-> (32'(wt_rec.seg) < SEGS));

  record_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    write && ctx_cfg[wt_rec.ctx].valid && (ctx_cfg[wt_rec.ctx].epoch == epoch_q[wt_rec.ctx])
    |-> (COUNT_W'(wt_rec.seg) >= count_q[wt_rec.ctx][wt_rec.pidx]));

  read_granted_a :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !wt_rec_valid |-> rd_ready);
`endif

endmodule
