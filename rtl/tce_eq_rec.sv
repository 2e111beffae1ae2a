// Equalizer count records
module tce_eq_rec
  import tce_pkg::*;
  import tce_eq_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     start,
    input  logic       [MAX_USERS-1:0][SAMPLE_W-1:0] count,
    input  ctx_t                                     ctx,
    input  slot_t                                    slot,
    input  sym_t                                     sym,
    output logic                                     busy,
    output logic                                     rec_valid,
    input  logic                                     rec_ready,
    output rec_event_t                               rec_event
);

  logic                                busy_q;
  logic  [MAX_USERS-1:0][SAMPLE_W-1:0] count_q;
  user_t                               user_q;
  ctx_t                                ctx_q;
  slot_t                               slot_q;
  sym_t                                sym_q;

  // Walk the users of a finished symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      count_q <= '0;
      user_q  <= '0;
      ctx_q   <= '0;
      slot_q  <= '0;
      sym_q   <= '0;
    end else if (!busy_q) begin
      if (start) begin
        busy_q  <= (count != '0);
        count_q <= count;
        user_q  <= '0;
        ctx_q   <= ctx;
        slot_q  <= slot;
        sym_q   <= sym;
      end
    end else if (!rec_valid || rec_ready) begin
      user_q <= user_q + user_t'(1);
      if (user_q == user_t'(MAX_USERS - 1)) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign busy                = busy_q;
  assign rec_valid           = busy_q && (count_q[user_q] != '0);
  assign rec_event.code      = REC_COUNT_ABORTED;
  assign rec_event.ctx       = ctx_q;
  assign rec_event.slot      = slot_q;
  assign rec_event.all_users = 1'b0;
  assign rec_event.user      = user_q;
  assign rec_event.sym       = sym_q;
  assign rec_event.count     = 32'(count_q[user_q]);

`ifndef SYNTHESIS
  // Assertions
  rec_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_event
  ));

  start_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy_q);
`endif

endmodule
