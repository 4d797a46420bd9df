module cht_up_guard
  import cht_pkg::*;
#(
    parameter int unsigned QUEUES = DOMAINS + 1,
    parameter int unsigned MAX_QUEUED = INGRESS_DEPTH,
    localparam int unsigned QUEUE_BITS = $clog2(QUEUES),
    localparam int unsigned COUNT_BITS = $clog2(MAX_QUEUED + 1)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  bucket_t                  i_bucket,
    input  logic    [QUEUE_BITS-1:0] i_queue,
    output logic                     o_ok,
    input  logic                     i_push,
    input  logic                     i_pop,
    input  bucket_t                  i_pop_bucket
);

  logic [BUCKETS-1:0][COUNT_BITS-1:0] count_r;
  logic [BUCKETS-1:0][QUEUE_BITS-1:0] queue_r;

  // a bucket with queued requests only accepts into the same queue
  assign o_ok = (count_r[i_bucket] == '0) || (queue_r[i_bucket] == i_queue);

  // per-bucket counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      queue_r <= '0;
    end else begin
      for (int b = 0; b < BUCKETS; b++) begin
        count_r[b] <= count_r[b] + COUNT_BITS'(i_push && (i_bucket == bucket_t'(b)))
                                 - COUNT_BITS'(i_pop && (i_pop_bucket == bucket_t'(b)));
      end
      if (i_push) begin
        queue_r[i_bucket] <= i_queue;
      end
    end
  end

`ifndef SYNTHESIS
  a_push_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_ok);
  a_pop_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> (count_r[i_pop_bucket] != '0));
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push && !(i_pop && (i_pop_bucket == i_bucket)) |-> (count_r[i_bucket] < COUNT_BITS'(MAX_QUEUED)));
`endif

endmodule
