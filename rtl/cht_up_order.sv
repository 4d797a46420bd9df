module cht_up_order
  import cht_pkg::*;
#(
    localparam int unsigned PARTS = DOMAINS + 1,
    localparam int unsigned ID_SEL_BITS = $clog2(ORDER_IDS),
    localparam int unsigned PART_SEL_BITS = ORDER_SLOT_BITS - ID_SEL_BITS
) (
    input logic i_clk,
    input logic i_rst_n,

    // lookup of the request on the channel
    input  axi_id_t     i_lookup_id,
    output logic        o_lookup_join,
    output order_slot_t o_lookup_slot,

    // admission of this direction made in this cycle, and the same registered
    input logic        i_issue_valid,
    input order_slot_t i_issue_slot,
    input logic        i_admit_valid,
    input logic        i_admit_alloc,
    input axi_id_t     i_admit_id,
    input order_slot_t i_admit_slot,

    // responses pushed, from the decision and from the MSHR file
    input logic        i_pipe_done_valid,
    input order_slot_t i_pipe_done_slot,
    input logic        i_mshr_done_valid,
    input order_slot_t i_mshr_done_slot,

    // entries freed at this edge
    output logic        [1:0] o_free_valid,
    output order_slot_t [1:0] o_free_slot,

    // free entries per partition
    output logic        [PARTS-1:0] o_part_free,
    output order_slot_t [PARTS-1:0] o_part_slot
);

  logic        [ORDER_SLOTS-1:0][ID_COUNT_BITS-1:0] count_r;
  logic        [ORDER_SLOTS-1:0][ID_COUNT_BITS-1:0] count_nxt;
  axi_id_t     [ORDER_SLOTS-1:0]                    id_r;
  logic        [ORDER_SLOTS-1:0]                    live;
  logic        [ORDER_SLOTS-1:0]                    stays;
  logic        [ORDER_SLOTS-1:0]                    match;
  logic        [ORDER_SLOTS-1:0]                    free;
  logic        [ORDER_SLOTS-1:0]                    free_r;
  logic        [ORDER_SLOTS-1:0]                    admit_here;
  logic        [ORDER_SLOTS-1:0]                    pipe_here;
  logic        [ORDER_SLOTS-1:0]                    mshr_here;
  logic        [ORDER_SLOTS-1:0]                    is_zero;
  logic        [ORDER_SLOTS-1:0]                    is_one;
  logic        [ORDER_SLOTS-1:0]                    is_two;
  logic        [ORDER_SLOTS-1:0]                    empty_early;
  logic        [ORDER_SLOTS-1:0]                    empty_on_push;
  logic                                             pipe_same;
  logic        [      PARTS-1:0]                    pipe_frees;
  logic        [      PARTS-1:0]                    held_free;
  order_slot_t [      PARTS-1:0]                    held_slot;

  logic                                             mshr_done_r;
  order_slot_t                                      mshr_done_slot_r;

  // the MSHR push is seen a cycle late like every other event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mshr_done_r <= 1'b0;
    end else begin
      mshr_done_r <= i_mshr_done_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    mshr_done_slot_r <= i_mshr_done_slot;
  end

  // An entry counts the requests of its id admitted and not yet pushed, so it holds from the
  // admission of the first to the push of the last. A request admitted in the cycle the count
  // reaches zero keeps the entry, which is held back from allocation while that admission is in
  // flight.
  // The decision's push arrives late in the cycle, so the count is first moved by the
  // registered events, and whether the entry empties is prepared for both cases of the push.
  // The empty checks decode the count against 0, 1 and 2 rather than compare the moved count, and
  // the count moves by one signed step, which keeps a single adder per entry.
  always_comb begin
    for (int s = 0; s < ORDER_SLOTS; s++) begin
      logic [1:0] step;
      admit_here[s] = i_admit_valid && (i_admit_slot == order_slot_t'(s));
      mshr_here[s] = mshr_done_r && (mshr_done_slot_r == order_slot_t'(s));
      pipe_here[s] = i_pipe_done_valid && (i_pipe_done_slot == order_slot_t'(s));
      is_zero[s] = (count_r[s] == '0);
      is_one[s] = (count_r[s] == ID_COUNT_BITS'(1));
      is_two[s] = (count_r[s] == ID_COUNT_BITS'(2));
      live[s] = !is_zero[s];
      if (admit_here[s] == mshr_here[s]) begin
        empty_early[s]   = is_zero[s];
        empty_on_push[s] = is_one[s];
      end else if (admit_here[s]) begin
        empty_early[s]   = 1'b0;
        empty_on_push[s] = is_zero[s];
      end else begin
        empty_early[s]   = is_one[s];
        empty_on_push[s] = is_two[s];
      end
      step = 2'(admit_here[s]) - 2'(mshr_here[s]) - 2'(pipe_here[s]);
      count_nxt[s] = count_r[s] + {{(ID_COUNT_BITS - 2) {step[1]}}, step};
      stays[s] = !(pipe_here[s] ? empty_on_push[s] : empty_early[s]);
    end
  end

  // Free entries for the next cycle, registered so that a head's order check is shallow. An
  // entry is free when its count will be zero and no admission in flight names it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '1;
    end else begin
      for (int s = 0; s < ORDER_SLOTS; s++) begin
        free_r[s] <= !stays[s] && !(i_issue_valid && (i_issue_slot == order_slot_t'(s)));
      end
    end
  end

  assign free = free_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_admit_valid && i_admit_alloc) begin
      id_r[i_admit_slot] <= i_admit_id;
    end
  end

  assign pipe_same = i_pipe_done_valid && (i_pipe_done_slot == mshr_done_slot_r);
  assign o_free_valid[0] = i_pipe_done_valid && empty_on_push[i_pipe_done_slot];
  assign o_free_slot[0] = i_pipe_done_slot;
  assign o_free_valid[1] = mshr_done_r &&
      (pipe_same ? empty_on_push[mshr_done_slot_r] : empty_early[mshr_done_slot_r]);
  assign o_free_slot[1] = mshr_done_slot_r;

  // channel lookup, an entry freed at this edge no longer holds its id
  always_comb begin
    o_lookup_slot = '0;
    for (int s = 0; s < ORDER_SLOTS; s++) begin
      match[s] = live[s] && stays[s] && (id_r[s] == i_lookup_id);
      if (match[s]) begin
        o_lookup_slot = o_lookup_slot | order_slot_t'(s);
      end
    end
    o_lookup_join = |match;
    if (i_admit_valid && (i_admit_id == i_lookup_id)) begin
      o_lookup_join = 1'b1;
      o_lookup_slot = i_admit_slot;
    end
  end

  // lowest free entry of each partition
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      held_free[p] = 1'b0;
      held_slot[p] = '0;
      for (int k = ((p == DOMAINS) ? ERR_IDS : ORDER_IDS) - 1; k >= 0; k--) begin
        if (free[p*ORDER_IDS+k]) begin
          held_free[p] = 1'b1;
          held_slot[p] = order_slot_t'(p * ORDER_IDS + k);
        end
      end
    end
  end

  // An entry that the decision's push empties in this cycle is offered as well, behind the
  // registered ones. Admission registers its choice a stage ahead of the arbiter, and without
  // this a hit's entry would come back a cycle later than the admission that could reuse it.
  // Whether an entry empties on a push is known from registers, so the push only decodes its
  // partition and selects one of four flags.
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      logic [ORDER_IDS-1:0] empties;
      empties = '0;
      for (int k = 0; k < ((p == DOMAINS) ? ERR_IDS : ORDER_IDS); k++) begin
        empties[k] = empty_on_push[p*ORDER_IDS+k];
      end
      pipe_frees[p] = i_pipe_done_valid && (i_pipe_done_slot[ORDER_SLOT_BITS-1:ID_SEL_BITS] == PART_SEL_BITS'(p))
          && empties[i_pipe_done_slot[ID_SEL_BITS-1:0]];
      o_part_free[p] = held_free[p] || pipe_frees[p];
      o_part_slot[p] = held_free[p] ? held_slot[p] : i_pipe_done_slot;
    end
  end

`ifndef SYNTHESIS
  logic [ORDER_SLOTS-1:0] same_id;

  always_comb begin
    same_id = '0;
    for (int a = 0; a < ORDER_SLOTS; a++) begin
      for (int b = a + 1; b < ORDER_SLOTS; b++) begin
        if (live[a] && live[b] && (id_r[a] == id_r[b])) begin
          same_id[a] = 1'b1;
        end
      end
    end
  end

  a_one_entry_per_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) same_id == '0);
  a_lookup_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match));
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_admit_valid && i_admit_alloc |-> !live[i_admit_slot]);
  a_join_same_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_admit_valid && !i_admit_alloc |-> id_r[i_admit_slot] == i_admit_id);
  a_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free == (~live & ~admit_here));
  a_pipe_frees_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pipe_frees));
  a_pipe_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pipe_frees != '0) == o_free_valid[0]);
  a_pipe_frees_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pipe_frees != '0) |-> (pipe_frees == (PARTS'(1) << (i_pipe_done_slot >> ID_SEL_BITS))));
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_free_valid[0] |-> count_nxt[o_free_slot[0]] == '0);
  a_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_free_valid[1] == (mshr_done_r && (count_nxt[mshr_done_slot_r] == '0)));
  a_admit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_admit_valid |-> 32'(i_admit_slot) < ORDER_SLOTS);
  for (genvar s = 0; s < ORDER_SLOTS; s++) begin : g_slot_check
    logic [ID_COUNT_BITS:0] gain;
    logic [ID_COUNT_BITS:0] loss;
    assign gain = (ID_COUNT_BITS + 1)'(count_r[s])
        + (ID_COUNT_BITS + 1)'(i_admit_valid && (i_admit_slot == order_slot_t'(s)));
    assign loss = (ID_COUNT_BITS + 1)'(i_pipe_done_valid && (i_pipe_done_slot == order_slot_t'(s)))
        + (ID_COUNT_BITS + 1)'(mshr_done_r && (mshr_done_slot_r == order_slot_t'(s)));
    a_count_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) gain >= loss);
    a_count_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gain - loss < (ID_COUNT_BITS + 1)'(1 << ID_COUNT_BITS));
  end
`endif

endmodule
