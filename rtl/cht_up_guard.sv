module cht_up_guard
  import cht_pkg::*;
#(
    parameter int unsigned QUEUES = DOMAINS + 1,
    parameter int unsigned DEPTH = INGRESS_DEPTH,
    localparam int unsigned QUEUE_BITS = $clog2(QUEUES)
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_valid,
    input  axi_id_t                             i_id,
    input  logic    [QUEUE_BITS-1:0]            i_queue,
    input  logic    [    QUEUES-1:0][DEPTH-1:0] i_queued,
    input  axi_id_t [    QUEUES-1:0][DEPTH-1:0] i_queued_id,
    output logic                                o_ok,
    output logic    [    QUEUES-1:0][DEPTH-1:0] o_match
);

  logic [QUEUES-1:0] hit;

  // queued requests of the same id
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      for (int k = 0; k < DEPTH; k++) begin
        o_match[q][k] = i_queued[q][k] && (i_queued_id[q][k] == i_id);
      end
      hit[q] = |o_match[q];
    end
  end

  // an id waiting in one queue is accepted into that queue only
  always_comb begin
    o_ok = 1'b1;
    for (int q = 0; q < QUEUES; q++) begin
      if (hit[q] && (i_queue != QUEUE_BITS'(q))) begin
        o_ok = 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_one_queue_per_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot0(hit));
`endif

endmodule
