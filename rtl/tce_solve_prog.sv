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

  // Phase that follows the last layer row of a phase
  function automatic phase_e phase_after(input phase_e phase);
    unique case (phase)
      PH_A: return PH_RNDA;
      PH_RNDA: return PH_GRAM;
      PH_GRAM: return PH_CHOL;
      PH_Z: return PH_RNDZ;
      PH_RNDZ: return PH_V;
      PH_V: return PH_RNDV;
      PH_RNDV: return PH_U;
      PH_U: return PH_RNDW;
      PH_RNDW: return PH_SQ;
      PH_SQ: return PH_NV;
      default: return PH_END;
    endcase
  endfunction

  // Move to the next layer row, or to the next phase after the last one
  function automatic thread_ctx_t next_row(input thread_ctx_t current);
    thread_ctx_t result;
    result = current;
    if (current.j == LAST_LAYER) begin
      result.j = '0;
      result.phase = phase_after(current.phase);
    end else begin
      result.j = current.j + 3'd1;
    end
    return result;
  endfunction

  // Move to the other half, then to the next term, then to the next row
  function automatic thread_ctx_t next_term(input thread_ctx_t current, input logic split,
                                            input logic k_end, input logic [2:0] k_restart);
    thread_ctx_t result;
    result = current;
    if (!current.h && split) begin
      result.h = 1'b1;
    end else if (!k_end) begin
      result.h = 1'b0;
      result.k = current.k + 3'd1;
    end else begin
      result   = next_row(current);
      result.h = 1'b0;
      result.k = (current.j == LAST_LAYER) ? 3'd0 : k_restart;
    end
    return result;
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
            next.step = 3'd0;
            if (ctx.j == last_idx) begin
              next.j = '0;
              next.phase = ctx.fac ? PH_Z : PH_A;
            end else begin
              next.j = ctx.j + 3'd1;
            end
          end
        end

        // Whiten the channel (A = Kr Hn), and form Z = An^H Kr, rows l = j over antennas i = k
        PH_A, PH_Z: begin
          if (mrc) begin
            op   = (ctx.phase == PH_A) ? OP_AMRC : OP_ZMRC;
            last = 1'b1;
            next = next_row(ctx);
          end else begin
            op = (ctx.phase == PH_A) ? OP_DOTA : OP_Z;
            if (ctx.phase == PH_A) begin
              first = (ctx.h == 1'b0);
              last  = (ctx.h == top_half(ctx.k));
            end else begin
              first = (ctx.k == (ctx.h ? 3'(CMUL_LANES) : 3'd0));
              last  = (ctx.k == LAST_ANT);
            end
            next = next_term(ctx, top_half(ctx.k), ctx.k == LAST_ANT, 3'd0);
          end
        end

        // Round a result row
        PH_RNDA, PH_RNDZ, PH_RNDV, PH_RNDW: begin
          unique case (ctx.phase)
            PH_RNDA: op = OP_RNDA;
            PH_RNDZ: op = OP_RNDZ;
            PH_RNDV: op = OP_RNDV;
            default: op = OP_RNDW;
          endcase
          last   = (ctx.j == LAST_LAYER);
          next   = next_row(ctx);
          next.k = '0;
          next.h = 1'b0;
        end

        // Gram matrix by columns, G[l][m] with l = k and m = j
        PH_GRAM: begin
          op = OP_DOTG;
          first = (ctx.h == 1'b0);
          last = (ctx.h == WIDE);
          next = next_term(ctx, WIDE, mrc || ctx.k == LAST_LAYER, ctx.j + 3'd1);
          if (next.phase == PH_CHOL) begin
            next.fac  = 1'b1;
            next.step = 3'd0;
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
          last = (ctx.k == k_last);
          next = next_term(ctx, WIDE, ctx.k == k_last,
                           (ctx.phase == PH_V && !mrc) ? 3'd0 : ctx.j + 3'd1);
        end

        // Column sums of |Km|^2, row k = j
        PH_SQ: begin
          op   = OP_SQ;
          next = next_row(ctx);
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
