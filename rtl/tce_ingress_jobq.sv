// Record job queue with several push ports
module tce_ingress_jobq
  import tce_ingress_pkg::*;
#(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned PUSH  = 3
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic     [           PUSH-1:0]                  push_valid,
    input  rec_job_t [           PUSH-1:0]                  push_data,
    input  logic     [           PUSH-1:0][$clog2(DEPTH):0] push_reserve,
    input  logic     [           PUSH-1:0]                  push_merge,
    output logic     [$clog2(DEPTH+1)-1:0]                  free,
    output logic                                            lost,
    output logic                                            out_valid,
    input  logic                                            out_ready,
    output rec_job_t                                        out_data
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic     [COUNT_W-1:0]            count_q;
  logic     [  PTR_W-1:0]            head_q;
  logic     [  PTR_W-1:0]            tail_q;
  rec_job_t                          mem_q       [DEPTH];
  logic     [   PUSH-1:0]            accept;
  logic     [   PUSH-1:0][PTR_W-1:0] slot;
  logic     [COUNT_W-1:0]            pushed;
  logic                              pop;
  logic     [  DEPTH-1:0]            held;
  logic     [   PUSH-1:0]            merged;
  logic     [   PUSH-1:0][PTR_W-1:0] merge_index;
  logic     [  DEPTH-1:0]            merge_hit;
  rec_job_t [  DEPTH-1:0]            merge_value;
  logic     [   PUSH-1:0][DEPTH-1:0] port_hits;
  logic                              merge_clash;

  assign free = COUNT_W'(DEPTH) - count_q;
  assign out_valid = (count_q != '0);
  assign out_data = mem_q[head_q];
  assign pop = out_valid && out_ready;

  // Mark the jobs that a merge may change. The head is left out, because the
  // writer may take it in the same cycle and the merge would be lost.
  for (genvar i = 0; i < DEPTH; i++) begin : g_held
    logic [PTR_W-1:0] distance;
    assign distance = PTR_W'(i) - head_q;
    assign held[i]  = (COUNT_W'(distance) < count_q) && (distance != '0);
  end

  // Place each push behind the earlier ones while room lasts
  always_comb begin
    pushed = '0;
    for (int port = 0; port < PUSH; port++) begin
      slot[port]   = tail_q + PTR_W'(pushed);
      accept[port] = push_valid[port] && ((32'(pushed) + 32'(push_reserve[port])) < 32'(free));
      if (accept[port]) begin
        pushed = pushed + COUNT_W'(1);
      end
    end
  end

  // Merge a job that finds no room into a queued job of the same key. Ports
  // that cannot merge wait for room themselves.
  always_comb begin
    lost = 1'b0;
    for (int port = 0; port < PUSH; port++) begin
      merged[port] = 1'b0;
      merge_index[port] = '0;
      port_hits[port] = '0;
      for (int i = 0; i < DEPTH; i++) begin
        port_hits[port][i] = held[i] && job_matches(mem_q[i], push_data[port]);
      end
      if (push_valid[port] && !accept[port] && push_merge[port]) begin
        for (int i = DEPTH - 1; i >= 0; i--) begin
          if (port_hits[port][i]) begin
            merged[port] = 1'b1;
            merge_index[port] = PTR_W'(i);
          end
        end
      end
      if (push_valid[port] && push_merge[port] && !accept[port] && !merged[port]) begin
        lost = 1'b1;
      end
    end
  end

  // Two ports never merge into one job in a cycle, because their kinds or
  // symbols differ
  always_comb begin
    merge_hit   = '0;
    merge_value = '0;
    merge_clash = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      merge_value[i] = mem_q[i];
      for (int port = 0; port < PUSH; port++) begin
        if (merged[port] && (merge_index[port] == PTR_W'(i))) begin
          merge_clash    = merge_clash || merge_hit[i];
          merge_hit[i]   = 1'b1;
          merge_value[i] = job_merge(mem_q[i], push_data[port]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      count_q <= count_q + pushed - COUNT_W'(pop);
      tail_q  <= tail_q + PTR_W'(pushed);
      if (pop) begin
        head_q <= head_q + PTR_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (merge_hit[i]) begin
        mem_q[i] <= merge_value[i];
      end
    end
    for (int port = 0; port < PUSH; port++) begin
      if (accept[port]) begin
        mem_q[slot[port]] <= push_data[port];
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  depth_power_of_two_a :
  assert property (@(posedge clk) (DEPTH & (DEPTH - 1)) == 0);

  count_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= DEPTH);

  out_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  one_merge_an_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n) !merge_clash);
`endif

endmodule
