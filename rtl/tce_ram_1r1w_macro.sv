// Two-port RAM tiled from ASAP7 register-file macros
module tce_ram_1r1w_macro #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  // One-read one-write fakeregfile macros, with area in units of 0.1 um2
  localparam int unsigned NUM_MACROS = 3;
  localparam int unsigned MACRO_WIDTH[NUM_MACROS] = '{64, 64, 46};
  localparam int unsigned MACRO_DEPTH[NUM_MACROS] = '{128, 64, 32};
  localparam int unsigned MACRO_AREA[NUM_MACROS] = '{2752, 2293, 824};

  // Pick the macro that covers the array with the least area
  function automatic int unsigned best_macro();
    int unsigned best = 0;
    longint unsigned best_area = '1;
    for (int index = 0; index < NUM_MACROS; index++) begin
      int unsigned rows = (DEPTH + MACRO_DEPTH[index] - 1) / MACRO_DEPTH[index];
      int unsigned cols = (WIDTH + MACRO_WIDTH[index] - 1) / MACRO_WIDTH[index];
      longint unsigned area = longint'(rows) * longint'(cols) * longint'(MACRO_AREA[index]);
      if (area < best_area) begin
        best = index;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int unsigned MACRO = best_macro();
  localparam int unsigned TILE_WIDTH = MACRO_WIDTH[MACRO];
  localparam int unsigned TILE_DEPTH = MACRO_DEPTH[MACRO];
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PAD_WIDTH = COLS * TILE_WIDTH;

  logic [ROW_W-1:0] wr_row;
  logic [ROW_W-1:0] rd_row;
  logic [ROW_W-1:0] rd_row_q;
  logic [TILE_ADDR_W-1:0] wr_tile_addr;
  logic [TILE_ADDR_W-1:0] rd_tile_addr;
  logic [PAD_WIDTH-1:0] wr_data_pad;
  logic [ROWS-1:0][PAD_WIDTH-1:0] row_rd_data;

  // Split the addresses into macro row and word
  if (ROWS > 1) begin : g_rows
    assign wr_row = ROW_W'(wr_addr >> TILE_ADDR_W);
    assign rd_row = ROW_W'(rd_addr >> TILE_ADDR_W);
  end else begin : g_one_row
    assign wr_row = '0;
    assign rd_row = '0;
  end

  if (ADDR_W >= TILE_ADDR_W) begin : g_addr_cut
    assign wr_tile_addr = wr_addr[TILE_ADDR_W-1:0];
    assign rd_tile_addr = rd_addr[TILE_ADDR_W-1:0];
  end else begin : g_addr_pad
    assign wr_tile_addr = TILE_ADDR_W'(wr_addr);
    assign rd_tile_addr = TILE_ADDR_W'(rd_addr);
  end

  // Pad the last column with zeros
  always_comb begin
    wr_data_pad = '0;
    wr_data_pad[WIDTH-1:0] = wr_data;
  end

  // Place the macro array
  for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
    for (genvar col_index = 0; col_index < COLS; col_index++) begin : g_col
      tce_ram_1r1w_tile #(
          .WIDTH(TILE_WIDTH),
          .DEPTH(TILE_DEPTH)
      ) u_tile (
          .clk    (clk),
          .wr_en  (wr_en && (wr_row == ROW_W'(row_index))),
          .wr_addr(wr_tile_addr),
          .wr_data(wr_data_pad[col_index*TILE_WIDTH+:TILE_WIDTH]),
          .rd_en  (rd_en && (rd_row == ROW_W'(row_index))),
          .rd_addr(rd_tile_addr),
          .rd_data(row_rd_data[row_index][col_index*TILE_WIDTH+:TILE_WIDTH])
      );
    end
  end

  // Remember the row being read
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_row_q <= rd_row;
    end
  end

  assign rd_data = row_rd_data[rd_row_q][WIDTH-1:0];

endmodule
