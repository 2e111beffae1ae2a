// Sample ring unit testbench

// The model keeps addresses in int variables and indexes its arrays with them
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
module tb_ring_core
  import tce_pkg::*;
#(
    parameter tce_cfg_t    CFG   = TCE_CFG,
    parameter int unsigned INDEX = 0
);

  localparam int NUM_ANT = CFG.num_antennas;
  localparam int NUM_GROUPS = (NUM_ANT + GROUP_ANT - 1) / GROUP_ANT;
  localparam int LANES_USED = (NUM_ANT < GROUP_ANT) ? NUM_ANT : GROUP_ANT;
  localparam int RING = CFG.ring_symbols;
  localparam int SC_MAX = SC_PER_PRB * CFG.max_prb;
  localparam int WORDS = RING * SC_MAX;
  localparam int MIN_BANKS = (WORDS + 2047) / 2048;
  localparam int NUM_BANKS = (MIN_BANKS < 2) ? 2 : (1 << $clog2(MIN_BANKS));
  localparam int RECENT_MAX = 512;
  localparam int MIRROR_SLOTS = 3;

  typedef struct {
    int                           rslot;
    int                           sc;
    logic [31:0] sample[NUM_ANT];
    bit                           known[NUM_ANT];
    int                           error[NUM_ANT];
    bit                           counted;
  } expect_t;

  typedef enum int {
    PHASE_RANDOM,
    PHASE_COLLIDE,
    PHASE_HAZARD,
    PHASE_IDLE,
    PHASE_MANUAL
  } phase_e;

  logic                        clk;
  logic                        rst_n;
  tce_ctrl_t                   ctrl;
  logic                        wr_valid;
  ring_wr_t                    wr;
  logic                        meas_valid;
  meas_beat_t                  meas_beat;
  logic         [MAX_RING-1:0] rslot_release;
  logic         [ NUM_CTX-1:0] ctx_flush;
  logic                        mirror_miss_inc;
  logic                        est_req_valid;
  logic                        est_req_ready;
  ring_rd_req_t                est_req;
  logic                        est_req_silent;
  logic                        est_rsp_valid;
  logic                        est_rsp_ready;
  ring_rd_rsp_t                est_rsp;
  logic                        eq_req_valid;
  logic                        eq_req_ready;
  ring_rd_req_t                eq_req;
  logic                        eq_rsp_valid;
  logic                        eq_rsp_ready;
  ring_rd_rsp_t                eq_rsp;
  logic         [         3:0] ecc_corr_inc;
  logic         [         3:0] ecc_uncorr_inc;

  tce_ring #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl           (ctrl),
      .wr_valid       (wr_valid),
      .wr             (wr),
      .meas_valid     (meas_valid),
      .meas_beat      (meas_beat),
      .rslot_release  (rslot_release),
      .ctx_flush      (ctx_flush),
      .est_req_valid  (est_req_valid),
      .est_req_ready  (est_req_ready),
      .est_req        (est_req),
      .est_req_silent (est_req_silent),
      .est_rsp_valid  (est_rsp_valid),
      .est_rsp_ready  (est_rsp_ready),
      .est_rsp        (est_rsp),
      .eq_req_valid   (eq_req_valid),
      .eq_req_ready   (eq_req_ready),
      .eq_req         (eq_req),
      .eq_rsp_valid   (eq_rsp_valid),
      .eq_rsp_ready   (eq_rsp_ready),
      .eq_rsp         (eq_rsp),
      .ecc_corr_inc   (ecc_corr_inc),
      .ecc_uncorr_inc (ecc_uncorr_inc),
      .mirror_miss_inc(mirror_miss_inc)
  );

  // Model state
  logic    [31:0] model_sample   [        RING] [SC_MAX][NUM_ANT];
  bit             model_known    [        RING] [SC_MAX][NUM_ANT];
  int             model_error    [        RING] [SC_MAX][NUM_ANT];
  logic    [31:0] mirror_sample  [MIRROR_SLOTS] [SC_MAX][NUM_ANT];
  bit             mirror_known   [MIRROR_SLOTS] [SC_MAX][NUM_ANT];
  int             mirror_error   [MIRROR_SLOTS] [SC_MAX][NUM_ANT];
  bit             mirror_busy    [MIRROR_SLOTS];
  int             mirror_rslot   [MIRROR_SLOTS];
  int             mirror_ctx     [MIRROR_SLOTS];
  int             miss_expected;
  int             miss_counted;
  int             mirror_taken;
  int             recent_rslot   [           $];
  int             recent_sc      [           $];
  expect_t        est_expect     [           $];
  expect_t        eq_expect      [           $];
  bit             inject_armed;
  bit             arm_prev;
  int             errors;
  int             est_done;
  int             eq_done;
  int             corr_seen;
  int             uncorr_seen;
  int             corr_counted;
  int             uncorr_counted;
  int             writes;
  phase_e         phase;
  int             wr_rate;
  int             rd_rate;
  int             bp_rate;
  int             collide_bank;
  int             hazard_rslot;
  int             hazard_sc;
  bit             hazard_pending;
  int             cycle;
  bit             est_taken;
  bit             eq_taken;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic int bank_of(int rslot, int sc);
    return (rslot * SC_MAX + sc) % NUM_BANKS;
  endfunction

  function automatic bit re_known(int rslot, int sc);
    for (int ant = 0; ant < NUM_ANT; ant++) begin
      if (!model_known[rslot][sc][ant]) return 0;
    end
    return 1;
  endfunction

  function automatic int mirror_of(int rslot);
    for (int slot = 0; slot < MIRROR_SLOTS; slot++) begin
      if (mirror_busy[slot] && mirror_rslot[slot] == rslot) return slot;
    end
    return -1;
  endfunction

  // The est port takes an uncorrectable word from a good mirror word, and
  // flags an error of the mirror word alone as corrected
  function automatic expect_t snapshot(ring_rd_req_t req, bit use_mirror, bit counted);
    expect_t item;
    int slot;
    item.rslot = int'(req.rslot);
    item.sc = int'(req.sc);
    item.counted = counted;
    slot = use_mirror ? mirror_of(item.rslot) : -1;
    for (int ant = 0; ant < NUM_ANT; ant++) begin
      bit mirror_read;
      item.sample[ant] = model_sample[item.rslot][item.sc][ant];
      item.known[ant] = model_known[item.rslot][item.sc][ant];
      item.error[ant] = model_error[item.rslot][item.sc][ant];
      mirror_read = slot >= 0 && mirror_known[slot][item.sc][ant];
      if (item.error[ant] == 2 && mirror_read && mirror_error[slot][item.sc][ant] < 2) begin
        item.sample[ant] = mirror_sample[slot][item.sc][ant];
        item.error[ant]  = 1;
        mirror_taken++;
      end else if (item.error[ant] == 0 && mirror_read && mirror_error[slot][item.sc][ant] > 0) begin
        item.error[ant] = 1;
      end
    end
    return item;
  endfunction

  // Mirror slot table, updated from the state before the edge
  task automatic update_mirror(int main_inject, int mirror_inject);
    bit set_slot  [MIRROR_SLOTS];
    bit clear_slot[MIRROR_SLOTS];
    int hit;
    int slot;
    bit start;
    hit   = wr_valid ? mirror_of(int'(wr.rslot)) : -1;
    start = wr_valid && meas_valid && wr.first;
    slot  = -1;
    foreach (set_slot[index]) begin
      set_slot[index]   = 0;
      clear_slot[index] = 0;
    end
    if (wr_valid && meas_valid) begin
      if (hit >= 0) begin
        slot = hit;
        if (start) set_slot[hit] = 1;
      end else if (start) begin
        for (int index = 0; index < MIRROR_SLOTS && slot < 0; index++) begin
          if (!mirror_busy[index]) slot = index;
        end
        if (slot >= 0) set_slot[slot] = 1;
        else miss_expected++;
      end
    end
    for (int index = 0; index < MIRROR_SLOTS; index++) begin
      if (!mirror_busy[index]) continue;
      if (rslot_release[mirror_rslot[index]] || ctx_flush[mirror_ctx[index]]) clear_slot[index] = 1;
      if (wr_valid && !meas_valid && hit == index) clear_slot[index] = 1;
    end
    for (int index = 0; index < MIRROR_SLOTS; index++) begin
      if (set_slot[index]) begin
        mirror_busy[index]  = 1;
        mirror_rslot[index] = int'(wr.rslot);
        mirror_ctx[index]   = int'(meas_beat.ctx);
      end else if (clear_slot[index]) begin
        mirror_busy[index] = 0;
      end
    end
    if (slot >= 0) begin
      for (int lane = 0; lane < LANES_USED; lane++) begin
        int ant;
        ant = int'(wr.group) * GROUP_ANT + lane;
        mirror_sample[slot][wr.sc][ant] = wr.sample[lane];
        mirror_known[slot][wr.sc][ant] = 1;
        mirror_error[slot][wr.sc][ant] = (lane == 0) ? mirror_inject : 0;
      end
    end
  endtask

  task automatic check_rsp(string port, expect_t item, ring_rd_rsp_t rsp);
    for (int ant = 0; ant < NUM_ANT; ant++) begin
      if (rsp.corrected[ant] && item.counted) corr_seen++;
      if (rsp.uncorrectable[ant] && item.counted) uncorr_seen++;
      if (!item.known[ant]) continue;
      if (rsp.corrected[ant] != (item.error[ant] == 1) ||
          rsp.uncorrectable[ant] != (item.error[ant] == 2)) begin
        errors++;
        $display("ERROR %s flags rslot %0d sc %0d ant %0d corr %0b uncorr %0b expected error %0d",
                 port, item.rslot, item.sc, ant, rsp.corrected[ant], rsp.uncorrectable[ant],
                 item.error[ant]);
      end
      // A write that overtakes a waiting read of its address may be seen
      if (item.error[ant] != 2 && rsp.sample[ant] !== item.sample[ant] &&
          rsp.sample[ant] !== model_sample[item.rslot][item.sc][ant]) begin
        errors++;
        $display("ERROR %s data rslot %0d sc %0d ant %0d got %08h expected %08h", port, item.rslot,
                 item.sc, ant, rsp.sample[ant], item.sample[ant]);
      end
    end
  endtask

  // Monitor and model at each rising edge
  always @(posedge clk) begin
    cycle++;
    est_taken = est_req_valid && est_req_ready;
    eq_taken  = eq_req_valid && eq_req_ready;
    if (!rst_n) begin
      est_expect.delete();
      eq_expect.delete();
      inject_armed = 0;
      arm_prev = 0;
      foreach (mirror_busy[slot]) mirror_busy[slot] = 0;
    end else begin
      // Apply the write of this cycle
      int main_inject;
      int mirror_inject;
      main_inject   = 0;
      mirror_inject = 0;
      if (wr_valid) begin
        if (inject_armed && wr.sc == ctrl.ecc_inject_sc) begin
          int inject;
          inject = (ctrl.ecc_inject_mode == 2'd3) ? 0 : int'(ctrl.ecc_inject_mode);
          if (ctrl.ecc_inject_copy != 2'd1) main_inject = inject;
          if (ctrl.ecc_inject_copy != 2'd0) mirror_inject = inject;
          inject_armed = 0;
        end
        for (int lane = 0; lane < LANES_USED; lane++) begin
          int ant;
          ant = int'(wr.group) * GROUP_ANT + lane;
          model_sample[wr.rslot][wr.sc][ant] = wr.sample[lane];
          model_known[wr.rslot][wr.sc][ant] = 1;
          model_error[wr.rslot][wr.sc][ant] = (lane == 0) ? main_inject : 0;
        end
        writes++;
      end
      update_mirror(main_inject, mirror_inject);
      if (mirror_miss_inc) miss_counted++;
      if (ctrl.ecc_inject_arm && !arm_prev) inject_armed = 1;
      arm_prev = ctrl.ecc_inject_arm;

      // Record accepted reads
      if (est_req_valid && est_req_ready)
        est_expect.push_back(snapshot(est_req, 1, !est_req_silent));
      if (eq_req_valid && eq_req_ready) eq_expect.push_back(snapshot(eq_req, 0, 1));

      // Check responses in order
      if (est_rsp_valid && est_rsp_ready) begin
        if (est_expect.size() == 0) begin
          errors++;
          $display("ERROR est response without request");
        end else begin
          check_rsp("est", est_expect.pop_front(), est_rsp);
          est_done++;
        end
      end
      if (eq_rsp_valid && eq_rsp_ready) begin
        if (eq_expect.size() == 0) begin
          errors++;
          $display("ERROR eq response without request");
        end else begin
          check_rsp("eq", eq_expect.pop_front(), eq_rsp);
          eq_done++;
        end
      end
      corr_counted += int'(ecc_corr_inc);
      uncorr_counted += int'(ecc_uncorr_inc);
    end
  end

  // Pick a word for the writer
  task automatic pick_write_address(output int rslot, output int sc);
    case (phase)
      PHASE_COLLIDE: begin
        do begin
          rslot = $urandom_range(RING - 1);
          sc = $urandom_range(SC_MAX - 1);
        end while (bank_of(
            rslot, sc
        ) != collide_bank);
      end
      default: begin
        rslot = $urandom_range(RING - 1);
        sc = $urandom_range(SC_MAX - 1);
      end
    endcase
  endtask

  // Pick a fully written word for a reader
  task automatic pick_read_address(output bit found, output int rslot, output int sc);
    found = 0;
    if (phase == PHASE_HAZARD && hazard_pending) begin
      rslot = hazard_rslot;
      sc = hazard_sc;
      found = re_known(rslot, sc);
      return;
    end
    for (int attempt = 0; attempt < 8 && !found; attempt++) begin
      int index;
      if (recent_rslot.size() == 0) return;
      index = $urandom_range(recent_rslot.size() - 1);
      rslot = recent_rslot[index];
      sc = recent_sc[index];
      if (phase == PHASE_COLLIDE && bank_of(rslot, sc) != collide_bank) continue;
      found = re_known(rslot, sc);
    end
  endtask

  // Writer: whole REs, one group a beat
  int wr_group;
  int wr_rslot;
  int wr_sc;

  task automatic drive_write();
    meas_valid = 1'b0;
    if (wr_group == 0 && $urandom_range(99) >= wr_rate) begin
      wr_valid = 1'b0;
      return;
    end
    if (wr_group == 0) begin
      pick_write_address(wr_rslot, wr_sc);
    end
    wr_valid = 1'b1;
    wr.rslot = rslot_t'(wr_rslot);
    wr.sc = sc_t'(wr_sc);
    wr.group = logic'(wr_group);
    wr.first = 1'b0;
    for (int lane = 0; lane < GROUP_ANT; lane++) wr.sample[lane] = $urandom;
    wr_group++;
    if (wr_group == NUM_GROUPS) begin
      wr_group = 0;
      recent_rslot.push_back(wr_rslot);
      recent_sc.push_back(wr_sc);
      if (recent_rslot.size() > RECENT_MAX) begin
        void'(recent_rslot.pop_front());
        void'(recent_sc.pop_front());
      end
      if (phase == PHASE_HAZARD) begin
        hazard_rslot = wr_rslot;
        hazard_sc = wr_sc;
        hazard_pending = 1;
      end
    end
  endtask

  // Readers hold a request until it is taken
  task automatic new_read(output logic valid, output ring_rd_req_t req);
    bit found;
    int rslot;
    int sc;
    valid = 1'b0;
    req   = '0;
    if ($urandom_range(99) >= rd_rate) return;
    pick_read_address(found, rslot, sc);
    if (!found) return;
    valid = 1'b1;
    req.rslot = rslot_t'(rslot);
    req.sc = sc_t'(sc);
  endtask

  // Drive inputs between edges
  always @(negedge clk) begin
    if (!rst_n) begin
      wr_valid = 1'b0;
      meas_valid = 1'b0;
      rslot_release = '0;
      ctx_flush = '0;
      est_req_valid = 1'b0;
      est_req_silent = 1'b0;
      eq_req_valid = 1'b0;
      wr_group = 0;
    end else
    if (phase == PHASE_MANUAL) begin
    end else if (phase != PHASE_IDLE) begin
      drive_write();
      if (!est_req_valid || est_taken) begin
        new_read(est_req_valid, est_req);
        est_req_silent = ($urandom_range(3) == 0);
      end
      if (!eq_req_valid || eq_taken) new_read(eq_req_valid, eq_req);
      est_rsp_ready = ($urandom_range(99) >= bp_rate);
      eq_rsp_ready  = ($urandom_range(99) >= bp_rate);
    end else begin
      wr_valid = 1'b0;
      if (est_taken) est_req_valid = 1'b0;
      if (eq_taken) eq_req_valid = 1'b0;
      est_rsp_ready = 1'b1;
      eq_rsp_ready  = 1'b1;
    end
  end

  task automatic run_phase(string name, phase_e next_phase, int cycles, int write_rate,
                           int read_rate, int backpressure);
    int est_before = est_done;
    int eq_before = eq_done;
    int writes_before = writes;
    phase   = next_phase;
    wr_rate = write_rate;
    rd_rate = read_rate;
    bp_rate = backpressure;
    repeat (cycles) @(posedge clk);
    $display("[%0t] %s: %0d writes, %0d est reads, %0d eq reads", $time, name,
             writes - writes_before, est_done - est_before, eq_done - eq_before);
    // Two ports that clash on every read must share the bank
    if (next_phase == PHASE_COLLIDE && write_rate <= 50 && backpressure == 0 &&
        (3 * (est_done - est_before) < eq_done - eq_before ||
         3 * (eq_done - eq_before) < est_done - est_before)) begin
      errors++;
      $display("ERROR %s: one port starved the other", name);
    end
  endtask

  task automatic drain();
    phase = PHASE_IDLE;
    repeat (64) @(posedge clk);
    if (est_expect.size() != 0 || eq_expect.size() != 0) begin
      errors++;
      $display("ERROR %0d est and %0d eq responses missing", est_expect.size(), eq_expect.size());
    end
  endtask

  task automatic forget_model();
    foreach (model_known[rslot, sc, ant]) model_known[rslot][sc][ant] = 0;
    foreach (mirror_known[slot, sc, ant]) mirror_known[slot][sc][ant] = 0;
    recent_rslot.delete();
    recent_sc.delete();
  endtask

  // Arm an injection and write the armed subcarrier
  task automatic inject_and_check(int mode);
    int rslot = $urandom_range(RING - 1);
    int sc = $urandom_range(SC_MAX - 1);
    phase = PHASE_IDLE;
    repeat (4) @(posedge clk);
    @(negedge clk);
    phase = PHASE_MANUAL;
    ctrl.ecc_inject_mode = 2'(mode);
    ctrl.ecc_inject_sc = sc_t'(sc);
    ctrl.ecc_inject_arm = 1'b1;
    @(negedge clk);
    ctrl.ecc_inject_arm = 1'b0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      wr_valid = 1'b1;
      wr.rslot = rslot_t'(rslot);
      wr.sc = sc_t'(sc);
      wr.group = logic'(group);
      for (int lane = 0; lane < GROUP_ANT; lane++) wr.sample[lane] = $urandom;
      @(negedge clk);
    end
    wr_valid = 1'b0;
    eq_req_valid = 1'b1;
    eq_req.rslot = rslot_t'(rslot);
    eq_req.sc = sc_t'(sc);
    do @(negedge clk); while (!eq_taken);
    eq_req_valid = 1'b0;
    repeat (16) @(negedge clk);

    // Overwrite the word so later traffic reads clean data
    for (int group = 0; group < NUM_GROUPS; group++) begin
      wr_valid = 1'b1;
      wr.group = logic'(group);
      @(negedge clk);
    end
    wr_valid = 1'b0;
    phase = PHASE_IDLE;
    $display("[%0t] injection mode %0d at rslot %0d sc %0d checked", $time, mode, rslot, sc);
  endtask

  // Drive one beat, a pilot beat when pilot is set
  task automatic put_beat(int rslot, int sc, int group, bit pilot, int ctx, bit first);
    wr_valid = 1'b1;
    wr.rslot = rslot_t'(rslot);
    wr.sc = sc_t'(sc);
    wr.group = logic'(group);
    wr.first = first;
    for (int lane = 0; lane < GROUP_ANT; lane++) wr.sample[lane] = $urandom;
    meas_valid = pilot;
    meas_beat = '0;
    meas_beat.ctx = ctx_t'(ctx);
    meas_beat.sc = sc_t'(sc);
    meas_beat.group = logic'(group);
    meas_beat.sample = wr.sample;
  endtask

  task automatic stop_beats();
    wr_valid   = 1'b0;
    meas_valid = 1'b0;
  endtask

  // Write count subcarriers of a pilot symbol, one beat a cycle
  int written_sc;
  int pilot_gap_percent;

  task automatic write_pilot(int rslot, int ctx, int count, int first_sc = 0);
    written_sc = first_sc - 1;
    for (int sc = first_sc; sc < count; sc++) begin
      for (int group = 0; group < NUM_GROUPS; group++) begin
        while ($urandom_range(
            99
        ) < pilot_gap_percent) begin
          stop_beats();
          @(negedge clk);
        end
        put_beat(rslot, sc, group, 1'b1, ctx, sc == first_sc && group == 0);
        @(negedge clk);
      end
      written_sc = sc;
    end
    stop_beats();
  endtask

  task automatic arm_injection(int mode, int copy, int sc);
    ctrl.ecc_inject_mode = 2'(mode);
    ctrl.ecc_inject_copy = 2'(copy);
    ctrl.ecc_inject_sc   = sc_t'(sc);
    ctrl.ecc_inject_arm  = 1'b1;
    @(negedge clk);
    ctrl.ecc_inject_arm = 1'b0;
  endtask

  // Read count subcarriers of a ring slot in order, optionally behind the
  // writer, and release the slot once every response is in
  task automatic est_pass(int rslot, int count, bit behind_writer, bit release_slot,
                          bit silent = 1'b0, int first_sc = 0);
    est_req_silent = silent;
    for (int sc = first_sc; sc < count; sc++) begin
      while (behind_writer && written_sc < sc) begin
        est_req_valid = 1'b0;
        @(negedge clk);
      end
      est_req_valid = 1'b1;
      est_req.rslot = rslot_t'(rslot);
      est_req.sc = sc_t'(sc);
      do @(negedge clk); while (!est_taken);
    end
    est_req_valid  = 1'b0;
    est_req_silent = 1'b0;
    while (est_expect.size() != 0) @(negedge clk);
    if (release_slot) begin
      rslot_release[rslot] = 1'b1;
      @(negedge clk);
      rslot_release = '0;
    end
  endtask

  // Read older subcarriers of the symbol being written in every cycle, so
  // that its mirror writes queue up behind the reads of their bank, and read
  // the target subcarrier as soon as it is written
  bit hammer_stop;

  task automatic est_hammer(int rslot, int target);
    int target_reads = 0;
    est_req_silent = 1'b0;
    while (!hammer_stop) begin
      if (written_sc < 0) begin
        est_req_valid = 1'b0;
      end else if (written_sc >= target && target_reads < 4) begin
        est_req_valid = 1'b1;
        est_req.rslot = rslot_t'(rslot);
        est_req.sc = sc_t'(target);
        target_reads++;
      end else begin
        est_req_valid = 1'b1;
        est_req.rslot = rslot_t'(rslot);
        est_req.sc = sc_t'((written_sc < 8) ? written_sc : $urandom_range(written_sc - 8));
      end
      do @(negedge clk); while (est_req_valid && !est_taken);
    end
    est_req_valid = 1'b0;
    while (est_expect.size() != 0) @(negedge clk);
  endtask

  task automatic release_rslot(int rslot);
    rslot_release[rslot] = 1'b1;
    @(negedge clk);
    rslot_release = '0;
  endtask

  // Check one error outcome against its own expectation
  task automatic expect_outcome(string name, int corr_before, int uncorr_before, int taken_before,
                                int corr_delta, int uncorr_delta, int taken_delta);
    if (corr_seen - corr_before != corr_delta || uncorr_seen - uncorr_before != uncorr_delta ||
        mirror_taken - taken_before != taken_delta) begin
      errors++;
      $display("ERROR %s: corrected %0d uncorrectable %0d from mirror %0d, expected %0d %0d %0d",
               name, corr_seen - corr_before, uncorr_seen - uncorr_before,
               mirror_taken - taken_before, corr_delta, uncorr_delta, taken_delta);
    end
    $display("[%0t] mirror: %s checked", $time, name);
  endtask

  // One pilot symbol with one injection, read back by its estimation pass
  task automatic mirror_case(string name, int rslot, int mode, int copy, int corr_delta,
                             int uncorr_delta, int taken_delta);
    int count = (SC_MAX < 48) ? SC_MAX : 48;
    int sc = $urandom_range(count - 1);
    int corr_before = corr_seen;
    int uncorr_before = uncorr_seen;
    int taken_before = mirror_taken;
    arm_injection(mode, copy, sc);
    write_pilot(rslot, 0, count);
    est_pass(rslot, count, 1'b0, 1'b1);
    expect_outcome(name, corr_before, uncorr_before, taken_before, corr_delta, uncorr_delta,
                   taken_delta);
  endtask

  task automatic mirror_tests();
    int count = (SC_MAX < 48) ? SC_MAX : 48;
    int corr_before;
    int uncorr_before;
    int taken_before;
    int miss_before;
    int rslots[5];
    int slot_sc;

    phase = PHASE_IDLE;
    repeat (8) @(negedge clk);
    phase = PHASE_MANUAL;
    est_rsp_ready = 1'b1;
    eq_rsp_ready = 1'b1;
    foreach (rslots[index]) rslots[index] = (index * 3 + 1) % RING;

    // Each outcome of one injection
    mirror_case("two bits in the main copy taken from the mirror", rslots[0], 2, 0, 1, 0, 1);
    mirror_case("two bits in the mirror copy alone", rslots[1], 2, 1, 1, 0, 0);
    mirror_case("two bits in both copies", rslots[2], 2, 2, 0, 1, 0);
    mirror_case("one bit in both copies", rslots[3], 1, 3, 1, 0, 0);
    mirror_case("one bit in the mirror copy alone", rslots[4], 1, 1, 1, 0, 0);

    // A pre-read before the normal read counts its errors only once
    corr_before   = corr_seen;
    uncorr_before = uncorr_seen;
    taken_before  = mirror_taken;
    arm_injection(1, 0, 2);
    write_pilot(rslots[0], 0, count);
    est_pass(rslots[0], count, 1'b0, 1'b0, 1'b1);
    est_pass(rslots[0], count, 1'b0, 1'b1);
    expect_outcome("one bit read by a pre-read and the normal read", corr_before, uncorr_before,
                   taken_before, 1, 0, 0);
    corr_before   = corr_seen;
    uncorr_before = uncorr_seen;
    taken_before  = mirror_taken;
    arm_injection(2, 2, 2);
    write_pilot(rslots[1], 0, count);
    est_pass(rslots[1], count, 1'b0, 1'b0, 1'b1);
    est_pass(rslots[1], count, 1'b0, 1'b1);
    expect_outcome("two bits in both copies read twice", corr_before, uncorr_before, taken_before,
                   0, 1, 0);

    // A symbol whose first stored beat is not subcarrier 0 gets its slot there
    corr_before   = corr_seen;
    uncorr_before = uncorr_seen;
    taken_before  = mirror_taken;
    arm_injection(2, 0, count - 2);
    write_pilot(rslots[2], 1, count, 5);
    est_pass(rslots[2], count, 1'b0, 1'b1, 1'b0, 5);
    expect_outcome("first stored beat above subcarrier 0", corr_before, uncorr_before, taken_before,
                   1, 0, 1);

    // A whole symbol with an error at its last subcarrier
    corr_before   = corr_seen;
    uncorr_before = uncorr_seen;
    taken_before  = mirror_taken;
    arm_injection(2, 0, SC_MAX - 1);
    write_pilot(rslots[0], 1, SC_MAX);
    est_pass(rslots[0], SC_MAX, 1'b0, 1'b1);
    expect_outcome("a whole symbol", corr_before, uncorr_before, taken_before, 1, 0, 1);

    // Three pilot symbols in flight, and a fourth with no free slot
    miss_before = miss_expected;
    write_pilot(rslots[0], 0, count);
    write_pilot(rslots[1], 0, count);
    write_pilot(rslots[2], 1, count);
    corr_before   = corr_seen;
    uncorr_before = uncorr_seen;
    taken_before  = mirror_taken;
    arm_injection(2, 0, 3);
    write_pilot(rslots[3], 1, count);
    if (miss_expected != miss_before + 1) begin
      errors++;
      $display("ERROR mirror: the fourth pilot symbol found a free slot in the model");
    end
    est_pass(rslots[3], count, 1'b0, 1'b1);
    expect_outcome("no free mirror slot", corr_before, uncorr_before, taken_before, 0, 1, 0);

    // Release at the end of a pass frees a slot for the next symbol, while
    // the pass of the second symbol runs beside the new arrival
    est_pass(rslots[0], count, 1'b0, 1'b1);
    corr_before   = corr_seen;
    uncorr_before = uncorr_seen;
    taken_before  = mirror_taken;
    arm_injection(2, 0, 5);
    fork
      write_pilot(rslots[4], 0, count);
      est_pass(rslots[1], count, 1'b0, 1'b1);
    join
    est_pass(rslots[2], count, 1'b0, 1'b1);
    est_pass(rslots[4], count, 1'b0, 1'b1);
    expect_outcome("slot reused after its release", corr_before, uncorr_before, taken_before, 1, 0,
                   1);

    // Reads of a pilot symbol right behind its own writes meet them in the
    // same main and mirror macros
    corr_before = corr_seen;
    uncorr_before = uncorr_seen;
    taken_before = mirror_taken;
    slot_sc = count / 2;
    arm_injection(2, 0, slot_sc);
    written_sc = -1;
    fork
      write_pilot(rslots[1], 0, count);
      est_pass(rslots[1], count, 1'b1, 1'b1);
    join
    expect_outcome("reads behind the writes of one symbol", corr_before, uncorr_before,
                   taken_before, 1, 0, 1);

    // Reads in every cycle of the bank that the symbol's mirror writes need
    taken_before = mirror_taken;
    arm_injection(2, 0, count / 3);
    written_sc = -1;
    hammer_stop = 0;
    pilot_gap_percent = 50;
    fork
      begin
        write_pilot(rslots[2], 0, count);
        repeat (4) @(negedge clk);
        hammer_stop = 1;
      end
      est_hammer(rslots[2], count / 3);
    join
    pilot_gap_percent = 0;
    release_rslot(rslots[2]);
    if (mirror_taken == taken_before) begin
      errors++;
      $display("ERROR mirror: reads in the written bank never took the mirror word");
    end
    $display("[%0t] mirror: reads in the written bank checked, %0d mirror words taken", $time,
             mirror_taken - taken_before);

    // Release by flush and by a data beat
    write_pilot(rslots[0], 1, count);
    write_pilot(rslots[2], 0, count);
    ctx_flush[1] = 1'b1;
    @(negedge clk);
    ctx_flush = '0;
    put_beat(rslots[2], 0, 0, 1'b0, 0, 1'b1);
    @(negedge clk);
    stop_beats();
    miss_before = miss_expected;
    write_pilot(rslots[3], 0, count);
    write_pilot(rslots[4], 1, count);
    write_pilot(rslots[1], 0, count);
    if (miss_expected != miss_before) begin
      errors++;
      $display("ERROR mirror: slots were not freed by the flush and the data beat");
    end
    corr_before   = corr_seen;
    uncorr_before = uncorr_seen;
    taken_before  = mirror_taken;
    arm_injection(2, 0, 0);
    write_pilot(rslots[0], 0, count);
    est_pass(rslots[0], count, 1'b0, 1'b1);
    expect_outcome("fourth symbol after a flush and a data beat", corr_before, uncorr_before,
                   taken_before, 0, 1, 0);
    release_rslot(rslots[3]);
    release_rslot(rslots[4]);
    release_rslot(rslots[1]);
    $display("[%0t] mirror: %0d symbols without a free slot", $time, miss_expected);
    phase = PHASE_IDLE;
  endtask

  initial begin
    int selected;
    if (!$value$plusargs("dut=%d", selected)) selected = 0;
    if (selected != INDEX) begin
      rst_n = 1'b0;
      wait (0);
    end
    $display("tb_ring: %0d antennas, %0d ring symbols, %0d subcarriers, %0d banks", NUM_ANT, RING,
             SC_MAX, NUM_BANKS);
    ctrl = '0;
    rst_n = 1'b0;
    phase = PHASE_IDLE;
    wr_valid = 1'b0;
    meas_valid = 1'b0;
    meas_beat = '0;
    rslot_release = '0;
    ctx_flush = '0;
    est_req_valid = 1'b0;
    est_req_silent = 1'b0;
    eq_req_valid = 1'b0;
    est_rsp_ready = 1'b1;
    eq_rsp_ready = 1'b1;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    run_phase("random traffic", PHASE_RANDOM, 4000, 60, 70, 30);
    run_phase("full rate, no back-pressure", PHASE_RANDOM, 3000, 100, 100, 0);

    // Every access goes to one bank
    collide_bank = $urandom_range(NUM_BANKS - 1);
    run_phase("writes and two reads in one bank", PHASE_COLLIDE, 4000, 50, 100, 0);
    run_phase("one bank at the peak write rate", PHASE_COLLIDE, 1000, 100, 100, 0);
    run_phase("one bank with back-pressure", PHASE_COLLIDE, 3000, 50, 100, 40);

    // Read each RE right after its write
    run_phase("read after write", PHASE_HAZARD, 3000, 50, 100, 20);
    drain();

    inject_and_check(1);
    inject_and_check(2);
    inject_and_check(1);

    mirror_tests();
    drain();

    // Reset in mid-traffic, then a write and a read in the first cycle
    run_phase("traffic before reset", PHASE_RANDOM, 1000, 80, 80, 30);

    // Stop a pilot symbol and the reads behind it with the reset
    drain();
    @(negedge clk);
    phase = PHASE_MANUAL;
    est_rsp_ready = 1'b1;
    written_sc = -1;
    fork : pilot_before_reset
      write_pilot(1, 0, SC_MAX);
      est_pass(1, SC_MAX, 1'b1, 1'b0);
    join_none
    repeat (24) @(negedge clk);
    disable pilot_before_reset;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    forget_model();
    phase = PHASE_MANUAL;
    rst_n = 1'b1;
    put_beat(0, 0, 0, 1'b1, 0, 1'b1);
    est_req_valid = 1'b1;
    est_req = '0;
    eq_req_valid = 1'b1;
    eq_req = '0;
    @(negedge clk);
    if (est_expect.size() != 1 || eq_expect.size() != 1) begin
      errors++;
      $display("ERROR reads not taken in the first cycle after reset");
    end
    stop_beats();
    est_req_valid = 1'b0;
    eq_req_valid  = 1'b0;
    repeat (8) @(negedge clk);
    if (mirror_of(0) < 0) begin
      errors++;
      $display("ERROR the pilot beat of the first cycle after reset took no mirror slot");
    end
    release_rslot(0);
    $display("[%0t] write and reads in the first cycle after reset checked", $time);
    run_phase("traffic after reset", PHASE_RANDOM, 3000, 60, 70, 30);
    drain();
    repeat (8) @(posedge clk);

    if (corr_counted != corr_seen || uncorr_counted != uncorr_seen) begin
      errors++;
      $display("ERROR counters: corrected %0d counted %0d, uncorrectable %0d counted %0d",
               corr_seen, corr_counted, uncorr_seen, uncorr_counted);
    end
    if (miss_counted != miss_expected || miss_expected == 0) begin
      errors++;
      $display("ERROR mirror misses: %0d counted, %0d expected", miss_counted, miss_expected);
    end
    if (corr_seen == 0 || uncorr_seen == 0) begin
      errors++;
      $display("ERROR injection never observed");
    end
    $display("tb_ring: %0d writes, %0d est reads, %0d eq reads, %0d corrected, %0d uncorrectable",
             writes, est_done, eq_done, corr_seen, uncorr_seen);
    if (errors == 0) $display("PASS tb_ring");
    else $display("FAIL tb_ring (%0d errors)", errors);
    $finish;
  end

  // Stop a hung run
  initial begin
    int selected;
    if (!$value$plusargs("dut=%d", selected)) selected = 0;
    if (selected != INDEX) wait (0);
    #10ms;
    $display("FAIL tb_ring (timeout)");
    $finish;
  end

endmodule

// Default and layout builds, one selected by +dut
module tb_ring;
  import tce_pkg::*;

  tb_ring_core #(
      .CFG  (TCE_CFG_DEFAULT),
      .INDEX(0)
  ) u_default ();

  tb_ring_core #(
      .CFG  (TCE_CFG_LAYOUT),
      .INDEX(1)
  ) u_layout ();

endmodule
