// Pair checks and layer load of one user against the users below it
module tce_job_pair
  import tce_pkg::*;
  import tce_job_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   clear,
    input  logic                                   issue,
    input  user_t                                  step,
    input  logic                                   step_last,
    // The receiver and estimator play no part in a pair
    /* verilator lint_off UNUSEDSIGNAL */
    input  check_user_t                            cur,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the PRB range, layers and check fields of a user are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  user_cfg_t   [MAX_USERS-1:0]            users,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [MAX_USERS-1:0][END_W-1:0] ends,
    input  logic        [MAX_USERS-1:0]            accepted,
    output reject_e                                pair_code,
    output logic        [MAX_USERS-1:0]            group,
    output logic        [   LOAD_W-1:0]            max_load
);

  logic                        s1_valid_q;
  logic                        s1_self_q;
  user_t                       s1_user_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The receiver and estimator of the other user play no part in a pair
  check_user_t                 s1_other_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        s2_valid_q;
  user_t                       s2_user_q;
  reject_e                     s2_code_q;
  logic                        s2_group_q;
  logic                        s2_point_q;
  logic        [MAX_USERS-1:0] s2_cover_q;
  logic                        s3_point_q;
  logic        [   LOAD_W-1:0] s3_load_q;

  // Adder tree of the layers of the users that hold a PRB
  function automatic logic [LOAD_W-1:0] layer_sum(logic [MAX_USERS-1:0] holds);
    logic [LOAD_W-1:0] level[MAX_USERS];
    for (int j = 0; j < MAX_USERS; j++) begin
      level[j] = holds[j] ? LOAD_W'(users[j].layers) : '0;
    end
    for (int width = MAX_USERS / 2; width >= 1; width = width / 2) begin
      for (int j = 0; j < width; j++) begin
        level[j] = level[2*j] + level[2*j+1];
      end
    end
    return level[0];
  endfunction

  // Read the other user
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_self_q  <= 1'b0;
      s1_user_q  <= '0;
      s1_other_q <= '0;
    end else begin
      s1_valid_q <= issue;
      s1_self_q  <= step_last;
      s1_user_q  <= step;
      s1_other_q <= user_fields(users[step], ends[step]);
    end
  end

  // Compare the user with one other
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_user_q  <= '0;
      s2_code_q  <= REJ_NONE;
      s2_group_q <= 1'b0;
      s2_point_q <= 1'b0;
      s2_cover_q <= '0;
    end else begin
      logic          overlap;
      logic          same_symbols;
      logic          res_meet;
      logic          same_comb;
      logic          same_range;
      logic          codes_equal;
      logic          codes_skew;
      logic    [2:0] min_size;
      prb_t          point;
      logic          other_valid;
      reject_e       code;

      other_valid = !s1_self_q && accepted[s1_user_q];
      overlap = (END_W'(cur.prb_start) < s1_other_q.prb_end)
          && (END_W'(s1_other_q.prb_start) < cur.prb_end);
      same_symbols = (cur.sym_first == s1_other_q.sym_first)
          && (cur.sym_last == s1_other_q.sym_last);
      min_size = (cur.comb < s1_other_q.comb) ? 3'(comb_factor(cur.comb) - 4'd1) :
          3'(comb_factor(s1_other_q.comb) - 4'd1);
      res_meet = ((cur.comb_offset ^ s1_other_q.comb_offset) & min_size) == '0;
      same_comb = (cur.comb == s1_other_q.comb) && (cur.comb_offset == s1_other_q.comb_offset);
      same_range = (cur.prb_start == s1_other_q.prb_start)
          && (cur.prb_count == s1_other_q.prb_count);
      codes_equal = 1'b0;
      codes_skew = 1'b0;
      for (int a = 0; a < MAX_PORTS; a++) begin
        for (int b = 0; b < MAX_PORTS; b++) begin
          if ((3'(a) < cur.layers) && (3'(b) < s1_other_q.layers)) begin
            if ((cur.cover_code[a] == s1_other_q.cover_code[b])
                && (cur.cshift[a] == s1_other_q.cshift[b])) begin
              codes_equal = 1'b1;
            end
            if (!shifts_orthogonal(
                    effective_shift(
                        cur.cover_code[a], cur.cshift[a][2:0]
                    ),
                    effective_shift(
                        s1_other_q.cover_code[b], s1_other_q.cshift[b][2:0])
                )) begin
              codes_skew = 1'b1;
            end
          end
        end
      end

      code = REJ_NONE;
      if (other_valid && overlap) begin
        if (!same_symbols) begin
          code = REJ_SYM_RANGE;
        end else if (res_meet && (!same_comb || !same_range)) begin
          code = REJ_PORT_COLLIDE;
        end else if (res_meet && codes_equal) begin
          code = REJ_PORT_COLLIDE;
        end else if (res_meet && codes_skew) begin
          code = REJ_NOT_ORTHO;
        end
      end

      // Layer load is taken at the user's own start and at every start of
      // an accepted user inside its range
      point = s1_self_q ? cur.prb_start : s1_other_q.prb_start;
      s2_point_q <= s1_valid_q && (s1_self_q || (other_valid
          && (s1_other_q.prb_start >= cur.prb_start)
          && (END_W'(s1_other_q.prb_start) < cur.prb_end)));
      for (int j = 0; j < MAX_USERS; j++) begin
        s2_cover_q[j] <= accepted[j] && (users[j].prb_start <= point) && (END_W'(point) < ends[j]);
      end

      s2_valid_q <= s1_valid_q;
      s2_user_q  <= s1_user_q;
      s2_code_q  <= code;
      s2_group_q <= other_valid && overlap && same_comb;
    end
  end

  // Sum the layer load at the point
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_point_q <= 1'b0;
      s3_load_q  <= '0;
    end else begin
      s3_point_q <= s2_point_q;
      s3_load_q  <= LOAD_W'(cur.layers) + layer_sum(s2_cover_q);
    end
  end

  // Keep the first pair failure and the highest load
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_code <= REJ_NONE;
      group     <= '0;
      max_load  <= '0;
    end else if (clear) begin
      pair_code <= REJ_NONE;
      group     <= '0;
      max_load  <= '0;
    end else begin
      if (s2_valid_q && (pair_code == REJ_NONE)) begin
        pair_code <= s2_code_q;
      end
      if (s2_valid_q && s2_group_q) begin
        group[s2_user_q] <= 1'b1;
      end
      if (s3_point_q && (s3_load_q > max_load)) begin
        max_load <= s3_load_q;
      end
    end
  end

endmodule
