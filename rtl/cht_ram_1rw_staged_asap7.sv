module cht_ram_1rw_staged_asap7 #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_en,
    input  logic                 i_we,
    input  logic [ADDR_BITS-1:0] i_addr,
    input  logic [    WIDTH-1:0] i_wdata,
    output logic [    WIDTH-1:0] o_rdata
);

  // tile geometry as in cht_ram_1rw_asap7, and GROUP_TILES tile rows per command register copy
  localparam int unsigned TILE_ROWS = (DEPTH <= 64) ? 64 : 256;
  localparam int unsigned TILE_BITS = 256;
  localparam int unsigned TILE_ADDR_BITS = $clog2(TILE_ROWS);
  localparam int unsigned ROW_TILES = (DEPTH + TILE_ROWS - 1) / TILE_ROWS;
  localparam int unsigned COL_TILES = (WIDTH + TILE_BITS - 1) / TILE_BITS;
  localparam int unsigned PAD_BITS = COL_TILES * TILE_BITS;
  localparam int unsigned SEL_BITS = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;
  localparam int unsigned GROUP_TILES = 8;
  localparam int unsigned GROUP_SEL_BITS = $clog2(GROUP_TILES);
  localparam int unsigned GROUPS = (ROW_TILES + GROUP_TILES - 1) / GROUP_TILES;

  logic [      SEL_BITS-1:0]               sel;
  logic [TILE_ADDR_BITS-1:0]               row;
  logic [      PAD_BITS-1:0]               wdata_pad;
  logic [        GROUPS-1:0][PAD_BITS-1:0] rdata_group;

  assign wdata_pad = PAD_BITS'(i_wdata);

  if (ROW_TILES > 1) begin : g_sel
    assign sel = i_addr[ADDR_BITS-1:TILE_ADDR_BITS];
    assign row = i_addr[TILE_ADDR_BITS-1:0];
  end else begin : g_nosel
    assign sel = '0;
    assign row = TILE_ADDR_BITS'(i_addr);
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int unsigned FIRST = g * GROUP_TILES;
    localparam int unsigned TILES = (ROW_TILES - FIRST < GROUP_TILES) ? ROW_TILES - FIRST :
        GROUP_TILES;
    localparam int unsigned TILE_SEL_BITS = (TILES > 1) ? $clog2(TILES) : 1;

    logic                     group_en;
    logic                     group_we;
    logic [TILE_SEL_BITS-1:0] tile;

    if (GROUPS > 1) begin : g_many
      logic selected;
      assign selected = (sel[SEL_BITS-1:GROUP_SEL_BITS] == (SEL_BITS - GROUP_SEL_BITS)'(g));
      assign group_en = i_en && selected;
      assign group_we = i_we && selected;
      assign tile     = TILE_SEL_BITS'(sel[GROUP_SEL_BITS-1:0]);
    end else begin : g_one
      assign group_en = i_en;
      assign group_we = i_we;
      assign tile     = TILE_SEL_BITS'(sel);
    end

    cht_ram_1rw_group_asap7 #(
        .TILES    (TILES),
        .TILE_ROWS(TILE_ROWS),
        .COL_TILES(COL_TILES)
    ) u_group (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (group_en),
        .i_tile (tile),
        .i_we   (group_we),
        .i_row  (row),
        .i_wdata(wdata_pad),
        .o_rdata(rdata_group[g])
    );
  end

  // unselected groups return zero, so the collection is an OR across groups
  always_comb begin
    o_rdata = '0;
    for (int g = 0; g < GROUPS; g++) begin
      o_rdata = o_rdata | rdata_group[g][WIDTH-1:0];
    end
  end

endmodule
