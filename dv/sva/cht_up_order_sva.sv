module cht_up_order_sva
  import cht_pkg::*;
#(
    localparam int unsigned PARTS = DOMAINS + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // lookup and admission
    input axi_id_t     i_lookup_id,
    input logic        i_lookup_join,
    input order_slot_t i_lookup_slot,
    input logic        i_admit_valid,
    input logic        i_admit_alloc,
    input axi_id_t     i_admit_id,
    input order_slot_t i_admit_slot,

    // pushes and frees
    input logic                    i_pipe_done_valid,
    input order_slot_t             i_pipe_done_slot,
    input logic                    i_mshr_done_valid,
    input order_slot_t             i_mshr_done_slot,
    input logic        [      1:0] i_free_valid,
    input order_slot_t [      1:0] i_free_slot,
    input logic        [PARTS-1:0] i_part_free,
    input order_slot_t [PARTS-1:0] i_part_slot,

    // entry counts and ids
    input logic    [ORDER_SLOTS-1:0][ID_COUNT_BITS-1:0] i_count,
    input axi_id_t [ORDER_SLOTS-1:0]                    i_id
);

  localparam int unsigned PENDING_BITS = ID_COUNT_BITS + 1;

  // requests admitted and not yet pushed per entry, and the id each entry was allocated for
  logic        [ORDER_SLOTS-1:0][PENDING_BITS-1:0] pending_r;
  logic        [ORDER_SLOTS-1:0][PENDING_BITS-1:0] pending_nxt;
  axi_id_t     [ORDER_SLOTS-1:0]                   owner_r;
  logic                                            late_r;
  logic        [ORDER_SLOTS-1:0]                   emptied_r;
  order_slot_t                                     late_slot_r;

  logic        [ORDER_SLOTS-1:0][PENDING_BITS-1:0] held;
  logic        [ORDER_SLOTS-1:0][PENDING_BITS-1:0] held_nxt;
  logic        [ORDER_SLOTS-1:0]                   admit_here;
  logic        [ORDER_SLOTS-1:0]                   pipe_here;
  logic        [ORDER_SLOTS-1:0]                   mshr_here;
  logic        [ORDER_SLOTS-1:0]                   late_here;
  logic        [ORDER_SLOTS-1:0]                   open;
  logic        [ORDER_SLOTS-1:0]                   push_ok;
  logic        [ORDER_SLOTS-1:0]                   bound_ok;
  logic        [ORDER_SLOTS-1:0]                   count_ok;
  logic        [ORDER_SLOTS-1:0]                   owner_hit;
  logic        [      PARTS-1:0]                   offer_ok;
  logic        [      PARTS-1:0]                   room;
  logic        [            1:0]                   free_ok;
  logic                                            lookup_ok;
  logic                                            alloc_ok;
  logic                                            join_ok;
  logic                                            owner_any;
  logic                                            owner_unique;

  // Pushes are counted when they happen. The table sees an MSHR push a cycle late, so the entry
  // count is compared with the pending count plus that push.
  always_comb begin
    for (int s = 0; s < ORDER_SLOTS; s++) begin
      admit_here[s] = i_admit_valid && (i_admit_slot == order_slot_t'(s));
      pipe_here[s] = i_pipe_done_valid && (i_pipe_done_slot == order_slot_t'(s));
      mshr_here[s] = i_mshr_done_valid && (i_mshr_done_slot == order_slot_t'(s));
      late_here[s] = late_r && (late_slot_r == order_slot_t'(s));
      pending_nxt[s] = pending_r[s] + PENDING_BITS'(admit_here[s]) - PENDING_BITS'(pipe_here[s]) -
          PENDING_BITS'(mshr_here[s]);
      held[s] = pending_r[s] + PENDING_BITS'(late_here[s]);
      held_nxt[s] = pending_nxt[s] + PENDING_BITS'(mshr_here[s]);
      push_ok[s] = pending_r[s] >= (PENDING_BITS'(pipe_here[s]) + PENDING_BITS'(mshr_here[s]));
      bound_ok[s] = pending_r[s] < PENDING_BITS'(MSHRS * (TARGETS + 1));
      count_ok[s] = PENDING_BITS'(i_count[s]) == held[s];
      owner_hit[s] = (held[s] != '0) && (held_nxt[s] != '0) && (owner_r[s] == i_lookup_id);
      open[s] = ((held[s] == '0) || (pipe_here[s] && (held_nxt[s] == '0))) && !admit_here[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      late_r    <= 1'b0;
      emptied_r <= '0;
    end else begin
      pending_r <= pending_nxt;
      late_r    <= i_mshr_done_valid;
      for (int s = 0; s < ORDER_SLOTS; s++) begin
        emptied_r[s] <= (held[s] != '0) && (held_nxt[s] == '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    late_slot_r <= i_mshr_done_slot;
    if (i_admit_valid && i_admit_alloc) begin
      owner_r[i_admit_slot] <= i_admit_id;
    end
  end

  // The pipeline and the MSHR file push only admitted requests, whose slots lie in the table. Admission holds at most MSHRS
  // entries and each holds at most TARGETS requests, so an entry count stays far below its range.
  m_push_range :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_pipe_done_valid || (32'(i_pipe_done_slot) < ORDER_SLOTS)) &&
      (!i_mshr_done_valid || (32'(i_mshr_done_slot) < ORDER_SLOTS)));
  for (genvar s = 0; s < ORDER_SLOTS; s++) begin : g_env
    m_push_admitted :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) push_ok[s]);
    m_pending_bound :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) bound_ok[s]);
  end

  // Admission allocates only an entry that holds nothing, and joins only an entry of its id. The
  // port looks the id up a cycle before the table sees the admission, so a join can reach an
  // entry that its last push emptied at the edge in between.
  assign alloc_ok = !(i_admit_valid && i_admit_alloc) ||
      ((32'(i_admit_slot) < ORDER_SLOTS) && (held[i_admit_slot] == '0));
  assign join_ok = !(i_admit_valid && !i_admit_alloc) ||
      ((32'(i_admit_slot) < ORDER_SLOTS) && (owner_r[i_admit_slot] == i_admit_id) &&
       ((held[i_admit_slot] != '0) || emptied_r[i_admit_slot]));

  // no two held entries share an id
  always_comb begin
    owner_unique = 1'b1;
    for (int a = 0; a < ORDER_SLOTS; a++) begin
      for (int b = a + 1; b < ORDER_SLOTS; b++) begin
        if ((held[a] != '0) && (held[b] != '0) && (owner_r[a] == owner_r[b])) begin
          owner_unique = 1'b0;
        end
      end
    end
  end

  // lookup joins exactly when an entry keeps the id past this edge
  assign owner_any = |owner_hit || (i_admit_valid && (i_admit_id == i_lookup_id));
  assign lookup_ok = (i_lookup_join == owner_any) && (!i_lookup_join ||
      (i_admit_valid && (i_admit_id == i_lookup_id) ? (i_lookup_slot == i_admit_slot) :
      owner_hit[i_lookup_slot]));

  // an entry is freed exactly when its last pushed request leaves it
  always_comb begin
    free_ok[0] = !i_free_valid[0] || (i_pipe_done_valid && (i_free_slot[0] == i_pipe_done_slot) &&
        (held_nxt[i_free_slot[0]] == '0));
    free_ok[1] = !i_free_valid[1] || (late_r && (i_free_slot[1] == late_slot_r) &&
        (held_nxt[i_free_slot[1]] == '0));
  end

  // A partition offers one of its own entries, and only an open one, whenever it has one. An
  // entry is open when it holds nothing or when the pipeline's push in this cycle empties it.
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      room[p] = 1'b0;
      for (int k = 0; k < ((p == DOMAINS) ? ERR_IDS : ORDER_IDS); k++) begin
        if (open[p*ORDER_IDS+k]) begin
          room[p] = 1'b1;
        end
      end
      offer_ok[p] = (i_part_free[p] == room[p]) && (!i_part_free[p] ||
          ((32'(i_part_slot[p]) >= p * ORDER_IDS) &&
           (32'(i_part_slot[p]) < p * ORDER_IDS + ((p == DOMAINS) ? ERR_IDS : ORDER_IDS)) &&
           open[i_part_slot[p]]));
    end
  end

  // entry counts equal admissions minus pushes, a held entry keeps its id
  for (genvar s = 0; s < ORDER_SLOTS; s++) begin : g_slot
    a_entries_conserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ok[s]);
    a_entry_id :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (held[s] == '0) || (i_id[s] == owner_r[s]));
  end

  // frees, allocation, joins and lookup
  a_free_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_ok == 2'b11);
  a_alloc_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_ok);
  a_join_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) join_ok);
  a_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lookup_ok);
  a_one_entry_per_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owner_unique);
  // partition offers
  for (genvar p = 0; p < PARTS; p++) begin : g_part
    a_partition :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) offer_ok[p]);
  end

endmodule

bind cht_up_order cht_up_order_sva u_order_sva (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_lookup_id      (i_lookup_id),
    .i_lookup_join    (o_lookup_join),
    .i_lookup_slot    (o_lookup_slot),
    .i_admit_valid    (i_admit_valid),
    .i_admit_alloc    (i_admit_alloc),
    .i_admit_id       (i_admit_id),
    .i_admit_slot     (i_admit_slot),
    .i_pipe_done_valid(i_pipe_done_valid),
    .i_pipe_done_slot (i_pipe_done_slot),
    .i_mshr_done_valid(i_mshr_done_valid),
    .i_mshr_done_slot (i_mshr_done_slot),
    .i_free_valid     (o_free_valid),
    .i_free_slot      (o_free_slot),
    .i_part_free      (o_part_free),
    .i_part_slot      (o_part_slot),
    .i_count          (count_r),
    .i_id             (id_r)
);
