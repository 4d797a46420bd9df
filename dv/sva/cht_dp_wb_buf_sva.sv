module cht_dp_wb_buf_sva
  import cht_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_alloc,
    input line_addr_t                  i_alloc_line,
    input wb_idx_t                     i_alloc_idx,
    input logic                        i_we,
    input wb_idx_t                     i_widx,
    input logic                        i_set_valid,
    input wb_idx_t                     i_set_idx,
    input line_addr_t                  i_set_line,
    input logic                        i_clr_valid,
    input wb_idx_t                     i_clr_idx,
    input logic       [WB_ENTRIES-1:0] i_line_valid,
    input line_addr_t [WB_ENTRIES-1:0] i_line,
    input logic                        i_awvalid,
    input logic                        i_awready,
    input logic       [   ID_BITS-1:0] i_awid,
    input logic       [   PA_BITS-1:0] i_awaddr,
    input logic                        i_wvalid,
    input logic                        i_wready,
    input logic                        i_wlast,
    input logic                        i_bvalid,
    input logic                        i_bready,
    input logic       [   ID_BITS-1:0] i_bid
);

  // writebacks between allocation and B, and the ones allocated before each
  logic       [WB_ENTRIES-1:0]                 out_r;
  line_addr_t [WB_ENTRIES-1:0]                 line_r;
  logic       [WB_ENTRIES-1:0][WB_ENTRIES-1:0] older_r;
  logic       [WB_ENTRIES-1:0]                 data_r;
  logic       [WB_ENTRIES-1:0]                 aw_r;
  logic       [WB_ENTRIES-1:0]                 w_r;

  // address handshakes still waiting for their data, and the ones sent before each
  logic       [WB_ENTRIES-1:0]                 w_wait_r;
  logic       [WB_ENTRIES-1:0][WB_ENTRIES-1:0] aw_before_r;

  logic                                        aw_fire;
  logic                                        w_last_fire;
  logic                                        b_fire;
  wb_idx_t                                     aw_idx;
  wb_idx_t                                     b_idx;
  logic       [WB_ENTRIES-1:0]                 w_done;
  logic       [WB_ENTRIES-1:0]                 aw_blocked;

  assign aw_fire = i_awvalid && i_awready;
  assign w_last_fire = i_wvalid && i_wready && i_wlast;
  assign b_fire = i_bvalid && i_bready;
  assign aw_idx = i_awid[WB_BITS-1:0];
  assign b_idx = i_bid[WB_BITS-1:0];

  always_comb begin
    for (int k = 0; k < WB_ENTRIES; k++) begin
      w_done[k]     = w_last_fire && w_wait_r[k] && ((aw_before_r[k] & w_wait_r) == '0);
      aw_blocked[k] = 1'b0;
      for (int j = 0; j < WB_ENTRIES; j++) begin
        if (out_r[j] && older_r[k][j] && (line_r[j] == line_r[k])) begin
          aw_blocked[k] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r       <= '0;
      older_r     <= '0;
      data_r      <= '0;
      aw_r        <= '0;
      w_r         <= '0;
      w_wait_r    <= '0;
      aw_before_r <= '0;
    end else begin
      if (i_alloc) begin
        out_r[i_alloc_idx]  <= 1'b1;
        line_r[i_alloc_idx] <= i_alloc_line;
        for (int j = 0; j < WB_ENTRIES; j++) begin
          older_r[j][i_alloc_idx] <= 1'b0;
        end
        older_r[i_alloc_idx] <= out_r;
      end
      if (i_we) begin
        data_r[i_widx] <= 1'b1;
      end
      if (aw_fire) begin
        aw_r[aw_idx]     <= 1'b1;
        w_wait_r[aw_idx] <= 1'b1;
        for (int j = 0; j < WB_ENTRIES; j++) begin
          aw_before_r[j][aw_idx] <= 1'b0;
          aw_before_r[aw_idx][j] <= w_wait_r[j];
        end
      end
      for (int k = 0; k < WB_ENTRIES; k++) begin
        if (w_done[k]) begin
          w_wait_r[k] <= 1'b0;
          w_r[k]      <= 1'b1;
        end
      end
      if (b_fire) begin
        out_r[b_idx]  <= 1'b0;
        data_r[b_idx] <= 1'b0;
        aw_r[b_idx]   <= 1'b0;
        w_r[b_idx]    <= 1'b0;
      end
    end
  end

  // The reservation protocol leaves a free entry for every allocation, and the command queue
  // executes in decision order, so line data arrives once and in allocation order.
  m_alloc_free :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_alloc || !(&out_r));
  m_data_in_order :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_we || (out_r[i_widx] && !data_r[i_widx] &&
                ((older_r[i_widx] & out_r & ~data_r) == '0)));

  // memory answers each write once, after its data
  m_b_after_w :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_bvalid || ((i_bid < ID_BITS'(WB_ENTRIES)) && w_r[b_idx]));

  // every writeback is announced with its line when allocated
  a_set_at_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_set_valid == i_alloc) && (!i_alloc || ((i_set_idx == i_alloc_idx) &&
                                                (i_set_line == i_alloc_line) &&
                                                !out_r[i_alloc_idx])));

  // a writeback is cleared only by its B response
  a_clear_at_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_clr_valid == b_fire) && (!b_fire || (i_clr_idx == b_idx)));

  // the line table holds exactly the writebacks without B
  for (genvar k = 0; k < WB_ENTRIES; k++) begin : g_entry
    a_line_table :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_line_valid[k] == out_r[k]) && (!out_r[k] || (i_line[k] == line_r[k])));
  end

  // AW carries an allocated writeback once, after every older one of its line has its B
  a_aw_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_awvalid || ((i_awid < ID_BITS'(WB_ENTRIES)) && out_r[aw_idx] && !aw_r[aw_idx] &&
                     (i_awaddr == {line_r[aw_idx], OFFSET_BITS'(0)})));
  a_aw_line_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_awvalid || !aw_blocked[aw_idx]);

endmodule

bind cht_dp_wb_buf cht_dp_wb_buf_sva u_wb_buf_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_alloc     (i_alloc),
    .i_alloc_line(i_alloc_line),
    .i_alloc_idx (o_alloc_idx),
    .i_we        (i_we),
    .i_widx      (i_widx),
    .i_set_valid (o_set_valid),
    .i_set_idx   (o_set_idx),
    .i_set_line  (o_set_line),
    .i_clr_valid (o_clr_valid),
    .i_clr_idx   (o_clr_idx),
    .i_line_valid(o_line_valid),
    .i_line      (o_line),
    .i_awvalid   (o_m_awvalid),
    .i_awready   (i_m_awready),
    .i_awid      (o_m_awid),
    .i_awaddr    (o_m_awaddr),
    .i_wvalid    (o_m_wvalid),
    .i_wready    (i_m_wready),
    .i_wlast     (o_m_wlast),
    .i_bvalid    (i_m_bvalid),
    .i_bready    (o_m_bready),
    .i_bid       (i_m_bid)
);
