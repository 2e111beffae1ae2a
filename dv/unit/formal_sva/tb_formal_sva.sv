// Formal harnesses under random stimulus

// Stimulus indexes packed fields with int variables and reads only the fields
// it needs
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
module tb_formal_sva;
  import tce_pkg::*;

  localparam int INGRESS_PERIOD = 40;
  localparam int INGRESS_MARGIN = 12;
  localparam int INGRESS_SLOT = 14 * INGRESS_PERIOD;

  logic clk;
  int   seed;
  int   episodes;
  int   cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Draw from the run's own generator
  function automatic int draw(int range);
    return $urandom_range(range - 1, 0);
  endfunction

  // --------------------------------------------------------------------------
  // Ingress reassembly
  // --------------------------------------------------------------------------
  logic                     ing_rst_n;
  logic                     ing_tick;
  logic                     ing_tvalid;
  logic      [       127:0] ing_tdata;
  iq_tuser_t                ing_tuser;
  logic                     ing_tlast;
  logic                     ing_timer_write;
  slot_t                    ing_timer_slot;
  logic      [ NUM_CTX-1:0] ing_ctx_valid;
  logic      [ NUM_CTX-1:0] ing_ctx_loaded;
  slot_t     [ NUM_CTX-1:0] ing_ctx_slot;
  prb_t      [ NUM_CTX-1:0] ing_ctx_prb;
  ctx_cfg_t  [ NUM_CTX-1:0] ing_ctx_cfg;
  ctx_cfg_t  [ NUM_CTX-1:0] ing_ctx_base;
  logic      [ NUM_CTX-1:0] ing_unloaded;
  logic      [ NUM_CTX-1:0] ing_flush;
  logic      [MAX_RING-1:0] ing_release_ls;
  logic      [MAX_RING-1:0] ing_release_eq;
  logic                     ing_rec_ready;
  int                       ing_slots;
  int                       ing_slot_index;
  logic                     ing_trace;
  logic                     ing_flush_at_tick;
  int                       ing_events;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ing_ctx_valid[ctx]  = ing_ctx_cfg[ctx].valid;
      ing_ctx_loaded[ctx] = ing_ctx_cfg[ctx].loaded;
      ing_ctx_slot[ctx]   = ing_ctx_cfg[ctx].slot;
      ing_ctx_prb[ctx]    = ing_ctx_cfg[ctx].carrier_prb;
    end
  end

  tce_ingress_formal u_ingress_formal (
      .clk             (clk),
      .rst_n           (ing_rst_n),
      .slot_tick       (ing_tick),
      .s_axis_iq_tvalid(ing_tvalid),
      .s_axis_iq_tdata (ing_tdata),
      .s_axis_iq_tuser (ing_tuser),
      .s_axis_iq_tlast (ing_tlast),
      .symbol_period   (8'(INGRESS_PERIOD)),
      .late_margin     (8'(INGRESS_MARGIN)),
      .timer_slot_write(ing_timer_write),
      .timer_slot      (ing_timer_slot),
      .ctx_valid       (ing_ctx_valid),
      .ctx_loaded      (ing_ctx_loaded),
      .ctx_slot        (ing_ctx_slot),
      .ctx_carrier_prb (ing_ctx_prb),
      .ctx_flush       (ing_flush),
      .rslot_release_ls(ing_release_ls),
      .rslot_release_eq(ing_release_eq),
      .rec_ready       (ing_rec_ready)
  );

  // Clear loaded together with a flush, as tce_job does
  always_comb begin
    ing_ctx_cfg = ing_ctx_base;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (ing_unloaded[ctx] || ing_flush[ctx]) begin
        ing_ctx_cfg[ctx].loaded = 1'b0;
      end
    end
  end

  // Send one beat from a falling edge, so the rising edge sees it settled
  task automatic ingress_beat(slot_t slot, sym_t sym, logic group, logic last);
    ing_tvalid      = 1'b1;
    ing_tuser       = '0;
    ing_tuser.slot  = slot;
    ing_tuser.sym   = sym;
    ing_tuser.group = group;
    ing_tlast       = last;
    ing_tdata       = {$urandom, $urandom, $urandom, $urandom};
    @(negedge clk);
    ing_tvalid = 1'b0;
    ing_tlast  = 1'b0;
  endtask

  // Send one symbol, good or with a random fault
  task automatic ingress_symbol(slot_t slot, int symbol, int beats);
    int sym;
    int kind;
    int count;
    kind  = draw(20);
    count = beats;
    sym   = symbol;
    case (kind)
      0: return;
      1: count = 1 + draw(beats);
      2: count = beats + 1 + draw(3);
      3: slot = slot + 8'(1 + draw(3));
      4: sym = (sym == 0) ? 0 : sym - 1;
      5: sym = 14 + draw(2);
      default: ;
    endcase
    if (kind == 6) begin
      repeat (INGRESS_PERIOD + INGRESS_MARGIN) @(posedge clk);
    end
    @(negedge clk);
    for (int beat = 0; beat < count; beat++) begin
      ingress_beat(slot, sym_t'(sym), (kind == 7) && (beat == count / 2), beat == count - 1);
      if (draw(8) == 0) begin
        @(negedge clk);
      end
    end
  endtask

  // Configure both contexts, then run a few slots
  task automatic ingress_episode();
    int prb;
    int tick_cycle;
    ing_rst_n <= 1'b0;
    prb = 1 + draw(2);
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ing_ctx_base[ctx]             <= '0;
      ing_ctx_base[ctx].valid       <= draw(8) != 0;
      ing_ctx_base[ctx].loaded      <= draw(8) != 0;
      ing_ctx_base[ctx].slot        <= slot_t'(ctx + draw(2));
      ing_ctx_base[ctx].carrier_prb <= prb_t'(prb);
      if (ing_flush_at_tick) begin
        ing_ctx_base[ctx].valid  <= 1'b1;
        ing_ctx_base[ctx].loaded <= 1'b1;
        ing_ctx_base[ctx].slot   <= slot_t'(2 * ctx);
      end
    end
    repeat (3) @(posedge clk);
    ing_rst_n <= 1'b1;
    repeat (40) @(posedge clk);
    for (int slot = 0; slot < 4; slot++) begin
      ing_slot_index = slot;
      @(negedge clk);
      ing_tick = 1'b1;
      @(negedge clk);
      ing_tick   = 1'b0;
      tick_cycle = cycle;
      fork
        begin
          for (int sym = 0; sym < SYMS_PER_SLOT; sym++) begin
            while (cycle - tick_cycle < sym * INGRESS_PERIOD + 2) begin
              @(posedge clk);
            end
            ingress_symbol(slot_t'(slot), sym, 12 * prb);
          end
        end
        begin
          repeat (INGRESS_SLOT + 20) @(posedge clk);
        end
      join_any
      disable fork;
      ing_tvalid = 1'b0;
      ing_tlast  = 1'b0;
      repeat (INGRESS_PERIOD) @(posedge clk);
    end
    repeat (60) @(posedge clk);
  endtask

  // Flushes, releases and record back-pressure, decided between edges
  always @(negedge clk) begin
    logic [MAX_RING-1:0] announced;
    int                  pick;
    announced      = u_ingress_formal.announced_q;
    ing_flush      = '0;
    ing_release_ls = '0;
    ing_release_eq = '0;
    ing_rec_ready  = !ing_rec_ready || (draw(3) != 0);
    if (!ing_rst_n) begin
      ing_unloaded = '0;
    end
    // Flush the context of slot 0 exactly when the tick of slot 2 binds
    if (ing_flush_at_tick && u_ingress_formal.tick_q && (ing_slot_index == 2)) begin
      ing_flush[0]    = 1'b1;
      ing_unloaded[0] = 1'b1;
    end else if (ing_rst_n && !ing_flush_at_tick && (draw(2000) == 0)) begin
      pick = draw(NUM_CTX);
      if (ing_ctx_cfg[pick].valid) begin
        ing_flush[pick]    = 1'b1;
        ing_unloaded[pick] = 1'b1;
      end
    end
    if (ing_rst_n && (announced != '0) && (draw(20) == 0)) begin
      pick = draw(MAX_RING);
      while (!announced[pick]) begin
        pick = (pick + 1) % MAX_RING;
      end
      if (draw(2) == 0) begin
        ing_release_ls[pick] = 1'b1;
      end else begin
        ing_release_eq[pick] = 1'b1;
      end
    end
  end

  // Count the events
  always @(posedge clk) begin
    if (u_ingress_formal.sym_event_valid) begin
      ing_events <= ing_events + 1;
      ing_slots  <= ing_slots + 32'(u_ingress_formal.sym_event.slot_end);
      if (ing_trace) begin
        $display("ingress: slot %0d symbol %0d job %0d status %s beats %0d ring %0d",
                 u_ingress_formal.sym_event.slot, u_ingress_formal.sym_event.sym,
                 u_ingress_formal.sym_event.has_job, u_ingress_formal.sym_event.status.name(),
                 u_ingress_formal.sym_event.beats, u_ingress_formal.sym_event.in_ring);
      end
    end
  end

  task automatic ingress_run();
    ing_rst_n       = 1'b0;
    ing_tick        = 1'b0;
    ing_tvalid      = 1'b0;
    ing_tdata       = '0;
    ing_tuser       = '0;
    ing_tlast       = 1'b0;
    ing_timer_write = 1'b0;
    ing_timer_slot  = '0;
    ing_ctx_base    = '0;
    ing_unloaded    = '0;
    ing_rec_ready   = 1'b1;
    ing_slots       = 0;
    ing_events      = 0;
    for (int episode = 0; episode < episodes; episode++) begin
      ingress_episode();
      $display("ingress: episode %0d done, %0d slots and %0d symbol events so far", episode,
               ing_slots, ing_events);
    end
  endtask


  // --------------------------------------------------------------------------
  // Job ordering, release and flush
  // --------------------------------------------------------------------------
  logic                                    job_rst_n;
  axil_req_t                               job_axil;
  logic                                    job_desc_req_ready;
  logic                                    job_desc_rsp_valid;
  dma_rd_rsp_t                             job_desc_rsp;
  logic                                    job_pilot_req_ready;
  logic                                    job_pilot_done_valid;
  pilot_done_t                             job_pilot_done;
  logic        [NUM_BUSY-1:0][NUM_CTX-1:0] job_busy;
  logic                                    job_slot_tick;
  logic                                    job_event_valid;
  sym_event_t                              job_event;
  logic                                    job_flush_req;
  ctx_t                                    job_flush_ctx;
  logic                                    job_flush_oldest;
  logic                                    job_rec_ready;
  int                                      job_loads;
  int                                      job_releases;
  pilot_tag_t                              job_tags             [$];

  tce_job_formal u_job_formal (
      .clk                (clk),
      .rst_n              (job_rst_n),
      .s_axil_req         (job_axil),
      .stat               ('0),
      .desc_req_ready     (job_desc_req_ready),
      .desc_rsp_valid     (job_desc_rsp_valid),
      .desc_rsp           (job_desc_rsp),
      .pilot_req_ready    (job_pilot_req_ready),
      .pilot_done_valid   (job_pilot_done_valid),
      .pilot_done         (job_pilot_done),
      .unit_busy          (job_busy),
      .slot_tick          (job_slot_tick),
      .sym_event_valid    (job_event_valid),
      .sym_event          (job_event),
      .abort_ingress_valid(1'b0),
      .abort_ingress      ('0),
      .abort_ls_valid     (1'b0),
      .abort_ls           ('0),
      .flush_req_valid    (job_flush_req),
      .flush_req_ctx      (job_flush_ctx),
      .flush_oldest       (job_flush_oldest),
      .seg_rd_a_valid     (1'b0),
      .seg_rd_a_req       ('0),
      .seg_rd_b_valid     (1'b0),
      .seg_rd_b_req       ('0),
      .rec_ready          (job_rec_ready),
      .dma_idle           (1'b1)
  );

  // Write one register, address and data together
  task automatic job_write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data);
    @(negedge clk);
    job_axil.aw_valid = 1'b1;
    job_axil.aw_addr  = addr;
    job_axil.w_valid  = 1'b1;
    job_axil.w_data   = data;
    job_axil.w_strb   = 4'hF;
    while (!u_job_formal.s_axil_rsp.aw_ready) begin
      @(negedge clk);
    end
    @(negedge clk);
    job_axil.aw_valid = 1'b0;
    job_axil.w_valid  = 1'b0;
  endtask

  // Return a descriptor with one user for a fetch of the given address
  task automatic job_descriptor(addr_t addr);
    desc_hdr_t    header;
    desc_hdr2_t   header2;
    desc_user_a_t user_a;
    desc_user_b_t user_b;
    header             = '0;
    header.slot        = slot_t'(addr[19:12]);
    header.num_users   = 5'd1;
    header.carrier_prb = 9'd4;
    header.pilot_mask  = 14'h0004;
    header2            = '0;
    header2.job_id     = addr[35:4];
    header2.deadline   = 32'd5000;
    user_a             = '0;
    user_a.prb_count   = 9'd2;
    user_a.sym_last    = 4'd13;
    user_a.layers      = 3'd1;
    user_a.est_policy  = 3'd1;
    user_b             = '0;
    user_b.pilot_addr  = 64'h1000_0000;
    for (int beat = 0; beat < DESC_BEATS; beat++) begin
      job_desc_rsp_valid = 1'b1;
      job_desc_rsp.tag   = '0;
      job_desc_rsp.error = 1'b0;
      job_desc_rsp.last  = beat == DESC_BEATS - 1;
      case (beat)
        0:       job_desc_rsp.data = header;
        1:       job_desc_rsp.data = header2;
        2:       job_desc_rsp.data = user_a;
        3:       job_desc_rsp.data = user_b;
        default: job_desc_rsp.data = '0;
      endcase
      while (!u_job_formal.desc_rsp_ready) begin
        @(negedge clk);
      end
      @(negedge clk);
    end
    job_desc_rsp_valid = 1'b0;
  endtask

  // Serve descriptor fetches
  initial begin
    job_desc_rsp_valid = 1'b0;
    job_desc_rsp       = '0;
    forever begin
      @(negedge clk);
      if (u_job_formal.desc_req_valid && job_desc_req_ready) begin
        addr_t addr;
        addr = u_job_formal.desc_req.addr;
        repeat (1 + draw(20)) @(negedge clk);
        job_descriptor(addr);
      end
    end
  end

  // Ready signals change at the clock edge, so stimulus sees them settled
  always @(posedge clk) begin
    job_desc_req_ready  <= draw(4) != 0;
    job_pilot_req_ready <= draw(3) != 0;
    job_rec_ready       <= draw(4) != 0;
  end

  // Random unit activity, slot ends, flushes and pilot completions
  always @(negedge clk) begin
    job_flush_req        = 1'b0;
    job_flush_oldest     = 1'b0;
    job_event_valid      = 1'b0;
    job_slot_tick        = draw(150) == 0;
    job_pilot_done_valid = 1'b0;
    // Raise a busy bit less often the more units there are, so that all bits
    // of a context are low in about one cycle of thirteen for any NUM_BUSY.
    // Even toggling gave one cycle in 2^NUM_BUSY and starved the releases.
    for (int unit = 0; unit < NUM_BUSY; unit++) begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (job_busy[unit][ctx] ? (draw(24) == 0) : (draw(8 * NUM_BUSY) == 0)) begin
          job_busy[unit][ctx] = !job_busy[unit][ctx];
        end
      end
    end
    if (!job_rst_n) begin
      job_busy = '0;
      job_tags.delete();
    end else begin
      if ((job_tags.size() != 0) && (draw(6) == 0)) begin
        pilot_tag_t tag;
        tag                  = job_tags.pop_front();
        job_pilot_done_valid = 1'b1;
        job_pilot_done       = '{ctx: tag.ctx, user: tag.user, pidx: tag.pidx, error: 1'b0};
      end

      // Record a request only after the completions of this cycle
      if (u_job_formal.pilot_req_valid && job_pilot_req_ready) begin
        job_tags.push_back(pilot_tag_t'(u_job_formal.pilot_req.tag));
      end
      if (draw(400) == 0) begin
        job_flush_req = 1'b1;
        job_flush_ctx = ctx_t'(draw(NUM_CTX));
      end
      if (draw(1500) == 0) begin
        job_flush_oldest = 1'b1;
      end
      if (draw(150) == 0) begin
        int pick;
        pick               = draw(NUM_CTX);
        job_event_valid    = 1'b1;
        job_event          = '0;
        job_event.slot_end = 1'b1;
        job_event.ctx      = ctx_t'(pick);
        job_event.has_job  = draw(4) != 0;
        job_event.slot     = u_job_formal.ctx_cfg[pick].slot;
        job_event.sym      = 4'd13;
      end
    end
  end

  // Count loads and releases
  always @(posedge clk) begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      job_loads    <= job_loads + 32'(u_job_formal.rose[ctx]);
      job_releases <= job_releases + 32'(u_job_formal.fell[ctx]);
    end
  end

  task automatic job_run();
    logic [31:0] low;
    job_rst_n        = 1'b0;
    job_axil         = '0;
    job_axil.b_ready = 1'b1;
    job_busy         = '0;
    job_event        = '0;
    job_pilot_done   = '0;
    job_flush_ctx    = '0;
    job_loads        = 0;
    job_releases     = 0;
    low              = 32'h0000_1000;
    repeat (4) @(posedge clk);
    job_rst_n <= 1'b1;
    @(posedge clk);
    job_write(REG_CTRL, 32'd1);
    for (int step = 0; step < 40 * episodes; step++) begin
      case (draw(
          8
      ))
        0: begin
          job_write(REG_ABORT, 32'h100 | 32'(u_job_formal.ctx_cfg[draw(NUM_CTX)].slot));
        end
        1, 2, 3: begin
          if (u_job_formal.u_job.u_regs.queue_count_q < 3) begin
            job_write(REG_DOORBELL_LO, low);
            job_write(REG_DOORBELL_HI, 32'd0);
            low = low + 32'h0000_1000;
          end
        end
        default: repeat (draw(60)) @(posedge clk);
      endcase
    end
    repeat (200) @(posedge clk);
    $display("job: %0d loads and %0d releases", job_loads, job_releases);
  endtask

  // --------------------------------------------------------------------------
  // Interpolator flush
  // --------------------------------------------------------------------------
  logic                   fi_rst_n;
  ctx_cfg_t [NUM_CTX-1:0] fi_ctx_cfg;
  logic     [NUM_CTX-1:0] fi_flush;
  logic                   fi_valid;
  ls_est_t                fi_est;
  logic                   fi_ready;
  int                     fi_flushes;
  int                     fi_flush_count[NUM_CTX];
  int                     fi_outputs;

  tce_finterp_formal u_finterp_formal (
      .clk           (clk),
      .rst_n         (fi_rst_n),
      .ctx_cfg       (fi_ctx_cfg),
      .ctx_flush     (fi_flush),
      .ls_est_valid  (fi_valid),
      .ls_est        (fi_est),
      .chan_est_ready(fi_ready)
  );

  // Send the pilot estimates of one port, lowest subcarrier first
  task automatic finterp_stream(int ctx, int user, int port);
    logic dropped;
    int   flushes;
    int   spacing;
    int   count;
    int   base;
    flushes = fi_flush_count[ctx];
    spacing = 2 << draw(3);
    base    = 12 * int'(fi_ctx_cfg[ctx].users[user].prb_start) + draw(spacing);
    count   = (12 * int'(fi_ctx_cfg[ctx].users[user].prb_count) - draw(spacing)) / spacing;
    count   = (count < 1) ? 1 : count;
    for (int index = 0; index < count; index++) begin
      @(negedge clk);
      if (fi_flush_count[ctx] != flushes) begin
        break;
      end
      fi_valid     = 1'b1;
      fi_est       = '0;
      fi_est.ctx   = ctx_t'(ctx);
      fi_est.user  = user_t'(user);
      fi_est.port  = port_t'(port);
      fi_est.sc    = sc_t'(base + index * spacing);
      fi_est.first = index == 0;
      fi_est.last  = index == count - 1;
      fi_est.h     = {8{$urandom}};
      while (!u_finterp_formal.ls_est_ready) begin
        @(negedge clk);
      end
      dropped = fi_flush[ctx];
      @(negedge clk);
      fi_valid = 1'b0;

      // Drop the rest of a stream whose context was flushed, as tce_ls does
      if (dropped || (fi_flush_count[ctx] != flushes)) begin
        break;
      end
      repeat (draw(3)) @(negedge clk);
    end
  endtask

  // Flushes and output back-pressure
  always @(posedge clk) begin
    int pick;
    if (!fi_rst_n) begin
      fi_flushes     <= 0;
      fi_outputs     <= 0;
      fi_flush_count <= '{default: 0};
    end
    if (u_finterp_formal.chan_est_valid && fi_ready) begin
      fi_outputs <= fi_outputs + 1;
    end
    fi_flush <= '0;
    fi_ready <= draw(4) != 0;
    if (fi_rst_n && (draw(300) == 0)) begin
      pick = draw(NUM_CTX);
      fi_flush[pick]       <= 1'b1;
      fi_flushes           <= fi_flushes + 1;
      fi_flush_count[pick] <= fi_flush_count[pick] + 1;
    end
  end

  task automatic finterp_run();
    int last_ctx;
    last_ctx   = -1;
    fi_rst_n   = 1'b0;
    fi_valid   = 1'b0;
    fi_est     = '0;
    fi_ctx_cfg = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      for (int user = 0; user < MAX_USERS; user++) begin
        fi_ctx_cfg[ctx].users[user].valid     = 1'b1;
        fi_ctx_cfg[ctx].users[user].prb_start = prb_t'(3 * user);
        fi_ctx_cfg[ctx].users[user].prb_count = prb_t'(1 + draw(3));
      end
    end
    repeat (4) @(posedge clk);
    fi_rst_n <= 1'b1;
    @(posedge clk);
    for (int stream = 0; stream < 60 * episodes; stream++) begin
      int ctx;
      ctx = draw(NUM_CTX);

      // Passes run one at a time, so wait for the earlier pass of a context to leave
      if (ctx != last_ctx) begin
        while (u_finterp_formal.busy[ctx]) begin
          @(negedge clk);
        end
      end
      last_ctx = ctx;
      finterp_stream(ctx, draw(MAX_USERS), draw(MAX_PORTS));
    end
    repeat (100) @(posedge clk);
    $display("finterp: %0d outputs, %0d flushes", fi_outputs, fi_flushes);
  endtask

  // --------------------------------------------------------------------------
  // End of the run
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("episodes=%d", episodes)) begin
      episodes = 8;
    end
    ing_flush_at_tick = $test$plusargs("flush_at_tick");
    ing_trace         = $test$plusargs("trace");
    ing_slot_index    = 0;
    void'($urandom(seed));
    $display("formal_sva: seed %0d, %0d episodes", seed, episodes);
    fork
      ingress_run();
      job_run();
      finterp_run();
    join
    if (ing_slots < episodes * 4) begin
      $display("FAIL formal_sva (only %0d ingress slots completed)", ing_slots);
    end else if (job_loads < episodes / 2) begin
      $display("FAIL formal_sva (only %0d jobs loaded)", job_loads);
    end else if (fi_flushes == 0) begin
      $display("FAIL formal_sva (no interpolator flush)");
    end else begin
      $display("PASS formal_sva");
    end
    $finish;
  end

endmodule
