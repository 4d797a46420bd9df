module cht_ram_1rw_group_asap7 #(
    parameter int unsigned TILES = 8,
    parameter int unsigned TILE_ROWS = 256,
    parameter int unsigned COL_TILES = 2,
    localparam int unsigned TILE_SEL_BITS = (TILES > 1) ? $clog2(TILES) : 1,
    localparam int unsigned TILE_BITS = 256,
    localparam int unsigned TILE_ADDR_BITS = $clog2(TILE_ROWS),
    localparam int unsigned PAD_BITS = COL_TILES * TILE_BITS
) (
    input logic i_clk,
    input logic i_rst_n,

    // command for the next cycle, enables already selected for this group
    input logic                      i_en,
    input logic [ TILE_SEL_BITS-1:0] i_tile,
    input logic                      i_we,
    input logic [TILE_ADDR_BITS-1:0] i_row,
    input logic [      PAD_BITS-1:0] i_wdata,

    // read data of this group, zero when another group was read
    output logic [PAD_BITS-1:0] o_rdata
);

  // this group's copy of the command register drives only its own macros
  logic                                    en_r;
  logic [ TILE_SEL_BITS-1:0]               tile_r;
  logic [         TILES-1:0]               tile_en;
  logic                                    we_r;
  logic [TILE_ADDR_BITS-1:0]               row_r;
  logic [      PAD_BITS-1:0]               wdata_r;
  logic [         TILES-1:0]               read_sel_r;
  logic [         TILES-1:0][PAD_BITS-1:0] rdata_tile;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r       <= 1'b0;
      read_sel_r <= '0;
    end else begin
      en_r       <= i_en;
      read_sel_r <= we_r ? '0 : tile_en;
    end
  end

  // A copy loads a command only for its own group and write data only for a write to it, so no
  // two copies are alike and synthesis keeps each with its own fan-out.
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      tile_r <= i_tile;
      we_r   <= i_we;
      row_r  <= i_row;
    end
    if (i_we) begin
      wdata_r <= i_wdata;
    end
  end

  // chip enables decoded after the register, the macros sample them at the end of the cycle
  always_comb begin
    tile_en = '0;
    if (en_r) begin
      tile_en[tile_r] = 1'b1;
    end
  end

  for (genvar t = 0; t < TILES; t++) begin : g_row
    for (genvar c = 0; c < COL_TILES; c++) begin : g_col
      if (TILE_ROWS == 64) begin : g_64
        fakeram7_64x256 u_macro (
            .clk    (i_clk),
            .ce_in  (tile_en[t]),
            .we_in  (we_r),
            .addr_in(row_r),
            .wd_in  (wdata_r[c*TILE_BITS+:TILE_BITS]),
            .rd_out (rdata_tile[t][c*TILE_BITS+:TILE_BITS])
        );
      end else begin : g_256
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (tile_en[t]),
            .we_in  (we_r),
            .addr_in(row_r),
            .wd_in  (wdata_r[c*TILE_BITS+:TILE_BITS]),
            .rd_out (rdata_tile[t][c*TILE_BITS+:TILE_BITS])
        );
      end
    end
  end

  // and-or collection with a registered one-hot select
  always_comb begin
    o_rdata = '0;
    for (int t = 0; t < TILES; t++) begin
      o_rdata = o_rdata | (rdata_tile[t] & {PAD_BITS{read_sel_r[t]}});
    end
  end

endmodule
