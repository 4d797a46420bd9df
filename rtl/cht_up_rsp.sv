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
    // only the op, kind, request direction and first half are read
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

  logic                        r_push;
  logic                        b_push;
  logic                        r_pop;
  logic                        b_pop;
  logic                        release_any;
  logic                        r_release;
  logic                        b_release;

  logic      [R_FREE_BITS-1:0] r_count;
  logic      [B_FREE_BITS-1:0] b_count;
  logic      [R_FREE_BITS-1:0] r_rsv_r;
  logic      [B_FREE_BITS-1:0] b_rsv_r;
  logic      [R_FREE_BITS-1:0] r_rsv_nxt;
  logic      [B_FREE_BITS-1:0] b_rsv_nxt;
  logic      [R_FREE_BITS-1:0] r_count_nxt;
  logic      [B_FREE_BITS-1:0] b_count_nxt;
  logic      [R_FREE_BITS-1:0] r_free_r;
  logic      [B_FREE_BITS-1:0] b_free_r;

  // R queue: lines in a RAM, the head line read out of it for each beat
  logic      [R_FREE_BITS-1:0] r_count_r;
  logic      [R_FREE_BITS-1:0] ram_count_r;
  logic      [R_FREE_BITS-1:0] ram_count_nxt;
  logic      [ R_PTR_BITS-1:0] wptr_r;
  logic      [ R_PTR_BITS-1:0] rptr_r;
  logic      [ R_PTR_BITS-1:0] rptr_nxt;
  logic                        ram_we;
  logic                        ram_re;
  logic                        head_valid_r;
  logic      [     R_BITS-1:0] ram_rdata;
  logic      [   RQ_LINES-1:0] row_valid_r;
  axi_id_t                     row_id_r      [RQ_LINES];
  // the direction bit of a queued line is known
  /* verilator lint_off UNUSEDSIGNAL */
  rsp_t                        head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        head_send;
  logic                        head_pop;
  logic                        head_half;
  logic      [            7:0] beat_r;
  logic                        queue_push;
  rsp_t                        queue_line;
  logic                        id_clear;

  // one beat held ahead of the RAM
  logic                        spare_valid_r;
  axi_id_t                     spare_id_r;
  logic      [  DATA_BITS-1:0] spare_data_r;
  axi_resp_e                   spare_resp_r;
  logic                        spare_last_r;
  logic                        spare_send;
  logic                        spare_room;
  logic                        spare_after;
  logic                        spare_front;
  logic                        spare_load;
  logic                        spare_half;
  logic                        remainder;

  // R output beat
  logic                        out_valid_r;
  axi_id_t                     out_id_r;
  logic      [  DATA_BITS-1:0] out_data_r;
  axi_resp_e                   out_resp_r;
  logic                        out_last_r;
  logic                        out_free;
  logic                        out_load;
  logic                        bypass;
  logic                        r_idle;
  logic                        direct;
  logic                        direct_sent;
  logic                        dec_half_r;
  logic                        direct_half_r;
  logic                        fresh_half;
  axi_id_t                     beat_id;
  logic      [  DATA_BITS-1:0] beat_data;
  axi_resp_e                   beat_resp;
  logic                        beat_last;
  logic                        r_fire;

  logic                        b_full;
  logic                        b_empty;
  logic      [     B_BITS-1:0] b_head;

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

  // fresh responses whose ID has no beat waiting
  always_comb begin
    id_clear = !(spare_valid_r && (spare_id_r == i_rsp.id));
    for (int row = 0; row < RQ_LINES; row++) begin
      if (row_valid_r[row] && (row_id_r[row] == i_rsp.id)) begin
        id_clear = 1'b0;
      end
    end
  end

  // A fresh first beat goes ahead of the waiting beats when no beat of its ID waits. An idle R
  // takes an OKAY beat in its push cycle, through a half select and one mux to the port. The half
  // select is a local register that follows the decision, whose push comes two cycles later when
  // the data path has no command waiting. A push that does not match it takes the beat register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_half_r    <= 1'b0;
      direct_half_r <= 1'b0;
    end else begin
      dec_half_r    <= i_dec.req.first_half;
      direct_half_r <= dec_half_r;
    end
  end

  assign r_idle = !out_valid_r && !spare_valid_r && (ram_count_r == '0);
  assign direct = r_push && r_idle && (i_rsp.first_half == direct_half_r) && (i_rsp.resp == RESP_OKAY);
  assign direct_sent = direct && i_s_rready;
  assign r_fire = o_s_rvalid && i_s_rready;
  assign r_pop = r_fire && o_s_rlast;
  assign out_free = !out_valid_r || i_s_rready;
  assign bypass = r_push && out_free && id_clear && (i_rsp.len[7:1] == '0);
  assign fresh_half = i_rsp.first_half ^ direct_sent;

  // The spare register is ahead of every RAM line. It takes the second beat of a fresh response
  // that went ahead, or the first beat of a short response that finds the RAM empty, and a
  // second beat left over joins the RAM tail as a line of its own. A beat in the spare register
  // has no earlier beat of its ID in the RAM, so per-ID order is kept.
  assign spare_send = spare_valid_r && out_free && !bypass;
  assign spare_room = !spare_valid_r || spare_send;
  assign remainder = bypass && i_rsp.len[0] && !direct_sent;
  assign spare_after = remainder && spare_room;
  assign spare_front = r_push && !bypass && (i_rsp.len[7:1] == '0) && (ram_count_r == '0) && spare_room;
  assign spare_load = spare_after || spare_front;
  assign spare_half = i_rsp.first_half ^ bypass;

  // the head line is the RAM output, read again for each beat
  assign head = rsp_t'(ram_rdata);
  assign head_send = head_valid_r && out_free && !bypass && !spare_valid_r;
  assign head_pop = head_send && (beat_r == head.len);
  assign head_half = head.first_half ^ beat_r[0];
  assign out_load = (bypass && !(direct_sent && (i_rsp.len == '0))) || spare_send || head_send;

  always_comb begin
    if (bypass) begin
      beat_id   = i_rsp.id;
      beat_resp = i_rsp.resp;
      beat_last = (i_rsp.len == '0) || direct_sent;
      beat_data = i_rsp.data[fresh_half*DATA_BITS+:DATA_BITS];
    end else if (spare_valid_r) begin
      beat_id   = spare_id_r;
      beat_resp = spare_resp_r;
      beat_last = spare_last_r;
      beat_data = spare_data_r;
    end else begin
      beat_id   = head.id;
      beat_resp = head.resp;
      beat_last = (beat_r == head.len);
      beat_data = head.data[head_half*DATA_BITS+:DATA_BITS];
    end
  end

  // queue tail
  always_comb begin
    queue_line = i_rsp;
    if (bypass || spare_front) begin
      queue_line.len        = '0;
      queue_line.first_half = !i_rsp.first_half;
    end
  end

  assign queue_push = (remainder && !spare_after) || (r_push && !bypass && !(spare_front && (i_rsp.len == '0)));

  // A row written in this cycle is read from the next one on, so the RAM is read only while it
  // holds a line after this cycle's pop.
  assign ram_we = queue_push;
  assign rptr_nxt = head_pop ? next_ptr(rptr_r) : rptr_r;
  assign ram_count_nxt = ram_count_r + R_FREE_BITS'(ram_we) - R_FREE_BITS'(head_pop);
  assign ram_re = (ram_count_r - R_FREE_BITS'(head_pop)) != '0;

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
      .i_wdata(queue_line)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r        <= '0;
      rptr_r        <= '0;
      ram_count_r   <= '0;
      head_valid_r  <= 1'b0;
      row_valid_r   <= '0;
      r_count_r     <= '0;
      spare_valid_r <= 1'b0;
      beat_r        <= '0;
      out_valid_r   <= 1'b0;
    end else begin
      if (ram_we) begin
        wptr_r <= next_ptr(wptr_r);
      end
      rptr_r       <= rptr_nxt;
      ram_count_r  <= ram_count_nxt;
      head_valid_r <= ram_re;
      if (head_pop) begin
        row_valid_r[rptr_r] <= 1'b0;
      end
      if (ram_we) begin
        row_valid_r[wptr_r] <= 1'b1;
      end
      r_count_r <= r_count_nxt;
      if (spare_load) begin
        spare_valid_r <= 1'b1;
      end else if (spare_send) begin
        spare_valid_r <= 1'b0;
      end
      if (head_send) begin
        beat_r <= head_pop ? '0 : beat_r + 8'd1;
      end
      if (out_free) begin
        out_valid_r <= out_load;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ram_we) begin
      row_id_r[wptr_r] <= i_rsp.id;
    end
    if (spare_load) begin
      spare_id_r   <= i_rsp.id;
      spare_resp_r <= i_rsp.resp;
      spare_last_r <= spare_after || (i_rsp.len == '0);
      spare_data_r <= i_rsp.data[spare_half*DATA_BITS+:DATA_BITS];
    end
    if (out_load) begin
      out_id_r   <= beat_id;
      out_resp_r <= beat_resp;
      out_last_r <= beat_last;
      out_data_r <= beat_data;
    end
  end

  assign r_count = r_count_r;

  // R beats
  assign o_s_rvalid = i_rst_n && (out_valid_r || direct);
  assign o_s_rid = r_idle ? i_rsp.id : out_id_r;
  assign o_s_rresp = r_idle ? RESP_OKAY : out_resp_r;
  assign o_s_rlast = r_idle ? (i_rsp.len == '0) : out_last_r;
  // one AND-OR level per bit, with selects from registers only
  assign o_s_rdata = ({DATA_BITS{r_idle && !direct_half_r}} & i_rsp.data[DATA_BITS-1:0])
                   | ({DATA_BITS{r_idle && direct_half_r}} & i_rsp.data[LINE_BITS-1:DATA_BITS])
                   | ({DATA_BITS{!r_idle}} & out_data_r);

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
  // the data path clears the data of an error response, and R passes it unchanged
  a_r_error_data_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_push && (i_rsp.resp != RESP_OKAY) |-> (i_rsp.data == '0));
  a_r_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_push |-> (32'(r_count_r) < RQ_LINES));
  a_r_lines_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_count_r == ram_count_r + R_FREE_BITS'(spare_valid_r && spare_last_r)
      + R_FREE_BITS'(out_valid_r && out_last_r));
  a_r_ram_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_we |-> (32'(ram_count_r) < RQ_LINES));
  a_r_head_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid_r |-> (ram_count_r != '0));
  a_r_spare_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_load |-> spare_room);
  a_r_rows_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      row_valid_r
  ) == 32'(ram_count_r));

  // lines held per ID, counted apart from the row IDs
  logic [R_FREE_BITS-1:0] id_lines_r[2**ID_BITS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_lines_r <= '{default: '0};
    end else if (!(r_push && r_pop && (i_rsp.id == o_s_rid))) begin
      if (r_push) begin
        id_lines_r[i_rsp.id] <= id_lines_r[i_rsp.id] + 1'b1;
      end
      if (r_pop) begin
        id_lines_r[o_s_rid] <= id_lines_r[o_s_rid] - 1'b1;
      end
    end
  end

  // a first beat goes ahead only of other IDs, or behind its own ID's last beat on R
  a_r_bypass_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bypass |-> id_lines_r[i_rsp.id] == R_FREE_BITS'(out_valid_r && out_last_r && (out_id_r == i_rsp.id)));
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
  a_direct_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    direct |-> o_s_rdata == i_rsp.data[i_rsp.first_half*DATA_BITS+:DATA_BITS]);
  a_r_len_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_push && (i_rsp.resp == RESP_OKAY) |-> (i_rsp.len <= 8'd1));
`endif

endmodule
