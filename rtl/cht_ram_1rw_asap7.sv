module cht_ram_1rw_asap7 #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 i_clk,
    input  logic                 i_en,
    input  logic                 i_we,
    input  logic [ADDR_BITS-1:0] i_addr,
    input  logic [    WIDTH-1:0] i_wdata,
    output logic [    WIDTH-1:0] o_rdata
);

  // tile geometry, 64-row macros for shallow arrays and 256-row macros otherwise
  localparam int unsigned TILE_ROWS = (DEPTH <= 64) ? 64 : 256;
  localparam int unsigned TILE_BITS = 256;
  localparam int unsigned TILE_ADDR_BITS = $clog2(TILE_ROWS);
  localparam int unsigned ROW_TILES = (DEPTH + TILE_ROWS - 1) / TILE_ROWS;
  localparam int unsigned COL_TILES = (WIDTH + TILE_BITS - 1) / TILE_BITS;
  localparam int unsigned SEL_BITS = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;
  localparam int unsigned PAD_BITS = COL_TILES * TILE_BITS;

  logic [      PAD_BITS-1:0]               wdata_pad;
  logic [     ROW_TILES-1:0][PAD_BITS-1:0] rdata_tile;
  logic [      SEL_BITS-1:0]               sel;
  logic [      SEL_BITS-1:0]               sel_r;
  logic [TILE_ADDR_BITS-1:0]               row;

  assign wdata_pad = PAD_BITS'(i_wdata);

  if (ROW_TILES > 1) begin : g_sel
    assign sel = i_addr[ADDR_BITS-1:TILE_ADDR_BITS];
    assign row = i_addr[TILE_ADDR_BITS-1:0];
  end else begin : g_nosel
    assign sel = '0;
    assign row = TILE_ADDR_BITS'(i_addr);
  end

  // read select follows the macro's read latency
  always_ff @(posedge i_clk) begin
    if (i_en && !i_we) begin
      sel_r <= sel;
    end
  end

  for (genvar r = 0; r < ROW_TILES; r++) begin : g_row
    for (genvar c = 0; c < COL_TILES; c++) begin : g_col
      if (TILE_ROWS == 64) begin : g_64
        fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en && (sel == SEL_BITS'(r))),
            .we_in  (i_we),
            .addr_in(row),
            .wd_in  (wdata_pad[c*TILE_BITS+:TILE_BITS]),
            .rd_out (rdata_tile[r][c*TILE_BITS+:TILE_BITS])
        );
      end else begin : g_256
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en && (sel == SEL_BITS'(r))),
            .we_in  (i_we),
            .addr_in(row),
            .wd_in  (wdata_pad[c*TILE_BITS+:TILE_BITS]),
            .rd_out (rdata_tile[r][c*TILE_BITS+:TILE_BITS])
        );
      end
    end
  end

  assign o_rdata = rdata_tile[sel_r][WIDTH-1:0];

endmodule
