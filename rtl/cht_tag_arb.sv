module cht_tag_arb
  import cht_pkg::*;
#(
    localparam int unsigned R_FREE_BITS  = $clog2(RQ_LINES + 1),
    localparam int unsigned B_FREE_BITS  = $clog2(BQ_DEPTH + 1),
    localparam int unsigned DQ_FREE_BITS = $clog2(DQ_DEPTH + 1)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_enable,
    input  logic                        i_bubble,
    input  logic                        i_new_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_t                        i_new_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        o_new_issue,
    input  logic                        i_fill_valid,
    input  logic                        i_fill_retried,
    output logic                        o_fill_issue,
    input  logic                        i_replay_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the direction of a request is checked here
    input  mshr_op_t                    i_replay_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        i_replay_is_probe,
    output logic                        o_replay_issue,
    input  logic                        i_walk_valid,
    output logic                        o_walk_issue,
    input  logic     [ R_FREE_BITS-1:0] i_r_free,
    input  logic     [ B_FREE_BITS-1:0] i_b_free,
    input  logic     [DQ_FREE_BITS-1:0] i_dq_free,
    input  logic     [             1:0] i_mshr_dq_rsv,
    input  logic                        i_mshr_r_booked,
    input  logic                        i_mshr_b_booked,
    input  logic                        i_mshr_r_call,
    input  logic                        i_mshr_b_call,
    input  logic     [       WB_BITS:0] i_wb_free,
    output logic                        o_grant,
    output logic                        o_issue,
    output logic                        o_rsv_r,
    output logic                        o_rsv_b,
    output logic                        o_rsv_wb
);

  localparam int unsigned STARVE_BITS = $clog2(WALK_STARVE_SLOTS + 1);

  logic                   r_ok;
  logic                   b_ok;
  logic                   slot_open;
  logic                   new_ok;
  logic                   fill_room;
  logic                   fill_ok;
  logic                   replay_ok;
  logic                   walk_ok;
  logic                   walk_starved;
  logic                   response_op;
  logic                   response_write;
  logic                   rsv_r;
  logic                   rsv_b;
  logic                   rsv_wb;
  logic [STARVE_BITS-1:0] starve_r;
  logic                   issue_r;
  logic                   rsv_r_r;
  logic                   rsv_b_r;
  logic                   rsv_wb_r;
  logic                   fill_wait;

  // reservations
  // The credit counts take the reservations a cycle late, so each check also covers the ones
  // made in the previous cycle, which the counts do not show yet. Target service counts them as
  // well. While it calls for response space, an op that needs some issues only while two entries
  // remain, and the service may take the last one.
  assign r_ok = (R_FREE_BITS + 1)'(i_r_free) >= (R_FREE_BITS + 1)'(rsv_r_r) +
      (R_FREE_BITS + 1)'(i_mshr_r_booked) + (R_FREE_BITS + 1)'(i_mshr_r_call) +
      (R_FREE_BITS + 1)'(1);
  assign b_ok = (B_FREE_BITS + 1)'(i_b_free) >= (B_FREE_BITS + 1)'(rsv_b_r) +
      (B_FREE_BITS + 1)'(i_mshr_b_booked) + (B_FREE_BITS + 1)'(i_mshr_b_call) +
      (B_FREE_BITS + 1)'(1);
  // Target service may take the last command slot, so an op issues only while two remain after
  // every reservation the free count does not show yet.
  assign slot_open = i_enable && !i_bubble &&
      ((DQ_FREE_BITS + 1)'(i_dq_free) >= (DQ_FREE_BITS + 1)'(issue_r) +
       (DQ_FREE_BITS + 1)'(i_mshr_dq_rsv) + (DQ_FREE_BITS + 1)'(2));
  assign new_ok = i_new_valid && (i_new_req.is_write ? b_ok : r_ok);
  assign replay_ok = i_replay_valid && (i_replay_is_probe || (i_replay_op.req.is_write ? b_ok : r_ok));
  assign walk_ok = i_walk_valid && (i_wb_free > (WB_BITS + 1)'(rsv_wb_r));
  assign walk_starved = (starve_r == STARVE_BITS'(WALK_STARVE_SLOTS));

  // A retried fill goes only into a slot behind an empty one, where no op ahead writes its rows.
  // Behind a grant its slot is left empty, not given to another op, so the fill goes next.
  assign fill_room = i_fill_valid && (i_wb_free > (WB_BITS + 1)'(rsv_wb_r));
  assign fill_ok = fill_room && (!i_fill_retried || !issue_r);
  assign fill_wait = fill_room && i_fill_retried && issue_r;

  // priority
  always_comb begin
    o_new_issue    = 1'b0;
    o_fill_issue   = 1'b0;
    o_replay_issue = 1'b0;
    o_walk_issue   = 1'b0;
    if (slot_open) begin
      if (walk_ok && walk_starved) begin
        o_walk_issue = 1'b1;
      end else if (fill_ok) begin
        o_fill_issue = 1'b1;
      end else if (!fill_wait) begin
        if (replay_ok) begin
          o_replay_issue = 1'b1;
        end else if (new_ok) begin
          o_new_issue = 1'b1;
        end else if (walk_ok) begin
          o_walk_issue = 1'b1;
        end
      end
    end
  end

  assign o_grant = o_new_issue || o_fill_issue || o_replay_issue || o_walk_issue;

  // response space
  assign response_op = o_new_issue || (o_replay_issue && !i_replay_is_probe);
  assign response_write = o_new_issue ? i_new_req.is_write : i_replay_op.req.is_write;
  assign rsv_r = response_op && !response_write;
  assign rsv_b = response_op && response_write;
  assign rsv_wb = o_fill_issue || o_walk_issue;

  // reservations leave registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r  <= 1'b0;
      rsv_r_r  <= 1'b0;
      rsv_b_r  <= 1'b0;
      rsv_wb_r <= 1'b0;
    end else begin
      issue_r  <= o_grant;
      rsv_r_r  <= rsv_r;
      rsv_b_r  <= rsv_b;
      rsv_wb_r <= rsv_wb;
    end
  end

  assign o_issue  = issue_r;
  assign o_rsv_r  = rsv_r_r;
  assign o_rsv_b  = rsv_b_r;
  assign o_rsv_wb = rsv_wb_r;

  // walk starvation
  // Every open slot counts, also one the walk could not take for want of a writeback entry,
  // because fills would otherwise take each entry as it frees and hold the walk back for good.
  // A slot left empty for a retried fill does not count, so the walk cannot become starved just
  // as that fill's slot comes up.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starve_r <= '0;
    end else if (!i_walk_valid || o_walk_issue) begin
      starve_r <= '0;
    end else if (slot_open && !walk_starved && !fill_wait) begin
      starve_r <= starve_r + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_new_issue, o_fill_issue, o_replay_issue, o_walk_issue}
  ));
  a_issue_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_grant |-> i_enable && !i_bubble &&
      ((DQ_FREE_BITS + 1)'(i_dq_free) >= (DQ_FREE_BITS + 1)'(issue_r) +
       (DQ_FREE_BITS + 1)'(i_mshr_dq_rsv) + (DQ_FREE_BITS + 1)'(2)));
  a_rsv_r_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsv_r |-> r_ok);
  a_rsv_b_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsv_b |-> b_ok);
  a_r_free_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (R_FREE_BITS + 1)'(i_r_free) >= (R_FREE_BITS + 1)'(rsv_r_r) + (R_FREE_BITS + 1)'(i_mshr_r_booked));
  a_b_free_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (B_FREE_BITS + 1)'(i_b_free) >= (B_FREE_BITS + 1)'(rsv_b_r) + (B_FREE_BITS + 1)'(i_mshr_b_booked));
  a_rsv_wb_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rsv_wb |-> (i_wb_free > (WB_BITS + 1)'(rsv_wb_r)));
  // the counts have room for a registered reservation when it arrives
  a_registered_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!issue_r || (i_dq_free != '0)) && (!rsv_r_r || (i_r_free != '0)) &&
    (!rsv_b_r || (i_b_free != '0)) && (!rsv_wb_r || (i_wb_free != '0)));
  // a starved walk waiting for a writeback entry lets ops through that need none, never a fill
  a_starved_walk_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (walk_starved && walk_ok && o_grant) |-> o_walk_issue);
  a_retried_fill_behind_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_fill_issue && i_fill_retried) |-> !issue_r);
  a_retried_fill_slot_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_wait |-> (!o_grant || (o_walk_issue && walk_starved)));
  a_starved_walk_before_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (walk_starved && i_walk_valid) |-> !o_fill_issue);
`endif

endmodule
