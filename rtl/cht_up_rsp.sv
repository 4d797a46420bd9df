module cht_up_rsp
  import cht_pkg::*;
#(
    localparam int unsigned R_FREE_BITS = $clog2(RQ_LINES + 1),
    localparam int unsigned B_FREE_BITS = $clog2(BQ_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // pushes from the data path
    input logic i_rsp_valid,
    input rsp_t i_rsp,

    // space reservation
    output logic [R_FREE_BITS-1:0] o_r_free,
    output logic [B_FREE_BITS-1:0] o_b_free,
    input  logic                   i_tag_rsv_r,
    input  logic                   i_tag_rsv_b,
    input  logic                   i_mshr_rsv_r,
    input  logic                   i_mshr_rsv_b,
    // only the op, kind and request direction are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  dec_t                   i_dec,
    /* verilator lint_on UNUSEDSIGNAL */

    // upstream write response
    output logic               o_s_bvalid,
    input  logic               i_s_bready,
    output logic [ID_BITS-1:0] o_s_bid,
    output logic [        1:0] o_s_bresp,

    // upstream read data
    output logic                 o_s_rvalid,
    input  logic                 i_s_rready,
    output logic [  ID_BITS-1:0] o_s_rid,
    output logic [DATA_BITS-1:0] o_s_rdata,
    output logic [          1:0] o_s_rresp,
    output logic                 o_s_rlast
);

  localparam int unsigned R_BITS = $bits(rsp_t);
  localparam int unsigned B_BITS = ID_BITS + 2;
  localparam int unsigned R_PTR_BITS = $clog2(RQ_LINES);

  logic                   r_push;
  logic                   b_push;
  logic                   r_pop;
  logic                   b_pop;
  logic                   release_any;
  logic                   r_release;
  logic                   b_release;

  logic [R_FREE_BITS-1:0] r_count;
  logic [B_FREE_BITS-1:0] b_count;
  logic [R_FREE_BITS-1:0] r_rsv_r;
  logic [B_FREE_BITS-1:0] b_rsv_r;
  logic [R_FREE_BITS-1:0] r_rsv_nxt;
  logic [B_FREE_BITS-1:0] b_rsv_nxt;
  logic [R_FREE_BITS-1:0] r_count_nxt;
  logic [B_FREE_BITS-1:0] b_count_nxt;
  logic [R_FREE_BITS-1:0] r_free_r;
  logic [B_FREE_BITS-1:0] b_free_r;

  // R queue: lines in a RAM behind a head register
  logic [R_FREE_BITS-1:0] r_count_r;
  logic [R_FREE_BITS-1:0] ram_count_r;
  logic [R_FREE_BITS-1:0] ram_count_nxt;
  logic [ R_PTR_BITS-1:0] wptr_r;
  logic [ R_PTR_BITS-1:0] rptr_r;
  logic [ R_PTR_BITS-1:0] rptr_nxt;
  logic                   ram_we;
  logic                   ram_re;
  logic                   ram_rvalid_r;
  logic [     R_BITS-1:0] ram_rdata;
  logic                   head_valid_r;
  rsp_t                   head_r;
  logic                   head_load;
  logic                   head_take;
  logic                   direct;
  // the direction bit of a queued line is known
  /* verilator lint_off UNUSEDSIGNAL */
  rsp_t                   r_out;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [            7:0] beat_r;
  logic                   r_half;
  logic                   r_fire;

  logic                   b_full;
  logic                   b_empty;
  logic [     B_BITS-1:0] b_head;

  function automatic logic [R_PTR_BITS-1:0] next_ptr(input logic [R_PTR_BITS-1:0] ptr);
    return (ptr == R_PTR_BITS'(RQ_LINES - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign r_push = i_rsp_valid && !i_rsp.is_b;
  assign b_push = i_rsp_valid && i_rsp.is_b;

  // reservations a miss gives back at its decision
  assign release_any = i_dec.valid && ((i_dec.op == OP_NEW) || (i_dec.op == OP_REPLAY))
                    && (i_dec.kind != DEC_HIT) && (i_dec.kind != DEC_ERR);
  assign r_release = release_any && !i_dec.req.is_write;
  assign b_release = release_any && i_dec.req.is_write;

  // space accounting
  always_comb begin
    r_rsv_nxt   = r_rsv_r + R_FREE_BITS'(i_tag_rsv_r) + R_FREE_BITS'(i_mshr_rsv_r)
                - R_FREE_BITS'(r_push) - R_FREE_BITS'(r_release);
    b_rsv_nxt   = b_rsv_r + B_FREE_BITS'(i_tag_rsv_b) + B_FREE_BITS'(i_mshr_rsv_b)
                - B_FREE_BITS'(b_push) - B_FREE_BITS'(b_release);
    r_count_nxt = r_count + R_FREE_BITS'(r_push) - R_FREE_BITS'(r_pop);
    b_count_nxt = b_count + B_FREE_BITS'(b_push) - B_FREE_BITS'(b_pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_rsv_r  <= '0;
      b_rsv_r  <= '0;
      r_free_r <= R_FREE_BITS'(RQ_LINES);
      b_free_r <= B_FREE_BITS'(BQ_DEPTH);
    end else begin
      r_rsv_r  <= r_rsv_nxt;
      b_rsv_r  <= b_rsv_nxt;
      r_free_r <= R_FREE_BITS'(RQ_LINES) - r_count_nxt - r_rsv_nxt;
      b_free_r <= B_FREE_BITS'(BQ_DEPTH) - b_count_nxt - b_rsv_nxt;
    end
  end

  assign o_r_free = r_free_r;
  assign o_b_free = b_free_r;

  // the data path's collection register drives R while the queue is empty, and goes straight
  // into the head register when the RAM is empty and the head is free or leaving
  assign direct = r_push && !head_valid_r && (ram_count_r == '0);
  assign head_take = r_push && (ram_count_r == '0) && (!head_valid_r || r_pop);
  assign r_out = direct ? i_rsp : head_r;
  assign r_fire = o_s_rvalid && i_s_rready;
  assign r_pop = r_fire && o_s_rlast;

  // a line is written to the RAM unless it goes out directly, and the RAM is read one cycle
  // ahead of the head so that lines leave back to back
  assign ram_we = r_push && !head_take;
  assign head_load = ram_rvalid_r && (!head_valid_r || r_pop);
  assign rptr_nxt = head_load ? next_ptr(rptr_r) : rptr_r;
  assign ram_count_nxt = ram_count_r + R_FREE_BITS'(ram_we) - R_FREE_BITS'(head_load);
  assign ram_re = (ram_count_r - R_FREE_BITS'(head_load)) != '0;

  cht_ram_1r1w #(
      .DEPTH(RQ_LINES),
      .WIDTH(R_BITS)
  ) u_r_ram (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(rptr_nxt),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(wptr_r),
      .i_wdata(i_rsp)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r       <= '0;
      rptr_r       <= '0;
      ram_count_r  <= '0;
      ram_rvalid_r <= 1'b0;
      r_count_r    <= '0;
      head_valid_r <= 1'b0;
      beat_r       <= '0;
    end else begin
      if (ram_we) begin
        wptr_r <= next_ptr(wptr_r);
      end
      rptr_r       <= rptr_nxt;
      ram_count_r  <= ram_count_nxt;
      ram_rvalid_r <= ram_re;
      r_count_r    <= r_count_nxt;
      if (head_load) begin
        head_valid_r <= 1'b1;
      end else if (head_take) begin
        head_valid_r <= !(direct && r_pop);
      end else if (r_pop) begin
        head_valid_r <= 1'b0;
      end
      if (r_fire) begin
        beat_r <= o_s_rlast ? '0 : beat_r + 8'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_load) begin
      head_r <= rsp_t'(ram_rdata);
    end else if (head_take) begin
      head_r <= i_rsp;
    end
  end

  assign r_count = r_count_r;

  // R beats
  assign r_half = r_out.first_half ^ beat_r[0];
  assign o_s_rvalid = i_rst_n && (head_valid_r || direct);
  assign o_s_rid = r_out.id;
  assign o_s_rresp = r_out.resp;
  assign o_s_rlast = (beat_r == r_out.len);
  assign o_s_rdata = (r_out.resp != RESP_OKAY) ? '0 : r_out.data[r_half*DATA_BITS+:DATA_BITS];

  // B queue
  cht_fifo #(
      .DEPTH(BQ_DEPTH),
      .WIDTH(B_BITS)
  ) u_b_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (b_push),
      .i_data ({i_rsp.id, i_rsp.resp}),
      .o_full (b_full),
      .i_pop  (b_pop),
      .o_data (b_head),
      .o_empty(b_empty),
      .o_count(b_count)
  );

  assign o_s_bvalid = i_rst_n && !b_empty;
  assign {o_s_bid, o_s_bresp} = b_head;
  assign b_pop = o_s_bvalid && i_s_bready;

`ifndef SYNTHESIS
  // a push converts a reservation, so it never meets a full queue
  a_r_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_push |-> (32'(r_count_r) < RQ_LINES));
  a_r_lines_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_count_r == ram_count_r + R_FREE_BITS'(head_valid_r));
  a_r_ram_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_load |-> (ram_count_r != '0));
  a_r_take_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_take |-> !head_load);
  a_r_direct_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    direct |-> !ram_rvalid_r && (r_count_r == '0));
  a_b_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_push |-> !b_full);
  a_r_rsv_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (R_FREE_BITS + 1)'(r_rsv_r) + (R_FREE_BITS + 1)'(i_tag_rsv_r) + (R_FREE_BITS + 1)'(i_mshr_rsv_r)
      >= (R_FREE_BITS + 1)'(r_push) + (R_FREE_BITS + 1)'(r_release));
  a_b_rsv_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (B_FREE_BITS + 1)'(b_rsv_r) + (B_FREE_BITS + 1)'(i_tag_rsv_b) + (B_FREE_BITS + 1)'(i_mshr_rsv_b)
      >= (B_FREE_BITS + 1)'(b_push) + (B_FREE_BITS + 1)'(b_release));
  a_r_rsv_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(R_FREE_BITS'(i_tag_rsv_r)) + 32'(R_FREE_BITS'(i_mshr_rsv_r))) <= 32'(r_free_r));
  a_b_rsv_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(B_FREE_BITS'(i_tag_rsv_b)) + 32'(B_FREE_BITS'(i_mshr_rsv_b))) <= 32'(b_free_r));
  a_r_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(r_count) + 32'(r_rsv_r)) <= RQ_LINES);
  a_b_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(b_count) + 32'(b_rsv_r)) <= BQ_DEPTH);
  a_rvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_rvalid && !i_s_rready |=> o_s_rvalid && $stable(
      {o_s_rid, o_s_rdata, o_s_rresp, o_s_rlast}
  ));
  a_bvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_bvalid && !i_s_bready |=> o_s_bvalid && $stable(
      {o_s_bid, o_s_bresp}
  ));
  a_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_rvalid && !o_s_bvalid);
  a_r_len_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_push && (i_rsp.resp == RESP_OKAY) |-> (i_rsp.len <= 8'd1));
`endif

endmodule
