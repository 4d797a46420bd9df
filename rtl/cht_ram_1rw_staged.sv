module cht_ram_1rw_staged #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // command for the next cycle, registered here
    input logic                 i_en,
    input logic                 i_we,
    input logic [ADDR_BITS-1:0] i_addr,
    input logic [    WIDTH-1:0] i_wdata,

    // read data, two cycles after the command
    output logic [WIDTH-1:0] o_rdata
);

`ifdef CHT_ASAP7_MACROS
  cht_ram_1rw_staged_asap7 #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_macro (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_en),
      .i_we   (i_we),
      .i_addr (i_addr),
      .i_wdata(i_wdata),
      .o_rdata(o_rdata)
  );
`else
  // behavioral model with one command register, read data holds until the next read
  logic                 en_r;
  logic                 we_r;
  logic [ADDR_BITS-1:0] addr_r;
  logic [    WIDTH-1:0] wdata_r;
  logic [    WIDTH-1:0] mem     [DEPTH]  /* verilator public_flat_rd */;
  logic [    WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r <= 1'b0;
    end else begin
      en_r <= i_en;
    end
  end

  always_ff @(posedge i_clk) begin
    we_r   <= i_we;
    addr_r <= i_addr;
    if (i_we) begin
      wdata_r <= i_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (en_r) begin
      if (we_r) begin
        mem[addr_r] <= wdata_r;
      end else begin
        rdata_r <= mem[addr_r];
      end
    end
  end

  assign o_rdata = rdata_r;
`endif

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "cht_ram_1rw_staged depth %0d", DEPTH);
  end
`endif

endmodule
