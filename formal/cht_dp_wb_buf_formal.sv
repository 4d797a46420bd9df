module cht_dp_wb_buf_formal
  import cht_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_rsv,
    input logic                     i_consume,
    input logic                     i_alloc,
    input line_addr_t               i_alloc_line,
    input logic                     i_we,
    input wb_idx_t                  i_widx,
    input line_data_t               i_wdata,
    input logic                     i_m_awready,
    input logic                     i_m_wready,
    input logic                     i_m_bvalid,
    input logic       [ID_BITS-1:0] i_m_bid,
    input logic       [        1:0] i_m_bresp
);

  logic                        started_r = 1'b0;
  wb_idx_t                     alloc_idx;
  logic       [     WB_BITS:0] wb_free;
  logic                        set_valid;
  wb_idx_t                     set_idx;
  line_addr_t                  set_line;
  logic                        clr_valid;
  wb_idx_t                     clr_idx;
  logic       [WB_ENTRIES-1:0] line_valid;
  line_addr_t [WB_ENTRIES-1:0] line;
  logic                        err_valid;
  line_addr_t                  err_line;
  logic                        awvalid;
  logic       [   ID_BITS-1:0] awid;
  logic       [   PA_BITS-1:0] awaddr;
  logic       [           7:0] awlen;
  logic       [           2:0] awsize;
  logic       [           1:0] awburst;
  logic                        wvalid;
  logic       [ DATA_BITS-1:0] wdata;
  logic       [ STRB_BITS-1:0] wstrb;
  logic                        wlast;
  logic                        bready;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // every trace starts in reset
  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // Writebacks use four lines. The buffer compares lines only for equality, so four lines show
  // every way that its entries can share one.
  m_alloc_line :
  assume property (@(posedge i_clk) i_alloc_line[LINE_ADDR_BITS-1:2] == '0);

  cht_dp_wb_buf u_wb_buf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rsv       (i_rsv),
      .i_consume   (i_consume),
      .i_alloc     (i_alloc),
      .i_alloc_line(i_alloc_line),
      .o_alloc_idx (alloc_idx),
      .o_wb_free   (wb_free),
      .i_we        (i_we),
      .i_widx      (i_widx),
      .i_wdata     (i_wdata),
      .o_set_valid (set_valid),
      .o_set_idx   (set_idx),
      .o_set_line  (set_line),
      .o_clr_valid (clr_valid),
      .o_clr_idx   (clr_idx),
      .o_line_valid(line_valid),
      .o_line      (line),
      .o_err_valid (err_valid),
      .o_err_line  (err_line),
      .o_m_awvalid (awvalid),
      .i_m_awready (i_m_awready),
      .o_m_awid    (awid),
      .o_m_awaddr  (awaddr),
      .o_m_awlen   (awlen),
      .o_m_awsize  (awsize),
      .o_m_awburst (awburst),
      .o_m_wvalid  (wvalid),
      .i_m_wready  (i_m_wready),
      .o_m_wdata   (wdata),
      .o_m_wstrb   (wstrb),
      .o_m_wlast   (wlast),
      .i_m_bvalid  (i_m_bvalid),
      .o_m_bready  (bready),
      .i_m_bid     (i_m_bid),
      .i_m_bresp   (i_m_bresp)
  );

endmodule
