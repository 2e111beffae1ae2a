// Single-port RAM tiled from ASAP7 macros
module tce_ram_sp_macro #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  // One-port fakeram7 macros, with area in units of 0.1 um2
  localparam int unsigned NUM_MACROS = 6;
  localparam int unsigned MACRO_WIDTH[NUM_MACROS] = '{39, 256, 32, 34, 64, 256};
  localparam int unsigned MACRO_DEPTH[NUM_MACROS] = '{2048, 256, 256, 256, 128, 64};
  localparam int unsigned MACRO_AREA[NUM_MACROS] = '{33539, 27519, 3440, 3655, 3440, 15174};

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

  logic [      ROW_W-1:0]                row;
  logic [      ROW_W-1:0]                rd_row_q;
  logic [TILE_ADDR_W-1:0]                tile_addr;
  logic [  PAD_WIDTH-1:0]                wdata_pad;
  logic [       ROWS-1:0][PAD_WIDTH-1:0] row_rdata;

  // Split the address into macro row and word
  if (ROWS > 1) begin : g_rows
    assign row = ROW_W'(addr >> TILE_ADDR_W);
  end else begin : g_one_row
    assign row = '0;
  end

  if (ADDR_W >= TILE_ADDR_W) begin : g_addr_cut
    assign tile_addr = addr[TILE_ADDR_W-1:0];
  end else begin : g_addr_pad
    assign tile_addr = TILE_ADDR_W'(addr);
  end

  // Pad the last column with zeros
  always_comb begin
    wdata_pad = '0;
    wdata_pad[WIDTH-1:0] = wdata;
  end

  // Place the macro array
  for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
    for (genvar col_index = 0; col_index < COLS; col_index++) begin : g_col
      tce_ram_sp_tile #(
          .WIDTH(TILE_WIDTH),
          .DEPTH(TILE_DEPTH)
      ) u_tile (
          .clk  (clk),
          .ce   (en && (row == ROW_W'(row_index))),
          .we   (we),
          .addr (tile_addr),
          .wdata(wdata_pad[col_index*TILE_WIDTH+:TILE_WIDTH]),
          .rdata(row_rdata[row_index][col_index*TILE_WIDTH+:TILE_WIDTH])
      );
    end
  end

  // Remember the row being read
  always_ff @(posedge clk) begin
    if (en && !we) begin
      rd_row_q <= row;
    end
  end

  assign rdata = row_rdata[rd_row_q][WIDTH-1:0];

endmodule
