// Stream state store
module tce_finterp_state
  import tce_finterp_pkg::*;
#(
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    input logic rst_n,

    input logic step,
    input logic rd_en,
    input key_t rd_key,

    input logic             wr_en,
    input key_t             wr_key,
    input logic [WIDTH-1:0] wr_data,

    output logic [WIDTH-1:0] rd_data
);

  logic             fresh_q;
  logic             bypass_q;
  logic [WIDTH-1:0] bypass_data_q;
  logic [WIDTH-1:0] hold_q;
  logic [WIDTH-1:0] ram_rd_data;

  // Keep the RAM word, which is valid only in the cycle after the read
  assign rd_data = bypass_q ? bypass_data_q : fresh_q ? ram_rd_data : hold_q;

  always_ff @(posedge clk) begin
    hold_q <= rd_data;
  end

  // Forward a write to the same stream in the cycle of its read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q  <= 1'b0;
      bypass_q <= 1'b0;
    end else begin
      fresh_q <= rd_en;
      if (step) begin
        bypass_q <= wr_en && (wr_key == rd_key);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      bypass_data_q <= wr_data;
    end
  end

  tce_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(STREAMS)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_key),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_key),
      .rd_data(ram_rd_data)
  );

endmodule
