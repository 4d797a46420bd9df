module cht_mshr_order
  import cht_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_take_valid,
    input  logic                       i_take_write,
    input  bucket_t                    i_take_bucket,
    input  logic                       i_pipe_commit_valid,
    input  logic                       i_pipe_commit_write,
    input  bucket_t                    i_pipe_commit_bucket,
    input  logic                       i_mshr_commit_valid,
    input  logic                       i_mshr_commit_write,
    input  bucket_t                    i_mshr_commit_bucket,
    output ticket_t [1:0][BUCKETS-1:0] o_issue,
    output ticket_t [1:0][BUCKETS-1:0] o_done
);

  ticket_t [1:0][BUCKETS-1:0] issue_r;
  ticket_t [1:0][BUCKETS-1:0] done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= '0;
      done_r  <= '0;
    end else begin
      if (i_take_valid) begin
        issue_r[i_take_write][i_take_bucket] <= issue_r[i_take_write][i_take_bucket] + 1'b1;
      end
      if (i_pipe_commit_valid) begin
        done_r[i_pipe_commit_write][i_pipe_commit_bucket] <=
            done_r[i_pipe_commit_write][i_pipe_commit_bucket] + 1'b1;
      end
      if (i_mshr_commit_valid) begin
        done_r[i_mshr_commit_write][i_mshr_commit_bucket] <=
            done_r[i_mshr_commit_write][i_mshr_commit_bucket] + 1'b1;
      end
    end
  end

  assign o_issue = issue_r;
  assign o_done  = done_r;

`ifndef SYNTHESIS
  // a commit needs an outstanding ticket in its bucket
  a_pipe_commit_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pipe_commit_valid |->
      (done_r[i_pipe_commit_write][i_pipe_commit_bucket] !=
       issue_r[i_pipe_commit_write][i_pipe_commit_bucket]) ||
      (i_take_valid && {i_take_write, i_take_bucket} ==
       {i_pipe_commit_write, i_pipe_commit_bucket}));
  a_mshr_commit_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mshr_commit_valid |->
      done_r[i_mshr_commit_write][i_mshr_commit_bucket] !=
      issue_r[i_mshr_commit_write][i_mshr_commit_bucket]);
  a_commits_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pipe_commit_valid && i_mshr_commit_valid |->
      {i_pipe_commit_write, i_pipe_commit_bucket} !=
      {i_mshr_commit_write, i_mshr_commit_bucket});
`endif

endmodule
