module cht_ram_1r1w #(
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

`ifdef CHT_ASAP7_MACROS
  cht_ram_1r1w_asap7 #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_macro (
      .i_clk  (i_clk),
      .i_re   (i_re),
      .i_raddr(i_raddr),
      .o_rdata(o_rdata),
      .i_we   (i_we),
      .i_waddr(i_waddr),
      .i_wdata(i_wdata)
  );
`else
  // behavioral model; a read of the row written in the same cycle returns the old row
  logic [WIDTH-1:0] mem[DEPTH]  /* verilator public_flat_rd */;
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem[i_waddr] <= i_wdata;
    end
    if (i_re) begin
      rdata_r <= mem[i_raddr];
    end
  end

  assign o_rdata = rdata_r;
`endif

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "cht_ram_1r1w depth %0d", DEPTH);
  end
`endif

endmodule
