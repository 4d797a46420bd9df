module cht_order_tickets
  import cht_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_take_valid,
    input  logic        i_take_write,
    input  order_slot_t i_take_slot,
    input  seq_t        i_take_seq,
    input  seq_t        i_take_next,
    input  logic        i_pipe_commit_valid,
    input  logic        i_pipe_commit_write,
    input  order_slot_t i_pipe_commit_slot,
    input  seq_t        i_pipe_commit_seq,
    input  seq_t        i_pipe_commit_next,
    input  logic        i_mshr_commit_valid,
    input  logic        i_mshr_commit_write,
    input  order_slot_t i_mshr_commit_slot,
    input  seq_t        i_mshr_commit_seq,
    input  seq_t        i_mshr_commit_next,
    input  logic        i_compare_write,
    input  order_slot_t i_compare_slot,
    output seq_t        o_compare_issue,
    output seq_t        o_compare_done,
    input  logic        i_load_write,
    input  order_slot_t i_load_slot,
    output seq_t        o_load_done
);

  seq_t [1:0][ORDER_SLOTS-1:0] issue_r;
  seq_t [1:0][ORDER_SLOTS-1:0] issue_nxt;
  seq_t [1:0][ORDER_SLOTS-1:0] done_r;
  seq_t [1:0][ORDER_SLOTS-1:0] done_nxt;
  logic [1:0][ORDER_SLOTS-1:0] take;
  logic [1:0][ORDER_SLOTS-1:0] pipe_commit;
  logic [1:0][ORDER_SLOTS-1:0] mshr_commit;

  // A ticket is taken at the issue count of its slot and committed at the done count, so the
  // counter that moves loads the ticket plus one. The callers bring that successor from
  // registers, and the tickets themselves are only checked.

  // counters are never cleared, so a reused slot carries on from issue == done
  always_comb begin
    for (int w = 0; w < 2; w++) begin
      for (int s = 0; s < ORDER_SLOTS; s++) begin
        take[w][s] = i_take_valid && (i_take_write == w[0]) && (i_take_slot == order_slot_t'(s));
        pipe_commit[w][s] = i_pipe_commit_valid && (i_pipe_commit_write == w[0]) &&
            (i_pipe_commit_slot == order_slot_t'(s));
        mshr_commit[w][s] = i_mshr_commit_valid && (i_mshr_commit_write == w[0]) &&
            (i_mshr_commit_slot == order_slot_t'(s));
      end
    end
  end

  // The reset and the write selects are folded into one and-or term per bit, since flops
  // without an enable otherwise take a hold mux and a reset gate for every bit.
  always_comb begin
    for (int w = 0; w < 2; w++) begin
      for (int s = 0; s < ORDER_SLOTS; s++) begin
        issue_nxt[w][s] = (i_take_next & {SEQ_BITS{i_rst_n && take[w][s]}}) |
            (issue_r[w][s] & {SEQ_BITS{i_rst_n && !take[w][s]}});
        done_nxt[w][s] = (i_pipe_commit_next & {SEQ_BITS{i_rst_n && pipe_commit[w][s]}}) |
            (i_mshr_commit_next & {SEQ_BITS{i_rst_n && !pipe_commit[w][s] && mshr_commit[w][s]}}) |
            (done_r[w][s] & {SEQ_BITS{i_rst_n && !pipe_commit[w][s] && !mshr_commit[w][s]}});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    issue_r <= issue_nxt;
    done_r  <= done_nxt;
  end

  // lookups of the compare stage's slot and of a ticket loaded from the target rows
  assign o_compare_issue = issue_r[i_compare_write][i_compare_slot];
  assign o_compare_done  = done_r[i_compare_write][i_compare_slot];
  assign o_load_done     = done_r[i_load_write][i_load_slot];

`ifndef SYNTHESIS
  a_take_at_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take_valid |-> i_take_seq == issue_r[i_take_write][i_take_slot]);
  a_pipe_commit_at_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pipe_commit_valid |-> i_pipe_commit_seq == done_r[i_pipe_commit_write][i_pipe_commit_slot]);
  a_mshr_commit_at_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mshr_commit_valid |-> i_mshr_commit_seq == done_r[i_mshr_commit_write][i_mshr_commit_slot]);
  a_successors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_take_valid || (i_take_next == i_take_seq + 1'b1)) &&
      (!i_pipe_commit_valid || (i_pipe_commit_next == i_pipe_commit_seq + 1'b1)) &&
      (!i_mshr_commit_valid || (i_mshr_commit_next == i_mshr_commit_seq + 1'b1)));
  a_take_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take_valid |-> 32'(i_take_slot) < ORDER_SLOTS);
  a_pipe_commit_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pipe_commit_valid |->
      (done_r[i_pipe_commit_write][i_pipe_commit_slot] !=
       issue_r[i_pipe_commit_write][i_pipe_commit_slot]) ||
      (i_take_valid && {i_take_write, i_take_slot} ==
       {i_pipe_commit_write, i_pipe_commit_slot}));
  a_mshr_commit_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mshr_commit_valid |->
      done_r[i_mshr_commit_write][i_mshr_commit_slot] !=
      issue_r[i_mshr_commit_write][i_mshr_commit_slot]);
  a_commits_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pipe_commit_valid && i_mshr_commit_valid |->
      {i_pipe_commit_write, i_pipe_commit_slot} !=
      {i_mshr_commit_write, i_mshr_commit_slot});
`endif

endmodule
