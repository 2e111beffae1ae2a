// Ingress input stage and slot timer
module tce_ingress_timer
  import tce_pkg::*;
  import tce_ingress_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            slot_tick,
    input  logic                            s_axis_iq_tvalid,
    input  logic      [        127:0]       s_axis_iq_tdata,
    input  logic      [         15:0]       s_axis_iq_tuser,
    input  logic                            s_axis_iq_tlast,
    input  logic                            timer_slot_write,
    input  slot_t                           timer_slot,
    input  logic      [         31:0]       symbol_period,
    input  logic      [         31:0]       late_margin,
    output logic                            beat_valid,
    output logic      [GROUP_ANT-1:0][31:0] beat_data,
    output iq_tuser_t                       beat_user,
    output logic                            beat_last,
    output logic                            tick,
    output logic                            timer_write,
    output slot_t                           timer_value,
    output logic      [    CYC_W-1:0]       beat_time,
    input  sym_t                            window_sym,
    output logic      [    WIN_W-1:0]       window
);

  localparam int unsigned SYMS = SYMS_PER_SLOT;
  localparam int unsigned LAST_SYM = SYMS - 1;

  logic [CYC_W-1:0] cycle_q;
  logic [WIN_W-1:0] window_q       [SYMS];
  logic [WIN_W-1:0] window_acc_q;
  sym_t             window_index_q;

  // Register the inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid  <= 1'b0;
      beat_data   <= '0;
      beat_user   <= '0;
      beat_last   <= 1'b0;
      tick        <= 1'b0;
      timer_write <= 1'b0;
      timer_value <= '0;
    end else begin
      beat_valid  <= s_axis_iq_tvalid;
      beat_data   <= s_axis_iq_tdata;
      beat_user   <= s_axis_iq_tuser;
      beat_last   <= s_axis_iq_tlast;
      tick        <= slot_tick;
      timer_write <= timer_slot_write;
      timer_value <= timer_slot;
    end
  end

  // Count cycles since the tick
  assign beat_time = tick ? '0 : cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else if (tick) begin
      cycle_q <= CYC_W'(1);
    end else if (cycle_q != '1) begin
      cycle_q <= cycle_q + CYC_W'(1);
    end
  end

  // Refresh one symbol window a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int sym = 0; sym < SYMS; sym++) begin
        window_q[sym] <= '1;
      end
      window_acc_q   <= '0;
      window_index_q <= '0;
    end else begin
      window_q[window_index_q] <= window_acc_q;
      if (window_index_q == sym_t'(LAST_SYM)) begin
        window_index_q <= '0;
        window_acc_q   <= WIN_W'(symbol_period) + WIN_W'(late_margin);
      end else begin
        window_index_q <= window_index_q + 1'b1;
        window_acc_q   <= window_acc_q + WIN_W'(symbol_period);
      end
    end
  end

  assign window = window_q[window_sym];

endmodule
