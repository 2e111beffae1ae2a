// Checks of one user on its own
module tce_job_own
  import tce_pkg::*;
  import tce_job_pkg::*;
#(
    parameter tce_cfg_t          CFG           = tce_pkg::TCE_CFG,
    parameter bit                IRC_SUPPORT   = 1'b1,
    parameter logic        [7:0] EST_SUPPORT   = 8'b0001_1111,
    parameter int unsigned       LAYER_SUPPORT = CFG.num_layers
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             load,
    input  logic                             check,
    input  user_cfg_t                        entry,
    input  logic        [         END_W-1:0] entry_end,
    input  prb_t                             carrier_prb,
    input  logic        [               2:0] pilot_num,
    input  sym_t        [MAX_PILOT_SYMS-1:0] pilot_pos,
    output check_user_t                      cur,
    output reject_e                          code,
    output logic        [          SC_W+1:0] pilot_num_raw,
    output logic        [MAX_PILOT_SYMS-1:0] pidx
);

  localparam int unsigned NUM_W = SC_W + 2;
  localparam int unsigned LAYER_LIMIT = (LAYER_SUPPORT < CFG.num_layers) ? LAYER_SUPPORT : CFG.num_layers;
  localparam logic [3:0] LAST_SYMBOL = 4'(SYMS_PER_SLOT - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur           <= '0;
      code          <= REJ_NONE;
      pilot_num_raw <= '0;
      pidx          <= '0;
    end else if (load) begin
      cur <= user_fields(entry, entry_end);
    end else if (check) begin
      logic [               3:0] comb_size;
      logic                      rx_ok;
      logic                      est_ok;
      logic                      shift_high;
      logic                      own_collide;
      logic                      own_skew;
      logic [               2:0] first_re;
      logic [         NUM_W-1:0] subcarriers;
      logic [MAX_PILOT_SYMS-1:0] in_range;
      comb_size = comb_factor(cur.comb);
      rx_ok = (cur.rx_mode == RX_MRC) || (cur.rx_mode == RX_MMSE)
          || ((cur.rx_mode == RX_MMSE_IRC) && IRC_SUPPORT && CFG.en_irc);
      est_ok = (4'(cur.est_policy) < 4'd8) && EST_SUPPORT[cur.est_policy]
          && ((cur.est_policy != EST_LMMSE) || CFG.en_lmmse);
      shift_high = 1'b0;
      own_collide = 1'b0;
      own_skew = 1'b0;
      for (int a = 0; a < MAX_PORTS; a++) begin
        if (3'(a) < cur.layers) begin
          shift_high = shift_high || cur.cshift[a][3];
          for (int b = a + 1; b < MAX_PORTS; b++) begin
            if (3'(b) < cur.layers) begin
              if ((cur.cover_code[a] == cur.cover_code[b]) && (cur.cshift[a] == cur.cshift[b])) begin
                own_collide = 1'b1;
              end
              if (!shifts_orthogonal(
                      effective_shift(
                          cur.cover_code[a], cur.cshift[a][2:0]
                      ),
                      effective_shift(
                          cur.cover_code[b], cur.cshift[b][2:0])
                  )) begin
                own_skew = 1'b1;
              end
            end
          end
        end
      end
      for (int p = 0; p < MAX_PILOT_SYMS; p++) begin
        in_range[p] = (3'(p) < pilot_num) && (pilot_pos[p] >= cur.sym_first)
            && (pilot_pos[p] <= cur.sym_last);
      end

      if (cur.prb_count == '0) begin
        code <= REJ_ZERO_PRB;
      end else if (cur.prb_end > END_W'(carrier_prb)) begin
        code <= REJ_PRB_RANGE;
      end else if ((cur.layers == '0) || (32'(cur.layers) > LAYER_LIMIT)) begin
        code <= REJ_LAYERS;
      end else if ((cur.sym_first > cur.sym_last) || (cur.sym_last > LAST_SYMBOL)) begin
        code <= REJ_SYM_RANGE;
      end else if ((2'(cur.comb) == 2'd3) || (4'(cur.comb_offset) >= comb_size) || !rx_ok
                   || !est_ok || shift_high) begin
        code <= REJ_UNSUPPORTED;
      end else if (own_collide) begin
        code <= REJ_PORT_COLLIDE;
      end else if (own_skew) begin
        code <= REJ_NOT_ORTHO;
      end else if (in_range == '0) begin
        code <= REJ_NO_PILOT;
      end else begin
        code <= REJ_NONE;
      end

      // The comb is aligned to carrier subcarrier zero, and 12 x PRB is a
      // multiple of 8 only on even PRBs.
      first_re = cur.comb_offset;
      if ((cur.comb == COMB_8) && cur.prb_start[0]) begin
        first_re = cur.comb_offset - 3'd4;
      end
      first_re = first_re & 3'(comb_size - 4'd1);
      subcarriers = NUM_W'(cur.prb_count) * NUM_W'(SC_PER_PRB);
      pilot_num_raw <= subcarriers - NUM_W'(first_re) + NUM_W'(comb_size) - NUM_W'(1);
      pidx <= in_range;
    end
  end

endmodule
