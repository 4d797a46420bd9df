module cht_dom_alloc
  import cht_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_fill_valid,
    input  owner_t                                 i_domain,
    input  bank_t                                  i_bank_draw,
    input  tag_meta_t  [      R-1:0][    WAYS-1:0] i_meta,
    input  state_row_t [      R-1:0]               i_states,
    input  way_mask_t  [DOMAINS-1:0]               i_way_mask,
    input  logic       [DOMAINS-1:0][OCC_BITS-1:0] i_occ_cap,
    output logic                                   o_alloc,
    output bank_t                                  o_bank,
    output way_t                                   o_way,
    output logic                                   o_victim_valid,
    output logic                                   o_victim_dirty,
    input  logic                                   i_inc_valid,
    input  owner_t                                 i_inc_owner,
    input  logic       [DOMAINS-1:0][  WAY_BITS:0] i_dec_count,
    output logic       [DOMAINS-1:0][OCC_BITS-1:0] o_occupancy
);

  localparam int unsigned SUM_BITS = OCC_BITS + 1;
  localparam int unsigned DELTA_BITS = WAY_BITS + 3;

  logic [DOMAINS-1:0][OCC_BITS-1:0] occ_r;
  logic [DOMAINS-1:0][OCC_BITS-1:0] occ_nxt;
  logic [DOMAINS-1:0]               inc_hot;
  logic [DOMAINS-1:0]               inc_r;
  logic [DOMAINS-1:0][  WAY_BITS:0] dec_r;

  // pending changes of the two ops ahead
  // The allocation is made in the compare stage. The op one ahead hands in its change from the
  // decide stage, and the change of the op two ahead sits in these registers, so the counters
  // lag the allocation by two ops and the cap check below adds both changes back.
  always_comb begin
    for (int d = 0; d < DOMAINS; d++) begin
      inc_hot[d] = i_inc_valid && (i_inc_owner == owner_t'(d));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_r <= '0;
      dec_r <= '0;
    end else begin
      inc_r <= inc_hot;
      dec_r <= i_dec_count;
    end
  end

  // occupancy counters
  always_comb begin
    for (int d = 0; d < DOMAINS; d++) begin
      occ_nxt[d] = occ_r[d] + OCC_BITS'(inc_r[d]) - OCC_BITS'(dec_r[d]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
    end else begin
      occ_r <= occ_nxt;
    end
  end

  assign o_occupancy = occ_r;

  // headroom under the cap, registered with the counters
  // The cap is taken at the same edge as the count, so a new cap applies a cycle later than the
  // mask, from the third cycle after its APB write.
  logic signed [OCC_BITS:0] headroom_r[DOMAINS];

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < DOMAINS; d++) begin
      headroom_r[d] <= signed'({1'b0, i_occ_cap[d]}) - signed'({1'b0, occ_nxt[d]});
    end
  end

  // cap check with the pending changes, from registers only
  // The pending change lies between -2 * WAYS and +2, so a headroom outside that range decides
  // alone and otherwise only its low bits are compared with the change.
  logic signed [DELTA_BITS-1:0] delta       [DOMAINS];
  logic        [   DOMAINS-1:0] room_left;
  logic        [   DOMAINS-1:0] over_cap;
  logic        [   DOMAINS-1:0] cap_reached;

  always_comb begin
    for (int d = 0; d < DOMAINS; d++) begin
      delta[d] = signed'(DELTA_BITS'(inc_r[d])) - signed'(DELTA_BITS'(dec_r[d])) +
          signed'(DELTA_BITS'(inc_hot[d])) - signed'(DELTA_BITS'(i_dec_count[d]));
      room_left[d] = headroom_r[d] > (OCC_BITS + 1)'(signed'(2));
      over_cap[d] = headroom_r[d] <= -(OCC_BITS + 1)'(signed'(2 * WAYS));
      cap_reached[d] = over_cap[d] ||
          (!room_left[d] && delta[d] >= signed'(headroom_r[d][DELTA_BITS-1:0]));
    end
  end

  // domain selection
  way_mask_t eligible;
  logic      at_cap;

  always_comb begin
    eligible = '0;
    at_cap   = 1'b0;
    for (int d = 0; d < DOMAINS; d++) begin
      if (i_domain == owner_t'(d)) begin
        eligible = i_way_mask[d];
        at_cap   = cap_reached[d];
      end
    end
  end

  // per bank candidates, so the bank choice is the last mux
  way_mask_t [R-1:0] own;
  logic      [R-1:0] own_any;
  way_t      [R-1:0] pick_way;
  logic      [R-1:0] pick_valid;
  logic      [R-1:0] pick_dirty;

  for (genvar r = 0; r < R; r++) begin : g_bank
    way_mask_t invalid;
    way_t      free_way;
    way_t      own_way;

    for (genvar w = 0; w < WAYS; w++) begin : g_way
      assign own[r][w] = eligible[w] & i_states[r].valid[w] & (i_meta[r][w].owner == i_domain);
    end

    assign invalid = eligible & ~i_states[r].valid;
    assign own_any[r] = |own[r];
    assign free_way = (|invalid) ? first_way(invalid) : plru_victim(i_states[r].plru, eligible);
    assign own_way = plru_victim(i_states[r].plru, own[r]);
    assign pick_way[r] = at_cap ? own_way : free_way;
    assign pick_valid[r] = i_states[r].valid[pick_way[r]];
    assign pick_dirty[r] = i_states[r].dirty[pick_way[r]];
  end

  // one-hot bank choice, a rotation from each possible draw
  logic [R-1:0]        draw_hot;
  logic [R-1:0][R-1:0] rotate_hot;
  logic [R-1:0]        bank_hot;
  logic                bank_found;

  always_comb begin
    for (int q = 0; q < R; q++) begin
      draw_hot[q]   = i_bank_draw == bank_t'(q);
      rotate_hot[q] = '0;
      for (int k = R - 1; k >= 0; k--) begin
        if (own_any[(q+k)%R]) begin
          rotate_hot[q]          = '0;
          rotate_hot[q][(q+k)%R] = 1'b1;
        end
      end
    end

    bank_hot = '0;
    for (int q = 0; q < R; q++) begin
      if (draw_hot[q]) begin
        bank_hot = at_cap ? rotate_hot[q] : draw_hot;
      end
    end
    bank_found = |bank_hot;
    o_alloc    = i_fill_valid && (|eligible) && bank_found;
  end

  // outputs of the chosen bank
  always_comb begin
    o_bank         = '0;
    o_way          = '0;
    o_victim_valid = 1'b0;
    o_victim_dirty = 1'b0;
    for (int r = 0; r < R; r++) begin
      if (bank_hot[r]) begin
        o_bank         = bank_t'(r);
        o_way          = pick_way[r];
        o_victim_valid = o_alloc && pick_valid[r];
        o_victim_dirty = o_alloc && pick_valid[r] && pick_dirty[r];
      end
    end
  end

`ifndef SYNTHESIS
  logic [DOMAINS-1:0][SUM_BITS-1:0] occ_wide;
  logic [DOMAINS-1:0][SUM_BITS-1:0] pending_wide;
  logic [DOMAINS-1:0][OCC_BITS-1:0] occ_cap_r;
  logic                             cap_known_r;

  always_ff @(posedge i_clk) begin
    occ_cap_r <= i_occ_cap;
    if (!i_rst_n) begin
      cap_known_r <= 1'b0;
    end else begin
      cap_known_r <= 1'b1;
    end
  end

  always_comb begin
    for (int d = 0; d < DOMAINS; d++) begin
      occ_wide[d] = SUM_BITS'(occ_r[d]) + SUM_BITS'(inc_r[d]);
      pending_wide[d] = occ_wide[d] - SUM_BITS'(dec_r[d]) + SUM_BITS'(inc_hot[d]);
    end
  end

  a_inc_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(inc_r));

  for (genvar d = 0; d < DOMAINS; d++) begin : g_check
    a_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) occ_wide[d] >= SUM_BITS'(dec_r[d]));
    a_no_pending_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_wide[d] >= SUM_BITS'(i_dec_count[d]));
    a_cap_sees_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap_known_r |->
        (cap_reached[d] == (pending_wide[d] - SUM_BITS'(i_dec_count[d]) >= SUM_BITS'(occ_cap_r[d]))));
    a_within_lines :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) occ_r[d] <= OCC_BITS'(LINES));
  end

  a_draw_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_valid |-> int'(i_bank_draw) < R);
  a_domain_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_valid |-> int'(i_domain) < DOMAINS);
  a_inc_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inc_valid |-> int'(i_inc_owner) < DOMAINS);
  a_bank_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bank_hot));
  a_way_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc |-> eligible[o_way]);
  a_cap_evicts_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc && at_cap |-> o_victim_valid && (i_meta[o_bank][o_way].owner == i_domain));
`endif

endmodule
