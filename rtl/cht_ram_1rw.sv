module cht_ram_1rw #(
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

`ifdef CHT_ASAP7_MACROS
  cht_ram_1rw_asap7 #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_macro (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_we   (i_we),
      .i_addr (i_addr),
      .i_wdata(i_wdata),
      .o_rdata(o_rdata)
  );
`else
  // behavioral model, read data holds until the next read
  logic [WIDTH-1:0] mem[DEPTH]  /* verilator public_flat_rd */;
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem[i_addr] <= i_wdata;
      end else begin
        rdata_r <= mem[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;
`endif

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "cht_ram_1rw depth %0d", DEPTH);
  end
`endif

endmodule
