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
  logic [  PART_BITS-1:0]                  holder;
  logic [  WEIGHT_BITS:0]                  start_count;
  logic [WEIGHT_BITS-1:0]                  start_used;

  logic                                    ret_valid;
  logic                                    ret_token;
  logic                                    ret_error;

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

  // Counts take the admission of the previous cycle a cycle late. Each check counts that
  // admission as well, so it is conservative by exactly the event in flight.
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      in_flight[p] = issued_r && (issued_part_r == PART_BITS'(p));
      if (p < DOMAINS) begin
        token[p]  = (QUOTA_BITS + 1)'(in_use_r[p]) + (QUOTA_BITS + 1)'(in_flight[p]) <
            (QUOTA_BITS + 1)'(i_quota[p]);
        weight[p] = (i_weight[p] == '0) ? WEIGHT_BITS'(1) : i_weight[p];
      end else begin
        token[p]  = (ERR_BITS + 1)'(errors_r) + (ERR_BITS + 1)'(in_flight[p]) <
            (ERR_BITS + 1)'(ERR_ALLOWANCE);
        weight[p] = WEIGHT_BITS'(1);
      end
    end
  end

  assign entry_ok = (QUOTA_BITS + 1)'(total_r) + (QUOTA_BITS + 1)'(issued_r) < (QUOTA_BITS + 1)'(MSHRS);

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
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      spent[p] = (borrowed_r[p] >= weight[p]);
    end
  end

  assign fresh = own & ~spent;
  assign fresh_eligible = eligible & ~spent;

  // A participant keeps its turn while it is ready by its own conditions and has weight left.
  // When only the shared conditions hold it back, the slot goes to the next eligible participant
  // and the turn stays.
  assign keep = own[turn_r] && (used_r < weight[turn_r]);
  assign next_turn = next_after((fresh != '0) ? fresh : own, turn_r);
  assign next_eligible = next_after((fresh_eligible != '0) ? fresh_eligible : eligible, turn_r);

  assign o_valid = |eligible;
  assign o_part = (keep && eligible[turn_r]) ? turn_r : next_eligible;
  assign o_is_write = pick_write[o_part];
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
  // rest carries over. A spent participant passed over pays a weight.
  always_comb begin
    start_count = (WEIGHT_BITS + 1)'(borrowed_r[next_turn]) + (WEIGHT_BITS + 1)'(o_part == next_turn);
    start_used  = (start_count > (WEIGHT_BITS + 1)'(weight[next_turn])) ?
        weight[next_turn] : start_count[WEIGHT_BITS-1:0];
  end

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      logic [WEIGHT_BITS:0] count;
      count = (WEIGHT_BITS + 1)'(borrowed_r[p]);
      if (!keep && passed[p] && own[p] && spent[p]) begin
        count = count - (WEIGHT_BITS + 1)'(weight[p]);
      end
      if (!keep && (PART_BITS'(p) == next_turn)) begin
        count = start_count - (WEIGHT_BITS + 1)'(start_used);
      end
      if ((PART_BITS'(p) == o_part) && (o_part != holder)) begin
        count = count + 1'b1;
      end
      borrowed_nxt[p] = count[WEIGHT_BITS] ? '1 : count[WEIGHT_BITS-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r       <= '0;
      used_r       <= '0;
      last_write_r <= '0;
      borrowed_r   <= '0;
    end else if (i_issue) begin
      last_write_r[o_part] <= o_is_write;
      borrowed_r           <= borrowed_nxt;
      if (keep) begin
        used_r <= used_r + WEIGHT_BITS'(o_part == turn_r);
      end else begin
        turn_r <= next_turn;
        used_r <= start_used;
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
  logic [QUOTA_BITS+3:0] domain_sum;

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
    a_token_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_use_r[d] <= QUOTA_BITS'(MSHRS));
  end
`endif

endmodule
