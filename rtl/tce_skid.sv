// Two-entry skid buffer
module tce_skid #(
    parameter type T = logic [7:0]
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  logic out_valid_q;
  logic skid_valid_q;
  logic in_ready_q;
  T     out_data_q;
  T     skid_data_q;
  logic push;
  logic out_free;

  assign in_ready = in_ready_q;
  assign out_valid = out_valid_q;
  assign out_data = out_data_q;
  assign push = in_valid && in_ready;
  assign out_free = out_ready || !out_valid_q;

  // Update the valid flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q  <= skid_valid_q || push;
      skid_valid_q <= 1'b0;
    end else if (push) begin
      skid_valid_q <= 1'b1;
    end
  end

  // Ready follows the skid entry, and stays low in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q <= 1'b0;
    end else begin
      in_ready_q <= out_free || !(skid_valid_q || push);
    end
  end

  // Load the output, from the skid entry first
  always_ff @(posedge clk) begin
    if (out_free) begin
      if (skid_valid_q) begin
        out_data_q <= skid_data_q;
      end else if (push) begin
        out_data_q <= in_data;
      end
    end
  end

  // Park input while the output is stalled
  always_ff @(posedge clk) begin
    if (!out_free && push) begin
      skid_data_q <= in_data;
    end
  end

`ifndef SYNTHESIS
  // Check invariants
  skid_implies_out_a :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> out_valid_q);

  out_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  no_push_when_full_a :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> !in_ready);

  ready_tracks_skid_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> in_ready == !skid_valid_q);
`endif

endmodule
