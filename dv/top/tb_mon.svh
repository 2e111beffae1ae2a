// Output sink, estimate monitor and record monitor

typedef struct {
  logic [127:0]    data;
  logic [15:0]     keep;
  logic [3:0]      id;
  eq_tuser_t       user;
  bit              last;
  longint unsigned cycle;
} tb_eq_beat_t;

class tb_eq_sink;
  virtual tce_tb_if vif;
  tb_rng            rng;
  int               ready_percent     = 100;
  int               stall_length      = 0;
  int               stall_every       = 0;
  tb_eq_beat_t      beats        [$];
  longint unsigned  count;
  longint unsigned  last_cycle;
  bit               enabled           = 1'b1;

  function new(virtual tce_tb_if vif, tb_rng rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  task run();
    forever begin
      bit ready;
      @(posedge vif.clk);
      if (vif.rst_n && vif.eq_tvalid && vif.eq_tready) begin
        tb_eq_beat_t beat;
        beat.data  = vif.eq_tdata;
        beat.keep  = vif.eq_tkeep;
        beat.id    = vif.eq_tid;
        beat.user  = vif.eq_tuser;
        beat.last  = vif.eq_tlast;
        beat.cycle = vif.cycle;
        beats.push_back(beat);
        count++;
        last_cycle = vif.cycle;
      end
      ready = enabled && rng.chance(ready_percent);
      if (stall_every > 0 && (vif.cycle % longint'(stall_every)) < longint'(stall_length))
        ready = 1'b0;
      vif.eq_tready <= ready;
    end
  endtask
endclass

typedef struct {
  chan_est_t       est;
  longint unsigned cycle;
} tb_est_obs_t;

class tb_est_monitor;
  virtual tce_tb_if vif;
  tb_est_obs_t      seen  [$];
  longint unsigned  count;

  function new(virtual tce_tb_if vif);
    this.vif = vif;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n && vif.est_valid && vif.est_ready) begin
        for (int k = 0; k < (vif.est.two ? 2 : 1); k++) begin
          tb_est_obs_t obs;
          obs.est   = vif.est.est[k];
          obs.cycle = vif.cycle;
          seen.push_back(obs);
          count++;
        end
      end
    end
  endtask
endclass

typedef struct {
  record_t         rec;
  longint unsigned cycle;
} tb_rec_obs_t;

// Software view of the record ring: read entries as their writes land
class tb_rec_monitor;
  tb_axi_mem   mem;
  tb_axil      axil;
  addr_t       base              = 40'h00_3000_0000;
  int unsigned size              = 256;
  int unsigned read_ptr;
  int unsigned log_index;
  tb_rec_obs_t records      [$];
  bit          consume           = 1'b1;
  int unsigned expected_seq;

  function new(tb_axi_mem mem, tb_axil axil);
    this.mem  = mem;
    this.axil = axil;
  endfunction

  task configure();
    axil.wr(REG_REC_BASE_LO, base[31:0]);
    axil.wr(REG_REC_BASE_HI, 32'(base[39:32]));
    axil.wr(REG_REC_SIZE, size);
    axil.wr(REG_REC_RD_PTR, 0);
    read_ptr     = 0;
    expected_seq = 0;
  endtask

  function void reset_view();
    read_ptr     = 0;
    expected_seq = 0;
    log_index    = mem.write_log.size();
  endfunction

  // Pick up every record beat written since the last call
  function void collect();
    while (log_index < mem.write_log.size()) begin
      tb_wr_beat_t beat = mem.write_log[log_index];
      log_index++;
      if (beat.resp != AXI_RESP_OKAY || beat.id != AXI_ID_W'(DMA_WR_RECORD)) continue;
      if (beat.addr >= base && beat.addr < base + addr_t'(16 * size)) begin
        tb_rec_obs_t obs;
        obs.rec   = beat.data;
        obs.cycle = beat.cycle;
        if (obs.rec.seq_num != expected_seq) begin
          tb_error($sformatf("record sequence %0d, expected %0d", obs.rec.seq_num, expected_seq));
        end
        expected_seq = obs.rec.seq_num + 1;
        records.push_back(obs);
        $display("[%0d] record %s slot %0d user %0d sym %0d all %0d count %0d stamp %0d",
                 obs.cycle, obs.rec.code.name(), obs.rec.slot, obs.rec.user, obs.rec.sym,
                 obs.rec.all_users, obs.rec.count, obs.rec.cycle);
      end else begin
        tb_error($sformatf("write outside the record ring at %h", beat.addr));
      end
    end
  endfunction

  // Free ring entries as software would
  task service();
    logic [31:0] write_ptr;
    collect();
    if (!consume) return;
    axil.rd(REG_REC_WR_PTR, write_ptr);
    if (write_ptr[15:0] != 16'(read_ptr)) begin
      read_ptr = write_ptr[15:0];
      axil.wr(REG_REC_RD_PTR, read_ptr);
    end
  endtask

  function int count_code(rec_code_e code, int slot = -1, int user = -1);
    int total = 0;
    foreach (records[i]) begin
      if (records[i].rec.code != code) continue;
      if (slot >= 0 && records[i].rec.slot != slot_t'(slot)) continue;
      if (user >= 0 && (records[i].rec.all_users || records[i].rec.user != user_t'(user))) continue;
      total++;
    end
    return total;
  endfunction

  function longint unsigned sum_counts(int slot, int user = -1);
    longint unsigned total = 0;
    foreach (records[i]) begin
      if (records[i].rec.code < REC_COUNT_NO_JOB) continue;
      if (records[i].rec.slot != slot_t'(slot)) continue;
      if (user >= 0 && records[i].rec.user != user_t'(user)) continue;
      total += records[i].rec.count;
    end
    return total;
  endfunction
endclass
