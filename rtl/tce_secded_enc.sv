// SECDED (39,32) encoder
module tce_secded_enc (
    input  logic [31:0] data,
    output logic [38:0] code
);

  localparam int unsigned DATA_W = 32;
  localparam int unsigned CHECK_W = 7;

  // Rows of the parity-check matrix over the data bits. Every data column has
  // weight three, and the check bits form the identity.
  localparam logic [CHECK_W-1:0][DATA_W-1:0] ROW_MASK = '{
      32'hFFFC_0000,
      32'hF803_FE00,
      32'h8783_81F8,
      32'h4470_71C7,
      32'h224E_4D36,
      32'h1129_2AAD,
      32'h0894_965B
  };

  logic [CHECK_W-1:0] check;

  // Form check bits
  always_comb begin
    for (int row = 0; row < CHECK_W; row++) begin
      check[row] = ^(data & ROW_MASK[row]);
    end
  end

  assign code = {check, data};

endmodule
