// Pilot sequence store
module tce_ls_store
  import tce_pkg::*;
  import tce_ls_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input ctx_cfg_t [NUM_CTX-1:0] ctx_cfg,

    input  logic        pilot_rsp_valid,
    output logic        pilot_rsp_ready,
    input  dma_rd_rsp_t pilot_rsp,
    output logic        pilot_done_valid,
    output pilot_done_t pilot_done,
    output logic        done_failed,
    input  logic        hold,

    output logic [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] seq_ready,
    output logic [NUM_CTX-1:0]                                    busy,

    input  logic    meas_rd_valid,
    input  ctx_t    meas_rd_ctx,
    input  pidx_t   meas_rd_pidx,
    input  word_t   meas_rd_word,
    output cplx16_t meas_rd_data,

    input  logic    est_rd_valid,
    input  ctx_t    est_rd_ctx,
    input  pidx_t   est_rd_pidx,
    input  word_t   est_rd_word,
    output cplx16_t est_rd_data
);

  localparam int unsigned BANKS = NUM_CTX * MAX_PILOT_SYMS;
  localparam int unsigned SUB_BANKS = 4;
  localparam int unsigned ROWS = PILOT_STORE_WORDS / SUB_BANKS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned VALUE_W = $bits(cplx16_t);

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [BANK_W-1:0] bank_t;

  // The reserved bits of the tag are not read
  /* verilator lint_off UNUSEDSIGNAL */
  pilot_tag_t               tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     accept;
  logic                     stale;
  logic                     write_beat;
  word_t                    pilot_base;
  bank_t                    write_bank;
  logic       [BEATS_W-1:0] beat_q;
  logic                     error_q;
  logic                     beat_error_q;
  logic                     in_fetch_q;
  ctx_t                     fetch_ctx_q;
  logic                     ready_q;

  assign tag = pilot_tag_t'(pilot_rsp.tag);
  assign pilot_rsp_ready = ready_q && !hold;
  assign accept = pilot_rsp_valid && ready_q;
  assign stale = !ctx_cfg[tag.ctx].valid || (tag.epoch != ctx_cfg[tag.ctx].epoch);
  assign write_beat = accept && !stale && !pilot_rsp.error;
  assign pilot_base = word_t'(ctx_cfg[tag.ctx].users[tag.user].pilot_base);
  assign write_bank = bank_t'({tag.ctx, tag.pidx});

  // Accept responses once out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Fetch progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q       <= '0;
      error_q      <= 1'b0;
      beat_error_q <= 1'b0;
      in_fetch_q   <= 1'b0;
      fetch_ctx_q  <= '0;
    end else if (accept) begin
      if (pilot_rsp.last) begin
        beat_q       <= '0;
        error_q      <= 1'b0;
        beat_error_q <= 1'b0;
        in_fetch_q   <= 1'b0;
      end else begin
        beat_q       <= beat_q + BEATS_W'(1);
        error_q      <= error_q || pilot_rsp.error || stale;
        beat_error_q <= beat_error_q || pilot_rsp.error;
        in_fetch_q   <= 1'b1;
        fetch_ctx_q  <= tag.ctx;
      end
    end
  end

  // Completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_done_valid <= 1'b0;
      pilot_done       <= '0;
      done_failed      <= 1'b0;
    end else begin
      // A failed fetch of a live context is recorded, a stale one is not
      done_failed      <= accept && pilot_rsp.last && !stale && (beat_error_q || pilot_rsp.error);
      pilot_done_valid <= accept && pilot_rsp.last;
      pilot_done.ctx   <= tag.ctx;
      pilot_done.user  <= tag.user;
      pilot_done.pidx  <= tag.pidx;
      pilot_done.error <= error_q || pilot_rsp.error || stale;
    end
  end

  // Ready bits
  epoch_t [NUM_CTX-1:0] ready_epoch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_ready     <= '0;
      ready_epoch_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        ready_epoch_q[ctx] <= ctx_cfg[ctx].epoch;
        if (!ctx_cfg[ctx].valid || (ready_epoch_q[ctx] != ctx_cfg[ctx].epoch)) begin
          seq_ready[ctx] <= '0;
        end else if (accept && pilot_rsp.last && !stale && !error_q && !pilot_rsp.error
                     && (tag.ctx == ctx_t'(ctx))) begin
          seq_ready[ctx][tag.pidx][tag.user] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      busy[ctx] = (in_fetch_q && (fetch_ctx_q == ctx_t'(ctx)))
          || (pilot_done_valid && (pilot_done.ctx == ctx_t'(ctx)));
    end
  end

  // Banks of four word-interleaved RAMs
  bank_t meas_bank;
  bank_t est_bank;
  logic [1:0] meas_sub_q;
  logic [1:0] est_sub_q;
  bank_t meas_bank_q;
  bank_t est_bank_q;
  logic [BANKS-1:0][SUB_BANKS-1:0][VALUE_W-1:0] rd_data;

  assign meas_bank = bank_t'({meas_rd_ctx, meas_rd_pidx});
  assign est_bank  = bank_t'({est_rd_ctx, est_rd_pidx});

  always_ff @(posedge clk) begin
    meas_sub_q  <= meas_rd_word[1:0];
    est_sub_q   <= est_rd_word[1:0];
    meas_bank_q <= meas_bank;
    est_bank_q  <= est_bank;
  end

  // Row and value of each RAM for this beat
  row_t [SUB_BANKS-1:0]              write_row;
  logic [SUB_BANKS-1:0][VALUE_W-1:0] write_value;

  always_comb begin
    for (int sub = 0; sub < SUB_BANKS; sub++) begin
      logic [1:0] value_index;
      logic       wrapped;
      // Value i of a beat lands in RAM (base + i) mod 4, one row further on
      // when that wraps past RAM 3
      value_index      = 2'(sub) - pilot_base[1:0];
      wrapped          = 2'(sub) < pilot_base[1:0];
      write_row[sub]   = row_t'(pilot_base >> 2) + row_t'(beat_q) + row_t'(wrapped);
      write_value[sub] = pilot_rsp.data[32*value_index+:VALUE_W];
    end
  end

  // Register the write of each bank on its own enable, which keeps synthesis
  // from merging the copies, so each drives only the macros of its bank. The
  // write lands a cycle after the beat and still ahead of every read, because
  // reads wait for the ready bit that the last beat sets.
  logic [BANKS-1:0]                             bank_write_q;
  row_t [BANKS-1:0][SUB_BANKS-1:0]              bank_row_q;
  logic [BANKS-1:0][SUB_BANKS-1:0][VALUE_W-1:0] bank_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_write_q <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_write_q[bank] <= write_beat && (write_bank == bank_t'(bank));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (write_beat && (write_bank == bank_t'(bank))) begin
        bank_row_q[bank]   <= write_row;
        bank_value_q[bank] <= write_value;
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar sub = 0; sub < SUB_BANKS; sub++) begin : g_sub
      logic meas_hit;
      logic est_hit;

      assign meas_hit = meas_rd_valid && (meas_bank == bank_t'(bank))
          && (meas_rd_word[1:0] == 2'(sub));
      assign est_hit = est_rd_valid && (est_bank == bank_t'(bank)) && (est_rd_word[1:0] == 2'(sub));

      tce_ram_1r1w #(
          .WIDTH(VALUE_W),
          .DEPTH(ROWS)
      ) u_ram (
          .clk    (clk),
          .wr_en  (bank_write_q[bank]),
          .wr_addr(bank_row_q[bank][sub]),
          .wr_data(bank_value_q[bank][sub]),
          .rd_en  (meas_hit || est_hit),
          .rd_addr(meas_hit ? row_t'(meas_rd_word >> 2) : row_t'(est_rd_word >> 2)),
          .rd_data(rd_data[bank][sub])
      );
    end
  end

  assign meas_rd_data = cplx16_t'(rd_data[meas_bank_q][meas_sub_q]);
  assign est_rd_data  = cplx16_t'(rd_data[est_bank_q][est_sub_q]);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  read_conflict_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      meas_rd_valid && est_rd_valid |-> meas_bank != est_bank);

  logic [DMA_TAG_W-1:0] fetch_tag_q;

  always_ff @(posedge clk) begin
    if (accept) begin
      fetch_tag_q <= pilot_rsp.tag;
    end
  end

  fetch_not_interleaved_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && in_fetch_q |-> pilot_rsp.tag == fetch_tag_q);
`endif

endmodule
