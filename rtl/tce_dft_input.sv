// DFT word input register
module tce_dft_input
  import tce_dft_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      in_valid,
    input  logic      in_sof,
    input  dft_info_t in_info,
    input  dword_t    in_word,
    output logic      out_valid,
    output logic      out_sof,
    output dft_info_t out_info,
    output dword_t    out_word
);

  // Register the incoming word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_sof   <= 1'b0;
    end else begin
      out_valid <= in_valid;
      out_sof   <= in_valid && in_sof;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_info <= in_info;
      out_word <= in_word;
    end
  end

endmodule
