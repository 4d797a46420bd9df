module cht_dp_wb_buf
  import cht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // reservations and allocation
    input  logic                   i_rsv,
    input  logic                   i_consume,
    input  logic                   i_alloc,
    input  line_addr_t             i_alloc_line,
    output wb_idx_t                o_alloc_idx,
    output logic       [WB_BITS:0] o_wb_free,

    // line data
    input logic       i_we,
    input wb_idx_t    i_widx,
    input line_data_t i_wdata,

    // line tracking
    output logic                        o_set_valid,
    output wb_idx_t                     o_set_idx,
    output line_addr_t                  o_set_line,
    output logic                        o_clr_valid,
    output wb_idx_t                     o_clr_idx,
    output logic       [WB_ENTRIES-1:0] o_line_valid,
    output line_addr_t [WB_ENTRIES-1:0] o_line,
    output logic                        o_err_valid,
    output line_addr_t                  o_err_line,

    // downstream write address
    output logic               o_m_awvalid,
    input  logic               i_m_awready,
    output logic [ID_BITS-1:0] o_m_awid,
    output logic [PA_BITS-1:0] o_m_awaddr,
    output logic [        7:0] o_m_awlen,
    output logic [        2:0] o_m_awsize,
    output logic [        1:0] o_m_awburst,

    // downstream write data
    output logic                 o_m_wvalid,
    input  logic                 i_m_wready,
    output logic [DATA_BITS-1:0] o_m_wdata,
    output logic [STRB_BITS-1:0] o_m_wstrb,
    output logic                 o_m_wlast,

    // downstream write response
    input  logic               i_m_bvalid,
    output logic               o_m_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the low bits of bid name an entry
    input  logic [ID_BITS-1:0] i_m_bid,
    input  logic [        1:0] i_m_bresp
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned COUNT_BITS = WB_BITS + 1;
  localparam int unsigned FIFO_COUNT_BITS = $clog2(WB_ENTRIES + 1);

  // entry state
  logic       [     WB_ENTRIES-1:0] alloc_r;
  logic       [     WB_ENTRIES-1:0] aw_r;
  line_addr_t [     WB_ENTRIES-1:0] line_r;

  // counts
  logic       [     COUNT_BITS-1:0] rsv_r;
  logic       [     COUNT_BITS-1:0] rsv_nxt;
  logic       [     COUNT_BITS-1:0] free_r;
  logic       [     COUNT_BITS-1:0] free_nxt;
  logic       [     COUNT_BITS-1:0] wb_free_r;

  // write address
  wb_idx_t                          aw_head;
  logic                             aw_order_empty;
  logic                             aw_order_full;
  logic       [FIFO_COUNT_BITS-1:0] aw_order_count;
  logic                             aw_hazard;
  logic                             aw_load;
  logic                             aw_fire;
  logic                             awvalid_r;
  wb_idx_t                          awidx_r;

  // write data
  wb_idx_t                          w_head;
  logic                             w_order_empty;
  logic                             w_order_full;
  logic       [FIFO_COUNT_BITS-1:0] w_order_count;
  logic                             w_start;
  logic                             w_fire;
  logic                             w_last_fire;
  logic                             w_valid_r;
  logic                             w_beat_r;
  wb_idx_t                          w_idx_r;
  line_data_t                       w_line;

  // write response
  logic                             bready_r;
  logic                             b_fire;
  wb_idx_t                          b_idx;

  // lowest free entry
  always_comb begin
    o_alloc_idx = '0;
    for (int e = WB_ENTRIES - 1; e >= 0; e--) begin
      if (!alloc_r[e]) begin
        o_alloc_idx = wb_idx_t'(e);
      end
    end
  end

  // reservations and free entries
  assign rsv_nxt  = rsv_r + COUNT_BITS'(i_rsv) - COUNT_BITS'(i_consume);
  assign free_nxt = free_r - COUNT_BITS'(i_alloc) + COUNT_BITS'(b_fire);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsv_r     <= '0;
      free_r    <= COUNT_BITS'(WB_ENTRIES);
      wb_free_r <= COUNT_BITS'(WB_ENTRIES);
    end else begin
      rsv_r     <= rsv_nxt;
      free_r    <= free_nxt;
      wb_free_r <= free_nxt - rsv_nxt;
    end
  end

  assign o_wb_free = wb_free_r;

  // entry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r <= '0;
      aw_r    <= '0;
    end else begin
      if (i_alloc) begin
        alloc_r[o_alloc_idx] <= 1'b1;
      end
      if (aw_load) begin
        aw_r[aw_head] <= 1'b1;
      end
      if (b_fire) begin
        alloc_r[b_idx] <= 1'b0;
        aw_r[b_idx]    <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      line_r[o_alloc_idx] <= i_alloc_line;
    end
  end

  // line tracking
  assign o_set_valid  = i_alloc;
  assign o_set_idx    = o_alloc_idx;
  assign o_set_line   = i_alloc_line;
  assign o_line_valid = alloc_r;
  assign o_line       = line_r;

  // line data
  cht_ram_1r1w #(
      .DEPTH(WB_ENTRIES),
      .WIDTH(LINE_BITS)
  ) u_wb_ram (
      .i_clk  (i_clk),
      .i_re   (w_start),
      .i_raddr(w_head),
      .o_rdata(w_line),
      .i_we   (i_we),
      .i_waddr(i_widx),
      .i_wdata(i_wdata)
  );

  // write address order, entries leave in the order their data arrives
  cht_fifo #(
      .DEPTH(WB_ENTRIES),
      .WIDTH(WB_BITS)
  ) u_aw_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_we),
      .i_data (i_widx),
      .o_full (aw_order_full),
      .i_pop  (aw_load),
      .o_data (aw_head),
      .o_empty(aw_order_empty),
      .o_count(aw_order_count)
  );

  // every entry with its address sent is older than the head, so a same-line match holds the head
  always_comb begin
    aw_hazard = 1'b0;
    for (int e = 0; e < WB_ENTRIES; e++) begin
      if (alloc_r[e] && aw_r[e] && (line_r[e] == line_r[aw_head])) begin
        aw_hazard = 1'b1;
      end
    end
  end

  assign aw_fire = awvalid_r && i_m_awready;
  assign aw_load = !aw_order_empty && !aw_hazard && (!awvalid_r || i_m_awready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
    end else if (aw_load) begin
      awvalid_r <= 1'b1;
    end else if (i_m_awready) begin
      awvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      awidx_r <= aw_head;
    end
  end

  assign o_m_awvalid = awvalid_r;
  assign o_m_awid    = ID_BITS'(awidx_r);
  assign o_m_awaddr  = {line_r[awidx_r], OFFSET_BITS'(0)};
  assign o_m_awlen   = 8'd1;
  assign o_m_awsize  = 3'd5;
  assign o_m_awburst = BURST_INCR;

  // write data order follows the address handshakes
  cht_fifo #(
      .DEPTH(WB_ENTRIES),
      .WIDTH(WB_BITS)
  ) u_w_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_fire),
      .i_data (awidx_r),
      .o_full (w_order_full),
      .i_pop  (w_start),
      .o_data (w_head),
      .o_empty(w_order_empty),
      .o_count(w_order_count)
  );

  // the line is read once a burst and the ram output holds it for both beats
  assign w_fire      = w_valid_r && i_m_wready;
  assign w_last_fire = w_fire && w_beat_r;
  assign w_start     = !w_order_empty && (!w_valid_r || w_last_fire);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      w_beat_r  <= 1'b0;
    end else if (w_start) begin
      w_valid_r <= 1'b1;
      w_beat_r  <= 1'b0;
    end else if (w_last_fire) begin
      w_valid_r <= 1'b0;
      w_beat_r  <= 1'b0;
    end else if (w_fire) begin
      w_beat_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_start) begin
      w_idx_r <= w_head;
    end
  end

  assign o_m_wvalid = w_valid_r;
  assign o_m_wdata  = w_beat_r ? w_line[LINE_BITS-1:DATA_BITS] : w_line[DATA_BITS-1:0];
  assign o_m_wstrb  = '1;
  assign o_m_wlast  = w_beat_r;

  // write response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r <= 1'b0;
    end else begin
      bready_r <= 1'b1;
    end
  end

  assign o_m_bready  = bready_r;
  assign b_fire      = bready_r && i_m_bvalid;
  assign b_idx       = i_m_bid[WB_BITS-1:0];
  assign o_clr_valid = b_fire;
  assign o_clr_idx   = b_idx;
  assign o_err_valid = b_fire && i_m_bresp[1];
  assign o_err_line  = line_r[b_idx];

`ifndef SYNTHESIS
  // entries with their line data in, and with both beats sent
  logic [WB_ENTRIES-1:0] data_r;
  logic [WB_ENTRIES-1:0] w_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_r <= '0;
      w_r    <= '0;
    end else begin
      if (i_we) begin
        data_r[i_widx] <= 1'b1;
      end
      if (w_last_fire) begin
        w_r[w_idx_r] <= 1'b1;
      end
      if (b_fire) begin
        data_r[b_idx] <= 1'b0;
        w_r[b_idx]    <= 1'b0;
      end
    end
  end

  a_rsv_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_consume |-> (rsv_r != '0));
  a_rsv_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsv |-> (o_wb_free != '0));
  a_rsv_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsv_r <= free_r);
  a_alloc_consumes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> (i_consume && !alloc_r[o_alloc_idx]));
  a_data_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> (alloc_r[i_widx] && !data_r[i_widx]));
  a_aw_order_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> !aw_order_full);
  a_w_order_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_fire |-> !w_order_full);
  a_order_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (COUNT_BITS + 1)'(aw_order_count) + (COUNT_BITS + 1)'(w_order_count) <= (COUNT_BITS + 1)'(WB_ENTRIES));
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_m_awvalid && !i_m_awready) |=> (o_m_awvalid && $stable(
      o_m_awid
  ) && $stable(
      o_m_awaddr
  )));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_m_wvalid && !i_m_wready) |=> (o_m_wvalid && $stable(
      o_m_wdata
  ) && $stable(
      o_m_wlast
  )));
  a_aw_has_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_load |-> data_r[aw_head]);
  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_start |-> (aw_r[w_head] && !w_r[w_head]));
  a_one_beat_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fire |-> !w_r[w_idx_r]);
  a_b_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_fire |-> ((i_m_bid < ID_BITS'(WB_ENTRIES)) && alloc_r[b_idx] && aw_r[b_idx] && w_r[b_idx]));
`endif

endmodule
