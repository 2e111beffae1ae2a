// LS unit shared types
package tce_ls_pkg;
  import tce_pkg::*;

  localparam int unsigned PORT_LANES = MAX_PORTS;
  localparam int unsigned DESPREAD_SLOTS = MAX_PORTS;
  localparam int unsigned SEQ_W = 6;
  localparam int unsigned WORD_W = $clog2(PILOT_STORE_WORDS);
  localparam int unsigned COUNT_W = SC_W + 1;
  localparam int unsigned ROT_W = 33;
  localparam int unsigned ACC_W = ROT_W + 2;
  localparam int unsigned PRODUCT_W = 33;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic signed [ROT_W-1:0] rot_part_t;

  typedef struct packed {
    rot_part_t im;
    rot_part_t re;
  } rot_t;

  // Static geometry of one user, derived from its context entry
  typedef struct packed {
    logic               inside_ok;
    sc_t                first_sc;
    sc_t                end_sc;
    sc_t                first_pilot;
    sc_t                comb_mask;
    logic [2:0]         comb_log2;
    logic [2:0]         offset;
    logic [COUNT_W-1:0] count;
    logic [SC_W-1:0]    last_block;
    logic               multi;
    logic [2:0]         layers;
    logic [3:0][2:0]    shift;
    word_t              base;
  } user_geo_t;

  typedef user_geo_t [MAX_USERS-1:0] ctx_geo_t;

  // One port on one pilot RE
  typedef struct packed {
    logic            valid;
    user_t           user;
    port_t           port;
    logic            multi;
    logic [2:0]      comb_log2;
    logic [SC_W-1:0] k;
    logic [2:0]      code;
    word_t           word;
    logic            reg_add;
    logic            reg_clear;
    logic            reg_end;
    logic            tail_add;
    logic            tail_clear;
    logic            tail_end;
    logic            block_parity;
    logic            last_parity;
    logic            emit_first;
    logic            emit_last;
    logic            slot_open;
    logic            slot_close;
  } lane_t;

  // Tags of one item through the arithmetic
  typedef struct packed {
    ctx_t  ctx;
    pidx_t pidx;
    sym_t  sym;
    sc_t   sc;
    logic  group;
    logic  new_sc;
    logic  new_sym;
    logic  re_last;
    logic  re_fault;
    seq_t  seq;
  } calc_tag_t;

  // Flush generation of a context, counted in tce_ls for both passes
  localparam int unsigned EST_GEN_W = 2;

  typedef logic [EST_GEN_W-1:0] est_gen_t;

  // Estimation pass walk and read items

  typedef struct packed {
    est_gen_t gen;
    ctx_t     ctx;
    slot_t    slot;
    sym_t     sym;
    pidx_t    pidx;
    rslot_t   rslot;
    sc_t      sc;
    logic     pre;
    logic     re_last;
    logic     first;
  } est_walk_t;

  typedef struct packed {
    est_walk_t              walk;
    logic                   new_sym;
    lane_t [PORT_LANES-1:0] lanes;
  } est_decoded_t;

  typedef struct packed {
    est_gen_t               gen;
    ctx_t                   ctx;
    slot_t                  slot;
    sym_t                   sym;
    pidx_t                  pidx;
    rslot_t                 rslot;
    sc_t                    sc;
    logic                   pre;
    logic                   new_sym;
    logic                   re_last;
    seq_t                   seq;
    lane_t [PORT_LANES-1:0] lanes;
  } est_item_t;

  function automatic logic est_live(est_gen_t gen, ctx_t ctx, est_gen_t [NUM_CTX-1:0] current,
                                    logic [NUM_CTX-1:0] flush);
    return (gen == current[ctx]) && !flush[ctx];
  endfunction

  // Exact product v conj(W[m]), W[m] = round(32767 exp(j pi m / 4))
  typedef logic signed [16:0] turn_part_t;
  typedef logic signed [17:0] diag_part_t;

  // Scale by 23170 on the diagonals and by 32767 otherwise, in shifts and adds
  function automatic rot_part_t code_scale(diag_part_t value, logic diagonal);
    rot_part_t wide;
    wide = rot_part_t'(value);
    if (diagonal) begin
      return (wide <<< 14) + (wide <<< 12) + (wide <<< 11) + (wide <<< 9) + (wide <<< 7)
          + (wide <<< 1);
    end
    return (wide <<< 15) - wide;
  endfunction

  function automatic rot_t rotate(cplx16_t value, logic [2:0] code);
    turn_part_t re;
    turn_part_t im;
    turn_part_t neg_re;
    turn_part_t neg_im;
    turn_part_t turned_re;
    turn_part_t turned_im;
    diag_part_t sum;
    diag_part_t diff;
    rot_t       result;

    // Negate once for every quarter turn
    re     = turn_part_t'(value.re);
    im     = turn_part_t'(value.im);
    neg_re = -re;
    neg_im = -im;

    // Turn by the quarter part of the code
    case (code[2:1])
      2'd0: begin
        turned_re = re;
        turned_im = im;
      end
      2'd1: begin
        turned_re = im;
        turned_im = neg_re;
      end
      2'd2: begin
        turned_re = neg_re;
        turned_im = neg_im;
      end
      default: begin
        turned_re = neg_im;
        turned_im = re;
      end
    endcase

    // Add the eighth turn on odd codes
    sum       = diag_part_t'(turned_re) + (code[0] ? diag_part_t'(turned_im) : '0);
    diff      = diag_part_t'(turned_im) - (code[0] ? diag_part_t'(turned_re) : '0);
    result.re = code_scale(sum, code[0]);
    result.im = code_scale(diff, code[0]);
    return result;
  endfunction

  // Round off n bits, then saturate to 16 bits with the flag in bit 16
  function automatic logic [16:0] round_sat(logic signed [ACC_W-1:0] value, int unsigned n);
    logic signed [ACC_W-1:0] shifted;
    shifted = (value + (ACC_W'(1) <<< (n - 1))) >>> n;
    if (shifted > ACC_W'(32767)) begin
      return {1'b1, 16'h7fff};
    end else if (shifted < -ACC_W'(32768)) begin
      return {1'b1, 16'h8000};
    end
    return {1'b0, shifted[15:0]};
  endfunction

  typedef struct packed {
    logic    sat;
    cplx16_t value;
  } rounded_t;

  // Round both parts, flagging saturation of either
  function automatic rounded_t round_cplx(logic signed [ACC_W-1:0] re, logic signed [ACC_W-1:0] im,
                                          int unsigned n);
    logic     [16:0] part_re;
    logic     [16:0] part_im;
    rounded_t        result;
    part_re         = round_sat(re, n);
    part_im         = round_sat(im, n);
    result.value.re = part_re[15:0];
    result.value.im = part_im[15:0];
    result.sat      = part_re[16] || part_im[16];
    return result;
  endfunction

endpackage
