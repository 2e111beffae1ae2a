// Sample ring
module tce_ring
  import tce_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Only the injection fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  tce_ctrl_t                   ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        wr_valid,
    input  ring_wr_t                    wr,
    input  logic                        meas_valid,
    // Only the context of a pilot beat is used here, the rest repeats wr
    /* verilator lint_off UNUSEDSIGNAL */
    input  meas_beat_t                  meas_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [MAX_RING-1:0] rslot_release,
    input  logic         [ NUM_CTX-1:0] ctx_flush,
    input  logic                        est_req_valid,
    output logic                        est_req_ready,
    input  ring_rd_req_t                est_req,
    input  logic                        est_req_silent,
    output logic                        est_rsp_valid,
    input  logic                        est_rsp_ready,
    output ring_rd_rsp_t                est_rsp,
    input  logic                        eq_req_valid,
    output logic                        eq_req_ready,
    input  ring_rd_req_t                eq_req,
    output logic                        eq_rsp_valid,
    input  logic                        eq_rsp_ready,
    output ring_rd_rsp_t                eq_rsp,
    output logic         [         3:0] ecc_corr_inc,
    output logic         [         3:0] ecc_uncorr_inc,
    output logic                        mirror_miss_inc
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned LANES_USED = (NUM_ANT < GROUP_ANT) ? NUM_ANT : GROUP_ANT;
  localparam int unsigned NUM_GROUPS = (NUM_ANT + GROUP_ANT - 1) / GROUP_ANT;
  localparam int unsigned SC_MAX = SC_PER_PRB * CFG.max_prb;
  localparam int unsigned WORDS = CFG.ring_symbols * SC_MAX;
  localparam int unsigned MACRO_DEPTH = 2048;
  localparam int unsigned MIN_BANKS = (WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned NUM_BANKS = (MIN_BANKS < 2) ? 2 : (1 << $clog2(MIN_BANKS));
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned BANK_DEPTH = (WORDS + NUM_BANKS - 1) / NUM_BANKS;
  localparam int unsigned ROW_W = $clog2(BANK_DEPTH);
  localparam int unsigned CODE_W = 39;
  localparam int unsigned WBUF_DEPTH = 16;
  localparam int unsigned HIGH_WATER = 12;
  localparam int unsigned WBUF_PTR_W = $clog2(WBUF_DEPTH);
  localparam int unsigned WBUF_CNT_W = $clog2(WBUF_DEPTH + 1);
  localparam int unsigned DATA_COPIES = (NUM_BANKS < 4) ? NUM_BANKS : 4;
  localparam int unsigned COPY_W = $clog2(DATA_COPIES);
  localparam int unsigned CARRY_W = 8;
  localparam int unsigned INC_MAX = 15;

  typedef struct packed {
    logic [BANK_W-1:0]                 bank;
    logic [ROW_W-1:0]                  row;
    logic                              group;
    logic [LANES_USED-1:0][CODE_W-1:0] code;
  } wbuf_entry_t;

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic              group;
  } head_t;

  typedef logic [NUM_ANT-1:0][NUM_BANKS-1:0][CODE_W-1:0] ram_data_t;

  logic run;
  logic arm_seen_q;
  logic inject_armed_q;
  logic inject_hit;
  logic [LANES_USED-1:0][CODE_W-1:0] wr_code;
  logic [LANES_USED-1:0][CODE_W-1:0] mirror_code;
  logic flip_main;
  logic flip_mirror;
  logic [CODE_W-1:0] flip_mask;
  logic [BANK_W-1:0] in_bank;
  logic [ROW_W-1:0] in_row;
  wbuf_entry_t wbuf_in;
  wbuf_entry_t wbuf_q[WBUF_DEPTH];
  logic [WBUF_DEPTH-1:0] wbuf_valid_q;
  logic [WBUF_PTR_W-1:0] wbuf_head_q;
  logic [WBUF_PTR_W-1:0] wbuf_tail_q;
  logic [WBUF_CNT_W-1:0] wbuf_count_q;
  head_t head_q;
  wbuf_entry_t head_new;
  logic head_load;
  logic [NUM_GROUPS-1:0][DATA_COPIES-1:0][LANES_USED-1:0][CODE_W-1:0] head_code_q;
  wbuf_entry_t head_next;
  logic [NUM_BANKS-1:0] head_sel_q;
  logic [BANK_W-1:0] wr_bank;
  logic wr_pending;
  logic wr_urgent;
  logic grant_wr;

  logic eq_pend_valid;
  logic eq_pend_issue;
  // The eq port reads no mirror, so its pending request is not looked up
  /* verilator lint_off UNUSEDSIGNAL */
  ring_rd_req_t eq_pend_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BANK_W-1:0] eq_bank;
  logic [ROW_W-1:0] eq_row;
  logic eq_hazard;
  logic eq_offer;
  logic grant_eq;
  logic [3:0] eq_corr;
  logic [3:0] eq_uncorr;

  logic est_pend_valid;
  logic est_pend_issue;
  ring_rd_req_t est_pend_req;
  logic [BANK_W-1:0] est_bank;
  logic [ROW_W-1:0] est_row;
  logic est_hazard;
  logic est_mirror_hit;
  logic est_mirror_block;
  logic [NUM_ANT-1:0][CODE_W-1:0] est_mirror_rdata;
  logic est_offer;
  logic grant_est;
  logic [3:0] est_corr;
  logic [3:0] est_uncorr;

  logic read_clash;
  logic prefer_est_q;
  logic pick_eq;
  logic pick_est;
  ram_data_t ram_rdata;
  logic [CARRY_W:0] corr_total;
  logic [CARRY_W:0] uncorr_total;
  logic [CARRY_W-1:0] corr_carry_q;
  logic [CARRY_W-1:0] uncorr_carry_q;

  // Ready and the bank enables follow the synchronized reset, so requests are
  // taken from the first cycle after reset and the banks stay idle during it.
  assign run = rst_n;

  // Arm error injection on a rising arm bit
  assign inject_hit = inject_armed_q && wr_valid && (wr.sc == ctrl.ecc_inject_sc);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_seen_q     <= 1'b0;
      inject_armed_q <= 1'b0;
    end else begin
      arm_seen_q <= ctrl.ecc_inject_arm;
      if (ctrl.ecc_inject_arm && !arm_seen_q) begin
        inject_armed_q <= 1'b1;
      end else if (inject_hit) begin
        inject_armed_q <= 1'b0;
      end
    end
  end

  // Pick the injected bits and the copies that get them
  always_comb begin
    flip_mask = '0;
    if (ctrl.ecc_inject_mode == 2'd1) begin
      flip_mask = CODE_W'(1);
    end else if (ctrl.ecc_inject_mode == 2'd2) begin
      flip_mask = CODE_W'(3);
    end
  end

  assign flip_main   = inject_hit && (ctrl.ecc_inject_copy != ECC_COPY_MIRROR);
  assign flip_mirror = inject_hit && (ctrl.ecc_inject_copy != ECC_COPY_MAIN);

  // Encode the beat and flip injected bits of lane 0
  for (genvar lane = 0; lane < LANES_USED; lane++) begin : g_enc
    logic [CODE_W-1:0] clean_code;

    tce_secded_enc u_enc (
        .data(wr.sample[lane]),
        .code(clean_code)
    );

    if (lane == 0) begin : g_inject
      assign wr_code[lane]     = flip_main ? (clean_code ^ flip_mask) : clean_code;
      assign mirror_code[lane] = flip_mirror ? (clean_code ^ flip_mask) : clean_code;
    end else begin : g_plain
      assign wr_code[lane]     = clean_code;
      assign mirror_code[lane] = clean_code;
    end
  end

  // Place the beat at entry to the queue
  tce_ring_addr #(
      .CFG       (CFG),
      .NUM_BANKS (NUM_BANKS),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_wr_addr (
      .rslot(wr.rslot),
      .sc   (wr.sc),
      .bank (in_bank),
      .row  (in_row)
  );

  assign wbuf_in = '{bank: in_bank, row: in_row, group: wr.group, code: wr_code};

  // Queue writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_valid_q <= '0;
      wbuf_head_q  <= '0;
      wbuf_tail_q  <= '0;
      wbuf_count_q <= '0;
    end else begin
      if (wr_valid) begin
        wbuf_valid_q[wbuf_tail_q] <= 1'b1;
        wbuf_tail_q <= wbuf_tail_q + WBUF_PTR_W'(1);
      end
      if (grant_wr) begin
        wbuf_valid_q[wbuf_head_q] <= 1'b0;
        wbuf_head_q <= wbuf_head_q + WBUF_PTR_W'(1);
      end
      wbuf_count_q <= wbuf_count_q + WBUF_CNT_W'(wr_valid) - WBUF_CNT_W'(grant_wr);
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      wbuf_q[wbuf_tail_q] <= wbuf_in;
    end
  end

  // Hold the oldest write in a register with its bank decoded, so the bank
  // enables and the write data reach the macros from flops.
  assign head_next = (wbuf_count_q >= WBUF_CNT_W'(2)) ? wbuf_q[wbuf_head_q+WBUF_PTR_W'(1)] : wbuf_in;

  assign head_load = grant_wr || (wbuf_count_q == '0);
  assign head_new = grant_wr ? head_next : wbuf_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q     <= '0;
      head_sel_q <= '0;
    end else if (head_load) begin
      head_q     <= '{bank: head_new.bank, row: head_new.row, group: head_new.group};
      head_sel_q <= NUM_BANKS'(1) << head_new.bank;
    end
  end

  // Keep the write data once per antenna group and quarter of the banks,
  // each copy loaded only for writes to its own macros. This divides the
  // fanout of every data bit, which otherwise reaches 64 macros at the
  // default build.
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_data_group
    for (genvar copy = 0; copy < DATA_COPIES; copy++) begin : g_data_copy
      logic mine;

      assign mine = head_load && ((NUM_GROUPS == 1) || (32'(head_new.group) == group)) &&
          (32'(head_new.bank[BANK_W-1-:COPY_W]) == copy);

      always_ff @(posedge clk) begin
        if (mine) begin
          head_code_q[group][copy] <= head_new.code;
        end
      end
    end
  end

  assign wr_bank = head_q.bank;
  assign wr_pending = run && (wbuf_count_q != '0);

  // Hold a read back while the write queue owes data to its address
  always_comb begin
    eq_hazard  = 1'b0;
    est_hazard = 1'b0;
    for (int entry = 0; entry < WBUF_DEPTH; entry++) begin
      if (wbuf_valid_q[entry] && wbuf_q[entry].bank == eq_bank && wbuf_q[entry].row == eq_row) begin
        eq_hazard = 1'b1;
      end
      if (wbuf_valid_q[entry] && wbuf_q[entry].bank == est_bank &&
          wbuf_q[entry].row == est_row) begin
        est_hazard = 1'b1;
      end
    end
  end

  // Arbitrate the banks
  assign eq_offer = run && eq_pend_issue && !eq_hazard;
  assign est_offer = run && est_pend_issue && !est_hazard && !est_mirror_block;
  assign read_clash = eq_offer && est_offer && (eq_bank == est_bank);
  assign pick_eq = eq_offer && !(read_clash && prefer_est_q);
  assign pick_est = est_offer && !(read_clash && !prefer_est_q);

  // A blocked read or a write queue at its high-water mark lets the write
  // win its bank, which bounds the queue and the wait of the blocked read.
  assign wr_urgent = (32'(wbuf_count_q) >= HIGH_WATER) ||
      (eq_pend_valid && eq_hazard) || (est_pend_valid && est_hazard);

  always_comb begin
    grant_eq  = pick_eq;
    grant_est = pick_est;
    grant_wr  = 1'b0;
    if (wr_pending) begin
      if (wr_urgent) begin
        grant_wr = 1'b1;
        if (eq_bank == wr_bank) begin
          grant_eq = 1'b0;
        end
        if (est_bank == wr_bank) begin
          grant_est = 1'b0;
        end
      end else begin
        grant_wr = !(pick_eq && eq_bank == wr_bank) && !(pick_est && est_bank == wr_bank);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_est_q <= 1'b0;
    end else if (read_clash) begin
      prefer_est_q <= !prefer_est_q;
    end
  end

  // Drive the banks
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    localparam int unsigned COPY = bank >> (BANK_W - COPY_W);
    logic             sel_wr;
    logic             sel_eq;
    logic             sel_est;
    logic [ROW_W-1:0] addr;

    assign sel_wr = grant_wr && head_sel_q[bank];
    assign sel_eq = grant_eq && (eq_bank == BANK_W'(bank));
    assign sel_est = grant_est && (est_bank == BANK_W'(bank));
    assign addr = sel_wr ? head_q.row : (sel_eq ? eq_row : est_row);

    for (genvar ant = 0; ant < NUM_ANT; ant++) begin : g_ant
      localparam int unsigned LANE = ant % GROUP_ANT;
      localparam int unsigned GROUP = ant / GROUP_ANT;
      logic in_group;
      logic [CODE_W-1:0] rdata;

      assign in_group = (NUM_GROUPS == 1) || (32'(head_q.group) == GROUP);

      tce_ram_sp #(
          .WIDTH(CODE_W),
          .DEPTH(BANK_DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (sel_eq || sel_est || (sel_wr && in_group)),
          .we   (sel_wr && in_group),
          .addr (addr),
          .wdata(head_code_q[GROUP][COPY][LANE]),
          .rdata(rdata)
      );

      assign ram_rdata[ant][bank] = rdata;
    end
  end

  // Read ports
  tce_ring_port #(
      .CFG       (CFG),
      .NUM_BANKS (NUM_BANKS),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_eq_port (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .req_valid   (eq_req_valid),
      .req_ready   (eq_req_ready),
      .req         (eq_req),
      .req_silent  (1'b0),
      .pend_valid  (eq_pend_valid),
      .pend_issue  (eq_pend_issue),
      .pend_req    (eq_pend_req),
      .pend_bank   (eq_bank),
      .pend_row    (eq_row),
      .grant       (grant_eq),
      .ram_rdata   (ram_rdata),
      .mirror_take (1'b0),
      .mirror_rdata('0),
      .rsp_valid   (eq_rsp_valid),
      .rsp_ready   (eq_rsp_ready),
      .rsp         (eq_rsp),
      .corr_count  (eq_corr),
      .uncorr_count(eq_uncorr)
  );

  tce_ring_port #(
      .CFG       (CFG),
      .NUM_BANKS (NUM_BANKS),
      .BANK_DEPTH(BANK_DEPTH),
      .MIRROR    (1'b1)
  ) u_est_port (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .req_valid   (est_req_valid),
      .req_ready   (est_req_ready),
      .req         (est_req),
      .req_silent  (est_req_silent),
      .pend_valid  (est_pend_valid),
      .pend_issue  (est_pend_issue),
      .pend_req    (est_pend_req),
      .pend_bank   (est_bank),
      .pend_row    (est_row),
      .grant       (grant_est),
      .ram_rdata   (ram_rdata),
      .mirror_take (est_mirror_hit),
      .mirror_rdata(est_mirror_rdata),
      .rsp_valid   (est_rsp_valid),
      .rsp_ready   (est_rsp_ready),
      .rsp         (est_rsp),
      .corr_count  (est_corr),
      .uncorr_count(est_uncorr)
  );

  // Pilot mirror beside the est port
  tce_ring_mirror #(
      .CFG(CFG),
      .NUM_LANES(LANES_USED)
  ) u_mirror (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (run),
      .wr_valid     (wr_valid),
      .wr_pilot     (meas_valid),
      .wr_first     (wr.first),
      .wr_ctx       (meas_beat.ctx),
      .wr_rslot     (wr.rslot),
      .wr_sc        (wr.sc),
      .wr_group     (wr.group),
      .wr_code      (mirror_code),
      .rslot_release(rslot_release),
      .ctx_flush    (ctx_flush),
      .rd_pend      (est_pend_valid),
      .rd_rslot     (est_pend_req.rslot),
      .rd_sc        (est_pend_req.sc),
      .rd_hit       (est_mirror_hit),
      .rd_block     (est_mirror_block),
      .rd_grant     (grant_est),
      .rd_code      (est_mirror_rdata),
      .miss_inc     (mirror_miss_inc)
  );

  // Report error counts, at most 15 a cycle
  function automatic logic [CARRY_W:0] count_total(logic [CARRY_W-1:0] carry, logic [3:0] first,
                                                   logic [3:0] second);
    return (CARRY_W + 1)'(carry) + (CARRY_W + 1)'(first) + (CARRY_W + 1)'(second);
  endfunction

  function automatic logic [CARRY_W-1:0] count_rest(logic [CARRY_W:0] total);
    logic [CARRY_W:0] rest;
    rest = (total > (CARRY_W + 1)'(INC_MAX)) ? total - (CARRY_W + 1)'(INC_MAX) : '0;
    return rest[CARRY_W] ? '1 : rest[CARRY_W-1:0];
  endfunction

  assign corr_total   = count_total(corr_carry_q, eq_corr, est_corr);
  assign uncorr_total = count_total(uncorr_carry_q, eq_uncorr, est_uncorr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corr_inc   <= '0;
      ecc_uncorr_inc <= '0;
      corr_carry_q   <= '0;
      uncorr_carry_q <= '0;
    end else begin
      ecc_corr_inc   <= (corr_total > (CARRY_W + 1)'(INC_MAX)) ? 4'(INC_MAX) : 4'(corr_total);
      ecc_uncorr_inc <= (uncorr_total > (CARRY_W + 1)'(INC_MAX)) ? 4'(INC_MAX) : 4'(uncorr_total);
      corr_carry_q   <= count_rest(corr_total);
      uncorr_carry_q <= count_rest(uncorr_total);
    end
  end

`ifndef SYNTHESIS
  // Assertions
  wbuf_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(wbuf_count_q) <= HIGH_WATER);

  wbuf_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid |-> (32'(wbuf_count_q) < WBUF_DEPTH) || grant_wr);

  write_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid |-> (32'(wr.rslot) < CFG.ring_symbols) && (32'(wr.sc) < SC_MAX));

  one_access_per_bank_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(grant_eq && grant_est && eq_bank == est_bank) &&
    !(grant_wr && grant_eq && wr_bank == eq_bank) &&
    !(grant_wr && grant_est && wr_bank == est_bank));

  read_after_write_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(grant_eq && eq_hazard) && !(grant_est && est_hazard));

  urgent_write_goes_a :
  assert property (@(posedge clk) disable iff (!rst_n) wr_pending && wr_urgent |-> grant_wr);
`endif

endmodule
