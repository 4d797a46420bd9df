module cht_tag_arb_sva
  import cht_pkg::*;
#(
    localparam int unsigned R_FREE_BITS  = $clog2(RQ_LINES + 1),
    localparam int unsigned B_FREE_BITS  = $clog2(BQ_DEPTH + 1),
    localparam int unsigned DQ_FREE_BITS = $clog2(DQ_DEPTH + 1)
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_enable,
    input logic                    i_bubble,
    input logic                    i_new_valid,
    input logic                    i_new_write,
    input logic                    i_new_issue,
    input logic                    i_fill_valid,
    input logic                    i_fill_retried,
    input logic                    i_fill_issue,
    input logic                    i_replay_valid,
    input logic                    i_replay_is_probe,
    input logic                    i_replay_write,
    input logic                    i_replay_issue,
    input logic                    i_walk_valid,
    input logic                    i_walk_issue,
    input logic [ R_FREE_BITS-1:0] i_r_free,
    input logic [ B_FREE_BITS-1:0] i_b_free,
    input logic [DQ_FREE_BITS-1:0] i_dq_free,
    input logic [             1:0] i_mshr_dq_rsv,
    input logic                    i_mshr_r_booked,
    input logic                    i_mshr_b_booked,
    input logic                    i_mshr_r_call,
    input logic                    i_mshr_b_call,
    input logic [       WB_BITS:0] i_wb_free
);

  localparam int unsigned WAIT_BITS = $clog2(WALK_STARVE_SLOTS + 2);

  // Resources count as free when every credit has room for one reservation still in flight,
  // so a request that sees them is not held back by its own resources.
  logic                 slot_free;
  logic                 wb_room;
  logic                 r_room;
  logic                 b_room;
  logic                 new_room;
  logic                 replay_room;
  logic                 grant_r;
  logic                 fill_last_r;
  logic                 fill_gives_way;
  logic                 fill_passed;
  logic                 slot_open;
  logic                 other_ready_r;
  logic                 fill_gap;
  logic                 fill_ready;
  logic                 retried_ready;
  logic                 replay_ready;
  logic                 new_ready;
  logic                 walk_ready;
  logic [WAIT_BITS-1:0] fill_wait_r;
  logic [WAIT_BITS-1:0] retried_wait_r;
  logic [WAIT_BITS-1:0] replay_wait_r;
  logic [WAIT_BITS-1:0] new_wait_r;
  logic [WAIT_BITS-1:0] walk_wait_r;

  assign slot_free = i_enable && !i_bubble &&
      ((DQ_FREE_BITS + 1)'(i_dq_free) >= (DQ_FREE_BITS + 1)'(i_mshr_dq_rsv) + (DQ_FREE_BITS + 1)'(3));
  assign wb_room = i_wb_free >= (WB_BITS + 1)'(2);
  assign r_room = (R_FREE_BITS + 1)'(i_r_free) >= (R_FREE_BITS + 1)'(i_mshr_r_booked) + (R_FREE_BITS + 1)'(i_mshr_r_call) + (R_FREE_BITS + 1)'(2);
  assign b_room = (B_FREE_BITS + 1)'(i_b_free) >= (B_FREE_BITS + 1)'(i_mshr_b_booked) + (B_FREE_BITS + 1)'(i_mshr_b_call) + (B_FREE_BITS + 1)'(2);
  assign new_room = i_new_write ? b_room : r_room;
  assign replay_room = i_replay_is_probe || (i_replay_write ? b_room : r_room);

  // a retried fill behind a grant waits for the empty slot it needs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r <= 1'b0;
    end else begin
      grant_r <= i_new_issue || i_fill_issue || i_replay_issue || i_walk_issue;
    end
  end

  assign fill_gap = i_fill_valid && i_fill_retried && grant_r;

  // A fill that is not retried may give way in the open slot after one a fill took, and must
  // when a replay or new op was ready in the cycle before. A slot is open when the arbiter's own
  // conditions let an op issue.
  assign slot_open = i_enable && !i_bubble &&
      ((DQ_FREE_BITS + 1)'(i_dq_free) >= (DQ_FREE_BITS + 1)'(grant_r) + (DQ_FREE_BITS + 1)'(i_mshr_dq_rsv) + (DQ_FREE_BITS + 1)'(2));
  assign fill_passed = slot_free && i_fill_valid && wb_room && !fill_gap && !i_fill_issue;
  assign fill_gives_way = fill_last_r && !i_fill_retried;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_last_r <= 1'b0;
    end else if (slot_open) begin
      fill_last_r <= i_fill_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      other_ready_r <= 1'b0;
    end else begin
      other_ready_r <= (i_replay_valid && replay_room) || (i_new_valid && new_room);
    end
  end

  // a request is ready when its resources are free and no op of higher priority asks
  assign fill_ready = slot_free && i_fill_valid && wb_room && !fill_gap && !fill_gives_way;
  assign retried_ready = slot_free && i_fill_valid && i_fill_retried && wb_room;
  assign replay_ready = slot_free && i_replay_valid && replay_room &&
      (!i_fill_valid || (fill_gives_way && other_ready_r));
  assign new_ready = slot_free && i_new_valid && new_room &&
      (!i_fill_valid || (fill_gives_way && other_ready_r)) && !i_replay_valid;
  assign walk_ready = slot_free && i_walk_valid && wb_room;

  // consecutive ready cycles that passed a request over
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !fill_ready || i_fill_issue) begin
      fill_wait_r <= '0;
    end else if (fill_wait_r != '1) begin
      fill_wait_r <= fill_wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !retried_ready || i_fill_issue) begin
      retried_wait_r <= '0;
    end else if (retried_wait_r != '1) begin
      retried_wait_r <= retried_wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !replay_ready || i_replay_issue) begin
      replay_wait_r <= '0;
    end else if (replay_wait_r != '1) begin
      replay_wait_r <= replay_wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !new_ready || i_new_issue) begin
      new_wait_r <= '0;
    end else if (new_wait_r != '1) begin
      new_wait_r <= new_wait_r + 1'b1;
    end
  end

  // a slot left empty for a retried fill is not counted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !walk_ready || i_walk_issue) begin
      walk_wait_r <= '0;
    end else if (walk_wait_r != '1 && !fill_gap) begin
      walk_wait_r <= walk_wait_r + 1'b1;
    end
  end

  // only a starved walk goes ahead of a ready fill, replay or new op, and a walk is starved
  // after WALK_STARVE_SLOTS open slots
  a_fill_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_wait_r <= WAIT_BITS'(1));
  // a retried fill loses at most the empty slot it needs and one slot to a starved walk
  a_retried_fill_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retried_wait_r <= WAIT_BITS'(2));
  a_replay_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) replay_wait_r <= WAIT_BITS'(1));
  a_new_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_wait_r <= WAIT_BITS'(1));
  // only a walk, or any op in the open slot after a fill's, goes ahead of a fill with its resources
  a_fill_gives_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(fill_passed && !i_walk_issue) || fill_gives_way);
  a_walk_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_wait_r <= WAIT_BITS'(WALK_STARVE_SLOTS));

`ifdef CHT_FORMAL_COVER
  c_fill_passed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_wait_r == WAIT_BITS'(1));
  c_retried_fill_passed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) retried_wait_r == WAIT_BITS'(2));
  c_fill_gave_way :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fill_passed && fill_gives_way && i_new_issue);
  c_new_passed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) new_wait_r == WAIT_BITS'(1));
  c_walk_passed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_wait_r == WAIT_BITS'(WALK_STARVE_SLOTS));
`endif

endmodule

bind cht_tag_arb cht_tag_arb_sva u_arb_sva (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_enable         (i_enable),
    .i_bubble         (i_bubble),
    .i_new_valid      (i_new_valid),
    .i_new_write      (i_new_req.is_write),
    .i_new_issue      (o_new_issue),
    .i_fill_valid     (i_fill_valid),
    .i_fill_retried   (i_fill_retried),
    .i_fill_issue     (o_fill_issue),
    .i_replay_valid   (i_replay_valid),
    .i_replay_is_probe(i_replay_is_probe),
    .i_replay_write   (i_replay_op.req.is_write),
    .i_replay_issue   (o_replay_issue),
    .i_walk_valid     (i_walk_valid),
    .i_walk_issue     (o_walk_issue),
    .i_r_free         (i_r_free),
    .i_b_free         (i_b_free),
    .i_dq_free        (i_dq_free),
    .i_mshr_dq_rsv    (i_mshr_dq_rsv),
    .i_mshr_r_booked  (i_mshr_r_booked),
    .i_mshr_b_booked  (i_mshr_b_booked),
    .i_mshr_r_call    (i_mshr_r_call),
    .i_mshr_b_call    (i_mshr_b_call),
    .i_wb_free        (i_wb_free)
);
