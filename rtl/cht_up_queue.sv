module cht_up_queue
  import cht_pkg::*;
#(
    parameter int unsigned DEPTH = INGRESS_DEPTH,
    localparam int unsigned PTR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // push and pop, a joining request carries the slot of its id
    input  logic i_push,
    input  req_t i_data,
    input  logic i_join,
    output logic o_full,
    input  logic i_pop,
    output logic o_empty,
    output req_t o_head,
    output logic o_head_join,

    // queued ids for the channel guard
    output logic    [DEPTH-1:0] o_valid,
    output axi_id_t [DEPTH-1:0] o_id,

    // a request admitted from this queue gives its slot to the queued requests of its id
    input logic        i_admit_valid,
    input axi_id_t     i_admit_id,
    input order_slot_t i_admit_slot,

    // freed slots, their queued joiners have to allocate again
    input logic        [1:0] i_free_valid,
    input order_slot_t [1:0] i_free_slot
);

  req_t    [   DEPTH-1:0] mem_r;
  logic    [   DEPTH-1:0] join_r;
  logic    [   DEPTH-1:0] valid_r;
  logic    [PTR_BITS-1:0] head_r;
  logic    [PTR_BITS-1:0] tail_r;
  logic    [   DEPTH-1:0] repoint;
  logic    [   DEPTH-1:0] unjoin;

  function automatic logic [PTR_BITS-1:0] next_ptr(input logic [PTR_BITS-1:0] ptr);
    return (ptr == PTR_BITS'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // order state updates
  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      repoint[k] = i_admit_valid && valid_r[k] && (mem_r[k].id == i_admit_id);
      unjoin[k] = join_r[k] && ((i_free_valid[0] && (mem_r[k].order_slot == i_free_slot[0])) ||
                                (i_free_valid[1] && (mem_r[k].order_slot == i_free_slot[1])));
    end
  end

  // pointers and valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      valid_r <= '0;
    end else begin
      if (i_push) begin
        tail_r <= next_ptr(tail_r);
        valid_r[tail_r] <= 1'b1;
      end
      if (i_pop) begin
        head_r <= next_ptr(head_r);
        valid_r[head_r] <= 1'b0;
      end
    end
  end

  // a repoint is newer than a free, which never hits the slot it points to
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      join_r <= '0;
    end else begin
      for (int k = 0; k < DEPTH; k++) begin
        if (repoint[k]) begin
          join_r[k] <= 1'b1;
        end else if (unjoin[k]) begin
          join_r[k] <= 1'b0;
        end
      end
      if (i_push) begin
        join_r[tail_r] <= i_join;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < DEPTH; k++) begin
      if (repoint[k]) begin
        mem_r[k].order_slot <= i_admit_slot;
      end
    end
    if (i_push) begin
      mem_r[tail_r] <= i_data;
    end
  end

  assign o_head      = mem_r[head_r];
  assign o_head_join = join_r[head_r];
  assign o_empty     = !valid_r[head_r];
  assign o_full      = valid_r[tail_r];
  assign o_valid     = valid_r;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      o_id[k] = mem_r[k].id;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);
  a_push_not_updated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !repoint[tail_r]);
  a_repoint_not_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_admit_valid |-> !(i_free_valid[0] && (i_free_slot[0] == i_admit_slot)) &&
      !(i_free_valid[1] && (i_free_slot[1] == i_admit_slot)));
`endif

endmodule
