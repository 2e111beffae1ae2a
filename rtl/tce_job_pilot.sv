// Pilot sequence fetch requests
module tce_job_pilot
  import tce_pkg::*;
(
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the user addresses, counts and epochs are needed
    input  ctx_cfg_t [NUM_CTX-1:0]                                    ctx_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [NUM_CTX-1:0][MAX_USERS-1:0][MAX_PILOT_SYMS-1:0] ctx_pidx,
    input  logic     [NUM_CTX-1:0]                                    load,
    input  logic     [NUM_CTX-1:0]                                    drop,
    input  ctx_t                                                      older,
    input  logic                                                      hold,
    input  logic                                                      done_valid,
    input  ctx_t                                                      done_ctx,
    output logic                                                      req_valid,
    input  logic                                                      req_ready,
    output dma_req_t                                                  req,
    output logic     [NUM_CTX-1:0]                                    waiting,
    output logic     [NUM_CTX-1:0]                                    outstanding
);

  localparam int unsigned NUM_FETCH = MAX_PILOT_SYMS * MAX_USERS;
  localparam int unsigned FETCH_W = $clog2(NUM_FETCH);
  localparam int unsigned OUT_W = FETCH_W + 1;
  localparam int unsigned SKIP_W = DMA_LEN_W + 2;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SELECT,
    ST_SKIP,
    ST_ADDRESS,
    ST_SEND
  } state_e;

  state_e                                  state_q;
  logic     [  NUM_CTX-1:0][NUM_FETCH-1:0] pending_q;
  logic     [  NUM_CTX-1:0][    OUT_W-1:0] out_q;
  ctx_t                                    sel_ctx_q;
  logic     [  FETCH_W-1:0]                sel_fetch_q;
  logic     [DMA_LEN_W-1:0]                sel_beats_q;
  logic     [          1:0]                sel_offset_q;
  logic     [   SKIP_W-1:0]                sel_skip_q;
  addr_t                                   sel_base_q;
  dma_req_t                                req_q;

  ctx_t                                    pick_ctx;
  logic                                    pick_any;
  logic     [  FETCH_W-1:0]                pick_fetch;
  logic     [NUM_FETCH-1:0]                pick_mask;
  logic                                    send;

  // Choose the older context first, then the lowest pilot index and user
  always_comb begin
    pick_ctx = older;
    if (pending_q[older] == '0) begin
      pick_ctx = !older;
    end
    pick_mask  = pending_q[pick_ctx];
    pick_any   = (pick_mask != '0);
    pick_fetch = '0;
    for (int f = NUM_FETCH - 1; f >= 0; f--) begin
      if (pick_mask[f]) begin
        pick_fetch = FETCH_W'(f);
      end
    end
  end

  assign send = (state_q == ST_SEND) && req_ready && !hold;

  // Request sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      sel_ctx_q    <= '0;
      sel_fetch_q  <= '0;
      sel_beats_q  <= '0;
      sel_offset_q <= '0;
      sel_skip_q   <= '0;
      sel_base_q   <= '0;
      req_q        <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (pick_any && !hold) begin
            state_q     <= ST_SELECT;
            sel_ctx_q   <= pick_ctx;
            sel_fetch_q <= pick_fetch;
          end
        end
        ST_SELECT: begin
          logic  [            SC_W:0] count;
          logic  [MAX_PILOT_SYMS-1:0] pidx;
          pidx_t                      first;
          pidx_t                      index;
          count = ctx_cfg[sel_ctx_q].users[user_t'(sel_fetch_q)].pilot_count;
          pidx  = ctx_pidx[sel_ctx_q][user_t'(sel_fetch_q)];
          index = pidx_t'(sel_fetch_q >> USER_W);
          first = '0;
          for (int p = MAX_PILOT_SYMS - 1; p >= 0; p--) begin
            if (pidx[p]) begin
              first = pidx_t'(p);
            end
          end
          sel_beats_q  <= DMA_LEN_W'((count + (SC_W + 1)'(3)) >> 2);
          sel_offset_q <= index - first;
          sel_base_q   <= ctx_cfg[sel_ctx_q].users[user_t'(sel_fetch_q)].pilot_addr;
          state_q      <= hold ? ST_IDLE : ST_SKIP;
        end
        ST_SKIP: begin
          sel_skip_q <= (sel_offset_q[0] ? SKIP_W'(sel_beats_q) : '0)
              + (sel_offset_q[1] ? (SKIP_W'(sel_beats_q) << 1) : '0);
          state_q <= hold ? ST_IDLE : ST_ADDRESS;
        end
        ST_ADDRESS: begin
          pilot_tag_t tag;
          tag       = '0;
          tag.epoch = ctx_cfg[sel_ctx_q].epoch;
          tag.ctx   = sel_ctx_q;
          tag.user  = user_t'(sel_fetch_q);
          tag.pidx  = pidx_t'(sel_fetch_q >> USER_W);
          req_q.tag <= tag;
          req_q.beats <= sel_beats_q;
          req_q.addr <= sel_base_q + (addr_t'(sel_skip_q) << 4);
          state_q <= hold ? ST_IDLE : ST_SEND;
        end
        ST_SEND: begin
          if (hold || send) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign req_valid = (state_q == ST_SEND) && !hold;
  assign req       = req_q;

  // Pending fetches of each context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (drop[c]) begin
          pending_q[c] <= '0;
        end else if (load[c]) begin
          for (int p = 0; p < MAX_PILOT_SYMS; p++) begin
            for (int u = 0; u < MAX_USERS; u++) begin
              pending_q[c][p*MAX_USERS+u] <= ctx_cfg[c].users[u].valid && ctx_pidx[c][u][p];
            end
          end
        end else if ((state_q == ST_IDLE) && pick_any && !hold && (pick_ctx == ctx_t'(c))) begin
          pending_q[c][pick_fetch] <= 1'b0;
        end
      end
    end
  end

  // Fetches sent and not yet completed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic sent;
        logic completed;
        sent      = send && (sel_ctx_q == ctx_t'(c));
        completed = done_valid && (done_ctx == ctx_t'(c)) && (out_q[c] != '0);
        if (load[c]) begin
          out_q[c] <= '0;
        end else begin
          out_q[c] <= out_q[c] + OUT_W'(sent) - OUT_W'(completed);
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      waiting[c] = (pending_q[c] != '0) || ((state_q != ST_IDLE) && (sel_ctx_q == ctx_t'(c)));
      outstanding[c] = (out_q[c] != '0);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  req_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready && !hold |=> req_valid && $stable(
      req
  ));

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_load_check
    load_when_idle_a :
    assert property (@(posedge clk) disable iff (!rst_n) load[c] |-> !waiting[c]);
  end
`endif

endmodule
