// Job unit testbench

// The model works in int and is compared with narrow fields of the unit, and
// the checks read only some fields of the wide structs.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
module tb_job;
  import tce_pkg::*;

  `include "tb_job_model.svh"

  localparam int unsigned NUM_DUT = 2;
  localparam longint WATCHDOG_CYCLES = 3_000_000;

  logic   clk;
  logic   rst_n;
  string  test;
  int     errors;
  longint cycle;
  int     sel;
  int     seed;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Inputs, shared by both units
  axil_req_t                                                     axil_req;
  tce_stat_t                                                     stat;
  logic                                                          desc_req_ready;
  logic                                                          desc_rsp_valid;
  dma_rd_rsp_t                                                   desc_rsp;
  logic                                                          pilot_req_ready;
  logic                                                          pilot_done_valid;
  pilot_done_t                                                   pilot_done;
  logic        [NUM_BUSY-1:0][       NUM_CTX-1:0]                unit_busy;
  logic                                                          slot_tick;
  logic                                                          sym_event_valid;
  sym_event_t                                                    sym_event;
  logic                                                          abort_ingress_valid;
  abort_req_t                                                    abort_ingress;
  logic                                                          abort_ls_valid;
  abort_req_t                                                    abort_ls;
  logic                                                          flush_req_valid;
  ctx_t                                                          flush_req_ctx;
  logic                                                          flush_oldest;
  logic                                                          seg_rd_a_valid;
  seg_rd_req_t                                                   seg_rd_a_req;
  logic                                                          seg_rd_b_valid;
  seg_rd_req_t                                                   seg_rd_b_req;
  logic                                                          rec_ready;
  logic                                                          dma_idle;

  // Outputs of each unit
  axil_rsp_t                                                     d_axil_rsp          [NUM_DUT];
  logic                                                          d_irq               [NUM_DUT];
  tce_ctrl_t                                                     d_ctrl              [NUM_DUT];
  logic                                                          d_desc_req_valid    [NUM_DUT];
  dma_req_t                                                      d_desc_req          [NUM_DUT];
  logic                                                          d_desc_rsp_ready    [NUM_DUT];
  logic                                                          d_pilot_req_valid   [NUM_DUT];
  dma_req_t                                                      d_pilot_req         [NUM_DUT];
  ctx_cfg_t    [ NUM_CTX-1:0]                                    d_ctx_cfg           [NUM_DUT];
  logic        [ NUM_CTX-1:0]                                    d_ctx_flush         [NUM_DUT];
  logic        [ NUM_CTX-1:0][     MAX_USERS-1:0]                d_user_abort        [NUM_DUT];
  logic        [ NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] d_pilot_ready       [NUM_DUT];
  seg_entry_t                                                    d_seg_a             [NUM_DUT];
  seg_entry_t                                                    d_seg_b             [NUM_DUT];
  logic                                                          d_rec_valid         [NUM_DUT];
  rec_event_t                                                    d_rec_event         [NUM_DUT];
  logic                                                          d_dma_quiesce       [NUM_DUT];

  // Unit 0 is this release (one layer a PRB), unit 1 accepts every receiver,
  // estimator and layer count
  for (genvar d = 0; d < NUM_DUT; d++) begin : g_dut
    tce_job #(
        .CFG          (TCE_CFG),
        .IRC_SUPPORT  (d == 0 ? 1'b0 : 1'b1),
        .EST_SUPPORT  (d == 0 ? 8'b0000_1011 : 8'b0001_1111),
        .LAYER_SUPPORT(d == 0 ? 1 : TCE_CFG.num_layers)
    ) u_dut (
        .clk                (clk),
        .rst_n              (rst_n),
        .s_axil_req         (axil_req),
        .s_axil_rsp         (d_axil_rsp[d]),
        .irq                (d_irq[d]),
        .ctrl               (d_ctrl[d]),
        .stat               (stat),
        .desc_req_valid     (d_desc_req_valid[d]),
        .desc_req_ready     (desc_req_ready),
        .desc_req           (d_desc_req[d]),
        .desc_rsp_valid     (desc_rsp_valid),
        .desc_rsp_ready     (d_desc_rsp_ready[d]),
        .desc_rsp           (desc_rsp),
        .pilot_req_valid    (d_pilot_req_valid[d]),
        .pilot_req_ready    (pilot_req_ready),
        .pilot_req          (d_pilot_req[d]),
        .pilot_done_valid   (pilot_done_valid),
        .pilot_done         (pilot_done),
        .ctx_cfg            (d_ctx_cfg[d]),
        .ctx_flush          (d_ctx_flush[d]),
        .user_abort         (d_user_abort[d]),
        .pilot_ready        (d_pilot_ready[d]),
        .unit_busy          (unit_busy),
        .slot_tick          (slot_tick),
        .sym_event_valid    (sym_event_valid),
        .sym_event          (sym_event),
        .abort_ingress_valid(abort_ingress_valid),
        .abort_ingress      (abort_ingress),
        .abort_ls_valid     (abort_ls_valid),
        .abort_ls           (abort_ls),
        .flush_req_valid    (flush_req_valid),
        .flush_req_ctx      (flush_req_ctx),
        .flush_oldest       (flush_oldest),
        .seg_rd_a_valid     (seg_rd_a_valid),
        .seg_rd_a_req       (seg_rd_a_req),
        .seg_rd_a_entry     (d_seg_a[d]),
        .seg_rd_b_valid     (seg_rd_b_valid),
        .seg_rd_b_req       (seg_rd_b_req),
        .seg_rd_b_entry     (d_seg_b[d]),
        .rec_valid          (d_rec_valid[d]),
        .rec_ready          (rec_ready),
        .rec_event          (d_rec_event[d]),
        .dma_quiesce        (d_dma_quiesce[d]),
        .dma_idle           (dma_idle)
    );
  end

  // Selected unit
  axil_rsp_t                                                   axil_rsp;
  logic                                                        desc_req_valid;
  dma_req_t                                                    desc_req;
  logic                                                        desc_rsp_ready;
  logic                                                        pilot_req_valid;
  dma_req_t                                                    pilot_req;
  ctx_cfg_t   [NUM_CTX-1:0]                                    ctx_cfg;
  logic       [NUM_CTX-1:0]                                    ctx_flush;
  logic       [NUM_CTX-1:0][     MAX_USERS-1:0]                user_abort;
  logic       [NUM_CTX-1:0][MAX_PILOT_SYMS-1:0][MAX_USERS-1:0] pilot_ready;
  logic                                                        rec_valid;
  rec_event_t                                                  rec_event;
  logic                                                        dma_quiesce;
  logic                                                        irq;
  tce_ctrl_t                                                   ctrl;

  assign axil_rsp        = d_axil_rsp[sel];
  assign desc_req_valid  = d_desc_req_valid[sel];
  assign desc_req        = d_desc_req[sel];
  assign desc_rsp_ready  = d_desc_rsp_ready[sel];
  assign pilot_req_valid = d_pilot_req_valid[sel];
  assign pilot_req       = d_pilot_req[sel];
  assign ctx_cfg         = d_ctx_cfg[sel];
  assign ctx_flush       = d_ctx_flush[sel];
  assign user_abort      = d_user_abort[sel];
  assign pilot_ready     = d_pilot_ready[sel];
  assign rec_valid       = d_rec_valid[sel];
  assign rec_event       = d_rec_event[sel];
  assign dma_quiesce     = d_dma_quiesce[sel];
  assign irq             = d_irq[sel];
  assign ctrl            = d_ctrl[sel];

  // --------------------------------------------------------------------------
  // Bookkeeping
  // --------------------------------------------------------------------------
  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR %s", cycle, msg);
    if (errors > 20) begin
      $display("FAIL job_%s", test);
      $finish;
    end
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(WATCHDOG_CYCLES * 10);
    fail("watchdog expired");
    $display("FAIL job_%s", test);
    $finish;
  end

  // Stimulus knobs
  int unsigned         desc_ready_pct = 70;
  int unsigned         desc_beat_pct = 70;
  int unsigned         pilot_ready_pct = 60;
  int unsigned         rec_ready_pct = 70;
  int unsigned         pilot_delay_max = 40;
  bit                  desc_hold = 0;

  // Host memory for descriptors, in beats
  logic        [127:0] mem                      [longint unsigned];
  bit                  mem_error                [longint unsigned];

  // --------------------------------------------------------------------------
  // Descriptor reads
  // --------------------------------------------------------------------------
  dma_req_t            desc_queue               [$];
  longint              desc_last_cycle;
  int                  latency_min = 1 << 30;
  int                  latency_max = -(1 << 30);
  int                  desc_beat;

  initial begin
    bit taken;
    desc_req_ready = 1'b0;
    desc_rsp_valid = 1'b0;
    desc_rsp       = '0;
    desc_beat      = 0;
    taken          = 0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        desc_queue.delete();
        desc_req_ready = 1'b0;
        desc_rsp_valid = 1'b0;
        desc_beat = 0;
        taken = 0;
        continue;
      end

      // Retire the beat taken at the last edge
      if (taken) begin
        desc_rsp_valid = 1'b0;
        desc_beat++;
        if (desc_rsp.last) begin
          void'(desc_queue.pop_front());
          desc_beat = 0;
        end
      end

      // Accept requests
      desc_req_ready = ($urandom_range(99) < desc_ready_pct);
      if (desc_req_valid && desc_req_ready) desc_queue.push_back(desc_req);

      // Present the next beat
      if (!desc_rsp_valid && desc_queue.size() != 0 && !desc_hold && $urandom_range(
              99
          ) < desc_beat_pct) begin
        longint unsigned a;
        a = (longint'(desc_queue[0].addr) >> 4) + desc_beat;
        desc_rsp_valid = 1'b1;
        desc_rsp.data = mem.exists(a) ? mem[a] : '0;
        desc_rsp.error = mem_error.exists(a);
        desc_rsp.tag = desc_queue[0].tag;
        desc_rsp.last = (desc_beat == int'(desc_queue[0].beats) - 1);
      end
      taken = desc_rsp_valid && desc_rsp_ready;
      if (taken && desc_rsp.last) desc_last_cycle = cycle;
    end
  end

  // --------------------------------------------------------------------------
  // Pilot reads and their completion (DMA and LS)
  // --------------------------------------------------------------------------
  typedef struct {
    longint     due;
    pilot_tag_t tag;
    bit         error;
  } pending_done_s;

  dma_req_t             pilot_log         [$];
  pending_done_s        done_queue        [$];
  bit            [15:0] pilot_error_users;

  initial begin
    pilot_req_ready  = 1'b0;
    pilot_done_valid = 1'b0;
    pilot_done       = '0;
    forever begin
      @(negedge clk);
      pilot_done_valid = 1'b0;
      if (!rst_n) begin
        done_queue.delete();
        pilot_req_ready = 1'b0;
        continue;
      end
      pilot_req_ready = ($urandom_range(99) < pilot_ready_pct);
      if (pilot_req_valid && pilot_req_ready) begin
        pending_done_s p;
        pilot_log.push_back(pilot_req);
        p.tag   = pilot_tag_t'(pilot_req.tag);
        p.due   = cycle + $urandom_range(pilot_delay_max, 2);
        p.error = pilot_error_users[p.tag.user];
        done_queue.push_back(p);
      end
      foreach (done_queue[i]) begin
        if (done_queue[i].due <= cycle) begin
          pilot_done_valid = 1'b1;
          pilot_done.ctx   = done_queue[i].tag.ctx;
          pilot_done.user  = done_queue[i].tag.user;
          pilot_done.pidx  = done_queue[i].tag.pidx;
          pilot_done.error = done_queue[i].error;
          done_queue.delete(i);
          break;
        end
      end
    end
  end

  assign dma_idle = (desc_queue.size() == 0) && !desc_rsp_valid && (done_queue.size() == 0);

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  rec_event_t rec_log[$];

  initial begin
    rec_ready = 1'b0;
    forever begin
      @(negedge clk);
      rec_ready = rst_n && ($urandom_range(99) < rec_ready_pct);
      if (rec_valid && rec_ready) rec_log.push_back(rec_event);
    end
  end

  // Flush pulses seen
  int flush_count[NUM_CTX];
  always @(negedge clk) begin
    for (int c = 0; c < NUM_CTX; c++) if (rst_n && ctx_flush[c]) flush_count[c]++;
  end

  // --------------------------------------------------------------------------
  // AXI4-Lite master
  // --------------------------------------------------------------------------
  // One process runs every access, so the tasks below stay small
  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } axil_cmd_s;

  axil_cmd_s        axil_cmds      [$];
  int               axil_issued;
  int               axil_completed;
  logic      [31:0] axil_rdata;

  initial begin
    axil_issued = 0;
    axil_completed = 0;
    forever begin
      axil_cmd_s cmd;
      @(negedge clk);
      if (axil_cmds.size() == 0) continue;
      cmd = axil_cmds.pop_front();
      if (cmd.write) begin
        bit aw_done;
        bit w_done;
        int w_delay;
        aw_done = 0;
        w_done = 0;
        w_delay = $urandom_range(2);
        axil_req.aw_addr = cmd.addr;
        axil_req.aw_valid = 1'b1;
        while (!(aw_done && w_done)) begin
          if (!w_done && w_delay == 0) begin
            axil_req.w_data  = cmd.data;
            axil_req.w_strb  = cmd.strb;
            axil_req.w_valid = 1'b1;
          end
          if (w_delay > 0) w_delay--;
          if (axil_req.aw_valid && axil_rsp.aw_ready) aw_done = 1;
          if (axil_req.w_valid && axil_rsp.w_ready) w_done = 1;
          @(negedge clk);
          if (aw_done) axil_req.aw_valid = 1'b0;
          if (w_done) axil_req.w_valid = 1'b0;
        end
        repeat ($urandom_range(2)) @(negedge clk);
        axil_req.b_ready = 1'b1;
        while (!axil_rsp.b_valid) @(negedge clk);
        if (axil_rsp.b_resp != AXI_RESP_OKAY) fail($sformatf("write 0x%03x response", cmd.addr));
        @(negedge clk);
        axil_req.b_ready = 1'b0;
      end else begin
        axil_req.ar_addr  = cmd.addr;
        axil_req.ar_valid = 1'b1;
        while (!axil_rsp.ar_ready) @(negedge clk);
        @(negedge clk);
        axil_req.ar_valid = 1'b0;
        repeat ($urandom_range(2)) @(negedge clk);
        axil_req.r_ready = 1'b1;
        while (!axil_rsp.r_valid) @(negedge clk);
        axil_rdata = axil_rsp.r_data;
        if (axil_rsp.r_resp != AXI_RESP_OKAY) fail($sformatf("read 0x%03x response", cmd.addr));
        @(negedge clk);
        axil_req.r_ready = 1'b0;
      end
      axil_completed++;
    end
  end

  // Slot timer as the block keeps it
  int timer_slot;

  task automatic axil_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    int ticket;
    axil_cmds.push_back('{1'b1, addr, data, strb});
    ticket = ++axil_issued;
    wait (axil_completed >= ticket);
    if (addr == REG_SLOT_TIMER && strb[0]) timer_slot = int'(data[7:0]);
  endtask

  // Pulse slot_tick until the timer reaches a slot
  task automatic tick_to(int slot);
    while (timer_slot != slot) begin
      @(negedge clk);
      slot_tick = 1'b1;
      @(negedge clk);
      slot_tick  = 1'b0;
      timer_slot = (timer_slot + 1) % 256;
    end
  endtask

  task automatic axil_read(logic [11:0] addr, output logic [31:0] data);
    int ticket;
    axil_cmds.push_back('{1'b0, addr, 32'd0, 4'd0});
    ticket = ++axil_issued;
    wait (axil_completed >= ticket);
    data = axil_rdata;
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] value;
    axil_read(addr, value);
    if ((value & mask) !== (expected & mask)) begin
      fail($sformatf(
           "register 0x%03x read 0x%08x, expected 0x%08x", addr, value & mask, expected & mask));
    end
  endtask

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic clear_inputs();
    axil_req            = '0;
    stat                = '0;
    unit_busy           = '0;
    slot_tick           = 1'b0;
    sym_event_valid     = 1'b0;
    sym_event           = '0;
    abort_ingress_valid = 1'b0;
    abort_ingress       = '0;
    abort_ls_valid      = 1'b0;
    abort_ls            = '0;
    flush_req_valid     = 1'b0;
    flush_req_ctx       = '0;
    flush_oldest        = 1'b0;
    seg_rd_a_valid      = 1'b0;
    seg_rd_a_req        = '0;
    seg_rd_b_valid      = 1'b0;
    seg_rd_b_req        = '0;
    pilot_error_users   = '0;
  endtask

  task automatic do_reset(int hold);
    rst_n = 1'b0;
    clear_inputs();
    timer_slot = 255;
    wait_cycles(hold);
    #2 rst_n = 1'b1;
  endtask

  m_build_s builds     [NUM_DUT];
  bit       prev_valid;
  int       prev_slot;
  int       last_slot;

  function automatic void setup_builds();
    for (int d = 0; d < NUM_DUT; d++) begin
      builds[d].max_users = TCE_CFG.max_users;
      builds[d].max_prb = TCE_CFG.max_prb;
      builds[d].num_layers = (d == 0) ? 1 : TCE_CFG.num_layers;
      builds[d].ring_symbols = TCE_CFG.ring_symbols;
      builds[d].irc_ok = (d == 1) && TCE_CFG.en_irc;
      builds[d].est_mask = (d == 0) ? 8'b0000_1011 : (TCE_CFG.en_lmmse ? 8'b0001_1111 : 8'b0000_1111);
    end
  endfunction

  longint unsigned next_desc_addr = 64'h10_0000;

  task automatic ring_doorbell(m_job_s job, bit desc_error = 0, bit keep_timer = 0);
    logic [127:0]    beats[34];
    longint unsigned a;
    a = next_desc_addr;
    next_desc_addr += 64'h300;
    if (next_desc_addr > 64'hF0_0000_0000) next_desc_addr = 64'h10_0000;
    // Keep the timer well before the slot of a job that can be accepted
    if (!keep_timer && (!prev_valid || ((job.slot - prev_slot + 256) % 256 inside {[1 : 127]})))
    begin
      int ahead;
      ahead = (job.slot - timer_slot + 256) % 256;
      if (ahead < 32 || ahead > 127) tick_to((job.slot + 192) % 256);
    end
    m_encode(job, beats);
    for (int b = 0; b < 34; b++) begin
      mem[(a>>4)+b] = beats[b];
      if (mem_error.exists((a >> 4) + b)) mem_error.delete((a >> 4) + b);
    end
    if (desc_error) mem_error[(a>>4)+$urandom_range(33)] = 1;
    axil_write(REG_DOORBELL_LO, a[31:0]);
    axil_write(REG_DOORBELL_HI, {24'd0, a[39:32]});
  endtask

  // Random user in a free range, or sharing a range with an earlier user
  function automatic m_user_s random_user(m_job_s job, int u, int bad_pct);
    m_user_s x;
    int unsigned carrier;
    carrier = job.carrier_prb == 0 ? 1 : job.carrier_prb;
    x.prb_count = $urandom_range(carrier < 24 ? carrier : 24, 1);
    x.prb_start = $urandom_range(carrier - (x.prb_count > carrier ? carrier : x.prb_count), 0);
    x.sym_first = 0;
    x.sym_last = 13;
    x.layers = 1;
    x.comb = $urandom_range(2);
    x.comb_offset = $urandom_range(m_comb_size(x.comb) - 1);
    x.rx_mode = $urandom_range(1);
    x.est_policy = $urandom_range(1);
    x.cover_bits = $urandom;
    for (int p = 0; p < 4; p++) x.cshift[p] = 2 * p;
    x.pilot_addr  = {$urandom_range(255), $urandom} & 64'hFF_FFFF_FFF0;
    x.report_addr = {$urandom_range(255), $urandom} & 64'hFF_FFFF_FFF0;
    if ($urandom_range(99) < 30) begin
      x.layers = $urandom_range(4, 1);
      x.cover_bits = 0;
      for (int p = 0; p < 4; p++) x.cshift[p] = 2 * p;
    end
    if ($urandom_range(99) < 25) begin
      x.sym_first = $urandom_range(13);
      x.sym_last  = $urandom_range(13, x.sym_first);
    end
    // Co-schedule with an earlier user on the same comb
    if (u > 0 && $urandom_range(99) < 35) begin
      m_user_s o;
      o = job.users[$urandom_range(u-1)];
      x.prb_start = o.prb_start;
      x.prb_count = o.prb_count;
      x.sym_first = o.sym_first;
      x.sym_last = o.sym_last;
      x.comb = o.comb;
      x.comb_offset = o.comb_offset;
      x.layers = $urandom_range(2, 1);
      x.cover_bits = $urandom;
      for (int p = 0; p < 4; p++) x.cshift[p] = $urandom_range(7);
    end
    // Occasional bad fields
    if ($urandom_range(99) < bad_pct) begin
      case ($urandom_range(
          9
      ))
        0: x.prb_count = 0;
        1: x.prb_start = carrier - 1 + $urandom_range(3);
        2: x.layers = $urandom_range(7, 5) * $urandom_range(1);
        3: begin
          x.sym_first = $urandom_range(13, 1);
          x.sym_last  = $urandom_range(x.sym_first - 1);
        end
        4: x.comb = 3;
        5: x.comb_offset = $urandom_range(7);
        6: x.rx_mode = $urandom_range(3);
        7: x.est_policy = $urandom_range(7);
        8: x.cshift[$urandom_range(3)] = $urandom_range(15);
        default: x.sym_last = 14 + $urandom_range(1);
      endcase
    end
    return x;
  endfunction

  function automatic m_job_s random_job(int bad_pct);
    m_job_s job;
    int     n;
    job.slot = (prev_slot + 1 + $urandom_range(2)) % 256;
    job.num_users = $urandom_range(16, 1);
    job.carrier_prb = $urandom_range(100) < 30 ? 273 : $urandom_range(273, 1);
    job.causal = $urandom_range(9) == 0;
    job.pilot_mask = 0;
    n = $urandom_range(4, 1);
    while (m_popcount14(job.pilot_mask) < n) job.pilot_mask[$urandom_range(13)] = 1;
    job.job_id   = $urandom;
    job.deadline = $urandom;
    for (int u = 0; u < 16; u++) job.users[u] = random_user(job, u, bad_pct);
    if ($urandom_range(99) < bad_pct / 2) begin
      case ($urandom_range(
          5
      ))
        0: job.num_users = $urandom_range(1) ? 0 : $urandom_range(31, 17);
        1: job.carrier_prb = $urandom_range(1) ? 0 : $urandom_range(511, 274);
        2: job.pilot_mask = 0;
        3: job.pilot_mask = 14'h3F1F;
        4: job.slot = prev_slot;
        default: job.slot = (prev_slot + 128 + $urandom_range(127)) % 256;
      endcase
    end
    return job;
  endfunction

  // One multi-layer user on a base range, one-layer users tiling the carrier
  // on comb groups that never meet it, and sometimes one more user on a third
  // group, in a random user order
  function automatic m_job_s random_overlap_job();
    m_job_s job;
    m_user_s base;
    int unsigned cuts[$];
    int unsigned order[$];
    int tiles;
    int extra;
    int tile_comb;
    int tile_offset;
    int extra_comb;
    int extra_offset;
    job = random_job(0);
    job.causal = 0;
    job.carrier_prb = $urandom_range(99) < 40 ? 273 : $urandom_range(273, 8);
    extra = $urandom_range(99) < 30;
    tiles = $urandom_range(15 - extra, 1);
    if (tiles > job.carrier_prb) tiles = job.carrier_prb;

    // Base user on comb 2 offset 0 or comb 4 offset 0
    base.prb_start = $urandom_range(99) < 60 ? 0 : $urandom_range(job.carrier_prb / 4);
    base.prb_count = $urandom_range(99) < 60 ? job.carrier_prb - base.prb_start :
        $urandom_range(job.carrier_prb - base.prb_start, 1);
    base.sym_first = 0;
    base.sym_last = 13;
    base.layers = extra ? $urandom_range(2, 1) : $urandom_range(3, 1);
    base.comb = $urandom_range(1);
    base.comb_offset = 0;
    base.rx_mode = $urandom_range(1);
    base.est_policy = $urandom_range(1);
    base.cover_bits = 0;
    for (int p = 0; p < 4; p++) base.cshift[p] = 2 * p;
    base.pilot_addr  = 64'h4000_0000;
    base.report_addr = 0;

    // Tile boundaries, odd ones more often than not
    while (cuts.size() < tiles - 1) begin
      int unsigned cut;
      bit fresh;
      cut = $urandom_range(job.carrier_prb - 1, 1);
      if ($urandom_range(99) < 70) cut = cut | 1;
      if (cut >= job.carrier_prb) continue;
      fresh = 1;
      foreach (cuts[i]) if (cuts[i] == cut) fresh = 0;
      if (fresh) cuts.push_back(cut);
    end
    cuts.push_back(0);
    cuts.push_back(job.carrier_prb);
    cuts.sort();

    // Comb groups that never meet the base or each other
    extra_comb = 1;
    case ($urandom_range(
        2
    ))
      0: begin
        tile_comb = 0;
        tile_offset = 1;
        extra_offset = 2;
        if (base.comb == 0) extra = 0;
      end
      1: begin
        tile_comb = 1;
        tile_offset = 1;
        extra_offset = 3;
      end
      default: begin
        tile_comb = 2;
        tile_offset = 2 * $urandom_range(3) + 1;
        extra_comb = 2;
        extra_offset = (tile_offset + 2) % 8;
      end
    endcase
    job.num_users = 1 + tiles + extra;

    for (int u = 0; u < job.num_users; u++) order.push_back(u);
    order.shuffle();
    job.users[order[0]] = base;
    for (int t = 0; t < tiles; t++) begin
      m_user_s x;
      x = base;
      x.prb_start = cuts[t];
      x.prb_count = cuts[t+1] - cuts[t];
      x.layers = 1;
      x.comb = tile_comb;
      x.comb_offset = tile_offset;
      x.pilot_addr = 64'h5000_0000 + 64'h1_0000 * t;
      // Leave a gap now and then
      if ($urandom_range(99) < 15) x.prb_count = (x.prb_count + 1) / 2;
      job.users[order[1+t]] = x;
    end
    if (extra) begin
      m_user_s x;
      x = base;
      x.prb_start = $urandom_range(job.carrier_prb - 1);
      x.prb_count = $urandom_range(job.carrier_prb - x.prb_start, 1);
      x.layers = 1;
      x.comb = extra_comb;
      x.comb_offset = extra_offset;
      x.pilot_addr = 64'h6000_0000;
      job.users[order[1+tiles]] = x;
    end

    // Break a rule now and then: the base's comb group on a tile, or a fifth layer
    if ($urandom_range(99) < 10) begin
      job.users[order[1]].comb = base.comb;
      job.users[order[1]].comb_offset = 0;
      job.users[order[1]].cshift[0] = 2;
    end else if ($urandom_range(99) < 10) begin
      job.users[order[0]].layers = 4;
    end
    return job;
  endfunction

  // --------------------------------------------------------------------------
  // Checks of one job
  // --------------------------------------------------------------------------
  function automatic void check_ctx(int c, m_job_s job, m_result_s r, epoch_t epoch);
    ctx_cfg_t x;
    x = ctx_cfg[c];
    if (x.slot != job.slot[7:0]) fail($sformatf("ctx %0d slot %0d", c, x.slot));
    if (x.job_id != job.job_id) fail("job_id");
    if (x.deadline != job.deadline) fail("deadline");
    if (x.carrier_prb != job.carrier_prb) fail("carrier_prb");
    if (x.pilot_mask != job.pilot_mask) fail("pilot_mask");
    if (x.causal != r.causal) fail($sformatf("causal %0d expected %0d", x.causal, r.causal));
    if (x.num_users != job.num_users) fail("num_users");
    if (x.num_seg != r.segs.size())
      fail($sformatf("num_seg %0d expected %0d", x.num_seg, r.segs.size()));
    if (x.epoch != epoch) fail($sformatf("epoch %0d expected %0d", x.epoch, epoch));
    for (int u = 0; u < 16; u++) begin
      user_cfg_t y;
      y = x.users[u];
      if (y.valid != r.accepted[u]) begin
        fail($sformatf(
             "user %0d valid %0d expected %0d (reject %0d, model %0d)",
             u,
             y.valid,
             r.accepted[u],
             y.reject,
             r.code[u]
             ));
      end
      if (int'(y.reject) != r.code[u]) begin
        fail($sformatf("user %0d reject %0d expected %0d", u, y.reject, r.code[u]));
      end
      if (!r.accepted[u]) continue;
      if (y.prb_start != job.users[u].prb_start || y.prb_count != job.users[u].prb_count
          || y.sym_first != job.users[u].sym_first || y.sym_last != job.users[u].sym_last
          || y.layers != job.users[u].layers || y.comb != job.users[u].comb
          || y.comb_offset != job.users[u].comb_offset || y.cover_code != job.users[u].cover_bits
          || y.rx_mode != job.users[u].rx_mode || y.est_policy != job.users[u].est_policy
          || y.pilot_addr != job.users[u].pilot_addr[39:0]
          || y.report_addr != job.users[u].report_addr[39:0]) begin
        fail($sformatf("user %0d fields differ from the descriptor", u));
      end
      for (int p = 0; p < 4; p++) begin
        if (y.cshift[p] != job.users[u].cshift[p]) fail($sformatf("user %0d cshift", u));
      end
      if (y.pilot_count != r.pilot_count[u]) begin
        fail($sformatf("user %0d pilot_count %0d expected %0d", u, y.pilot_count, r.pilot_count[u]
             ));
      end
      if (y.pilot_base != r.pilot_base[u]) begin
        fail($sformatf("user %0d pilot_base %0d expected %0d", u, y.pilot_base, r.pilot_base[u]));
      end
      if (y.group_multi != r.group_multi[u]) begin
        fail($sformatf("user %0d group_multi %0d expected %0d", u, y.group_multi, r.group_multi[u]
             ));
      end
    end
  endfunction

  function automatic bit seg_equal(seg_entry_t e, m_seg_s s);
    if (e.prb_first != s.prb_first || e.prb_count != s.prb_count) return 0;
    if (e.sym_first != s.sym_first || e.sym_last != s.sym_last) return 0;
    for (int l = 0; l < 4; l++) begin
      if (e.layer_valid[l] != (l < s.num_layers)) return 0;
      if (e.layer_user[l] != s.layer_user[l] || e.layer_port[l] != s.layer_port[l]) return 0;
    end
    return 1;
  endfunction

  // Read the table back through both ports, port b in reverse order
  task automatic check_segments(int c, m_result_s r);
    int n;
    n = r.segs.size();
    for (int i = 0; i < n + 1; i++) begin
      @(negedge clk);
      if (i > 0) begin
        if (!seg_equal(d_seg_a[sel], r.segs[i-1])) begin
          fail($sformatf(
               "ctx %0d segment %0d on port a: prb %0d+%0d users %p valid %b",
               c,
               i - 1,
               d_seg_a[sel].prb_first,
               d_seg_a[sel].prb_count,
               d_seg_a[sel].layer_user,
               d_seg_a[sel].layer_valid
               ));
        end
        if (!seg_equal(d_seg_b[sel], r.segs[n-i])) begin
          fail($sformatf("ctx %0d segment %0d on port b", c, n - i));
        end
      end
      seg_rd_a_valid   = (i < n);
      seg_rd_a_req.ctx = ctx_t'(c);
      seg_rd_a_req.seg = seg_t'(i);
      seg_rd_b_valid   = (i < n);
      seg_rd_b_req.ctx = ctx_t'(c);
      seg_rd_b_req.seg = seg_t'(n - 1 - i);
    end
    seg_rd_a_valid = 1'b0;
    seg_rd_b_valid = 1'b0;
  endtask

  // Expected records of one job's validation
  function automatic void check_job_records(m_job_s job, m_result_s r, int c, bit desc_error,
                                            ref rec_event_t seen[$]);
    rec_event_t expected[$];
    if (desc_error || r.reason != 0) begin
      rec_event_t e;
      e = '0;
      e.code = desc_error ? REC_DESC_ERROR : REC_JOB_INVALID;
      e.slot = job.slot[7:0];
      e.all_users = 1'b1;
      e.count = 1;
      e.ctx = ctx_t'(c);
      expected.push_back(e);
    end else begin
      for (int u = 0; u < job.num_users; u++) begin
        if (!r.accepted[u]) begin
          rec_event_t e;
          e = '0;
          e.code = REC_USER_INVALID;
          e.slot = job.slot[7:0];
          e.user = user_t'(u);
          e.count = 1;
          e.ctx = ctx_t'(c);
          expected.push_back(e);
        end
      end
    end
    if (seen.size() != expected.size()) begin
      fail($sformatf("%0d records, expected %0d", seen.size(), expected.size()));
      return;
    end
    foreach (expected[i]) begin
      // The context of a rejected job is the one it would have used
      if (desc_error || r.reason != 0) seen[i].ctx = expected[i].ctx;
      if (seen[i] != expected[i]) begin
        fail($sformatf("record %0d is %p, expected %p", i, seen[i], expected[i]));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Job flow
  // --------------------------------------------------------------------------
  epoch_t    epoch_seen    [NUM_CTX];
  bit        live          [NUM_CTX];
  int        live_order    [      $];
  m_job_s    live_job      [NUM_CTX];
  m_result_s live_result   [NUM_CTX];
  int        jobs_done;
  int        jobs_rejected;

  // Run one job through validation and check it. Returns the context or -1.
  task automatic run_job_body(m_job_s job, output int ctx_used, input bit desc_error);
    m_result_s         r;
    bit                prior       [NUM_CTX];
    int                c;
    int                rec_start;
    int                pilot_start;
    rec_event_t        seen        [      $];
    longint            t0;
    logic       [31:0] status;

    r = m_validate(job, prev_valid, prev_slot, builds[sel]);
    reason_seen[desc_error?5 : r.reason]++;
    if (!desc_error && r.reason == 0)
      for (int u = 0; u < job.num_users; u++) code_seen[r.code[u]]++;
    for (int i = 0; i < NUM_CTX; i++) prior[i] = ctx_cfg[i].valid;
    c = !ctx_cfg[0].valid ? 0 : 1;
    rec_start = rec_log.size();
    pilot_start = pilot_log.size();
    ring_doorbell(job, desc_error);

    // Wait for the outcome
    t0 = cycle;
    ctx_used = -1;
    forever begin
      @(negedge clk);
      if (!prior[c] && ctx_cfg[c].valid) begin
        ctx_used = c;
        break;
      end
      if (rec_log.size() > rec_start && (rec_log[$].code == REC_JOB_INVALID
                                         || rec_log[$].code == REC_DESC_ERROR))
        break;
      if (cycle - t0 > 20000) begin
        fail("job outcome timeout");
        return;
      end
    end

    if (desc_error || r.reason != 0) begin
      if (ctx_used >= 0) fail("rejected job loaded a context");
      jobs_rejected++;
    end else begin
      if (ctx_used < 0) begin
        fail($sformatf("job rejected, model accepts (slot %0d prev %0d)", job.slot, prev_slot));
        return;
      end
      epoch_seen[c]++;
      check_ctx(c, job, r, epoch_seen[c]);

      // Load latency against the specification when no record waits
      begin
        int bound;
        int excess;
        bit any_rejected;
        any_rejected = 0;
        for (int u = 0; u < job.num_users; u++) if (!r.accepted[u]) any_rejected = 1;
        // Edges from the last beat to valid, plus one for the sampling here
        bound = job.num_users * (job.num_users + 13) / 2 + (16 - job.num_users)
            + job.carrier_prb + 10 + 1;
        excess = int'(cycle - desc_last_cycle) - bound;
        if (!any_rejected) begin
          if (excess < latency_min) latency_min = excess;
          if (excess > latency_max) latency_max = excess;
          if (excess != 0) fail($sformatf("load took %0d cycles more than specified", excess));
        end
      end
      prev_valid = 1;
      prev_slot = job.slot;
      live[c] = 1;
      live_order.push_back(c);
      live_job[c] = job;
      live_result[c] = r;
    end
    if (!desc_error) last_slot = job.slot;

    // Records arrive within a few cycles of the outcome
    wait_cycles(60);
    for (int i = rec_start; i < rec_log.size(); i++) seen.push_back(rec_log[i]);
    check_job_records(job, r, c, desc_error, seen);

    axil_read(REG_JOB_STATUS, status);
    if (status[7:0] != job.slot[7:0] && !(desc_error && status[7:0] == 0)) begin
      fail($sformatf("JOB_STATUS slot %0d", status[7:0]));
    end
    if (status[8] != (ctx_used >= 0) || status[9] != (ctx_used < 0)) fail("JOB_STATUS outcome");
    if (ctx_used >= 0) begin
      logic [15:0] rejected;
      for (int u = 0; u < 16; u++) rejected[u] = (u < job.num_users) && !r.accepted[u];
      if (status[31:16] != rejected) fail($sformatf("JOB_STATUS users 0x%04x", status[31:16]));
      if (status[12] != c[0]) fail("JOB_STATUS context");
    end
    expect_reg(REG_REJECT, desc_error ? 5 : r.reason);

    if (ctx_used >= 0) begin
      m_fetch_s fetches[$];
      check_segments(c, r);

      // Loaded once the first pilot of every user is on chip
      t0 = cycle;
      while (!ctx_cfg[c].loaded) begin
        @(negedge clk);
        if (cycle - t0 > 20000) begin
          fail("context never loaded");
          break;
        end
      end
      for (int u = 0; u < 16; u++) begin
        if (r.accepted[u] && !user_abort[c][u]) begin
          int first;
          first = 0;
          for (int q = 3; q >= 0; q--) if (r.pidx[u][q]) first = q;
          if (!pilot_ready[c][first][u]) fail($sformatf("loaded without user %0d pilot", u));
        end
      end

      // Every fetch, in order
      m_fetches(job, r, c, fetches);
      t0 = cycle;
      while (1) begin
        int n;
        n = 0;
        for (int i = pilot_start; i < pilot_log.size(); i++) begin
          pilot_tag_t tag;
          tag = pilot_tag_t'(pilot_log[i].tag);
          if (tag.ctx == c[0]) n++;
        end
        if (n >= fetches.size() || cycle - t0 > 20000) break;
        @(negedge clk);
      end
      begin
        int k;
        k = 0;
        for (int i = pilot_start; i < pilot_log.size(); i++) begin
          pilot_tag_t tag;
          tag = pilot_tag_t'(pilot_log[i].tag);
          if (tag.ctx != c[0]) continue;
          if (k >= fetches.size()) begin
            fail("extra pilot fetch");
            break;
          end
          if (tag.user != fetches[k].user || tag.pidx != fetches[k].pidx
              || tag.epoch != epoch_seen[c] || pilot_log[i].addr != fetches[k].addr[39:0]
              || pilot_log[i].beats != fetches[k].beats) begin
            fail($sformatf(
                 "pilot fetch %0d: user %0d pidx %0d addr %0h beats %0d, expected %0d %0d %0h %0d",
                 k,
                 tag.user,
                 tag.pidx,
                 pilot_log[i].addr,
                 pilot_log[i].beats,
                 fetches[k].user,
                 fetches[k].pidx,
                 fetches[k].addr,
                 fetches[k].beats
                 ));
          end
          k++;
        end
        if (k != fetches.size())
          fail($sformatf("%0d pilot fetches, expected %0d", k, fetches.size()));
      end
    end
  endtask

  // One process runs every job, so the checks are built once
  typedef struct {
    m_job_s job;
    bit     desc_error;
  } job_cmd_s;

  job_cmd_s job_cmds          [$];
  int       job_issued = 0;
  int       job_completed = 0;
  int       job_result;

  initial begin
    forever begin
      job_cmd_s cmd;
      int       c;
      wait (job_cmds.size() != 0);
      cmd = job_cmds.pop_front();
      run_job_body(cmd.job, c, cmd.desc_error);
      job_result = c;
      job_completed++;
    end
  end

  task automatic run_job(m_job_s job, output int ctx_used, input bit desc_error = 0);
    int ticket;
    job_cmds.push_back('{job, desc_error});
    ticket = ++job_issued;
    wait (job_completed >= ticket);
    ctx_used = job_result;
  endtask

  // End the slot of a context, hold some busy bits, and wait for release
  task automatic end_slot(int c, int busy_cycles = 0);
    longint t0;
    logic [31:0] done_before;
    axil_read(REG_CNT_JOBS_DONE, done_before);
    @(negedge clk);
    if (busy_cycles > 0) unit_busy[$urandom_range(NUM_BUSY-1)][c] = 1'b1;
    sym_event_valid    = 1'b1;
    sym_event          = '0;
    sym_event.ctx      = ctx_t'(c);
    sym_event.has_job  = 1'b1;
    sym_event.slot     = ctx_cfg[c].slot;
    sym_event.sym      = 4'd13;
    sym_event.slot_end = 1'b1;
    @(negedge clk);
    sym_event_valid = 1'b0;
    wait_cycles(busy_cycles);
    if (busy_cycles > 0 && !ctx_cfg[c].valid) fail("released while busy");
    begin
      bit fetch_open;
      fetch_open = 0;
      foreach (done_queue[i]) if (done_queue[i].tag.ctx == c[0]) fetch_open = 1;
      for (int b = 0; b < NUM_BUSY; b++) unit_busy[b][c] = 1'b0;

      // With nothing else open, release follows the busy fall by two edges
      if (busy_cycles > 0 && !fetch_open && rec_ready_pct == 70) begin
        @(negedge clk);
        if (!ctx_cfg[c].valid) fail("released one edge after busy fell");
        @(negedge clk);
        if (ctx_cfg[c].valid) fail("not released two edges after busy fell");
      end
    end
    t0 = cycle;
    while (ctx_cfg[c].valid) begin
      @(negedge clk);
      if (cycle - t0 > 5000) begin
        fail("context never released");
        break;
      end
    end
    live[c] = 0;
    foreach (live_order[i])
      if (live_order[i] == c) begin
        live_order.delete(i);
        break;
      end
    jobs_done++;
    if (user_abort[c] != '0 || pilot_ready[c] != '0) fail("released context keeps user bits");
    expect_reg(REG_CNT_JOBS_DONE, done_before + 1);
  endtask

  // Flush a context from the watchdog, possibly while its pilots are in flight
  task automatic flush_ctx(int c, int busy_cycles);
    longint t0;
    int     flushes;
    flushes = flush_count[c];
    @(negedge clk);
    if (busy_cycles > 0) unit_busy[$urandom_range(NUM_BUSY-1)][c] = 1'b1;
    flush_req_valid = 1'b1;
    flush_req_ctx   = ctx_t'(c);
    @(negedge clk);
    flush_req_valid = 1'b0;
    wait_cycles(busy_cycles);
    for (int b = 0; b < NUM_BUSY; b++) unit_busy[b][c] = 1'b0;
    t0 = cycle;
    while (ctx_cfg[c].valid) begin
      @(negedge clk);
      if (cycle - t0 > 5000) begin
        fail("flushed context never released");
        break;
      end
    end
    if (flush_count[c] != flushes + 1) fail("flush request gave no single pulse");
    foreach (live_order[i]) begin
      if (live_order[i] == c) begin
        live_order.delete(i);
        break;
      end
    end
  endtask

  // Jobs wait in the queue while both contexts are busy, and load in order
  task automatic test_queue();
    int            c0;
    int            c1;
    m_job_s        jobs  [4];
    logic   [31:0] value;
    start_unit();
    begin
      m_job_s job;
      job = plain_job();
      run_job(job, c0);
      job = plain_job();
      run_job(job, c1);
    end
    if (c0 < 0 || c1 < 0) return;
    $display("[%0d] four doorbells behind two busy contexts", cycle);
    for (int i = 0; i < 4; i++) begin
      jobs[i] = plain_job();
      jobs[i].slot = (last_slot + 1 + i) % 256;
      jobs[i].job_id = 32'hA0 + i;
      ring_doorbell(jobs[i]);
    end
    wait_cycles(200);
    expect_reg(REG_QUEUE_STATUS, 32'h104, 32'h1FF);
    for (int i = 0; i < 4; i++) begin
      int c;
      c = live_order[0];
      end_slot(c, $urandom_range(5));
      wait_cycles(800);
      if (!ctx_cfg[c].valid || ctx_cfg[c].job_id != 32'hA0 + i) begin
        fail($sformatf("job %0d did not load in order into context %0d", i, c));
      end
      live_order.push_back(c);
      prev_slot = jobs[i].slot;
      last_slot = jobs[i].slot;
      epoch_seen[c]++;
    end
    expect_reg(REG_QUEUE_STATUS, 0, 32'h1FF);
    while (live_order.size() != 0) end_slot(live_order[0], 0);
  endtask

  task automatic start_unit();
    axil_write(REG_CTRL, 32'h1);
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_regs();
    logic [31:0] value;

    // Reset values
    $display("[%0d] reset values", cycle);
    expect_reg(REG_ID, TCE_ID_VALUE);
    expect_reg(REG_CTRL, 0);
    expect_reg(REG_STATUS, 32'h20);
    expect_reg(REG_IRQ_ENABLE, 0);
    expect_reg(REG_IRQ_STATUS, 0);
    expect_reg(REG_DOORBELL_LO, 0);
    expect_reg(REG_DOORBELL_HI, 0);
    expect_reg(REG_QUEUE_STATUS, 0);
    expect_reg(REG_ABORT, 0);
    expect_reg(REG_SLOT_TIMER, 32'hFF);
    expect_reg(REG_SYMBOL_PERIOD, 13166);
    expect_reg(REG_LATE_MARGIN, 2048);
    expect_reg(REG_DEADLINE, 53000);
    expect_reg(REG_RETRY_LIMIT, 2);
    expect_reg(REG_JOB_STATUS, 0);
    expect_reg(REG_REJECT, 0);
    expect_reg(REG_REC_BASE_LO, 0);
    expect_reg(REG_REC_BASE_HI, 0);
    expect_reg(REG_REC_SIZE, 0);
    expect_reg(REG_REC_WR_PTR, 0);
    expect_reg(REG_REC_RD_PTR, 0);
    expect_reg(REG_CNT_JOBS_DONE, 0);
    expect_reg(REG_CNT_JOBS_REJ, 0);
    expect_reg(REG_ECC_INJECT, 0);
    expect_reg(12'h05C, 0);
    expect_reg(12'hFFC, 0);
    if (irq !== 1'b0) fail("irq after reset");

    // Read and write
    $display("[%0d] read and write", cycle);
    axil_write(REG_SYMBOL_PERIOD, 32'h1234_5678);
    expect_reg(REG_SYMBOL_PERIOD, 32'h1234_5678);
    if (ctrl.symbol_period != 32'h1234_5678) fail("ctrl.symbol_period");
    axil_write(REG_SYMBOL_PERIOD, 32'hAABB_CCDD, 4'b0101);
    expect_reg(REG_SYMBOL_PERIOD, 32'h12BB_56DD);
    axil_write(REG_LATE_MARGIN, 32'd77);
    expect_reg(REG_LATE_MARGIN, 77);
    axil_write(REG_DEADLINE, 32'd999);
    expect_reg(REG_DEADLINE, 999);
    axil_write(REG_RETRY_LIMIT, 32'hFF);
    expect_reg(REG_RETRY_LIMIT, 32'hF);
    axil_write(REG_REC_BASE_LO, 32'hDEAD_BEEF);
    axil_write(REG_REC_BASE_HI, 32'h1AB);
    expect_reg(REG_REC_BASE_LO, 32'hDEAD_BEE0);
    expect_reg(REG_REC_BASE_HI, 32'hAB);
    if (ctrl.rec_base != 40'hAB_DEAD_BEE0) fail("ctrl.rec_base");
    axil_write(REG_REC_SIZE, 32'h0001_0040);
    expect_reg(REG_REC_SIZE, 32'h40);
    axil_write(REG_REC_RD_PTR, 32'h0000_0123);
    expect_reg(REG_REC_RD_PTR, 32'h123);
    axil_write(REG_ID, 32'h0);
    expect_reg(REG_ID, TCE_ID_VALUE);
    stat.rec_wr_ptr   = 16'h4321;
    stat.cnt_ecc_corr = 32'h11;
    stat.cnt_dma_err  = 32'h22;
    expect_reg(REG_REC_WR_PTR, 32'h4321);
    expect_reg(REG_CNT_ECC_CORR, 32'h11);
    expect_reg(REG_CNT_DMA_ERR, 32'h22);

    // Slot timer and ECC injection pulses
    fork
      axil_write(REG_SLOT_TIMER, 32'h17);
      begin
        int pulses = 0;
        repeat (12) begin
          @(negedge clk);
          if (ctrl.timer_slot_write) pulses++;
        end
        if (pulses != 1) fail($sformatf("timer_slot_write pulsed %0d times", pulses));
      end
    join
    if (ctrl.timer_slot != 8'h17) fail("ctrl.timer_slot");
    expect_reg(REG_SLOT_TIMER, 32'h17);
    fork
      axil_write(REG_ECC_INJECT, 32'h0ABC_0006);
      begin
        int pulses = 0;
        repeat (12) begin
          @(negedge clk);
          if (ctrl.ecc_inject_arm) pulses++;
        end
        if (pulses != 1) fail($sformatf("ecc_inject_arm pulsed %0d times", pulses));
      end
    join
    expect_reg(REG_ECC_INJECT, 32'h0ABC_0006);
    if (ctrl.ecc_inject_mode != 2 || ctrl.ecc_inject_sc != 12'hABC) fail("ctrl ecc fields");

    // Doorbell queue, full and overflow
    $display("[%0d] doorbell queue", cycle);
    for (int i = 0; i < 4; i++) begin
      axil_write(REG_DOORBELL_LO, 32'h1000 * (i + 1));
      axil_write(REG_DOORBELL_HI, 32'h0);
      expect_reg(REG_QUEUE_STATUS, (i == 3) ? 32'h104 : i + 1);
    end
    expect_reg(REG_QUEUE_STATUS, 32'h104);
    expect_reg(REG_STATUS, 32'h420);
    axil_write(REG_IRQ_ENABLE, 32'h20);
    axil_write(REG_DOORBELL_HI, 32'h0);
    expect_reg(REG_QUEUE_STATUS, 32'h10104);
    expect_reg(REG_IRQ_STATUS, 32'h20);
    wait_cycles(2);
    if (irq !== 1'b1) fail("irq not raised by overflow");

    // W1C with strobes
    axil_write(REG_QUEUE_STATUS, 32'h0001_0000, 4'b0011);
    expect_reg(REG_QUEUE_STATUS, 32'h10104);
    axil_write(REG_QUEUE_STATUS, 32'h0001_0000);
    expect_reg(REG_QUEUE_STATUS, 32'h00104);
    axil_write(REG_IRQ_STATUS, 32'h20, 4'b1110);
    expect_reg(REG_IRQ_STATUS, 32'h20);
    axil_write(REG_IRQ_STATUS, 32'h1F);
    expect_reg(REG_IRQ_STATUS, 32'h20);
    axil_write(REG_IRQ_STATUS, 32'h20);
    expect_reg(REG_IRQ_STATUS, 32'h0);
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq stays after clear");

    // Pulses from the record unit
    @(negedge clk);
    stat.irq_record = 1'b1;
    stat.irq_dma_error = 1'b1;
    @(negedge clk);
    stat.irq_record = 1'b0;
    stat.irq_dma_error = 1'b0;
    expect_reg(REG_IRQ_STATUS, 32'h81);

    // Queue order: the unit pops in push order once enabled
    $display("[%0d] queue order", cycle);
    desc_hold = 1;
    start_unit();
    wait_cycles(20);
    if (desc_queue.size() == 0 || desc_queue[0].addr != 40'h1000) begin
      fail("first descriptor read is not the first doorbell");
    end
    expect_reg(REG_STATUS, 32'h300, 32'hF1F);
  endtask

  // First cycle after reset: a read and a doorbell write
  task automatic test_first_cycle();
    logic [31:0] value;
    $display("[%0d] access in the first cycle after reset", cycle);
    rst_n = 1'b0;
    wait_cycles(3);
    @(posedge clk);
    #2 rst_n = 1'b1;
    axil_req.ar_addr  = REG_ID;
    axil_req.ar_valid = 1'b1;
    axil_req.aw_addr  = REG_DOORBELL_HI;
    axil_req.aw_valid = 1'b1;
    axil_req.w_data   = 32'h0;
    axil_req.w_strb   = 4'hF;
    axil_req.w_valid  = 1'b1;
    @(negedge clk);
    if (!axil_rsp.ar_ready || !axil_rsp.aw_ready || !axil_rsp.w_ready) begin
      fail("not ready in the first cycle after reset");
    end
    @(negedge clk);
    axil_req.ar_valid = 1'b0;
    axil_req.aw_valid = 1'b0;
    axil_req.w_valid  = 1'b0;
    axil_req.r_ready  = 1'b1;
    axil_req.b_ready  = 1'b1;
    if (!axil_rsp.r_valid || axil_rsp.r_data != TCE_ID_VALUE) fail("first read");
    wait_cycles(2);
    axil_req.r_ready = 1'b0;
    axil_req.b_ready = 1'b0;
    expect_reg(REG_QUEUE_STATUS, 32'h1);
  endtask

  // Random jobs against the model
  int code_seen  [16];
  int reason_seen[ 8];

  task automatic test_valid(int num_jobs, int bad_pct, bit overlap = 0);
    int c;
    start_unit();
    for (int j = 0; j < num_jobs; j++) begin
      m_job_s job;
      bit     desc_error;
      // Keep at most one context busy prior a new job
      if (live_order.size() == 2) end_slot(live_order[0], $urandom_range(20));
      job = overlap ? random_overlap_job() : random_job(bad_pct);
      desc_error = !overlap && ($urandom_range(99) < 4);
      run_job(job, c, desc_error);
      if (j % 10 == 0) begin
        $display("[%0d] job %0d: slot %0d users %0d carrier %0d -> ctx %0d", cycle, j, job.slot,
                 job.num_users, job.carrier_prb, c);
      end
      if (c >= 0 && $urandom_range(9) == 0) flush_ctx(c, $urandom_range(30));
      else if (c >= 0 && $urandom_range(1)) end_slot(c, $urandom_range(30));
    end
    while (live_order.size() != 0) end_slot(live_order[0], 3);
    $display("[%0d] user codes seen %p, job reasons seen %p", cycle, code_seen, reason_seen);
    $display("[%0d] load latency minus bound: %0d to %0d cycles", cycle, latency_min, latency_max);
    expect_reg(REG_CNT_JOBS_REJ, jobs_rejected);
    expect_reg(REG_CNT_JOBS_DONE, jobs_done);
  endtask

  // One directed case: user 0 is a plain user, user 1 is set up to fail
  typedef struct {
    string  name;
    m_job_s job;
    int     user;
    int     code[NUM_DUT];
    int     reason;
  } rule_s;

  function automatic m_user_s plain_user(int prb_start, int prb_count);
    m_user_s x;
    x.prb_start = prb_start;
    x.prb_count = prb_count;
    x.sym_first = 0;
    x.sym_last = 13;
    x.layers = 1;
    x.comb = 1;
    x.comb_offset = 0;
    x.rx_mode = 0;
    x.est_policy = 1;
    x.cover_bits = 0;
    for (int p = 0; p < 4; p++) x.cshift[p] = 2 * p;
    x.pilot_addr  = 64'h2000_0000 + 64'h1_0000 * prb_start;
    x.report_addr = 64'h3000_0000;
    return x;
  endfunction

  function automatic m_job_s plain_job();
    m_job_s job;
    job.slot = (last_slot + 1) % 256;
    job.num_users = 2;
    job.carrier_prb = 100;
    job.causal = 0;
    job.pilot_mask = 14'b00_1000_0000_0100;
    job.job_id = 32'h77;
    job.deadline = 0;
    for (int u = 0; u < 16; u++) job.users[u] = plain_user(6 * u, 4);
    job.users[1] = plain_user(40, 10);
    return job;
  endfunction

  task automatic test_rules();
    rule_s rules[$];
    rule_s r;
    int    c;

    // User rules: expected codes written by hand for both builds
    r.name = "zero PRBs";
    r.job = plain_job();
    r.user = 1;
    r.job.users[1].prb_count = 0;
    r.code = '{M_ZERO_PRB, M_ZERO_PRB};
    r.reason = 0;
    rules.push_back(r);
    r.name = "range leaves the carrier";
    r.job = plain_job();
    r.job.users[1].prb_start = 95;
    r.job.users[1].prb_count = 6;
    r.code = '{M_PRB_RANGE, M_PRB_RANGE};
    rules.push_back(r);
    r.name = "range ends on the carrier edge";
    r.job = plain_job();
    r.job.users[1].prb_start = 94;
    r.job.users[1].prb_count = 6;
    r.code = '{M_NONE, M_NONE};
    rules.push_back(r);
    r.name = "zero layers";
    r.job = plain_job();
    r.job.users[1].layers = 0;
    r.code = '{M_LAYERS, M_LAYERS};
    rules.push_back(r);
    r.name = "five layers";
    r.job = plain_job();
    r.job.users[1].layers = 5;
    r.code = '{M_LAYERS, M_LAYERS};
    rules.push_back(r);
    r.name = "two layers";
    r.job = plain_job();
    r.job.users[1].layers = 2;
    r.code = '{M_LAYERS, M_NONE};
    rules.push_back(r);
    r.name = "reversed symbols";
    r.job = plain_job();
    r.job.users[1].sym_first = 9;
    r.job.users[1].sym_last = 3;
    r.code = '{M_SYM_RANGE, M_SYM_RANGE};
    rules.push_back(r);
    r.name = "no pilot in range";
    r.job = plain_job();
    r.job.users[1].sym_first = 3;
    r.job.users[1].sym_last = 9;
    r.code = '{M_NO_PILOT, M_NO_PILOT};
    rules.push_back(r);
    r.name = "comb offset at the factor";
    r.job = plain_job();
    r.job.users[1].comb_offset = 4;
    r.code = '{M_UNSUPPORTED, M_UNSUPPORTED};
    rules.push_back(r);
    r.name = "comb field 3";
    r.job = plain_job();
    r.job.users[1].comb = 3;
    r.code = '{M_UNSUPPORTED, M_UNSUPPORTED};
    rules.push_back(r);
    r.name = "IRC receiver";
    r.job = plain_job();
    r.job.users[1].rx_mode = 2;
    r.code = '{M_UNSUPPORTED, M_NONE};
    rules.push_back(r);
    r.name = "receiver 3";
    r.job = plain_job();
    r.job.users[1].rx_mode = 3;
    r.code = '{M_UNSUPPORTED, M_UNSUPPORTED};
    rules.push_back(r);
    r.name = "DFT estimator";
    r.job = plain_job();
    r.job.users[1].est_policy = 3;
    r.code = '{M_NONE, M_NONE};
    rules.push_back(r);
    r.name = "adaptive estimator";
    r.job = plain_job();
    r.job.users[1].est_policy = 0;
    r.code = '{M_NONE, M_NONE};
    rules.push_back(r);
    r.name = "estimator 6";
    r.job = plain_job();
    r.job.users[1].est_policy = 6;
    r.code = '{M_UNSUPPORTED, M_UNSUPPORTED};
    rules.push_back(r);
    r.name = "shift above 7";
    r.job = plain_job();
    r.job.users[1].layers = 2;
    r.job.users[1].cshift[1] = 10;
    r.code = '{M_LAYERS, M_UNSUPPORTED};
    rules.push_back(r);
    r.name = "own ports collide";
    r.job = plain_job();
    r.job.users[1].layers = 2;
    r.job.users[1].cshift[1] = 0;
    r.code = '{M_LAYERS, M_PORT_COLLIDE};
    rules.push_back(r);
    r.name = "own ports not orthogonal";
    r.job = plain_job();
    r.job.users[1].layers = 2;
    r.job.users[1].cshift[1] = 1;
    r.code = '{M_LAYERS, M_NOT_ORTHO};
    rules.push_back(r);
    r.name = "cover_bits makes shift 4";
    r.job = plain_job();
    r.job.users[1].layers = 2;
    r.job.users[1].cshift[1] = 0;
    r.job.users[1].cover_bits = 4'b0010;
    r.code = '{M_LAYERS, M_NONE};
    rules.push_back(r);
    r.name = "cover_bits equals shift 4";
    r.job = plain_job();
    r.job.users[1].layers = 2;
    r.job.users[1].cshift[0] = 4;
    r.job.users[1].cshift[1] = 0;
    r.job.users[1].cover_bits = 4'b0010;
    r.code = '{M_LAYERS, M_NOT_ORTHO};
    rules.push_back(r);

    // Pair rules against user 0 on PRBs 0 to 3
    r.name = "overlap, other symbols";
    r.job = plain_job();
    r.job.users[1] = plain_user(2, 4);
    r.job.users[1].sym_last = 12;
    r.code = '{M_SYM_RANGE, M_SYM_RANGE};
    rules.push_back(r);
    r.name = "same comb, other range";
    r.job = plain_job();
    r.job.users[1] = plain_user(2, 4);
    r.job.users[1].cshift[0] = 2;
    r.code = '{M_PORT_COLLIDE, M_PORT_COLLIDE};
    rules.push_back(r);
    r.name = "same comb, same code";
    r.job = plain_job();
    r.job.users[1] = plain_user(0, 4);
    r.code = '{M_PORT_COLLIDE, M_PORT_COLLIDE};
    rules.push_back(r);
    r.name = "same comb, odd shift";
    r.job = plain_job();
    r.job.users[1] = plain_user(0, 4);
    r.job.users[1].cshift[0] = 3;
    r.code = '{M_NOT_ORTHO, M_NOT_ORTHO};
    rules.push_back(r);
    r.name = "same comb, shift 8";
    r.job = plain_job();
    r.job.users[1] = plain_user(0, 4);
    r.job.users[1].cshift[0] = 8;
    r.code = '{M_UNSUPPORTED, M_UNSUPPORTED};
    rules.push_back(r);
    r.name = "same comb, orthogonal";
    r.job = plain_job();
    r.job.users[1] = plain_user(0, 4);
    r.job.users[1].cshift[0] = 6;
    r.code = '{M_LAYERS, M_NONE};
    rules.push_back(r);
    r.name = "other offset, overlap";
    r.job = plain_job();
    r.job.users[1] = plain_user(1, 6);
    r.job.users[1].comb_offset = 1;
    r.code = '{M_LAYERS, M_NONE};
    rules.push_back(r);
    r.name = "comb 2 beside comb 4, other range";
    r.job = plain_job();
    r.job.users[1] = plain_user(3, 5);
    r.job.users[1].comb = 0;
    r.job.users[1].comb_offset = 1;
    r.code = '{M_LAYERS, M_NONE};
    rules.push_back(r);
    r.name = "comb 8 meets comb 4, other range";
    r.job = plain_job();
    r.job.users[1] = plain_user(3, 5);
    r.job.users[1].comb = 2;
    r.job.users[1].comb_offset = 4;
    r.code = '{M_PORT_COLLIDE, M_PORT_COLLIDE};
    rules.push_back(r);
    r.name = "other offset, same range";
    r.job = plain_job();
    r.job.users[1] = plain_user(0, 4);
    r.job.users[1].comb_offset = 1;
    r.job.users[1].layers = 3;
    r.job.users[1].cshift[2] = 0;
    r.job.users[1].cover_bits = 4'b0100;
    r.code = '{M_LAYERS, M_NONE};
    rules.push_back(r);
    r.name = "comb 2 meets comb 4";
    r.job = plain_job();
    r.job.users[1] = plain_user(0, 4);
    r.job.users[1].comb = 0;
    r.job.users[1].cshift[0] = 2;
    r.code = '{M_PORT_COLLIDE, M_PORT_COLLIDE};
    rules.push_back(r);
    r.name = "comb 2 beside comb 4";
    r.job = plain_job();
    r.job.users[1] = plain_user(0, 4);
    r.job.users[1].comb = 0;
    r.job.users[1].comb_offset = 1;
    r.code = '{M_LAYERS, M_NONE};
    rules.push_back(r);

    // Layer load and the pilot store
    r.name = "five layers on a PRB";
    r.job = plain_job();
    r.job.num_users = 3;
    r.job.users[0] = plain_user(0, 8);
    r.job.users[0].layers = 4;
    r.job.users[1] = plain_user(0, 8);
    r.job.users[1].comb_offset = 1;
    r.job.users[2] = plain_user(20, 2);
    r.code = '{M_NONE, M_LAYERS};
    rules.push_back(r);
    r.name = "four layers on a PRB";
    r.job = plain_job();
    r.job.num_users = 2;
    r.job.users[0] = plain_user(0, 8);
    r.job.users[0].layers = 3;
    r.job.users[1] = plain_user(0, 8);
    r.job.users[1].comb_offset = 1;
    r.code = '{M_NONE, M_NONE};
    rules.push_back(r);
    r.name = "four users on a PRB";
    r.job = plain_job();
    r.job.num_users = 5;
    for (int u = 0; u < 4; u++) begin
      r.job.users[u] = plain_user(3, 5);
      r.job.users[u].comb = 0;
      r.job.users[u].comb_offset = u / 2;
      r.job.users[u].cshift[0] = 4 * (u % 2);
    end
    r.job.users[4] = r.job.users[0];
    r.job.users[4].cshift[0] = 2;
    r.user = 3;
    r.code = '{M_LAYERS, M_NONE};
    rules.push_back(r);
    r.name = "fifth user on a PRB";
    r.user = 4;
    r.code = '{M_LAYERS, M_LAYERS};
    rules.push_back(r);
    r.name = "four layers at most on each PRB";
    r.job = plain_job();
    r.job.num_users = 3;
    r.job.users[0] = plain_user(0, 5);
    r.job.users[0].layers = 2;
    r.job.users[1] = plain_user(5, 5);
    r.job.users[1].layers = 2;
    r.job.users[2] = plain_user(3, 4);
    r.job.users[2].comb_offset = 1;
    r.job.users[2].layers = 2;
    r.user = 2;
    r.code = '{M_LAYERS, M_NONE};
    rules.push_back(r);
    r.name = "five layers inside the range";
    r.job.users[2].layers = 3;
    r.code = '{M_LAYERS, M_LAYERS};
    rules.push_back(r);
    r.name = "five layers on the last PRB only";
    r.job = plain_job();
    r.job.num_users = 3;
    r.job.users[0] = plain_user(0, 10);
    r.job.users[0].comb_offset = 1;
    r.job.users[0].layers = 3;
    r.job.users[1] = plain_user(9, 4);
    r.job.users[1].comb_offset = 2;
    r.job.users[2] = plain_user(4, 6);
    r.job.users[2].comb_offset = 3;
    r.user = 2;
    r.code = '{M_LAYERS, M_LAYERS};
    rules.push_back(r);
    r.name = "full load of one three-layer user and odd tiles";
    r.job = plain_job();
    r.job.carrier_prb = 273;
    r.job.num_users = 16;
    r.job.users[0] = plain_user(0, 273);
    r.job.users[0].comb = 0;
    r.job.users[0].layers = 3;
    for (int u = 1; u < 16; u++) begin
      int first;
      int stop;
      first = u == 1 ? 0 : 18 * (u - 1) + 1;
      stop = u == 15 ? 273 : 18 * u + 1;
      r.job.users[u] = plain_user(first, stop - first);
      r.job.users[u].comb = 0;
      r.job.users[u].comb_offset = 1;
    end
    r.user = 15;
    r.code = '{M_NONE, M_NONE};
    rules.push_back(r);
    r.name = "tile on the three-layer user's comb group";
    r.job.users[7].comb_offset = 0;
    r.job.users[7].cshift[0] = 6;
    r.user = 7;
    r.code = '{M_NONE, M_PORT_COLLIDE};
    rules.push_back(r);
    // Multi-port groups need a block of four pilots
    r.name = "two ports on three pilots";
    r.job = plain_job();
    r.job.users[1].comb = 2;
    r.job.users[1].prb_count = 2;
    r.job.users[1].layers = 2;
    r.user = 1;
    r.code = '{M_LAYERS, M_UNSUPPORTED};
    rules.push_back(r);
    r.name = "two ports on four pilots";
    r.job.users[1].prb_count = 3;
    r.job.users[1].comb_offset = 4;
    r.code = '{M_LAYERS, M_NONE};
    rules.push_back(r);
    r.name = "second port of a group on three pilots";
    r.job = plain_job();
    r.job.users[0] = plain_user(40, 2);
    r.job.users[0].comb = 2;
    r.job.users[1] = plain_user(40, 2);
    r.job.users[1].comb = 2;
    r.job.users[1].cshift[0] = 4;
    r.user = 1;
    r.code = '{M_LAYERS, M_UNSUPPORTED};
    rules.push_back(r);
    r.name = "second port of a group on four pilots";
    r.job.users[0].prb_count = 3;
    r.job.users[0].comb_offset = 4;
    r.job.users[1].prb_count = 3;
    r.job.users[1].comb_offset = 4;
    r.code = '{M_LAYERS, M_NONE};
    rules.push_back(r);

    r.name = "pilot store full";
    r.job = plain_job();
    r.job.carrier_prb = 273;
    r.job.num_users = 5;
    for (int u = 0; u < 5; u++) begin
      r.job.users[u] = plain_user(0, 273);
      r.job.users[u].comb = 0;
      r.job.users[u].cover_bits = u[1] ? 4'hF : 4'h0;
      r.job.users[u].cshift[0] = 2 * (u % 2);
      r.job.users[u].comb_offset = u / 2;
    end
    r.user = 2;
    r.code = '{M_LAYERS, M_PILOT_COUNT};
    rules.push_back(r);

    // The pilot store filled to exactly PILOT_STORE_WORDS, four layers on every PRB
    r.name = "pilot store exactly full";
    r.job = plain_job();
    r.job.carrier_prb = 273;
    r.job.num_users = 4;
    r.job.users[0] = plain_user(0, 273);
    r.job.users[0].comb = 0;
    r.job.users[1] = r.job.users[0];
    r.job.users[1].cshift[0] = 2;
    r.job.users[2] = plain_user(0, 273);
    r.job.users[2].comb = 2;
    r.job.users[2].comb_offset = 1;
    r.job.users[3] = plain_user(0, 273);
    r.job.users[3].comb = 2;
    r.job.users[3].comb_offset = 3;
    r.user = 3;
    r.code = '{M_LAYERS, M_NONE};
    rules.push_back(r);
    r.name = "pilot store over";
    r.job.users[2].comb = 1;
    r.user = 3;
    r.code = '{M_LAYERS, M_PILOT_COUNT};
    rules.push_back(r);

    // Whole-job rules
    r.user = -1;
    r.code = '{M_NONE, M_NONE};
    r.name = "no users";
    r.job = plain_job();
    r.job.num_users = 0;
    r.reason = 1;
    rules.push_back(r);
    r.name = "17 users";
    r.job = plain_job();
    r.job.num_users = 17;
    r.reason = 1;
    rules.push_back(r);
    r.name = "no carrier";
    r.job = plain_job();
    r.job.carrier_prb = 0;
    r.reason = 2;
    rules.push_back(r);
    r.name = "274 PRBs";
    r.job = plain_job();
    r.job.carrier_prb = 274;
    r.reason = 2;
    rules.push_back(r);
    r.name = "no pilots";
    r.job = plain_job();
    r.job.pilot_mask = 0;
    r.reason = 3;
    rules.push_back(r);
    r.name = "five pilots";
    r.job = plain_job();
    r.job.pilot_mask = 14'h1F;
    r.reason = 3;
    rules.push_back(r);
    r.name = "slot repeated";
    r.job = plain_job();
    r.job.slot = last_slot;
    r.reason = 4;
    rules.push_back(r);

    start_unit();
    foreach (rules[i]) begin
      m_result_s res;
      bit        ok;
      // Slots follow the last accepted job
      if (rules[i].reason != 4) rules[i].job.slot = (last_slot + 1) % 256;
      else rules[i].job.slot = prev_slot;
      res = m_validate(rules[i].job, prev_valid, prev_slot, builds[sel]);
      ok  = (res.reason == rules[i].reason);
      if (rules[i].user >= 0) ok = ok && (res.code[rules[i].user] == rules[i].code[sel]);
      if (!ok) fail($sformatf("model disagrees with the rule table on '%s'", rules[i].name));
      $display("[%0d] rule '%s'", cycle, rules[i].name);
      run_job(rules[i].job, c);
      if (c >= 0 && rules[i].user >= 0
          && int'(ctx_cfg[c].users[rules[i].user].reject) != rules[i].code[sel]) begin
        fail($sformatf(
             "rule '%s' gave code %0d", rules[i].name, ctx_cfg[c].users[rules[i].user].reject));
      end
      if (c >= 0) end_slot(c, 2);
    end

    // Slot order wraps modulo 256, and a slot 128 ahead is behind
    begin
      m_job_s job;
      job = plain_job();
      job.slot = (prev_slot + 127) % 256;
      run_job(job, c);
      if (c < 0) fail("slot 127 ahead rejected");
      else end_slot(c, 0);
      job.slot = (prev_slot + 128) % 256;
      run_job(job, c);
      if (c >= 0) fail("slot 128 ahead accepted");
    end

    // Ring need and the descriptor's causal bit decide causal
    begin
      logic [13:0] masks[3] = '{
          14'b10_0000_0000_0001,
          14'b00_0100_0010_0100,
          14'b00_1000_0000_0100
      };
      bit causal[3] = '{1'b0, 1'b0, 1'b1};
      m_job_s job;
      m_result_s res;
      for (int i = 0; i < 3; i++) begin
        job = plain_job();
        job.slot = (prev_slot + 1) % 256;
        job.pilot_mask = masks[i];
        job.causal = causal[i];
        res = m_validate(job, prev_valid, prev_slot, builds[sel]);
        $display("[%0d] causal check: pilot mask %b, causal bit %0d, expected causal %0d", cycle,
                 masks[i], causal[i], res.causal);
        run_job(job, c);
        if (c < 0) begin
          fail($sformatf("causal check job with pilot mask %b rejected", masks[i]));
        end else begin
          if (ctx_cfg[c].causal != res.causal) begin
            fail($sformatf(
                 "pilot mask %b, causal bit %0d: causal %0d, expected %0d",
                 masks[i],
                 causal[i],
                 ctx_cfg[c].causal,
                 res.causal
                 ));
          end
          end_slot(c, 0);
        end
      end
    end
  endtask

  // Software and unit aborts, and an abort racing the release
  task automatic test_abort();
    m_job_s job;
    int     c;
    int     rec_start;
    start_unit();
    job = plain_job();
    job.num_users = 8;
    run_job(job, c);
    if (c < 0) return;

    $display("[%0d] software user abort", cycle);
    rec_start = rec_log.size();
    axil_write(REG_ABORT, {16'b0000_0000_0100_0101, 7'd0, 1'b0, job.slot[7:0]});
    wait_cycles(30);
    if (user_abort[c] != 16'h0045) fail($sformatf("user_abort 0x%04x", user_abort[c]));
    if (rec_log.size() - rec_start != 3) fail("three user abort records expected");
    for (int i = rec_start; i < rec_log.size(); i++) begin
      if (rec_log[i].code != REC_SW_ABORT_USER || rec_log[i].slot != job.slot[7:0]) begin
        fail("user abort record");
      end
    end
    if (rec_log.size() >= rec_start + 3 && (rec_log[rec_start].user != 0
        || rec_log[rec_start+1].user != 2 || rec_log[rec_start+2].user != 6)) begin
      fail("user abort records out of order");
    end

    // Again, plus users that are not valid
    rec_start = rec_log.size();
    axil_write(REG_ABORT, {16'b1000_0000_0100_0111, 7'd0, 1'b0, job.slot[7:0]});
    wait_cycles(30);
    if (user_abort[c] != 16'h0047) fail($sformatf("user_abort 0x%04x", user_abort[c]));
    if (rec_log.size() - rec_start != 1 || rec_log[$].user != 1) fail("one new abort record");

    // No context with that slot
    rec_start = rec_log.size();
    axil_write(REG_ABORT, {16'hFFFF, 7'd0, 1'b1, job.slot[7:0] + 8'd9});
    wait_cycles(30);
    if (rec_log.size() != rec_start || flush_count[c] != 0) fail("abort of another slot acted");

    // Unit aborts
    $display("[%0d] unit aborts", cycle);
    @(negedge clk);
    abort_ingress_valid = 1'b1;
    abort_ingress.ctx   = ctx_t'(c);
    abort_ingress.users = 16'h0100;
    abort_ls_valid      = 1'b1;
    abort_ls.ctx        = ctx_t'(c);
    abort_ls.users      = 16'h0008;
    @(negedge clk);
    abort_ingress_valid = 1'b0;
    abort_ls_valid      = 1'b1;
    abort_ls.ctx        = ctx_t'(!c);
    abort_ls.users      = 16'hFFFF;
    @(negedge clk);
    abort_ls_valid = 1'b0;
    @(negedge clk);
    if (user_abort[c] != 16'h014F) fail($sformatf("user_abort 0x%04x", user_abort[c]));
    if (user_abort[!c] != 0) fail("abort of an invalid context");

    // Whole-slot abort flushes once
    $display("[%0d] software slot abort", cycle);
    rec_start = rec_log.size();
    unit_busy[BUSY_EQ][c] = 1'b1;
    axil_write(REG_ABORT, {16'h0, 7'd0, 1'b1, job.slot[7:0]});
    axil_write(REG_ABORT, {16'h0, 7'd0, 1'b1, job.slot[7:0]});
    wait_cycles(20);
    if (flush_count[c] != 1) fail($sformatf("%0d flush pulses", flush_count[c]));
    if (ctx_cfg[c].loaded) fail("flushed context still loaded");
    if (!ctx_cfg[c].valid) fail("flushed context released while busy");
    if (rec_log.size() - rec_start != 1 || rec_log[$].code != REC_SW_ABORT_SLOT
        || !rec_log[$].all_users)
      fail("slot abort record");
    unit_busy[BUSY_EQ][c] = 1'b0;
    wait_cycles(4);
    if (ctx_cfg[c].valid) fail("flushed context not released");
    live[c] = 0;
    live_order.delete();

    // Abort racing the release: busy falls as the abort write lands
    for (int whole = 0; whole < 2; whole++) begin
      int rec_before;
      int flush_before;
      $display("[%0d] abort racing release, whole %0d", cycle, whole);
      job = plain_job();
      run_job(job, c);
      if (c < 0) return;
      @(negedge clk);
      unit_busy[BUSY_STATS][c] = 1'b1;
      sym_event_valid          = 1'b1;
      sym_event                = '0;
      sym_event.ctx            = ctx_t'(c);
      sym_event.has_job        = 1'b1;
      sym_event.slot           = job.slot[7:0];
      sym_event.slot_end       = 1'b1;
      @(negedge clk);
      sym_event_valid = 1'b0;
      wait_cycles(5);
      rec_before   = rec_log.size();
      flush_before = flush_count[c];
      @(negedge clk);
      axil_req.aw_addr = REG_ABORT;
      axil_req.aw_valid = 1'b1;
      axil_req.w_data = {16'h0003, 7'd0, whole[0], job.slot[7:0]};
      axil_req.w_strb = 4'hF;
      axil_req.w_valid = 1'b1;
      unit_busy[BUSY_STATS][c] = 1'b0;
      @(negedge clk);
      axil_req.aw_valid = 1'b0;
      axil_req.w_valid  = 1'b0;
      axil_req.b_ready  = 1'b1;
      @(negedge clk);
      if (ctx_cfg[c].valid) fail("context not released in the race");
      @(negedge clk);
      axil_req.b_ready = 1'b0;
      wait_cycles(20);
      if (rec_log.size() != rec_before) fail("abort record after the release won");
      if (flush_count[c] != flush_before) fail("flush after the release won");
      if (user_abort[c] != 0) fail("abort bits after the release won");
    end

    // Pilot fetch error aborts the user, and the job still loads
    $display("[%0d] pilot fetch error", cycle);
    pilot_error_users = 16'h0002;
    job = plain_job();
    run_job(job, c);
    pilot_error_users = 0;
    if (c >= 0) begin
      if (!user_abort[c][1]) fail("pilot error did not abort the user");
      end_slot(c, 0);
    end
  endtask

  // Push a job whose slot has passed, which must be released at once with a
  // late record and no pilot fetch
  task automatic late_job(m_job_s job, bit end_first);
    int     rec_before;
    int     pilot_before;
    int     c;
    longint t0;
    bit     rose;
    if (end_first) begin
      @(negedge clk);
      sym_event_valid    = 1'b1;
      sym_event          = '0;
      sym_event.has_job  = 1'b0;
      sym_event.slot     = job.slot[7:0];
      sym_event.sym      = 4'd13;
      sym_event.slot_end = 1'b1;
      @(negedge clk);
      sym_event_valid = 1'b0;
    end
    rec_before = rec_log.size();
    pilot_before = pilot_log.size();
    c = !ctx_cfg[0].valid ? 0 : 1;
    ring_doorbell(job, 0, 1);
    t0   = cycle;
    rose = 0;
    while (cycle - t0 < 2000) begin
      @(negedge clk);
      if (ctx_cfg[c].valid) rose = 1;
      if (rose && !ctx_cfg[c].valid) break;
    end
    if (rose) epoch_seen[c]++;
    if (!rose) fail("late job never loaded");
    else if (ctx_cfg[c].valid) fail("late job not released");
    wait_cycles(20);
    if (pilot_log.size() != pilot_before) fail("late job fetched pilots");
    if (rec_log.size() != rec_before + 1 || rec_log[$].code != REC_JOB_LATE
        || rec_log[$].slot != job.slot[7:0] || !rec_log[$].all_users)
      fail("late job record");
    prev_valid = 1;
    prev_slot  = job.slot;
    last_slot  = job.slot;
  endtask

  // Watchdog flushes
  task automatic test_flush();
    m_job_s job;
    int     c0;
    int     c1;
    start_unit();
    job = plain_job();
    run_job(job, c0);
    job = plain_job();
    run_job(job, c1);
    if (c0 < 0 || c1 < 0) return;

    $display("[%0d] flush_oldest with two loaded contexts", cycle);
    unit_busy[BUSY_LS][c0] = 1'b1;
    @(negedge clk);
    flush_oldest = 1'b1;
    @(negedge clk);
    flush_oldest = 1'b0;
    wait_cycles(3);
    if (flush_count[c0] != 1 || flush_count[c1] != 0) fail("flush_oldest hit the wrong context");
    @(negedge clk);
    flush_oldest = 1'b1;
    @(negedge clk);
    flush_oldest = 1'b0;
    wait_cycles(3);
    if (flush_count[c1] != 1) fail("second flush_oldest missed the loaded context");
    unit_busy[BUSY_LS][c0] = 1'b0;
    wait_cycles(5);
    if (ctx_cfg[c0].valid || ctx_cfg[c1].valid) fail("flushed contexts not released");

    $display("[%0d] flush request of a free context", cycle);
    job = plain_job();
    run_job(job, c0);
    if (c0 < 0) return;
    begin
      int prior;
      prior = flush_count[!c0];
      @(negedge clk);
      flush_req_valid = 1'b1;
      flush_req_ctx   = ctx_t'(!c0);
      @(negedge clk);
      flush_req_valid = 1'b0;
      wait_cycles(3);
      if (flush_count[!c0] != prior) fail("flush of a free context pulsed");
    end

    $display("[%0d] missed slot", cycle);
    begin
      int rec_before;
      rec_before = rec_log.size();
      @(negedge clk);
      sym_event_valid    = 1'b1;
      sym_event          = '0;
      sym_event.has_job  = 1'b0;
      sym_event.slot     = job.slot[7:0];
      sym_event.slot_end = 1'b1;
      @(negedge clk);
      sym_event_valid = 1'b0;
      wait_cycles(20);
      if (ctx_cfg[c0].valid) fail("missed context not released");
      if (rec_log.size() != rec_before + 1 || rec_log[$].code != REC_JOB_LATE
          || rec_log[$].slot != job.slot[7:0])
        fail("late record");
    end

    $display("[%0d] job for a slot that has passed", cycle);
    job = plain_job();
    tick_to((job.slot + 5) % 256);
    late_job(job, 0);

    $display("[%0d] job for the timer's slot after its end event", cycle);
    job = plain_job();
    tick_to(job.slot);
    late_job(job, 1);

    $display("[%0d] flush_oldest with one loaded context", cycle);
    job = plain_job();
    run_job(job, c0);
    if (c0 < 0) return;
    begin
      int prior;
      prior = flush_count[c0];
      @(negedge clk);
      flush_oldest = 1'b1;
      @(negedge clk);
      flush_oldest = 1'b0;
      wait_cycles(5);
      if (flush_count[c0] != prior + 1) fail("flush_oldest missed the only loaded context");
      if (ctx_cfg[c0].valid) fail("flushed context not released");
    end
  endtask

  // Soft reset in the middle of a descriptor fetch
  task automatic test_srst();
    m_job_s        job;
    int            c;
    logic   [31:0] value;
    start_unit();
    job = plain_job();
    run_job(job, c);
    $display("[%0d] soft reset during a descriptor fetch", cycle);
    desc_hold = 1;
    job = plain_job();
    ring_doorbell(job);
    axil_write(REG_DOORBELL_HI, 0);
    wait_cycles(20);
    axil_write(REG_IRQ_ENABLE, 32'h40);
    axil_write(REG_CTRL, 32'h3);
    expect_reg(REG_CTRL, 32'h3);
    expect_reg(REG_STATUS, 32'h10, 32'h10);
    if (!dma_quiesce) fail("dma_quiesce low during soft reset");
    wait_cycles(30);
    desc_hold = 0;
    for (int i = 0; i < 2000; i++) begin
      axil_read(REG_CTRL, value);
      if (!value[1]) break;
    end
    expect_reg(REG_CTRL, 32'h1);
    expect_reg(REG_IRQ_STATUS, 32'h40, 32'h40);
    expect_reg(REG_QUEUE_STATUS, 0, 32'h7);
    if (flush_count[0] == 0 || flush_count[1] == 0) fail("soft reset did not flush both");
    if (ctx_cfg[0].valid || ctx_cfg[1].valid) fail("context valid after soft reset");
    if (dma_quiesce) fail("dma_quiesce stays high");
    if (!irq) fail("irq for soft reset done");
    live_order.delete();
    live[0] = 0;
    live[1] = 0;

    // The slot order is forgotten, and jobs run again
    $display("[%0d] job after soft reset", cycle);
    prev_valid = 0;
    job = plain_job();
    job.slot = 5;
    last_slot = 4;
    run_job(job, c);
    if (c < 0) fail("job after soft reset not loaded");
    else end_slot(c, 0);
  endtask

  // Hard reset in mid-traffic, then a transfer in the first cycle
  task automatic test_reset();
    m_job_s job;
    int     c;
    start_unit();
    job = plain_job();
    job.num_users = 8;
    run_job(job, c);
    $display("[%0d] reset in mid-traffic", cycle);
    job = plain_job();
    ring_doorbell(job);
    wait_cycles(15);
    #3 rst_n = 1'b0;
    wait_cycles(2);
    clear_inputs();
    if (ctx_cfg[0].valid || ctx_cfg[1].valid || desc_req_valid || pilot_req_valid || rec_valid)
      fail("outputs active in reset");
    if (axil_rsp.aw_ready || axil_rsp.ar_ready || axil_rsp.w_ready) fail("ready in reset");
    rec_log.delete();
    pilot_log.delete();
    for (int i = 0; i < NUM_CTX; i++) begin
      epoch_seen[i] = 0;
      live[i] = 0;
      flush_count[i] = 0;
    end
    live_order.delete();
    prev_valid = 0;
    wait_cycles(3);
    test_first_cycle();
    expect_reg(REG_CTRL, 0);
    expect_reg(REG_CNT_JOBS_DONE, 0);
    axil_write(REG_DOORBELL_LO, 0);
    desc_hold = 0;
    // Drop the queued doorbell of address zero by a soft reset
    axil_write(REG_CTRL, 32'h2);
    wait_cycles(100);
    expect_reg(REG_CTRL, 0);
    start_unit();
    job = plain_job();
    job.num_users = 4;
    run_job(job, c);
    if (c < 0) fail("job after reset not loaded");
    else end_slot(c, 5);
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    cycle = 0;
    errors = 0;
    sel = 0;
    if (!$value$plusargs("test=%s", test)) test = "valid";
    if (!$value$plusargs("dut=%d", sel)) sel = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    setup_builds();
    prev_valid = 0;
    prev_slot = 0;
    last_slot = 0;
    jobs_done = 0;
    jobs_rejected = 0;
    for (int i = 0; i < NUM_CTX; i++) begin
      epoch_seen[i] = 0;
      live[i] = 0;
      flush_count[i] = 0;
    end
    $display("[0] test %s on unit %0d, seed %0d", test, sel, seed);
    do_reset(5);

    case (test)
      "regs": begin
        test_regs();
        do_reset(3);
        test_first_cycle();
      end
      "valid": test_valid(300, 0);
      "random": test_valid(400, 12);
      "rules": test_rules();
      "overlap": test_valid(200, 0, 1);
      "abort": test_abort();
      "flush": test_flush();
      "srst": test_srst();
      "reset": test_reset();
      "queue": test_queue();
      default: fail($sformatf("unknown test %s", test));
    endcase

    wait_cycles(20);
    if (errors == 0) $display("PASS job_%s", test);
    else $display("FAIL job_%s", test);
    $finish;
  end

endmodule
