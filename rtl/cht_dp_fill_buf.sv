module cht_dp_fill_buf
  import cht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // command read
    input  logic       i_re,
    input  mshr_idx_t  i_raddr,
    output line_data_t o_rdata,

    // command line write
    input logic       i_line_we,
    input mshr_idx_t  i_line_waddr,
    input line_data_t i_line_wdata,

    // memory beat write
    input logic                      i_beat_we,
    input mshr_idx_t                 i_beat_entry,
    input logic                      i_beat_half,
    input logic      [DATA_BITS-1:0] i_beat_data
);

  for (genvar h = 0; h < 2; h++) begin : g_half
    logic                      we;
    mshr_idx_t                 waddr;
    logic      [DATA_BITS-1:0] wdata;

    // a command write owns both halves, beats wait for it
    assign we    = i_line_we || (i_beat_we && (i_beat_half == 1'(h)));
    assign waddr = i_line_we ? i_line_waddr : i_beat_entry;
    assign wdata = i_line_we ? i_line_wdata[h*DATA_BITS+:DATA_BITS] : i_beat_data;

    cht_ram_1r1w #(
        .DEPTH(MSHRS),
        .WIDTH(DATA_BITS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (i_re),
        .i_raddr(i_raddr),
        .o_rdata(o_rdata[h*DATA_BITS+:DATA_BITS]),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata)
    );
  end

`ifndef SYNTHESIS
  a_beat_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_beat_we && i_re && (i_beat_entry == i_raddr)));
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_line_we && i_beat_we));
`endif

endmodule
