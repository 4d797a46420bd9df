module cht_up_admit
  import cht_pkg::*;
#(
    localparam int unsigned PARTS = DOMAINS + 1,
    localparam int unsigned PART_BITS = $clog2(PARTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // ingress heads, the error queues last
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
    input owner_t i_release_domain
);

  localparam logic [PART_BITS-1:0] ERR_PART = PART_BITS'(DOMAINS);

  logic [    DOMAINS-1:0][ QUOTA_BITS-1:0] in_use_r;
  logic [    DOMAINS-1:0][ QUOTA_BITS-1:0] in_use_nxt;
  logic [ QUOTA_BITS-1:0]                  total_r;
  logic [ QUOTA_BITS-1:0]                  total_nxt;
  logic [  PART_BITS-1:0]                  current_r;
  logic [WEIGHT_BITS-1:0]                  used_r;
  logic [      PARTS-1:0]                  last_write_r;

  logic [      PARTS-1:0]                  token;
  logic [      PARTS-1:0][WEIGHT_BITS-1:0] weight;
  logic                                    entry_ok;
  logic [      PARTS-1:0]                  rd_ok;
  logic [      PARTS-1:0]                  wr_ok;
  logic [      PARTS-1:0]                  pick_write;
  logic [      PARTS-1:0]                  eligible;
  logic [      PARTS-1:0]                  later;
  logic                                    keep;
  logic [  PART_BITS-1:0]                  next_part;
  logic                                    any_later;

  logic                                    ret_valid;
  logic                                    ret_token;
  logic                                    hold_error;

  // tokens and weights per participant
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      if (p < DOMAINS) begin
        token[p]  = in_use_r[p] < i_quota[p];
        weight[p] = (i_weight[p] == '0) ? WEIGHT_BITS'(1) : i_weight[p];
      end else begin
        token[p]  = 1'b1;
        weight[p] = WEIGHT_BITS'(1);
      end
    end
  end

  assign entry_ok = total_r < QUOTA_BITS'(MSHRS);

  // ready heads
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      rd_ok[p]      = i_rd_head[p] && token[p] && entry_ok && (i_r_free != '0);
      wr_ok[p]      = i_wr_head[p] && token[p] && entry_ok && (i_b_free != '0);
      pick_write[p] = wr_ok[p] && (!rd_ok[p] || !last_write_r[p]);
      eligible[p]   = rd_ok[p] || wr_ok[p];
      later[p]      = eligible[p] && (PART_BITS'(p) > current_r);
    end
  end

  // weighted round-robin
  assign keep = eligible[current_r] && (used_r < weight[current_r]);

  always_comb begin
    next_part = '0;
    any_later = |later;
    for (int p = PARTS - 1; p >= 0; p--) begin
      if (any_later ? later[p] : eligible[p]) begin
        next_part = PART_BITS'(p);
      end
    end
  end

  assign o_valid    = |eligible;
  assign o_part     = keep ? current_r : next_part;
  assign o_is_write = pick_write[o_part];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_r    <= '0;
      used_r       <= '0;
      last_write_r <= '0;
    end else if (i_issue) begin
      last_write_r[o_part] <= o_is_write;
      if (keep) begin
        used_r <= used_r + WEIGHT_BITS'(1);
      end else begin
        current_r <= next_part;
        used_r    <= WEIGHT_BITS'(1);
      end
    end
  end

  // returns at the decision
  assign ret_valid  = i_dec.valid && (i_dec.op == OP_NEW)
                   && ((i_dec.kind == DEC_HIT) || (i_dec.kind == DEC_ERR) || (i_dec.kind == DEC_MISS_MERGE));
  assign ret_token = ret_valid && !i_dec.req.is_error;

  // An error held for its turn is released by its MSHR entry like any request, with its domain. It is admitted without a
  // token, so it takes one of its domain here, and the release returns it.
  assign hold_error = i_dec.valid && (i_dec.op == OP_NEW) && (i_dec.kind == DEC_ERR_HOLD) && i_dec.req.is_error;

  // in-use counts
  always_comb begin
    for (int d = 0; d < DOMAINS; d++) begin
      in_use_nxt[d] = in_use_r[d]
                    + QUOTA_BITS'(i_issue && (o_part == PART_BITS'(d)))
                    + QUOTA_BITS'(hold_error && (i_dec.req.domain == owner_t'(d)))
                    - QUOTA_BITS'(ret_token && (i_dec.req.domain == owner_t'(d)))
                    - QUOTA_BITS'(i_release_valid && (i_release_domain == owner_t'(d)));
    end
    total_nxt = total_r + QUOTA_BITS'(i_issue) - QUOTA_BITS'(ret_valid) - QUOTA_BITS'(i_release_valid);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_use_r <= '0;
      total_r  <= '0;
    end else begin
      in_use_r <= in_use_nxt;
      total_r  <= total_nxt;
    end
  end

  assign o_in_use = in_use_r;

`ifndef SYNTHESIS
  logic [QUOTA_BITS+3:0] domain_sum;

  always_comb begin
    domain_sum = '0;
    for (int d = 0; d < DOMAINS; d++) begin
      domain_sum = domain_sum + (QUOTA_BITS + 4)'(in_use_r[d]);
    end
  end

  a_issue_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> o_valid);
  a_total_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) total_r <= QUOTA_BITS'(MSHRS));
  a_total_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    domain_sum <= (QUOTA_BITS + 4)'(total_r));
  a_total_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (total_r + QUOTA_BITS'(i_issue)) >= (QUOTA_BITS'(ret_valid) + QUOTA_BITS'(i_release_valid)));
  a_release_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_valid |-> (32'(i_release_domain) < DOMAINS));
  a_return_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ret_token || hold_error |-> (32'(i_dec.req.domain) < DOMAINS));
  a_part_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_part <= ERR_PART));

  for (genvar d = 0; d < DOMAINS; d++) begin : g_domain_check
    logic [QUOTA_BITS:0] gain;
    logic [QUOTA_BITS:0] loss;
    assign gain = (QUOTA_BITS + 1)'(in_use_r[d]) + (QUOTA_BITS + 1)'(i_issue && (o_part == PART_BITS'(d)))
                + (QUOTA_BITS + 1)'(hold_error && (i_dec.req.domain == owner_t'(d)));
    assign loss = (QUOTA_BITS + 1)'(ret_token && (i_dec.req.domain == owner_t'(d)))
                + (QUOTA_BITS + 1)'(i_release_valid && (i_release_domain == owner_t'(d)));
    a_token_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) gain >= loss);
    a_token_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) in_use_r[d] <= QUOTA_BITS'(MSHRS));
  end
`endif

endmodule
