module cht_up_queue
  import cht_pkg::*;
#(
    parameter int unsigned DEPTH = INGRESS_DEPTH,
    parameter bit WRITE = 1'b0,
    localparam int unsigned PTR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // push and pop, a joining request carries the slot of its id
    input  logic                       i_push,
    input  axi_id_t                    i_id,
    input  order_slot_t                i_order_slot,
    input  wdb_idx_t                   i_wdb_slot,
    input  logic                       i_join,
    output logic                       o_full,
    output logic        [PTR_BITS-1:0] o_tail,
    input  logic                       i_pop,
    output logic                       o_empty,
    output logic        [PTR_BITS-1:0] o_head,

    // head fields examined by admission
    output axi_id_t     o_head_id,
    output order_slot_t o_head_slot,
    output wdb_idx_t    o_head_wdb_slot,
    output logic        o_head_join,
    output logic        o_head_after,
    output logic        o_head_done,

    // queued entries whose id equals the one pushed
    input logic [DEPTH-1:0] i_push_match,

    // write data complete for a slot
    input logic     i_done_valid,
    input wdb_idx_t i_done_slot,

    // queued ids for the channel guard
    output logic    [DEPTH-1:0] o_valid,
    output axi_id_t [DEPTH-1:0] o_id,

    // a request admitted from this queue gives its slot to the queued requests of its id
    input logic        i_admit_valid,
    input order_slot_t i_admit_slot,

    // freed slots, their queued joiners have to allocate again
    input logic        [1:0] i_free_valid,
    input order_slot_t [1:0] i_free_slot
);

  axi_id_t     [   DEPTH-1:0] id_r;
  order_slot_t [   DEPTH-1:0] slot_r;
  logic        [   DEPTH-1:0] join_r;
  logic        [   DEPTH-1:0] valid_r;
  logic        [PTR_BITS-1:0] head_r;
  logic        [PTR_BITS-1:0] tail_r;
  logic        [   DEPTH-1:0] repoint;
  logic        [   DEPTH-1:0] unjoin;
  logic        [   DEPTH-1:0] pair_r  [DEPTH];
  logic        [PTR_BITS-1:0] popped;
  logic        [   DEPTH-1:0] same;

  function automatic logic [PTR_BITS-1:0] next_ptr(input logic [PTR_BITS-1:0] ptr);
    return (ptr == PTR_BITS'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  function automatic logic [PTR_BITS-1:0] prev_ptr(input logic [PTR_BITS-1:0] ptr);
    return (ptr == '0) ? PTR_BITS'(DEPTH - 1) : ptr - 1'b1;
  endfunction

  // Entries with the id of the one popped in the previous cycle. A pop moves the head by one
  // entry, and the popped entry is not overwritten before the next cycle because a full queue
  // takes no push.
  assign popped = prev_ptr(head_r);

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      if (k < int'(popped)) begin
        same[k] = pair_r[k][popped];
      end else if (k > int'(popped)) begin
        same[k] = pair_r[popped][k];
      end else begin
        same[k] = 1'b0;
      end
    end
  end

  // order state updates
  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      repoint[k] = i_admit_valid && valid_r[k] && same[k];
      unjoin[k] = join_r[k] && ((i_free_valid[0] && (slot_r[k] == i_free_slot[0])) ||
                                (i_free_valid[1] && (slot_r[k] == i_free_slot[1])));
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
        slot_r[k] <= i_admit_slot;
      end
    end
    if (i_push) begin
      id_r[tail_r]   <= i_id;
      slot_r[tail_r] <= i_order_slot;
    end
  end

  // Pairs of entries with equal ids, kept for a < b in pair_r[a][b]. A push takes the channel
  // guard's compares with the queued entries, so an admission compares no ids here. Pairs with
  // an entry that is not queued are stale and never read.
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      for (int k = 0; k < DEPTH; k++) begin
        if (k < int'(tail_r)) begin
          pair_r[k][tail_r] <= i_push_match[k];
        end else if (k > int'(tail_r)) begin
          pair_r[tail_r][k] <= i_push_match[k];
        end
      end
    end
  end

  assign o_head_after = i_admit_valid && valid_r[head_r] && same[head_r];

  // write data slots, and whether each entry's data has all arrived
  if (WRITE) begin : g_wdb
    wdb_idx_t [DEPTH-1:0] wdb_slot_r;
    logic     [DEPTH-1:0] done_r;

    always_ff @(posedge i_clk) begin
      if (i_push) begin
        wdb_slot_r[tail_r] <= i_wdb_slot;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        done_r <= '0;
      end else begin
        for (int k = 0; k < DEPTH; k++) begin
          if (i_done_valid && valid_r[k] && (wdb_slot_r[k] == i_done_slot)) begin
            done_r[k] <= 1'b1;
          end
        end
        if (i_push) begin
          done_r[tail_r] <= 1'b0;
        end
      end
    end

    assign o_head_wdb_slot = wdb_slot_r[head_r];
    assign o_head_done     = done_r[head_r];
  end else begin : g_no_wdb
    // reads carry no write data
    /* verilator lint_off UNUSEDSIGNAL */
    wdb_idx_t unused_slot;
    logic     unused_done;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_slot     = i_wdb_slot;
    assign unused_done     = i_done_valid ^ (^i_done_slot);
    assign o_head_wdb_slot = '0;
    assign o_head_done     = 1'b0;
  end

  assign o_head_id   = id_r[head_r];
  assign o_head_slot = slot_r[head_r];
  assign o_head_join = join_r[head_r];
  assign o_empty     = !valid_r[head_r];
  assign o_head      = head_r;
  assign o_full      = valid_r[tail_r];
  assign o_tail      = tail_r;
  assign o_valid     = valid_r;
  assign o_id        = id_r;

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

  // ids of the queued entries against the one pushed
  logic [DEPTH-1:0] push_equal;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      push_equal[k] = (id_r[k] == i_id);
    end
  end

  a_push_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> i_push_match == (valid_r & push_equal));
  for (genvar k = 0; k < DEPTH; k++) begin : g_same_check
    a_same :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_admit_valid && valid_r[k] |-> same[k] == (id_r[k] == id_r[popped]));
  end
`endif

endmodule
