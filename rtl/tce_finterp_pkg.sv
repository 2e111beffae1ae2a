// Estimator types and helpers
package tce_finterp_pkg;
  import tce_pkg::*;

  localparam int unsigned KEY_W = USER_W + PORT_W;
  localparam int unsigned STREAMS = 1 << KEY_W;
  localparam int unsigned OPEN_W = KEY_W + 1;
  localparam int unsigned BUNDLE_W = 8;
  localparam int unsigned BUNDLE_SC = 24;
  localparam int unsigned SAT_IN_W = 48;

  // Bundle of a subcarrier, sc / 24 for every sc below 4,096
  localparam int unsigned BUNDLE_MUL = 2731;

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [BUNDLE_W-1:0] bundle_t;

  // Tags of one estimate, in the field order of ls_est_t and chan_est_t
  typedef struct packed {
    ctx_t  ctx;
    user_t user;
    port_t port;
    pidx_t pidx;
    sym_t  sym;
    sc_t   sc;
    logic  first;
    logic  last;
    logic  fault;
  } est_tag_t;

  function automatic key_t stream_key(user_t user, port_t port);
    return {user, port};
  endfunction

  function automatic bundle_t bundle_of(sc_t sc);
    logic [SC_W+11:0] product;
    product = (SC_W + 12)'(sc) * (SC_W + 12)'(BUNDLE_MUL);
    return bundle_t'(product >> 16);
  endfunction

  function automatic chan_est_t tagged_est(est_tag_t tag, cplx16_t [MAX_ANT-1:0] h);
    return {tag, h};
  endfunction

  // Saturate to 16 bits, the flag in bit 16
  function automatic logic [16:0] saturate16(logic signed [SAT_IN_W-1:0] value);
    if (value > SAT_IN_W'(32767)) begin
      return {1'b1, 16'h7fff};
    end else if (value < -SAT_IN_W'(32768)) begin
      return {1'b1, 16'h8000};
    end
    return {1'b0, value[15:0]};
  endfunction

  // Next valid of a pipeline register that drops a flushed context
  function automatic logic stage_valid(logic advance, logic held, logic held_flush, logic feed,
                                       logic feed_flush);
    if (advance) begin
      return feed && !feed_flush;
    end
    return held && !held_flush;
  endfunction

  // Context of an occupied stage as a mask
  function automatic logic [NUM_CTX-1:0] ctx_mask(logic valid, ctx_t ctx);
    logic [NUM_CTX-1:0] mask;
    mask = '0;
    mask[ctx] = valid;
    return mask;
  endfunction

endpackage
