// Doppler correlation of segment means
module tce_stats_doppler
  import tce_pkg::*;
  import tce_stats_pkg::*;
#(
    parameter tce_cfg_t CFG = TCE_CFG
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  ctx_cfg_t [NUM_CTX-1:0] ctx_cfg,
    input  logic     [NUM_CTX-1:0] ctx_flush,
    output logic                   rec_ready,
    input  logic                   rec_valid,
    // Only the means, tags and faults of a record are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  seg_rec_t               rec,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   doppler_valid,
    output doppler_t               doppler,
    output logic     [NUM_CTX-1:0] busy
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned MANT_BITS = 10;
  localparam int unsigned MANT_ROUND = 16 - MANT_BITS;
  localparam int unsigned MEANS_W = MAX_LAYERS * MAX_ANT * 2 * MANT_BITS;
  localparam int unsigned TERM_W = 24;
  localparam int unsigned MERGE_W = TERM_W + 2;
  localparam int unsigned ACC_W = 40;
  localparam int unsigned SCALE_W = 8;
  localparam int unsigned SHIFT_W = 6;

  typedef logic signed [MANT_BITS-1:0] mant_t;
  typedef logic signed [SCALE_W-1:0] scale_t;

  typedef struct packed {
    epoch_t                epoch;
    pidx_t                 pidx;
    bfp_exp_t              scale;
    logic [MAX_LAYERS-1:0] usable;
    logic [MEANS_W-1:0]    mant;
  } stored_t;

  // Pass sums of one user. The cross sum has one exponent for both parts,
  // and the power sums have no imaginary part.
  typedef struct packed {
    logic                    used;
    logic signed [ACC_W-1:0] dc_re;
    logic signed [ACC_W-1:0] dc_im;
    logic signed [ACC_W-1:0] d0;
    logic signed [ACC_W-1:0] d1;
    scale_t                  dc_scale;
    scale_t                  d0_scale;
    scale_t                  d1_scale;
  } user_sums_t;

  typedef struct packed {
    logic signed [MERGE_W-1:0] dc_re;
    logic signed [MERGE_W-1:0] dc_im;
    logic signed [MERGE_W-1:0] d0;
    logic signed [MERGE_W-1:0] d1;
  } layer_terms_t;

  typedef struct packed {
    user_t                   user;
    logic signed [ACC_W-1:0] d0;
    logic signed [ACC_W-1:0] d1;
    scale_t                  scale;
  } mag_tag_t;

  // Round a mean mantissa to ten bits
  function automatic mant_t round_mant(input logic signed [15:0] value);
    logic signed [16:0] rounded;
    rounded = (17'(value) + 17'sd32) >>> MANT_ROUND;
    if (rounded > 17'sd511) return 10'sd511;
    return mant_t'(rounded);
  endfunction

  function automatic logic signed [TERM_W-1:0] wide(input mant_t value);
    return TERM_W'(value);
  endfunction

  // One mantissa of a block floating-point add, with the operand to round
  // selected ahead of the shifter
  typedef struct packed {
    logic signed [ACC_W-1:0] keep;
    logic signed [ACC_W-1:0] shift_in;
    logic [SHIFT_W-1:0]      shift;
  } align_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] keep;
    logic signed [ACC_W-1:0] shifted;
    logic                    round_bit;
  } aligned_t;

  typedef struct packed {
    align_t dc_re;
    align_t dc_im;
    align_t d0;
    align_t d1;
    scale_t dc_scale;
    scale_t d0_scale;
    scale_t d1_scale;
  } lane_align_t;

  typedef struct packed {
    aligned_t dc_re;
    aligned_t dc_im;
    aligned_t d0;
    aligned_t d1;
    scale_t   dc_scale;
    scale_t   d0_scale;
    scale_t   d1_scale;
  } lane_shift_t;

  // Pick the side to round. A 40-bit mantissa rounded by 40 or more is zero,
  // which also covers the rule that a shift above 63 gives zero.
  function automatic align_t pick(input logic used, input logic signed [ACC_W-1:0] sum,
                                  input scale_t sum_scale, input logic signed [MERGE_W-1:0] term,
                                  input scale_t term_scale);
    align_t               picked;
    logic   [SCALE_W-1:0] diff;
    picked = '0;
    if (!used) begin
      picked.keep = ACC_W'(term);
    end else if (sum_scale <= term_scale) begin
      diff        = SCALE_W'(term_scale - sum_scale);
      picked.keep = ACC_W'(term);
      if (diff < SCALE_W'(ACC_W)) begin
        picked.shift_in = sum;
        picked.shift    = SHIFT_W'(diff);
      end
    end else begin
      diff        = SCALE_W'(sum_scale - term_scale);
      picked.keep = sum;
      if (diff < SCALE_W'(ACC_W)) begin
        picked.shift_in = ACC_W'(term);
        picked.shift    = SHIFT_W'(diff);
      end
    end
    return picked;
  endfunction

  function automatic scale_t larger(input logic used, input scale_t sum_scale,
                                    input scale_t term_scale);
    if (used && (sum_scale > term_scale)) return sum_scale;
    return term_scale;
  endfunction

  // Shift right and keep the last bit shifted out, so that the rounding
  // rides on the carry of the add
  function automatic aligned_t shift_part(input align_t picked);
    aligned_t shifted;
    shifted.keep      = picked.keep;
    shifted.shifted   = picked.shift_in >>> picked.shift;
    shifted.round_bit = (picked.shift != '0) && picked.shift_in[picked.shift-SHIFT_W'(1)];
    return shifted;
  endfunction

  function automatic logic signed [ACC_W-1:0] add_part(input aligned_t part);
    logic [ACC_W:0] total;
    total = {part.keep, 1'b1} + {part.shifted, part.round_bit};
    return ACC_W'(total >> 1);
  endfunction

  // --------------------------------------------------------------------------
  // Store the means and read those of the previous pilot symbol
  // --------------------------------------------------------------------------
  stored_t                        wr_word;
  logic     [$bits(stored_t)-1:0] rd_word;
  logic                           s1_valid_q;
  ctx_t                           s1_ctx_q;
  pidx_t                          s1_pidx_q;
  logic                           s1_last_q;
  epoch_t                         s1_epoch_q;
  logic     [     MAX_LAYERS-1:0] s1_usable_q;
  user_t    [     MAX_LAYERS-1:0] s1_user_q;
  logic     [        MEANS_W-1:0] s1_mant_q;
  bfp_exp_t                       s1_scale_q;

  always_comb begin
    wr_word       = '0;
    wr_word.epoch = ctx_cfg[rec.ctx].epoch;
    wr_word.pidx  = rec.pidx;
    wr_word.scale = rec.h_exp + bfp_exp_t'(MANT_ROUND);
    for (int l = 0; l < MAX_LAYERS; l++) begin
      wr_word.usable[l] = rec.entry.layer_valid[l] && !rec.layer_fault[l];
      for (int a = 0; a < MAX_ANT; a++) begin
        wr_word.mant[(l*MAX_ANT+a)*2*MANT_BITS+:MANT_BITS] = round_mant(rec.h_mean[l][a].re);
        wr_word.mant[(l*MAX_ANT+a)*2*MANT_BITS+MANT_BITS+:MANT_BITS] =
            round_mant(rec.h_mean[l][a].im);
      end
    end
  end

  tce_ram_1r1w #(
      .WIDTH($bits(stored_t)),
      .DEPTH(NUM_CTX * 256)
  ) u_mean_ram (
      .clk    (clk),
      .wr_en  (rec_valid),
      .wr_addr({rec.ctx, rec.seg}),
      .wr_data(wr_word),
      .rd_en  (rec_valid),
      .rd_addr({rec.ctx, rec.seg}),
      .rd_data(rd_word)
  );

  // Mark the segments stored in this slot, because the RAM is not cleared
  logic   [NUM_CTX-1:0][255:0] seen_q;
  epoch_t [NUM_CTX-1:0]        epoch_q;
  logic                        s1_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q  <= '0;
      epoch_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        epoch_q[c] <= ctx_cfg[c].epoch;
        if (ctx_flush[c] || !ctx_cfg[c].valid || (epoch_q[c] != ctx_cfg[c].epoch)) begin
          seen_q[c] <= '0;
        end else if (rec_valid && (rec.ctx == ctx_t'(c))) begin
          seen_q[c][rec.seg] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= rec_valid && !ctx_flush[rec.ctx];
    end
  end

  always_ff @(posedge clk) begin
    if (rec_valid) begin
      s1_ctx_q    <= rec.ctx;
      s1_seen_q   <= seen_q[rec.ctx][rec.seg];
      s1_pidx_q   <= rec.pidx;
      s1_last_q   <= rec.last;
      s1_epoch_q  <= wr_word.epoch;
      s1_usable_q <= wr_word.usable;
      s1_user_q   <= rec.entry.layer_user;
      s1_mant_q   <= wr_word.mant;
      s1_scale_q  <= wr_word.scale;
    end
  end

  // Take the layers one a cycle. The RAM word is held from the cycle after
  // the read, because the read data lasts one cycle only. A new record is
  // taken in the cycle of the last layer.
  localparam int unsigned LOOP_LAST = MAX_LAYERS + 1;

  logic [        2:0] phase_q;
  logic               loop_live_q;
  logic [MEANS_W-1:0] old_mant_q;
  logic [        1:0] layer;

  assign rec_ready = (phase_q == '0) || (phase_q == 3'(LOOP_LAST));
  assign layer     = 2'(phase_q - 3'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q     <= '0;
      loop_live_q <= 1'b0;
    end else begin
      if (rec_valid) begin
        phase_q     <= 3'd1;
        loop_live_q <= !ctx_flush[rec.ctx];
      end else if (phase_q == 3'(LOOP_LAST)) begin
        phase_q <= '0;
      end else if (phase_q != '0) begin
        phase_q <= phase_q + 3'd1;
      end
      if (!rec_valid && loop_live_q && ctx_flush[s1_ctx_q]) loop_live_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Layer terms
  // --------------------------------------------------------------------------
  stored_t                                  old_word;
  logic                                     s2_valid_q;
  ctx_t                                     s2_ctx_q;
  pidx_t                                    s2_pidx_q;
  logic                                     s2_last_q;
  logic        [MAX_LAYERS-1:0]             s2_use_q;
  user_t       [MAX_LAYERS-1:0]             s2_user_q;
  bfp_exp_t                                 s2_new_scale_q;
  bfp_exp_t                                 s2_old_scale_q;
  logic signed [MAX_LAYERS-1:0][TERM_W-1:0] s2_dc_re_q;
  logic signed [MAX_LAYERS-1:0][TERM_W-1:0] s2_dc_im_q;
  logic signed [MAX_LAYERS-1:0][TERM_W-1:0] s2_d0_q;
  logic signed [MAX_LAYERS-1:0][TERM_W-1:0] s2_d1_q;

  assign old_word = rd_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= (phase_q == 3'(LOOP_LAST)) && loop_live_q && !ctx_flush[s1_ctx_q];
    end
  end

  // Tags and the use of each layer, with the RAM word
  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      logic previous;
      previous = s1_seen_q && (s1_pidx_q != '0) && (old_word.epoch == s1_epoch_q)
               && (old_word.pidx == s1_pidx_q - pidx_t'(1));
      s2_ctx_q       <= s1_ctx_q;
      s2_pidx_q      <= s1_pidx_q;
      s2_last_q      <= s1_last_q;
      s2_user_q      <= s1_user_q;
      s2_new_scale_q <= s1_scale_q;
      s2_old_scale_q <= old_word.scale;
      old_mant_q     <= old_word.mant;
      for (int l = 0; l < MAX_LAYERS; l++) begin
        s2_use_q[l] <= previous && s1_usable_q[l] && old_word.usable[l];
      end
    end
  end

  // Terms of one layer a cycle, written on a compare with the layer index
  always_ff @(posedge clk) begin
    logic signed [TERM_W-1:0] dc_re;
    logic signed [TERM_W-1:0] dc_im;
    logic signed [TERM_W-1:0] d0;
    logic signed [TERM_W-1:0] d1;
    dc_re = '0;
    dc_im = '0;
    d0 = '0;
    d1 = '0;
    for (int a = 0; a < NUM_ANT; a++) begin
      mant_t new_re;
      mant_t new_im;
      mant_t old_re;
      mant_t old_im;
      new_re = s1_mant_q[(int'(layer)*MAX_ANT+a)*2*MANT_BITS+:MANT_BITS];
      new_im = s1_mant_q[(int'(layer)*MAX_ANT+a)*2*MANT_BITS+MANT_BITS+:MANT_BITS];
      old_re = old_mant_q[(int'(layer)*MAX_ANT+a)*2*MANT_BITS+:MANT_BITS];
      old_im = old_mant_q[(int'(layer)*MAX_ANT+a)*2*MANT_BITS+MANT_BITS+:MANT_BITS];
      dc_re = dc_re + wide(new_re) * wide(old_re) + wide(new_im) * wide(old_im);
      dc_im = dc_im + wide(new_im) * wide(old_re) - wide(new_re) * wide(old_im);
      d0 = d0 + TERM_W'(wide(old_re) * wide(old_re)) + TERM_W'(wide(old_im) * wide(old_im));
      d1 = d1 + TERM_W'(wide(new_re) * wide(new_re)) + TERM_W'(wide(new_im) * wide(new_im));
    end
    for (int l = 0; l < MAX_LAYERS; l++) begin
      if ((phase_q >= 3'd2) && (layer == 2'(l))) begin
        s2_dc_re_q[l] <= dc_re;
        s2_dc_im_q[l] <= dc_im;
        s2_d0_q[l]    <= d0;
        s2_d1_q[l]    <= d1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Merge the layers of one user
  // --------------------------------------------------------------------------
  logic                          s3_valid_q;
  ctx_t                          s3_ctx_q;
  pidx_t                         s3_pidx_q;
  logic                          s3_last_q;
  logic         [MAX_LAYERS-1:0] s3_owner_q;
  user_t        [MAX_LAYERS-1:0] s3_user_q;
  layer_terms_t [MAX_LAYERS-1:0] s3_sums_q;
  bfp_exp_t                      s3_new_scale_q;
  bfp_exp_t                      s3_old_scale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q && !ctx_flush[s2_ctx_q];
    end
  end

  always_ff @(posedge clk) begin
    s3_ctx_q <= s2_ctx_q;
    s3_pidx_q <= s2_pidx_q;
    s3_last_q <= s2_last_q;
    s3_user_q <= s2_user_q;
    s3_new_scale_q <= s2_new_scale_q;
    s3_old_scale_q <= s2_old_scale_q;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      logic         owner;
      layer_terms_t merged;
      owner  = s2_use_q[l];
      merged = '0;
      for (int k = 0; k < MAX_LAYERS; k++) begin
        if (s2_use_q[k] && (s2_user_q[k] == s2_user_q[l])) begin
          if (k < l) owner = 1'b0;
          merged.dc_re = merged.dc_re + MERGE_W'($signed(s2_dc_re_q[k]));
          merged.dc_im = merged.dc_im + MERGE_W'($signed(s2_dc_im_q[k]));
          merged.d0    = merged.d0 + MERGE_W'($signed(s2_d0_q[k]));
          merged.d1    = merged.d1 + MERGE_W'($signed(s2_d1_q[k]));
        end
      end
      s3_owner_q[l] <= owner;
      s3_sums_q[l]  <= merged;
    end
  end
  // --------------------------------------------------------------------------
  // User sums of the pass
  // --------------------------------------------------------------------------
  // A record updates the sums of its owner layers in four cycles: read,
  // align, shift and add. Records are at least five cycles apart, so a read
  // always sees the write of the record before.
  user_sums_t [MAX_USERS-1:0] acc_q;
  user_sums_t [MAX_USERS-1:0] snap_q;
  ctx_t                       acc_ctx_q;
  logic                       snap_start_q;
  ctx_t                       snap_ctx_q;
  pidx_t                      snap_pidx_q;
  logic                       drain_q;
  user_t                      drain_user_q;

  logic                       s3_live;
  logic                       acc_flush;

  assign s3_live   = s3_valid_q && !ctx_flush[s3_ctx_q];
  assign acc_flush = ctx_flush[acc_ctx_q];

  // Read the sums of each owner through one multiplexer per layer
  logic                          rd_valid_q;
  logic                          rd_clear_q;
  ctx_t                          rd_ctx_q;
  pidx_t                         rd_pidx_q;
  logic                          rd_last_q;
  logic         [MAX_LAYERS-1:0] rd_owner_q;
  user_t        [MAX_LAYERS-1:0] rd_user_q;
  layer_terms_t [MAX_LAYERS-1:0] rd_terms_q;
  user_sums_t   [MAX_LAYERS-1:0] rd_sums_q;
  scale_t                        rd_dc_scale_q;
  scale_t                        rd_d0_scale_q;
  scale_t                        rd_d1_scale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      acc_ctx_q  <= '0;
    end else begin
      rd_valid_q <= s3_live;
      if (s3_live) acc_ctx_q <= s3_ctx_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_live) begin
      rd_clear_q    <= acc_flush;
      rd_ctx_q      <= s3_ctx_q;
      rd_pidx_q     <= s3_pidx_q;
      rd_last_q     <= s3_last_q;
      rd_owner_q    <= s3_owner_q;
      rd_user_q     <= s3_user_q;
      rd_terms_q    <= s3_sums_q;
      rd_dc_scale_q <= scale_t'(s3_new_scale_q) + scale_t'(s3_old_scale_q);
      rd_d0_scale_q <= scale_t'(s3_old_scale_q) <<< 1;
      rd_d1_scale_q <= scale_t'(s3_new_scale_q) <<< 1;
      for (int l = 0; l < MAX_LAYERS; l++) rd_sums_q[l] <= acc_q[s3_user_q[l]];
    end
  end

  // Select the operands of each shifter and adder
  logic                         al_valid_q;
  ctx_t                         al_ctx_q;
  pidx_t                        al_pidx_q;
  logic                         al_last_q;
  logic        [MAX_LAYERS-1:0] al_owner_q;
  user_t       [MAX_LAYERS-1:0] al_user_q;
  lane_align_t [MAX_LAYERS-1:0] al_lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_valid_q <= 1'b0;
    end else begin
      al_valid_q <= rd_valid_q && !ctx_flush[rd_ctx_q];
    end
  end

  always_ff @(posedge clk) begin
    al_ctx_q   <= rd_ctx_q;
    al_pidx_q  <= rd_pidx_q;
    al_last_q  <= rd_last_q;
    al_owner_q <= rd_owner_q;
    al_user_q  <= rd_user_q;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      logic used;
      used = rd_sums_q[l].used && !rd_clear_q;
      al_lane_q[l].dc_re <= pick(
          used, rd_sums_q[l].dc_re, rd_sums_q[l].dc_scale, rd_terms_q[l].dc_re, rd_dc_scale_q
      );
      al_lane_q[l].dc_im <= pick(
          used, rd_sums_q[l].dc_im, rd_sums_q[l].dc_scale, rd_terms_q[l].dc_im, rd_dc_scale_q
      );
      al_lane_q[l].d0 <= pick(
          used, rd_sums_q[l].d0, rd_sums_q[l].d0_scale, rd_terms_q[l].d0, rd_d0_scale_q
      );
      al_lane_q[l].d1 <= pick(
          used, rd_sums_q[l].d1, rd_sums_q[l].d1_scale, rd_terms_q[l].d1, rd_d1_scale_q
      );
      al_lane_q[l].dc_scale <= larger(used, rd_sums_q[l].dc_scale, rd_dc_scale_q);
      al_lane_q[l].d0_scale <= larger(used, rd_sums_q[l].d0_scale, rd_d0_scale_q);
      al_lane_q[l].d1_scale <= larger(used, rd_sums_q[l].d1_scale, rd_d1_scale_q);
    end
  end

  // Shift the operand to round
  logic                         sh_valid_q;
  ctx_t                         sh_ctx_q;
  pidx_t                        sh_pidx_q;
  logic                         sh_last_q;
  logic        [MAX_LAYERS-1:0] sh_owner_q;
  user_t       [MAX_LAYERS-1:0] sh_user_q;
  lane_shift_t [MAX_LAYERS-1:0] sh_lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_valid_q <= 1'b0;
    end else begin
      sh_valid_q <= al_valid_q && !ctx_flush[al_ctx_q];
    end
  end

  always_ff @(posedge clk) begin
    sh_ctx_q   <= al_ctx_q;
    sh_pidx_q  <= al_pidx_q;
    sh_last_q  <= al_last_q;
    sh_owner_q <= al_owner_q;
    sh_user_q  <= al_user_q;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      sh_lane_q[l].dc_re    <= shift_part(al_lane_q[l].dc_re);
      sh_lane_q[l].dc_im    <= shift_part(al_lane_q[l].dc_im);
      sh_lane_q[l].d0       <= shift_part(al_lane_q[l].d0);
      sh_lane_q[l].d1       <= shift_part(al_lane_q[l].d1);
      sh_lane_q[l].dc_scale <= al_lane_q[l].dc_scale;
      sh_lane_q[l].d0_scale <= al_lane_q[l].d0_scale;
      sh_lane_q[l].d1_scale <= al_lane_q[l].d1_scale;
    end
  end

  // Add, and write each owner's sums on a compare with its user
  logic                        sh_live;
  user_sums_t [MAX_LAYERS-1:0] lane_sum;
  user_sums_t [ MAX_USERS-1:0] acc_next;

  assign sh_live = sh_valid_q && !ctx_flush[sh_ctx_q];

  always_comb begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      lane_sum[l].used     = 1'b1;
      lane_sum[l].dc_re    = add_part(sh_lane_q[l].dc_re);
      lane_sum[l].dc_im    = add_part(sh_lane_q[l].dc_im);
      lane_sum[l].d0       = add_part(sh_lane_q[l].d0);
      lane_sum[l].d1       = add_part(sh_lane_q[l].d1);
      lane_sum[l].dc_scale = sh_lane_q[l].dc_scale;
      lane_sum[l].d0_scale = sh_lane_q[l].d0_scale;
      lane_sum[l].d1_scale = sh_lane_q[l].d1_scale;
    end
    for (int u = 0; u < MAX_USERS; u++) begin
      acc_next[u] = acc_q[u];
      for (int l = 0; l < MAX_LAYERS; l++) begin
        if (sh_owner_q[l] && (sh_user_q[l] == user_t'(u))) acc_next[u] = lane_sum[l];
      end
    end
  end

  // A flush of the context in the sums clears them at once and drops the
  // record in flight, which belongs to the same context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q        <= '0;
      snap_start_q <= 1'b0;
      snap_ctx_q   <= '0;
      snap_pidx_q  <= '0;
    end else begin
      snap_start_q <= 1'b0;
      if (acc_flush) begin
        acc_q <= '0;
      end else if (sh_live) begin
        if (sh_last_q) begin
          acc_q        <= '0;
          snap_start_q <= 1'b1;
          snap_ctx_q   <= sh_ctx_q;
          snap_pidx_q  <= sh_pidx_q;
        end else begin
          acc_q <= acc_next;
        end
      end
    end
  end

  // Keep the finished pass while its users drain one a cycle
  always_ff @(posedge clk) begin
    if (sh_live && sh_last_q) snap_q <= acc_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q      <= 1'b0;
      drain_user_q <= '0;
    end else if (ctx_flush[snap_ctx_q]) begin
      drain_q <= 1'b0;
    end else if (snap_start_q) begin
      drain_q      <= 1'b1;
      drain_user_q <= '0;
    end else if (drain_q) begin
      drain_user_q <= drain_user_q + user_t'(1);
      if (drain_user_q == user_t'(MAX_USERS - 1)) drain_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Correlation coefficient
  // --------------------------------------------------------------------------
  mag_tag_t               mag_in_tag;
  logic                   mag_valid;
  ctx_t                   mag_ctx;
  mag_tag_t               mag_tag;
  logic     [  MAG_W-1:0] mag;
  logic     [NUM_CTX-1:0] mag_busy;

  assign mag_in_tag = '{
          user: drain_user_q,
          d0: snap_q[drain_user_q].d0,
          d1: snap_q[drain_user_q].d1,
          scale:
          (
          snap_q[drain_user_q].dc_scale <<< 1
          ) -
          snap_q[drain_user_q].d0_scale
          -
          snap_q[drain_user_q].d1_scale
      };

  tce_stats_cordic_mag #(
      .tag_t(mag_tag_t)
  ) u_mag (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (ctx_flush),
      .in_valid (drain_q),
      .in_ctx   (snap_ctx_q),
      .in_tag   (mag_in_tag),
      .in_re    (SUM_W'(snap_q[drain_user_q].dc_re)),
      .in_im    (SUM_W'(snap_q[drain_user_q].dc_im)),
      .out_valid(mag_valid),
      .out_ctx  (mag_ctx),
      .out_tag  (mag_tag),
      .out_mag  (mag),
      .busy     (mag_busy)
  );

  // Take the logs
  logic                    r1_valid_q;
  ctx_t                    r1_ctx_q;
  user_t                   r1_user_q;
  logic                    r1_zero_q;
  logic signed [LOG_W+2:0] r1_log_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= mag_valid && !ctx_flush[mag_ctx];
    end
  end

  always_ff @(posedge clk) begin
    logic [6:0] mag_len;
    logic [6:0] d0_len;
    logic [6:0] d1_len;
    logic signed [LOG_W+2:0] mag_log;
    logic signed [LOG_W+2:0] d0_log;
    logic signed [LOG_W+2:0] d1_log;
    mag_len = bitlen_mag(mag);
    d0_len = bitlen_mag(MAG_W'(mag_tag.d0));
    d1_len = bitlen_mag(MAG_W'(mag_tag.d1));
    mag_log = (LOG_W + 3)'({mag_len - 7'd1, 8'd0}) +
        (LOG_W + 3)'(LOG_TABLE[log_index(mag, mag_len)]);
    d0_log = (LOG_W + 3)'({d0_len - 7'd1, 8'd0}) +
        (LOG_W + 3)'(LOG_TABLE[log_index(MAG_W'(mag_tag.d0), d0_len)]);
    d1_log = (LOG_W + 3)'({d1_len - 7'd1, 8'd0}) +
        (LOG_W + 3)'(LOG_TABLE[log_index(MAG_W'(mag_tag.d1), d1_len)]);
    r1_ctx_q  <= mag_ctx;
    r1_user_q <= mag_tag.user;
    r1_zero_q <= (mag == '0) || (mag_tag.d0 <= '0) || (mag_tag.d1 <= '0);
    r1_log_q  <= (mag_log <<< 1) - d0_log - d1_log + ((LOG_W + 3)'(mag_tag.scale) <<< 8);
  end

  // Go back from the log
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doppler_valid <= 1'b0;
    end else begin
      doppler_valid <= r1_valid_q && !ctx_flush[r1_ctx_q];
    end
  end

  always_ff @(posedge clk) begin
    logic signed [LOG_W+2:0] half;
    logic signed [LOG_W+2:0] whole;
    logic [6:0] shift;
    logic [16:0] value;
    half  = r1_log_q >>> 1;
    whole = half >>> 8;
    shift = 7'(-32'(whole));
    if (shift > 7'd17) value = '0;
    else if (shift == '0) value = 17'(EXP_TABLE[6'(half[7:0]>>2)]);
    else value = 17'((32'(EXP_TABLE[6'(half[7:0]>>2)]) + (32'd1 << (shift - 7'd1))) >> shift);
    doppler.ctx <= r1_ctx_q;
    doppler.user <= r1_user_q;
    doppler.pidx <= snap_pidx_q;
    doppler.rho_valid <= !r1_zero_q;
    if (r1_zero_q) doppler.rho <= '0;
    else if ((half > 0) || (value > 17'd32767)) doppler.rho <= RHO_W'(32767);
    else doppler.rho <= RHO_W'(value);
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = mag_busy[c] || (drain_q && (snap_ctx_q == ctx_t'(c)))
              || (snap_start_q && (snap_ctx_q == ctx_t'(c)))
              || ((phase_q != '0) && (s1_ctx_q == ctx_t'(c)))
              || (s2_valid_q && (s2_ctx_q == ctx_t'(c)))
              || (s3_valid_q && (s3_ctx_q == ctx_t'(c)))
              || (rd_valid_q && (rd_ctx_q == ctx_t'(c)))
              || (al_valid_q && (al_ctx_q == ctx_t'(c)))
              || (sh_valid_q && (sh_ctx_q == ctx_t'(c)))
              || (r1_valid_q && (r1_ctx_q == ctx_t'(c)))
              || (doppler_valid && (doppler.ctx == ctx_t'(c)));
    end
  end

`ifndef SYNTHESIS
  // Assertions
  owners_distinct_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_valid_q |-> !(s3_owner_q[0] && s3_owner_q[1] && s3_user_q[0] == s3_user_q[1])
      && !(s3_owner_q[0] && s3_owner_q[2] && s3_user_q[0] == s3_user_q[2])
      && !(s3_owner_q[0] && s3_owner_q[3] && s3_user_q[0] == s3_user_q[3])
      && !(s3_owner_q[1] && s3_owner_q[2] && s3_user_q[1] == s3_user_q[2])
      && !(s3_owner_q[1] && s3_owner_q[3] && s3_user_q[1] == s3_user_q[3])
      && !(s3_owner_q[2] && s3_owner_q[3] && s3_user_q[2] == s3_user_q[3]));

  drain_not_overrun_a :
  assert property (@(posedge clk) disable iff (!rst_n) drain_q |-> !(sh_valid_q && sh_last_q));

  one_update_at_a_time_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    s3_valid_q |-> !(rd_valid_q || al_valid_q || sh_valid_q));
`endif

endmodule
