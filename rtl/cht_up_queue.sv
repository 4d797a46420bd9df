module cht_up_queue
  import cht_pkg::*;
#(
    parameter int unsigned DEPTH = INGRESS_DEPTH,
    parameter bit WRITE = 1'b0,
    parameter bit ERRORS = 1'b0,
    localparam int unsigned PTR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // push and pop, a joining request carries the slot of its id
    input  logic                         i_push,
    input  axi_id_t                      i_id,
    input  order_slot_t                  i_order_slot,
    input  wdb_idx_t                     i_wdb_slot,
    input  ingress_data_t                i_data,
    input  logic                         i_join,
    output logic                         o_full,
    output logic          [PTR_BITS-1:0] o_tail,
    input  logic                         i_pop,
    output logic                         o_empty,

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

    // head data, taken from the RAM output in the cycle after a refill
    output ingress_data_t                o_head_data,
    output logic                         o_head_refill,
    output logic                         o_ram_read,
    output logic          [PTR_BITS-1:0] o_ram_index,
    input  ingress_data_t                i_ram_data,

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

  axi_id_t       [   DEPTH-1:0] id_r;
  order_slot_t   [   DEPTH-1:0] slot_r;
  logic          [   DEPTH-1:0] join_r;
  logic          [   DEPTH-1:0] valid_r;
  logic          [PTR_BITS-1:0] head_r;
  logic          [PTR_BITS-1:0] tail_r;
  logic          [   DEPTH-1:0] repoint;
  logic          [   DEPTH-1:0] unjoin;

  ingress_data_t                data_r;
  logic                         refill_r;
  logic          [PTR_BITS-1:0] second;
  logic                         head_load;
  logic                         refill;
  logic          [   DEPTH-1:0] pair_r    [DEPTH];
  logic          [PTR_BITS-1:0] popped;
  logic          [   DEPTH-1:0] same;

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

  // Only the head's data is held in flops. A pop that leaves a second entry reads it from the
  // RAM, and the head is the RAM output for one cycle while it is loaded.
  assign second    = next_ptr(head_r);
  assign head_load = i_push && (!valid_r[head_r] || (i_pop && !valid_r[second]));
  assign refill    = i_pop && valid_r[second];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refill_r <= 1'b0;
    end else begin
      refill_r <= refill;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_load) begin
      data_r <= i_data;
    end else if (refill_r) begin
      data_r <= i_ram_data;
    end
  end

  // A domain queue holds legal requests only, whose AxLEN is 0 or 1 and whose domain is that of
  // the queue, so its head register keeps the low AxLEN bit and no domain.
  if (ERRORS) begin : g_error_head
    assign o_head_data = data_r;
  end else begin : g_legal_head
    always_comb begin
      o_head_data            = '0;
      o_head_data.line       = data_r.line;
      o_head_data.first_half = data_r.first_half;
      o_head_data.len[0]     = data_r.len[0];
    end
  end

  assign o_ram_read    = refill;
  assign o_ram_index   = second;
  assign o_head_refill = refill_r;

  assign o_head_id     = id_r[head_r];
  assign o_head_slot   = slot_r[head_r];
  assign o_head_join   = join_r[head_r];
  assign o_empty       = !valid_r[head_r];
  assign o_full        = valid_r[tail_r];
  assign o_tail        = tail_r;
  assign o_valid       = valid_r;
  assign o_id          = id_r;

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
  a_refill_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refill_r |-> !o_empty);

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

  // every entry's data in flops, to check the head against
  ingress_data_t [DEPTH-1:0] shadow_r;

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      shadow_r[tail_r] <= i_data;
    end
  end

  a_legal_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && !ERRORS |-> i_data.len <= 8'd1);

  a_head_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_empty |-> ((refill_r ? i_ram_data : data_r) == shadow_r[head_r]));
`endif

endmodule
