module cht_up_wdb
  import cht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_open,

    // slot and W order at AW acceptance
    output logic           o_slot_avail,
    output wdb_idx_t       o_alloc_slot,
    output logic           o_order_full,
    input  logic           i_aw_push,
    input  logic           i_aw_error,
    input  logic           i_aw_first_half,
    input  logic     [7:0] i_aw_len,

    // upstream write data
    input  logic                 i_s_wvalid,
    output logic                 o_s_wready,
    input  logic [DATA_BITS-1:0] i_s_wdata,
    input  logic [STRB_BITS-1:0] i_s_wstrb,
    input  logic                 i_s_wlast,

    // completion
    output logic     [WDB_SLOTS-1:0] o_slot_done,
    output logic     [WDB_SLOTS-1:0] o_slot_full,
    output logic                     o_error_done,
    output logic                     o_done_valid,
    output wdb_idx_t                 o_done_slot,

    // data path
    input  logic       i_rd_valid,
    input  wdb_idx_t   i_rd_slot,
    output line_data_t o_rd_data,
    output line_strb_t o_rd_strb,
    input  logic       i_free_valid,
    input  wdb_idx_t   i_free_slot
);

  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned ORDER_BITS = 1 + WDB_BITS + 1 + 8;
  localparam int unsigned HALF_BITS = DATA_BITS + STRB_BITS;
  localparam int unsigned ORDER_COUNT_BITS = $clog2(ORDER_DEPTH + 1);

  logic     [ WDB_SLOTS-1:0]                busy_r;
  logic     [ WDB_SLOTS-1:0]                done_r;
  logic     [ WDB_SLOTS-1:0][          1:0] present_r;
  logic     [ WDB_SLOTS-1:0][          1:0] half_full_r;
  logic     [           1:0]                rd_present_r;

  logic                                     order_empty;
  logic     [ORDER_BITS-1:0]                order_head;
  logic                                     head_error;
  wdb_idx_t                                 head_slot;
  logic                                     head_first_half;
  logic     [           7:0]                head_len;
  logic     [           7:0]                beat_r;
  logic                                     w_fire;
  logic                                     w_last;
  logic                                     w_store;
  logic                                     w_half;
  logic                                     alloc;

  logic     [           1:0][HALF_BITS-1:0] rd_half;

  // free slot
  always_comb begin
    o_alloc_slot = '0;
    for (int s = WDB_SLOTS - 1; s >= 0; s--) begin
      if (!busy_r[s]) begin
        o_alloc_slot = wdb_idx_t'(s);
      end
    end
  end

  assign o_slot_avail = !(&busy_r);
  assign alloc        = i_aw_push && !i_aw_error;

  // W order, one entry per accepted AW
  // fill level not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ORDER_COUNT_BITS-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */
  cht_fifo #(
      .DEPTH(ORDER_DEPTH),
      .WIDTH(ORDER_BITS)
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_aw_push),
      .i_data ({i_aw_error, o_alloc_slot, i_aw_first_half, i_aw_len}),
      .o_full (o_order_full),
      .i_pop  (w_fire && w_last),
      .o_data (order_head),
      .o_empty(order_empty),
      .o_count(order_count)
  );

  assign {head_error, head_slot, head_first_half, head_len} = order_head;

  // W beats
  assign o_s_wready                                         = i_open && !order_empty;
  assign w_fire                                             = i_s_wvalid && o_s_wready;
  assign w_last                                             = i_s_wlast;
  assign w_store                                            = w_fire && !head_error;
  assign w_half                                             = head_first_half ^ beat_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (w_fire) begin
      beat_r <= w_last ? '0 : beat_r + 8'd1;
    end
  end

  assign o_error_done = w_fire && w_last && head_error;
  assign o_done_valid = w_store && w_last;
  assign o_done_slot  = head_slot;

  // slot flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= '0;
      done_r      <= '0;
      present_r   <= '0;
      half_full_r <= '0;
    end else begin
      if (i_free_valid) begin
        busy_r[i_free_slot] <= 1'b0;
      end
      if (alloc) begin
        busy_r[o_alloc_slot]      <= 1'b1;
        done_r[o_alloc_slot]      <= 1'b0;
        present_r[o_alloc_slot]   <= '0;
        half_full_r[o_alloc_slot] <= '0;
      end
      if (w_store) begin
        present_r[head_slot][w_half]   <= 1'b1;
        half_full_r[head_slot][w_half] <= &i_s_wstrb;
        if (w_last) begin
          done_r[head_slot] <= 1'b1;
        end
      end
    end
  end

  assign o_slot_done = done_r;

  always_comb begin
    for (int s = 0; s < WDB_SLOTS; s++) begin
      o_slot_full[s] = (&present_r[s]) && (&half_full_r[s]);
    end
  end

  // line halves
  for (genvar h = 0; h < 2; h++) begin : g_half
    cht_ram_1r1w #(
        .DEPTH(WDB_SLOTS),
        .WIDTH(HALF_BITS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (i_rd_valid),
        .i_raddr(i_rd_slot),
        .o_rdata(rd_half[h]),
        .i_we   (w_store && (w_half == 1'(h))),
        .i_waddr(head_slot),
        .i_wdata({i_s_wstrb, i_s_wdata})
    );
  end

  // a half that was never written reads with zero strobes
  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_present_r <= present_r[i_rd_slot];
    end
  end

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      o_rd_data[h*DATA_BITS+:DATA_BITS] = rd_half[h][DATA_BITS-1:0];
      o_rd_strb[h*STRB_BITS+:STRB_BITS] = rd_half[h][HALF_BITS-1:DATA_BITS] & {STRB_BITS{rd_present_r[h]}};
    end
  end

`ifndef SYNTHESIS
  a_wready_closed :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_wready);
  a_alloc_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> o_slot_avail);
  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_aw_push |-> !o_order_full);
  a_free_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> busy_r[i_free_slot]);
  a_read_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |-> busy_r[i_rd_slot] && done_r[i_rd_slot]);
  a_wlast_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_fire |-> (w_last == (beat_r == head_len)));
  a_store_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_store |-> busy_r[head_slot] && !done_r[head_slot]);
`endif

endmodule
