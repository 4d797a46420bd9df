module cht_up_admit_sva
  import cht_pkg::*;
#(
    localparam int unsigned PART_BITS = $clog2(DOMAINS + 1),
    localparam int unsigned ERR_BITS  = $clog2(ERR_ALLOWANCE + 1)
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic   [   DOMAINS-1:0][QUOTA_BITS-1:0] i_quota,
    input logic   [   DOMAINS-1:0][QUOTA_BITS-1:0] i_in_use,
    input logic   [QUOTA_BITS-1:0]                 i_total,
    input logic   [  ERR_BITS-1:0]                 i_errors,
    input logic                                    i_valid,
    input logic   [ PART_BITS-1:0]                 i_part,
    input logic                                    i_issue,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the op, kind and request fields are read
    input dec_t                                    i_dec,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                    i_release_valid,
    input logic                                    i_release_error,
    input owner_t                                  i_release_domain
);

  localparam int unsigned COUNT_BITS = QUOTA_BITS + 2;
  localparam logic [PART_BITS-1:0] ERR_PART = PART_BITS'(DOMAINS);

  // requests admitted and not yet decided, and entries held after the decision
  logic [   DOMAINS-1:0][COUNT_BITS-1:0] pending_r;
  logic [   DOMAINS-1:0][COUNT_BITS-1:0] held_r;
  logic [COUNT_BITS-1:0]                 pending_error_r;
  logic [COUNT_BITS-1:0]                 held_error_r;
  logic [COUNT_BITS-1:0]                 error_count;
  logic [COUNT_BITS-1:0]                 entries;

  // the admission of the previous cycle, not yet in the unit's counts
  logic                                  late_r;
  logic [ PART_BITS-1:0]                 late_part_r;
  logic [   DOMAINS-1:0]                 late_domain;
  logic                                  late_error;

  logic                                  decide;
  logic                                  decide_error;
  logic                                  keep;
  logic                                  legal_kind;
  logic                                  admit_error;
  logic                                  release_error;
  logic [   DOMAINS-1:0]                 domain_event;

  // a quota written under traffic applies from the second cycle after its APB write
  logic [   DOMAINS-1:0][QUOTA_BITS-1:0] quota_r;

  always_ff @(posedge i_clk) begin
    quota_r <= i_quota;
  end

  assign decide = i_dec.valid && (i_dec.op == OP_NEW);
  assign decide_error = decide && i_dec.req.is_error;
  assign keep = (i_dec.kind == DEC_MISS_ALLOC) || (i_dec.kind == DEC_WAIT) ||
      (i_dec.kind == DEC_HIT_HOLD) || (i_dec.kind == DEC_ERR_HOLD);
  assign legal_kind = i_dec.req.is_error ?
      ((i_dec.kind == DEC_ERR) || (i_dec.kind == DEC_ERR_HOLD)) :
      ((i_dec.kind == DEC_HIT) || (i_dec.kind == DEC_MISS_MERGE) || keep);
  assign admit_error = i_issue && (i_part == ERR_PART);
  assign release_error = i_release_valid && i_release_error;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_r      <= 1'b0;
      late_part_r <= '0;
    end else begin
      late_r      <= i_issue;
      late_part_r <= i_part;
    end
  end

  assign late_error = late_r && (late_part_r == ERR_PART);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_error_r <= '0;
      held_error_r    <= '0;
    end else begin
      pending_error_r <= pending_error_r + COUNT_BITS'(admit_error) - COUNT_BITS'(decide_error);
      held_error_r <= held_error_r + COUNT_BITS'(decide_error && keep) - COUNT_BITS'(release_error);
    end
  end

  assign error_count = pending_error_r + held_error_r;

  for (genvar d = 0; d < DOMAINS; d++) begin : g_domain
    logic admit;
    logic decide_own;
    logic hold_own;
    logic release_own;
    logic quiet_r;
    logic [QUOTA_BITS-1:0] in_use_before_r;

    assign admit = i_issue && (i_part == PART_BITS'(d));
    assign decide_own = decide && !i_dec.req.is_error && (i_dec.req.domain == owner_t'(d));
    assign hold_own = decide_own && keep;
    assign release_own = i_release_valid && !i_release_error && (i_release_domain == owner_t'(d));
    assign late_domain[d] = late_r && (late_part_r == PART_BITS'(d));
    assign domain_event[d] = late_domain[d] || decide_own || release_own;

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

    // tokens in use equal admissions minus returns, less the admission in flight
    a_tokens_conserved :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        COUNT_BITS'(i_in_use[d]) + COUNT_BITS'(late_domain[d]) == pending_r[d] + held_r[d]);

    // a domain at its quota is not admitted, the admission in flight included
    a_quota :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !admit || (pending_r[d] + held_r[d] < COUNT_BITS'(quota_r[d])));

    // only the domain's own admissions, decisions and releases move its count
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        quiet_r <= 1'b0;
      end else begin
        quiet_r <= !domain_event[d];
      end
      in_use_before_r <= i_in_use[d];
    end

    a_errors_outside_domain :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !quiet_r || (i_in_use[d] == in_use_before_r));
  end

  // the arbiter issues only an offered request
  m_issue_offered :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_issue || i_valid);
  m_decide_error_admitted :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !decide_error || (pending_error_r != '0));
  m_release_error_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !release_error || (held_error_r != '0));
  m_decide_kind :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !decide || legal_kind);
  // an erroneous request may name any domain, it is never counted in one
  m_domain_range :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !(decide && !i_dec.req.is_error) || (32'(i_dec.req.domain) < DOMAINS));
  m_release_range :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_release_valid && !i_release_error) || (32'(i_release_domain) < DOMAINS));

  always_comb begin
    entries = error_count;
    for (int d = 0; d < DOMAINS; d++) begin
      entries = entries + pending_r[d] + held_r[d];
    end
  end

  // entries in use equal admissions minus returns, less the admission in flight
  a_entries_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      COUNT_BITS'(i_total) + COUNT_BITS'(late_r) == entries);
  a_entries_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_issue || (entries < COUNT_BITS'(MSHRS)));

  // erroneous requests on their own allowance, outside every domain
  a_errors_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      COUNT_BITS'(i_errors) + COUNT_BITS'(late_error) == error_count);
  a_error_allowance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      error_count <= COUNT_BITS'(ERR_ALLOWANCE));
  a_error_admit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !admit_error || (error_count < COUNT_BITS'(ERR_ALLOWANCE)));

endmodule

bind cht_up_admit cht_up_admit_sva u_admit_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_quota         (i_quota),
    .i_in_use        (o_in_use),
    .i_total         (total_r),
    .i_errors        (errors_r),
    .i_valid         (o_valid),
    .i_part          (o_part),
    .i_issue         (i_issue),
    .i_dec           (i_dec),
    .i_release_valid (i_release_valid),
    .i_release_error (i_release_error),
    .i_release_domain(i_release_domain)
);
