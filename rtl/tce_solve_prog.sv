// Candidate program: the operation of a turn and the next position
module tce_solve_prog
  import tce_pkg::*;
  import tce_solve_pkg::*;
#(
    parameter int unsigned NA = 8
) (
    input thread_ctx_t ctx,
    output op_e op,
    output logic first,
    output logic last,
    output thread_ctx_t next
);

  localparam logic [2:0] LAST_ANT = 3'(NA - 1);
  localparam logic [2:0] LAST_LAYER = 3'(MAX_LAYERS - 1);
  localparam logic WIDE = NA > CMUL_LANES;

  logic       mrc;
  logic [2:0] last_idx;

  assign mrc = (ctx.cand == 2'(CAND_MRC));
  assign last_idx = ctx.fac ? LAST_LAYER : LAST_ANT;

  // Last half that holds index x of a word
  function automatic logic top_half(input logic [2:0] x);
    return WIDE && x >= 3'(CMUL_LANES);
  endfunction

  // Give the term range a value on every path, because a variable left unassigned
  // on some path of an always_comb holds its value and forms a loop in synthesis
  always_comb begin
    logic [2:0] k_first;
    logic [2:0] k_last;
    op = OP_NOP;
    first = 1'b0;
    last = 1'b0;
    next = ctx;
    k_first = '0;
    k_last = '0;

    if (!ctx.active || ctx.phase == PH_END) begin
      op = OP_NOP;
    end else if (ctx.fail && ctx.phase != PH_FAIL) begin
      op = OP_FAIL;
      next.phase = PH_END;
    end else begin
      unique case (ctx.phase)
        // Factor column by column
        PH_CHOL: begin
          unique case (ctx.step)
            3'd0: begin
              if (ctx.j == '0) begin
                op = OP_BASE;
                next.step = 3'd1;
              end else begin
                op = OP_CHOL;
                first = (ctx.k == '0);
                if (ctx.h == 1'b0 && WIDE && !ctx.fac) begin
                  next.h = 1'b1;
                end else begin
                  next.h = top_half(ctx.j);
                  if (ctx.k == ctx.j - 3'd1) next.step = 3'd1;
                  else next.k = ctx.k + 3'd1;
                end
              end
            end
            3'd1: begin
              op = OP_PIVOT;
              next.step = 3'd2;
            end
            3'd2: begin
              op = OP_WAIT;
              next.step = 3'd3;
            end
            default: begin
              op = OP_SCALE;
              next.step = 3'd0;
              next.k = '0;
              if (ctx.j == last_idx) begin
                next.phase = PH_INV;
                next.j = '0;
                next.h = 1'b0;
                next.step = 3'd1;
              end else begin
                next.j = ctx.j + 3'd1;
                next.h = !ctx.fac && top_half(ctx.j + 3'd1);
              end
            end
          endcase
        end

        // Invert the factor row by row
        PH_INV: begin
          if (ctx.step == 3'd0) begin
            op = OP_INV;
            first = (ctx.k == (ctx.h ? 3'(CMUL_LANES) : 3'd0));
            if (ctx.h == 1'b0 && !ctx.fac && top_half(ctx.k)) begin
              next.h = 1'b1;
            end else begin
              next.h = 1'b0;
              if (ctx.k == ctx.j - 3'd1) next.step = 3'd1;
              else next.k = ctx.k + 3'd1;
            end
          end else begin
            op = OP_ROWFIN;
            next.k = '0;
            next.h = 1'b0;
            if (ctx.j == last_idx) begin
              next.j = '0;
              next.step = 3'd0;
              next.phase = ctx.fac ? PH_Z : PH_A;
            end else begin
              next.j = ctx.j + 3'd1;
              next.step = 3'd0;
            end
          end
        end

        // Whiten the channel, A = Kr Hn
        PH_A: begin
          if (mrc) begin
            op   = OP_AMRC;
            last = 1'b1;
            if (ctx.j == LAST_LAYER) begin
              next.j = '0;
              next.phase = PH_RNDA;
            end else begin
              next.j = ctx.j + 3'd1;
            end
          end else begin
            op = OP_DOTA;
            first = (ctx.h == 1'b0);
            last = (ctx.h == top_half(ctx.k));
            if (ctx.h == 1'b0 && top_half(ctx.k)) begin
              next.h = 1'b1;
            end else begin
              next.h = 1'b0;
              if (ctx.k == LAST_ANT) begin
                next.k = '0;
                if (ctx.j == LAST_LAYER) begin
                  next.j = '0;
                  next.phase = PH_RNDA;
                end else begin
                  next.j = ctx.j + 3'd1;
                end
              end else begin
                next.k = ctx.k + 3'd1;
              end
            end
          end
        end

        PH_RNDA, PH_RNDZ, PH_RNDV, PH_RNDW: begin
          unique case (ctx.phase)
            PH_RNDA: op = OP_RNDA;
            PH_RNDZ: op = OP_RNDZ;
            PH_RNDV: op = OP_RNDV;
            default: op = OP_RNDW;
          endcase
          last   = (ctx.j == LAST_LAYER);
          next.k = '0;
          next.h = 1'b0;
          if (ctx.j == LAST_LAYER) begin
            next.j = '0;
            unique case (ctx.phase)
              PH_RNDA: next.phase = PH_GRAM;
              PH_RNDZ: next.phase = PH_V;
              PH_RNDV: next.phase = PH_U;
              default: next.phase = PH_SQ;
            endcase
          end else begin
            next.j = ctx.j + 3'd1;
          end
        end

        // Gram matrix by columns, G[l][m] with l = k and m = j
        PH_GRAM: begin
          op = OP_DOTG;
          first = (ctx.h == 1'b0);
          last = (ctx.h == WIDE);
          if (ctx.h == 1'b0 && WIDE) begin
            next.h = 1'b1;
          end else begin
            next.h = 1'b0;
            if (mrc || ctx.k == LAST_LAYER) begin
              if (ctx.j == LAST_LAYER) begin
                next.phase = PH_CHOL;
                next.fac = 1'b1;
                next.j = '0;
                next.k = '0;
                next.step = 3'd0;
              end else begin
                next.j = ctx.j + 3'd1;
                next.k = ctx.j + 3'd1;
              end
            end else begin
              next.k = ctx.k + 3'd1;
            end
          end
        end

        // Z = An^H Kr, rows l = j over antennas i = k
        PH_Z: begin
          if (mrc) begin
            op   = OP_ZMRC;
            last = 1'b1;
            if (ctx.j == LAST_LAYER) begin
              next.j = '0;
              next.phase = PH_RNDZ;
            end else begin
              next.j = ctx.j + 3'd1;
            end
          end else begin
            op = OP_Z;
            first = (ctx.k == (ctx.h ? 3'(CMUL_LANES) : 3'd0));
            last = (ctx.k == LAST_ANT);
            if (ctx.h == 1'b0 && top_half(ctx.k)) begin
              next.h = 1'b1;
            end else begin
              next.h = 1'b0;
              if (ctx.k == LAST_ANT) begin
                next.k = '0;
                if (ctx.j == LAST_LAYER) begin
                  next.j = '0;
                  next.phase = PH_RNDZ;
                end else begin
                  next.j = ctx.j + 3'd1;
                end
              end else begin
                next.k = ctx.k + 3'd1;
              end
            end
          end
        end

        // V = Km Zn and U = Km^H Vn, rows l = j over terms k
        PH_V, PH_U: begin
          op = (ctx.phase == PH_V) ? OP_V : OP_U;
          if (ctx.phase == PH_V) begin
            k_first = mrc ? ctx.j : 3'd0;
            k_last  = ctx.j;
          end else begin
            k_first = ctx.j;
            k_last  = mrc ? ctx.j : LAST_LAYER;
          end
          first = (ctx.k == k_first);
          last  = (ctx.k == k_last);
          if (ctx.h == 1'b0 && WIDE) begin
            next.h = 1'b1;
          end else begin
            next.h = 1'b0;
            if (ctx.k == k_last) begin
              if (ctx.j == LAST_LAYER) begin
                next.j = '0;
                next.k = '0;
                next.phase = (ctx.phase == PH_V) ? PH_RNDV : PH_RNDW;
              end else begin
                next.j = ctx.j + 3'd1;
                if (ctx.phase == PH_V) next.k = mrc ? ctx.j + 3'd1 : 3'd0;
                else next.k = ctx.j + 3'd1;
              end
            end else begin
              next.k = ctx.k + 3'd1;
            end
          end
        end

        // Column sums of |Km|^2, row k = j
        PH_SQ: begin
          op = OP_SQ;
          if (ctx.j == LAST_LAYER) begin
            next.j = '0;
            next.phase = PH_NV;
          end else begin
            next.j = ctx.j + 3'd1;
          end
        end

        PH_NV: begin
          op = OP_NV;
          next.phase = PH_END;
        end

        PH_FAIL: begin
          op = OP_FAIL;
          next.phase = PH_END;
        end

        default: op = OP_NOP;
      endcase
    end
  end

endmodule
