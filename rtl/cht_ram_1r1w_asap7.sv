module cht_ram_1r1w_asap7 #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 i_clk,
    input  logic                 i_re,
    input  logic [ADDR_BITS-1:0] i_raddr,
    output logic [    WIDTH-1:0] o_rdata,
    input  logic                 i_we,
    input  logic [ADDR_BITS-1:0] i_waddr,
    input  logic [    WIDTH-1:0] i_wdata
);

  // small arrays stay in flops, larger ones go to macros to keep the cell count down
  if (DEPTH * WIDTH <= 1024) begin : g_flops
    logic [WIDTH-1:0] mem_r   [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_macros
    // the shallowest macro that holds the depth
    localparam int unsigned TILE_ROWS = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned TILE_BITS = (DEPTH <= 32) ? 46 : 64;
    localparam int unsigned TILE_ADDR_BITS = $clog2(TILE_ROWS);
    localparam int unsigned ROW_TILES = (DEPTH + TILE_ROWS - 1) / TILE_ROWS;
    localparam int unsigned COL_TILES = (WIDTH + TILE_BITS - 1) / TILE_BITS;
    localparam int unsigned SEL_BITS = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;
    localparam int unsigned PAD_BITS = COL_TILES * TILE_BITS;

    logic [      PAD_BITS-1:0]               wdata_pad;
    logic [     ROW_TILES-1:0][PAD_BITS-1:0] rdata_tile;
    logic [      SEL_BITS-1:0]               rsel;
    logic [      SEL_BITS-1:0]               rsel_r;
    logic [      SEL_BITS-1:0]               wsel;
    logic [TILE_ADDR_BITS-1:0]               rrow;
    logic [TILE_ADDR_BITS-1:0]               wrow;

    assign wdata_pad = PAD_BITS'(i_wdata);

    if (ROW_TILES > 1) begin : g_sel
      assign rsel = i_raddr[ADDR_BITS-1:TILE_ADDR_BITS];
      assign wsel = i_waddr[ADDR_BITS-1:TILE_ADDR_BITS];
      assign rrow = i_raddr[TILE_ADDR_BITS-1:0];
      assign wrow = i_waddr[TILE_ADDR_BITS-1:0];
    end else begin : g_nosel
      assign rsel = '0;
      assign wsel = '0;
      assign rrow = TILE_ADDR_BITS'(i_raddr);
      assign wrow = TILE_ADDR_BITS'(i_waddr);
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rsel_r <= rsel;
      end
    end

    for (genvar r = 0; r < ROW_TILES; r++) begin : g_row
      for (genvar c = 0; c < COL_TILES; c++) begin : g_col
        if (TILE_ROWS == 32) begin : g_32
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (i_re && (rsel == SEL_BITS'(r))),
              .raddr_in (rrow),
              .rdata_out(rdata_tile[r][c*TILE_BITS+:TILE_BITS]),
              .wen_in   (i_we && (wsel == SEL_BITS'(r))),
              .waddr_in (wrow),
              .wdata_in (wdata_pad[c*TILE_BITS+:TILE_BITS]),
              .wmask_in ({TILE_BITS{1'b1}})
          );
        end else if (TILE_ROWS == 64) begin : g_64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (i_re && (rsel == SEL_BITS'(r))),
              .raddr_in (rrow),
              .rdata_out(rdata_tile[r][c*TILE_BITS+:TILE_BITS]),
              .wen_in   (i_we && (wsel == SEL_BITS'(r))),
              .waddr_in (wrow),
              .wdata_in (wdata_pad[c*TILE_BITS+:TILE_BITS]),
              .wmask_in ({TILE_BITS{1'b1}})
          );
        end else begin : g_128
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (i_re && (rsel == SEL_BITS'(r))),
              .raddr_in (rrow),
              .rdata_out(rdata_tile[r][c*TILE_BITS+:TILE_BITS]),
              .wen_in   (i_we && (wsel == SEL_BITS'(r))),
              .waddr_in (wrow),
              .wdata_in (wdata_pad[c*TILE_BITS+:TILE_BITS]),
              .wmask_in ({TILE_BITS{1'b1}})
          );
        end
      end
    end

    assign o_rdata = rdata_tile[rsel_r][WIDTH-1:0];
  end

endmodule
