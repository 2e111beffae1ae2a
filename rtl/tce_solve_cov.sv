// Solver loaded covariance
module tce_solve_cov
  import tce_pkg::*;
  import tce_solve_pkg::*;
#(
    parameter tce_cfg_t    CFG  = TCE_CFG,
    parameter type         in_t = lane_in_t,
    parameter int unsigned CAND = CAND_PASS0
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic cancel,
    input in_t seg_in,
    output mat_t [MAX_ANT-1:0][MAX_ANT-1:0] rn,
    output sexp_t er,
    output logic fail,
    output logic done
);

  localparam int unsigned NA = CFG.num_antennas;
  localparam int unsigned DIAG_W = 64;

  typedef logic [MAX_ANT-1:0][MAX_ANT-1:0][5:0] cov_index_t;
  typedef logic [MAX_ANT-1:0][5:0] cov_diag_t;

  // Index of entry (i, j), i <= j, in the covariance of the segment record
  function automatic cov_index_t cov_index_table();
    cov_index_t table_out;
    for (int i = 0; i < MAX_ANT; i++) begin
      for (int j = 0; j < MAX_ANT; j++) begin
        table_out[i][j] = (i <= j) ? 6'(8 * i - i * (i - 1) / 2 + (j - i)) : '0;
      end
    end
    return table_out;
  endfunction

  function automatic cov_diag_t cov_diag_table();
    cov_diag_t table_out;
    for (int i = 0; i < MAX_ANT; i++) table_out[i] = 6'(8 * i - i * (i - 1) / 2);
    return table_out;
  endfunction

  localparam cov_index_t COV_INDEX = cov_index_table();
  localparam cov_diag_t COV_DIAG = cov_diag_table();

  typedef enum logic [2:0] {
    COV_IDLE,
    COV_LOADING,
    COV_PEAK,
    COV_SHIFT,
    COV_ROWS
  } cov_state_e;

  cov_state_e state_q;
  idx_t row_q;

  logic irc_mode;
  logic pass0;

  assign irc_mode = CFG.en_irc && seg_in.irc;
  assign pass0    = (CAND == CAND_PASS0);

  // Diagonal entry i of C before the loading
  function automatic logic signed [DIAG_W-1:0] diag_entry(input int i);
    if (!irc_mode) return DIAG_W'(seg_in.noise_mant);
    return seg_in.cov[COV_DIAG[i]].re[23] ? '0 : DIAG_W'(seg_in.cov[COV_DIAG[i]].re);
  endfunction

  // --------------------------------------------------------------------------
  // Sequencing
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= COV_IDLE;
      row_q   <= '0;
    end else if (cancel) begin
      state_q <= COV_IDLE;
    end else begin
      unique case (state_q)
        COV_IDLE:    if (start) state_q <= COV_LOADING;
        COV_LOADING: state_q <= COV_PEAK;
        COV_PEAK:    state_q <= COV_SHIFT;
        COV_SHIFT: begin
          row_q   <= '0;
          state_q <= COV_ROWS;
        end
        COV_ROWS: begin
          row_q <= row_q + idx_t'(1);
          if (fail || row_q == idx_t'(NA - 1)) state_q <= COV_IDLE;
        end
        default:     state_q <= COV_IDLE;
      endcase
    end
  end

  assign done = (state_q == COV_ROWS) && (fail || row_q == idx_t'(NA - 1));

  // --------------------------------------------------------------------------
  // Loading, largest diagonal and shift
  // --------------------------------------------------------------------------
  logic signed [DIAG_W-1:0] loading_q;
  logic signed [DIAG_W-1:0] diag_max_q;
  logic signed [DIAG_W-1:0] peak_q;
  sexp_t frame_exp_q;
  sexp_t shift_q;
  logic fail_q;

  always_ff @(posedge clk) begin
    // Find the loading and the largest diagonal entry
    if (state_q == COV_LOADING) begin
      logic signed [DIAG_W-1:0] loading;
      logic signed [DIAG_W-1:0] diag_max;
      if (irc_mode) begin
        frame_exp_q <= seg_in.cov_exp;
        loading = shift_sat(
          DIAG_W'(seg_in.noise_mant),
          int'(seg_in.cov_exp) - int'(seg_in.noise_exp) + (pass0 ? 4 : -3),
          62
        );
      end else begin
        frame_exp_q <= seg_in.noise_exp;
        loading = pass0 ? '0 : DIAG_W'(seg_in.noise_mant) * DIAG_W'(8);
      end
      if (loading > (64'sd1 <<< 40)) loading = 64'sd1 <<< 40;
      diag_max = '0;
      for (int i = 0; i < NA; i++) begin
        if (diag_entry(i) > diag_max) diag_max = diag_entry(i);
      end
      loading_q  <= loading;
      diag_max_q <= diag_max;
    end

    // Add the loading to the largest diagonal entry
    if (state_q == COV_PEAK) peak_q <= diag_max_q + loading_q;

    // Choose the shift that gives an even exponent
    if (state_q == COV_SHIFT) begin
      int len;
      int shift;
      len   = int'(bitlen(128'(peak_q)));
      shift = (((int'(frame_exp_q) + len) & 1) == 0) ? len - 44 : len - 43;
      shift_q <= sexp_t'(shift);
      fail_q <= (len == 0);
      er <= sexp_t'(int'(frame_exp_q) + shift + 44);
    end

    // Normalize one row of the Hermitian matrix
    // The entries are picked by a compare with each constant row, because an
    // index table looked up by row_q became a ROM above the flow's memory limit.
    if (state_q == COV_ROWS) begin
      for (int j = 0; j < MAX_ANT; j++) begin
        logic signed [DIAG_W-1:0] entry_re;
        logic signed [DIAG_W-1:0] entry_im;
        mat_t                     entry;
        entry_re = '0;
        entry_im = '0;
        for (int r = 0; r < MAX_ANT; r++) begin
          if (idx_t'(r) == row_q) begin
            if (j == r) begin
              entry_re = diag_entry(j) + loading_q;
            end else if (irc_mode && j < r) begin
              entry_re = DIAG_W'(seg_in.cov[COV_INDEX[j][r]].re);
              entry_im = -DIAG_W'(seg_in.cov[COV_INDEX[j][r]].im);
            end
          end
        end
        entry.re = MAT_W'(shift_sat(entry_re, int'(shift_q), MAT_W));
        entry.im = MAT_W'(shift_sat(entry_im, int'(shift_q), MAT_W));
        for (int r = 0; r < MAX_ANT; r++) begin
          if (idx_t'(r) == row_q) rn[r][j] <= entry;
        end
      end
    end
  end

  assign fail = fail_q;

  // The covariance step reads neither the channel nor its exponent
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_seg;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_seg = ^{seg_in.hn, seg_in.valid, seg_in.chan_exp};

endmodule
