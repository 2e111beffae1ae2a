// SECDED (39,32) decoder
module tce_secded_dec (
    input  logic [38:0] code,
    output logic [31:0] data,
    output logic        corrected,
    output logic        uncorrectable
);

  localparam int unsigned DATA_W = 32;
  localparam int unsigned CHECK_W = 7;

  // Keep this matrix equal to the one in tce_secded_enc
  localparam logic [CHECK_W-1:0][DATA_W-1:0] ROW_MASK = '{
      32'hFFFC_0000,
      32'hF803_FE00,
      32'h8783_81F8,
      32'h4470_71C7,
      32'h224E_4D36,
      32'h1129_2AAD,
      32'h0894_965B
  };

  logic [ DATA_W-1:0] code_data;
  logic [CHECK_W-1:0] code_check;
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] flip;
  logic               check_hit;

  assign code_data  = code[DATA_W-1:0];
  assign code_check = code[DATA_W+:CHECK_W];

  // Recompute parity
  always_comb begin
    for (int row = 0; row < CHECK_W; row++) begin
      syndrome[row] = code_check[row] ^ (^(code_data & ROW_MASK[row]));
    end
  end

  // Match the syndrome against each data column
  always_comb begin
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      logic [CHECK_W-1:0] column;
      for (int row = 0; row < CHECK_W; row++) begin
        column[row] = ROW_MASK[row][bit_index];
      end
      flip[bit_index] = (syndrome == column);
    end
  end

  // A single check-bit error leaves a syndrome of weight one
  assign check_hit = (syndrome != '0) && ((syndrome & (syndrome - CHECK_W'(1))) == '0);

  assign data = code_data ^ flip;
  assign corrected = check_hit || (flip != '0);
  assign uncorrectable = (syndrome != '0) && !corrected;

`ifndef SYNTHESIS
  // Check invariants
  always_comb begin
    one_flip_at_most_a : assert ($onehot0(flip));
    exclusive_flags_a : assert (!(corrected && uncorrectable));
  end
`endif

endmodule
