module cht_up_admit_sva
  import cht_pkg::*;
#(
    localparam int unsigned PART_BITS = $clog2(DOMAINS + 1)
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic   [   DOMAINS-1:0][QUOTA_BITS-1:0] i_quota,
    input logic   [   DOMAINS-1:0][QUOTA_BITS-1:0] i_in_use,
    input logic   [QUOTA_BITS-1:0]                 i_total,
    input logic                                    i_valid,
    input logic   [ PART_BITS-1:0]                 i_part,
    input logic                                    i_issue,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the op, kind and request fields are read
    input dec_t                                    i_dec,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                    i_release_valid,
    input owner_t                                  i_release_domain
);

  localparam int unsigned COUNT_BITS = QUOTA_BITS + 2;

  // requests admitted and not yet decided, and entries held after the decision
  logic [   DOMAINS-1:0][COUNT_BITS-1:0] pending_r;
  logic [   DOMAINS-1:0][COUNT_BITS-1:0] held_r;
  logic [COUNT_BITS-1:0]                 pending_error_r;
  logic [COUNT_BITS-1:0]                 entries;

  logic                                  decide;
  logic                                  decide_error;
  logic                                  keep;
  logic                                  legal_kind;

  assign decide = i_dec.valid && (i_dec.op == OP_NEW);
  assign decide_error = decide && i_dec.req.is_error;
  assign keep = (i_dec.kind == DEC_MISS_ALLOC) || (i_dec.kind == DEC_WAIT) ||
      (i_dec.kind == DEC_HIT_HOLD) || (i_dec.kind == DEC_ERR_HOLD);
  assign legal_kind = i_dec.req.is_error ?
      ((i_dec.kind == DEC_ERR) || (i_dec.kind == DEC_ERR_HOLD)) :
      ((i_dec.kind == DEC_HIT) || (i_dec.kind == DEC_MISS_MERGE) || keep);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_error_r <= '0;
    end else begin
      pending_error_r <= pending_error_r +
          COUNT_BITS'(i_issue && (i_part == PART_BITS'(DOMAINS))) - COUNT_BITS'(decide_error);
    end
  end

  for (genvar d = 0; d < DOMAINS; d++) begin : g_domain
    logic admit;
    logic decide_own;
    logic hold_own;
    logic release_own;

    assign admit = i_issue && (i_part == PART_BITS'(d));
    assign decide_own = decide && !i_dec.req.is_error && (i_dec.req.domain == owner_t'(d));
    assign hold_own = decide && keep && (i_dec.req.domain == owner_t'(d));
    assign release_own = i_release_valid && (i_release_domain == owner_t'(d));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pending_r[d] <= '0;
        held_r[d]    <= '0;
      end else begin
        pending_r[d] <= pending_r[d] + COUNT_BITS'(admit) - COUNT_BITS'(decide_own);
        held_r[d]    <= held_r[d] + COUNT_BITS'(hold_own) - COUNT_BITS'(release_own);
      end
    end

    // the tag pipeline decides only admitted requests, the MSHR file releases only held ones
    m_decide_admitted :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) !decide_own || (pending_r[d] != '0));
    m_release_held :
    assume property (@(posedge i_clk) disable iff (!i_rst_n) !release_own || (held_r[d] != '0));

    // tokens in use equal admissions minus returns
    a_tokens_conserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        COUNT_BITS'(i_in_use[d]) == pending_r[d] + held_r[d]);

    // a domain at its quota is not admitted
    a_quota :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !admit || (i_in_use[d] < i_quota[d]));
  end

  // the arbiter issues only an offered request
  m_issue_offered :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_issue || i_valid);
  m_decide_error_admitted :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !decide_error || (pending_error_r != '0));
  m_decide_kind :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !decide || legal_kind);
  // an error that is answered at once may name any domain, a held one names a real domain
  m_domain_range :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !(decide && (keep || !i_dec.req.is_error)) || (32'(i_dec.req.domain) < DOMAINS));
  m_release_range :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_release_valid || (32'(i_release_domain) < DOMAINS));

  always_comb begin
    entries = pending_error_r;
    for (int d = 0; d < DOMAINS; d++) begin
      entries = entries + pending_r[d] + held_r[d];
    end
  end

  // entries in use equal admissions minus returns, and never exceed MSHRS
  a_entries_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) COUNT_BITS'(i_total) == entries);
  a_entries_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_issue || (i_total < QUOTA_BITS'(MSHRS)));

endmodule

bind cht_up_admit cht_up_admit_sva u_admit_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_quota         (i_quota),
    .i_in_use        (o_in_use),
    .i_total         (total_r),
    .i_valid         (o_valid),
    .i_part          (o_part),
    .i_issue         (i_issue),
    .i_dec           (i_dec),
    .i_release_valid (i_release_valid),
    .i_release_domain(i_release_domain)
);
