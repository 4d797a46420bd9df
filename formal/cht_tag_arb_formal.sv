module cht_tag_arb_formal
  import cht_pkg::*;
(
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_enable,
    input logic                              i_bubble,
    input logic                              i_new_valid,
    input req_t                              i_new_req,
    input logic                              i_fill_valid,
    input logic                              i_fill_retried,
    input logic                              i_replay_valid,
    input mshr_op_t                          i_replay_op,
    input logic                              i_replay_is_probe,
    input logic                              i_walk_valid,
    input logic     [$clog2(RQ_LINES+1)-1:0] i_r_free,
    input logic     [$clog2(BQ_DEPTH+1)-1:0] i_b_free,
    input logic     [$clog2(DQ_DEPTH+1)-1:0] i_dq_free,
    input logic     [                   1:0] i_mshr_dq_rsv,
    input logic                              i_mshr_r_booked,
    input logic                              i_mshr_b_booked,
    input logic                              i_mshr_r_call,
    input logic                              i_mshr_b_call,
    input logic     [             WB_BITS:0] i_wb_free
);

  logic started_r = 1'b0;
  logic new_issue;
  logic fill_issue;
  logic replay_issue;
  logic walk_issue;
  logic grant;
  logic issue;
  logic rsv_r;
  logic rsv_b;
  logic rsv_wb;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // every trace starts in reset, and the credits are free inputs
  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  cht_tag_arb u_arb (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (i_enable),
      .i_bubble         (i_bubble),
      .i_new_valid      (i_new_valid),
      .i_new_req        (i_new_req),
      .o_new_issue      (new_issue),
      .i_fill_valid     (i_fill_valid),
      .i_fill_retried   (i_fill_retried),
      .o_fill_issue     (fill_issue),
      .i_replay_valid   (i_replay_valid),
      .i_replay_op      (i_replay_op),
      .i_replay_is_probe(i_replay_is_probe),
      .o_replay_issue   (replay_issue),
      .i_walk_valid     (i_walk_valid),
      .o_walk_issue     (walk_issue),
      .i_r_free         (i_r_free),
      .i_b_free         (i_b_free),
      .i_dq_free        (i_dq_free),
      .i_mshr_dq_rsv    (i_mshr_dq_rsv),
      .i_mshr_r_booked  (i_mshr_r_booked),
      .i_mshr_b_booked  (i_mshr_b_booked),
      .i_mshr_r_call    (i_mshr_r_call),
      .i_mshr_b_call    (i_mshr_b_call),
      .i_wb_free        (i_wb_free),
      .o_grant          (grant),
      .o_issue          (issue),
      .o_rsv_r          (rsv_r),
      .o_rsv_b          (rsv_b),
      .o_rsv_wb         (rsv_wb)
  );

endmodule
