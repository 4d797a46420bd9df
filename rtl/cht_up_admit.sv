module cht_up_admit
  import cht_pkg::*;
#(
    localparam int unsigned PARTS = DOMAINS + 1,
    localparam int unsigned PART_BITS = $clog2(PARTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // ingress heads ready by their own conditions, the error queues last
    input logic [             PARTS-1:0] i_rd_head,
    input logic [             PARTS-1:0] i_wr_head,
    input logic [$clog2(RQ_LINES+1)-1:0] i_r_free,
    input logic [$clog2(BQ_DEPTH+1)-1:0] i_b_free,

    // configuration
    input  logic [DOMAINS-1:0][ QUOTA_BITS-1:0] i_quota,
    input  logic [DOMAINS-1:0][WEIGHT_BITS-1:0] i_weight,
    output logic [DOMAINS-1:0][ QUOTA_BITS-1:0] o_in_use,

    // winner
    output logic                 o_valid,
    output logic [PART_BITS-1:0] o_part,
    output logic                 o_is_write,
    output logic [    PARTS-1:0] o_grant,
    output logic [    PARTS-1:0] o_pick_write,
    input  logic                 i_issue,

    // returns
    // only the op, kind and request fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input dec_t   i_dec,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   i_release_valid,
    input logic   i_release_error,
    input owner_t i_release_domain
);

  localparam logic [PART_BITS-1:0] ERR_PART = PART_BITS'(DOMAINS);
  localparam int unsigned ERR_BITS = $clog2(ERR_ALLOWANCE + 1);

  logic [    DOMAINS-1:0][ QUOTA_BITS-1:0] in_use_r;
  logic [    DOMAINS-1:0][ QUOTA_BITS-1:0] in_use_nxt;
  logic [ QUOTA_BITS-1:0]                  total_r;
  logic [ QUOTA_BITS-1:0]                  total_nxt;
  logic [   ERR_BITS-1:0]                  errors_r;
  logic [   ERR_BITS-1:0]                  errors_nxt;
  logic                                    issued_r;
  logic [  PART_BITS-1:0]                  issued_part_r;

  logic [  PART_BITS-1:0]                  turn_r;
  logic [WEIGHT_BITS-1:0]                  used_r;
  logic [      PARTS-1:0]                  last_write_r;
  logic [      PARTS-1:0][WEIGHT_BITS-1:0] borrowed_r;
  logic [      PARTS-1:0][WEIGHT_BITS-1:0] borrowed_nxt;

  logic [      PARTS-1:0]                  in_flight;
  logic [      PARTS-1:0]                  token;
  logic [      PARTS-1:0][WEIGHT_BITS-1:0] weight;
  logic                                    entry_ok;
  logic [      PARTS-1:0]                  rd_own;
  logic [      PARTS-1:0]                  wr_own;
  logic [      PARTS-1:0]                  own;
  logic [      PARTS-1:0]                  rd_ok;
  logic [      PARTS-1:0]                  wr_ok;
  logic [      PARTS-1:0]                  pick_write;
  logic [      PARTS-1:0]                  eligible;
  logic [      PARTS-1:0]                  spent;
  logic [      PARTS-1:0]                  fresh;
  logic [      PARTS-1:0]                  fresh_eligible;
  logic [      PARTS-1:0]                  passed;
  logic                                    keep;
  logic [  PART_BITS-1:0]                  next_turn;
  logic [  PART_BITS-1:0]                  next_eligible;
  logic [      PARTS-1:0]                  later;
  logic [            3:0][      PARTS-1:0] pools;
  logic [            3:0][      PARTS-1:0] pool_first;
  logic [  PART_BITS-1:0]                  holder;
  logic [WEIGHT_BITS-1:0]                  start_used;

  logic [    DOMAINS-1:0][ QUOTA_BITS-1:0] quota_r;
  logic [      PARTS-1:0][WEIGHT_BITS-1:0] weight_nxt;
  logic [      PARTS-1:0][WEIGHT_BITS-1:0] weight_r;
  logic [      PARTS-1:0]                  token_nxt;
  logic [      PARTS-1:0]                  token_r;
  logic                                    entry_ok_r;
  logic [      PARTS-1:0][WEIGHT_BITS-1:0] borrowed_d;
  logic [  PART_BITS-1:0]                  turn_d;
  logic [WEIGHT_BITS-1:0]                  used_d;
  logic                                    below_weight;

  logic                                    grant_turn;

  logic                                    ret_valid;
  logic                                    ret_token;
  logic                                    ret_error;

  // lowest participant in a mask, one-hot
  function automatic logic [PARTS-1:0] lowest(input logic [PARTS-1:0] mask);
    logic [PARTS-1:0] found;
    logic             below;
    below = 1'b0;
    for (int p = 0; p < PARTS; p++) begin
      found[p] = mask[p] && !below;
      below    = below || mask[p];
    end
    return found;
  endfunction

  // the next participant after start in a mask, start itself last
  function automatic logic [PART_BITS-1:0] next_after(input logic [PARTS-1:0] mask,
                                                      input logic [PART_BITS-1:0] start);
    logic [PART_BITS-1:0] found;
    found = start;
    for (int p = PARTS - 1; p >= 0; p--) begin
      if (mask[p] && (PART_BITS'(p) <= start)) begin
        found = PART_BITS'(p);
      end
    end
    for (int p = PARTS - 1; p >= 0; p--) begin
      if (mask[p] && (PART_BITS'(p) > start)) begin
        found = PART_BITS'(p);
      end
    end
    return found;
  endfunction

  // The quotas and weights are registered here, so a new value applies from the second cycle
  // after its APB write. A weight of 0 counts as 1.
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      if (p < DOMAINS) begin
        weight_nxt[p] = (i_weight[p] == '0) ? WEIGHT_BITS'(1) : i_weight[p];
      end else begin
        weight_nxt[p] = WEIGHT_BITS'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    quota_r  <= i_quota;
    weight_r <= weight_nxt;
  end

  assign weight = weight_r;

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      in_flight[p] = issued_r && (issued_part_r == PART_BITS'(p));
    end
  end

  // Counts take the admission of the previous cycle a cycle late. Each check counts that
  // admission as well, so it is conservative by exactly the event in flight. The checks are
  // made on the next counts and registered, to keep the compares off the grant path.
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      logic issuing;
      issuing = i_issue && (o_part == PART_BITS'(p));
      if (p < DOMAINS) begin
        token_nxt[p] = issuing ? ((QUOTA_BITS + 1)'(in_use_nxt[p]) + 1'b1 < (QUOTA_BITS + 1)'(i_quota[p])) :
            ((QUOTA_BITS + 1)'(in_use_nxt[p]) < (QUOTA_BITS + 1)'(i_quota[p]));
      end else begin
        token_nxt[p] = issuing ? ((ERR_BITS + 1)'(errors_nxt) + 1'b1 < (ERR_BITS + 1)'(ERR_ALLOWANCE)) :
            ((ERR_BITS + 1)'(errors_nxt) < (ERR_BITS + 1)'(ERR_ALLOWANCE));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < PARTS; p++) begin
        token_r[p] <= (p < DOMAINS) ? (i_quota[p] != '0) : 1'b1;
      end
      entry_ok_r <= 1'b1;
    end else begin
      token_r <= token_nxt;
      entry_ok_r <= i_issue ? ((QUOTA_BITS + 1)'(total_nxt) + 1'b1 < (QUOTA_BITS + 1)'(MSHRS)) :
          ((QUOTA_BITS + 1)'(total_nxt) < (QUOTA_BITS + 1)'(MSHRS));
    end
  end

  assign token    = token_r;
  assign entry_ok = entry_ok_r;

  // own conditions, then the shared entry count and response space
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      rd_own[p]     = i_rd_head[p] && token[p];
      wr_own[p]     = i_wr_head[p] && token[p];
      own[p]        = rd_own[p] || wr_own[p];
      rd_ok[p]      = rd_own[p] && entry_ok && (i_r_free != '0);
      wr_ok[p]      = wr_own[p] && entry_ok && (i_b_free != '0);
      pick_write[p] = wr_ok[p] && (!rd_ok[p] || !last_write_r[p]);
      eligible[p]   = rd_ok[p] || wr_ok[p];
    end
  end

  // Slots a participant takes in another participant's turn count in its own next turn. One whose
  // count already covers its weight is spent, and its turn is skipped while another can start one.
  // The spent and below-weight compares start from registers, and their results meet the heads'
  // readiness late in the choice.
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      spent[p] = (borrowed_r[p] >= weight[p]);
    end
  end

  assign below_weight = (used_r < weight[turn_r]);

  assign fresh = own & ~spent;
  assign fresh_eligible = eligible & ~spent;

  // A participant keeps its turn while it is ready by its own conditions and has weight left.
  // When only the shared conditions hold it back, the slot goes to the next eligible participant
  // and the turn stays.
  assign keep = own[turn_r] && below_weight;
  assign next_turn = next_after((fresh != '0) ? fresh : own, turn_r);
  assign next_eligible = next_after((fresh_eligible != '0) ? fresh_eligible : eligible, turn_r);

  assign o_valid = |eligible;
  assign o_part = (keep && eligible[turn_r]) ? turn_r : next_eligible;
  assign o_is_write = pick_write[o_part];

  // The grant also leaves one-hot, so that the port selects the request without decoding it.
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      later[p] = (PART_BITS'(p) > turn_r);
    end
  end

  // The four masks the grant can be taken from are searched in parallel and chosen by which
  // are empty, which keeps the grant shallow.
  always_comb begin
    pools[0] = fresh_eligible & later;
    pools[1] = fresh_eligible;
    pools[2] = eligible & later;
    pools[3] = eligible;
    for (int k = 0; k < 4; k++) begin
      pool_first[k] = lowest(pools[k]);
    end
  end

  assign grant_turn = keep && eligible[turn_r];
  assign o_grant = grant_turn ? (PARTS'(1) << turn_r) :
      (pools[0] != '0) ? pool_first[0] : (pools[1] != '0) ? pool_first[1] :
      (pools[2] != '0) ? pool_first[2] : pool_first[3];

  assign o_pick_write = pick_write;
  assign holder = keep ? turn_r : next_turn;

  // participants the turn passes over on its way to the next one
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      if (turn_r < next_turn) begin
        passed[p] = (PART_BITS'(p) > turn_r) && (PART_BITS'(p) < next_turn);
      end else begin
        passed[p] = (PART_BITS'(p) > turn_r) || (PART_BITS'(p) < next_turn);
      end
    end
  end

  // The new holder's turn takes up to a weight of its borrowed slots and its own grant, and the
  // rest carries over. A spent participant passed over pays a weight. Each outcome is formed from
  // registers, with a grant (index 1) and without, so the choice of the cycle only selects one.
  always_comb begin
    start_used = '0;
    for (int p = 0; p < PARTS; p++) begin
      logic [1:0][WEIGHT_BITS-1:0] kept_count;
      logic [1:0][WEIGHT_BITS-1:0] paid_count;
      logic [1:0][WEIGHT_BITS-1:0] start_rest;
      logic [1:0][WEIGHT_BITS-1:0] start_take;
      logic                        add;
      for (int g = 0; g < 2; g++) begin
        logic [WEIGHT_BITS:0] count;
        logic [WEIGHT_BITS:0] over;
        count = (WEIGHT_BITS + 1)'(borrowed_r[p]) + (WEIGHT_BITS + 1)'(g);
        over = count - (WEIGHT_BITS + 1)'(weight[p]);
        kept_count[g] = count[WEIGHT_BITS] ? '1 : count[WEIGHT_BITS-1:0];
        paid_count[g] = over[WEIGHT_BITS-1:0];
        start_take[g] = over[WEIGHT_BITS] ? count[WEIGHT_BITS-1:0] : weight[p];
        start_rest[g] = over[WEIGHT_BITS] ? '0 : over[WEIGHT_BITS-1:0];
      end
      add = o_grant[p] && (PART_BITS'(p) != holder);
      if (!keep && (PART_BITS'(p) == next_turn)) begin
        borrowed_nxt[p] = start_rest[o_grant[p]];
      end else if (!keep && passed[p] && own[p] && spent[p]) begin
        borrowed_nxt[p] = paid_count[add];
      end else begin
        borrowed_nxt[p] = kept_count[add];
      end
      if (PART_BITS'(p) == next_turn) begin
        start_used = start_take[o_grant[p]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r       <= '0;
      used_r       <= '0;
      last_write_r <= '0;
      borrowed_r   <= '0;
    end else begin
      if (i_issue) begin
        last_write_r[o_part] <= o_is_write;
      end
      turn_r     <= turn_d;
      used_r     <= used_d;
      borrowed_r <= borrowed_d;
    end
  end

  always_comb begin
    turn_d     = turn_r;
    used_d     = used_r;
    borrowed_d = borrowed_r;
    if (i_issue) begin
      borrowed_d = borrowed_nxt;
      if (keep) begin
        used_d = used_r + WEIGHT_BITS'(o_grant[turn_r]);
      end else begin
        turn_d = next_turn;
        used_d = start_used;
      end
    end
  end

  // returns at the decision; an erroneous request uses the error allowance, never a domain token
  assign ret_valid = i_dec.valid && (i_dec.op == OP_NEW)
                  && ((i_dec.kind == DEC_HIT) || (i_dec.kind == DEC_ERR) || (i_dec.kind == DEC_MISS_MERGE));
  assign ret_token = ret_valid && !i_dec.req.is_error;
  assign ret_error = ret_valid && i_dec.req.is_error;

  // admission event, applied a cycle late
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= 1'b0;
    end else begin
      issued_r <= i_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    issued_part_r <= o_part;
  end

  // in-use counts
  always_comb begin
    for (int d = 0; d < DOMAINS; d++) begin
      in_use_nxt[d] = in_use_r[d]
                    + QUOTA_BITS'(in_flight[d])
                    - QUOTA_BITS'(ret_token && (i_dec.req.domain == owner_t'(d)))
                    - QUOTA_BITS'(i_release_valid && !i_release_error && (i_release_domain == owner_t'(d)));
    end
    total_nxt  = total_r + QUOTA_BITS'(issued_r) - QUOTA_BITS'(ret_valid) - QUOTA_BITS'(i_release_valid);
    errors_nxt = errors_r + ERR_BITS'(in_flight[ERR_PART]) - ERR_BITS'(ret_error)
               - ERR_BITS'(i_release_valid && i_release_error);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_use_r <= '0;
      total_r  <= '0;
      errors_r <= '0;
    end else begin
      in_use_r <= in_use_nxt;
      total_r  <= total_nxt;
      errors_r <= errors_nxt;
    end
  end

  assign o_in_use = in_use_r;

`ifndef SYNTHESIS
  logic [ QUOTA_BITS+3:0]                  domain_sum;

  // borrowed counts worked out after the choice, against the selected outcomes
  logic [      PARTS-1:0][WEIGHT_BITS-1:0] borrowed_ref;
  logic [  WEIGHT_BITS:0]                  start_count;
  logic [WEIGHT_BITS-1:0]                  start_ref;

  always_comb begin
    start_count = (WEIGHT_BITS + 1)'(borrowed_r[next_turn]) + (WEIGHT_BITS + 1)'(o_part == next_turn);
    start_ref = (start_count > (WEIGHT_BITS + 1)'(weight[next_turn])) ?
        weight[next_turn] : start_count[WEIGHT_BITS-1:0];
    for (int p = 0; p < PARTS; p++) begin
      logic [WEIGHT_BITS:0] count;
      count = (WEIGHT_BITS + 1)'(borrowed_r[p]);
      if (!keep && passed[p] && own[p] && spent[p]) begin
        count = count - (WEIGHT_BITS + 1)'(weight[p]);
      end
      if (!keep && (PART_BITS'(p) == next_turn)) begin
        count = start_count - (WEIGHT_BITS + 1)'(start_ref);
      end
      if ((PART_BITS'(p) == o_part) && (o_part != holder)) begin
        count = count + 1'b1;
      end
      borrowed_ref[p] = count[WEIGHT_BITS] ? '1 : count[WEIGHT_BITS-1:0];
    end
  end

  always_comb begin
    domain_sum = (QUOTA_BITS + 4)'(errors_r);
    for (int d = 0; d < DOMAINS; d++) begin
      domain_sum = domain_sum + (QUOTA_BITS + 4)'(in_use_r[d]);
    end
  end

  a_issue_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> o_valid);
  a_issue_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> eligible[o_part]);
  a_total_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (QUOTA_BITS + 1)'(total_r) + (QUOTA_BITS + 1)'(issued_r) <= (QUOTA_BITS + 1)'(MSHRS));
  a_errors_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(errors_r) + 32'(in_flight[ERR_PART]) <= ERR_ALLOWANCE);
  a_total_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    domain_sum <= (QUOTA_BITS + 4)'(total_r));
  a_total_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (total_r + QUOTA_BITS'(issued_r)) >= (QUOTA_BITS'(ret_valid) + QUOTA_BITS'(i_release_valid)));
  a_error_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ERR_BITS + 1)'(errors_r) + (ERR_BITS + 1)'(in_flight[ERR_PART]) >=
      (ERR_BITS + 1)'(ret_error) + (ERR_BITS + 1)'(i_release_valid && i_release_error));
  a_release_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_valid && !i_release_error |-> (32'(i_release_domain) < DOMAINS));
  a_return_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ret_token |-> (32'(i_dec.req.domain) < DOMAINS));
  a_part_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_part <= ERR_PART));
  a_entry_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    entry_ok_r == ((QUOTA_BITS + 1)'(total_r) + (QUOTA_BITS + 1)'(issued_r) < (QUOTA_BITS + 1)'(MSHRS)));
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_grant == (PARTS'(1) << o_part));
  a_borrowed_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> borrowed_nxt == borrowed_ref);
  a_start_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue && !keep |-> start_used == start_ref);
  a_turn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) turn_r <= ERR_PART);

  for (genvar d = 0; d < DOMAINS; d++) begin : g_domain_check
    logic [QUOTA_BITS:0] gain;
    logic [QUOTA_BITS:0] loss;
    assign gain = (QUOTA_BITS + 1)'(in_use_r[d]) + (QUOTA_BITS + 1)'(in_flight[d]);
    assign loss = (QUOTA_BITS + 1)'(ret_token && (i_dec.req.domain == owner_t'(d)))
                + (QUOTA_BITS + 1)'(i_release_valid && !i_release_error && (i_release_domain == owner_t'(d)));
    a_token_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) gain >= loss);
    a_token :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      token_r[d] == ((QUOTA_BITS + 1)'(in_use_r[d]) + (QUOTA_BITS + 1)'(in_flight[d]) <
        (QUOTA_BITS + 1)'(quota_r[d])));
    a_token_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_use_r[d] <= QUOTA_BITS'(MSHRS));
  end
`endif

endmodule
