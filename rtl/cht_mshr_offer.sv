module cht_mshr_offer
  import cht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // head rows written by the decision
    input logic         i_head_write,
    input mshr_idx_t    i_head_entry,
    input line_addr_t   i_head_line,
    input mshr_target_t i_head_target,
    input logic         i_head_probe,

    // entry status
    input logic       [MSHRS-1:0] i_ar_request,
    input logic       [MSHRS-1:0] i_fill_request,
    input logic       [MSHRS-1:0] i_replay_request,
    input logic       [MSHRS-1:0] i_claim,
    input logic       [MSHRS-1:0] i_claim_nxt,
    input logic       [MSHRS-1:0] i_is_probe,
    input logic       [MSHRS-1:0] i_next_write,
    input owner_t     [MSHRS-1:0] i_owner,
    input logic       [MSHRS-1:0] i_dirty,
    input logic       [MSHRS-1:0] i_retried,
    /* verilator lint_off UNUSEDSIGNAL */
    // read by the checks only
    input logic       [MSHRS-1:0] i_hazard,
    input line_addr_t [MSHRS-1:0] i_line,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [MSHRS-1:0] i_stale,
    input logic                   i_wb_set_valid,
    input logic                   i_wb_coming,

    // line check of a stale entry's offer against the writeback lines
    output logic       o_check_valid,
    output mshr_idx_t  o_check_entry,
    output line_addr_t o_check_line,
    output logic       o_check_read,
    input  logic       i_check_grant,
    input  logic       i_check_hit,

    // grants to the entries
    output logic [MSHRS-1:0] o_ar_grant,
    output logic [MSHRS-1:0] o_fill_grant,
    output logic [MSHRS-1:0] o_replay_grant,

    // tag pipeline requests
    output logic     o_fill_valid,
    output mshr_op_t o_fill_op,
    input  logic     i_fill_issue,
    output logic     o_replay_valid,
    output mshr_op_t o_replay_op,
    output logic     o_replay_is_probe,
    input  logic     i_replay_issue,

    // downstream read address
    output logic               o_m_arvalid,
    input  logic               i_m_arready,
    output logic [ID_BITS-1:0] o_m_arid,
    output logic [PA_BITS-1:0] o_m_araddr,
    output logic [        7:0] o_m_arlen,
    output logic [        2:0] o_m_arsize,
    output logic [        1:0] o_m_arburst
);

  localparam logic [7:0] AR_LEN = 8'd1;
  localparam logic [2:0] AR_SIZE = 3'd5;

  logic         [MSHRS-1:0] ar_grant;
  logic         [MSHRS-1:0] fill_grant;
  logic         [MSHRS-1:0] replay_grant;
  logic         [MSHRS-1:0] fill_ready;
  logic         [MSHRS-1:0] fill_candidate;
  logic         [MSHRS-1:0] replay_ready;
  logic         [MSHRS-1:0] replay_candidate;

  logic                     ar_pick_valid;
  mshr_idx_t                ar_pick;
  logic                     ar_load;
  logic                     ar_valid_r;
  logic                     ar_hold_r;
  logic                     ar_check;
  logic                     fill_check;
  logic                     fill_drop;
  mshr_idx_t                ar_entry_r;
  line_addr_t               ar_line;
  logic                     fill_pick_valid;
  mshr_idx_t                fill_pick;
  logic                     fill_load;
  logic                     fill_offer_valid_r;
  mshr_idx_t                fill_offer_r;
  logic                     fill_keep;
  logic                     fill_stale_base;
  logic                     fill_pick_stale;
  logic                     fill_offer_stale;
  logic                     fill_pick_clear;
  logic                     fill_offer_clear;
  logic                     fill_valid_r;
  owner_t                   fill_domain_r;
  logic                     fill_dirty_r;
  logic                     fill_retried_r;
  mshr_idx_t                fill_read;
  line_addr_t               fill_line;
  logic                     replay_pick_valid;
  mshr_idx_t                replay_pick;
  logic                     replay_load;
  logic                     offer_valid_r;
  mshr_idx_t                offer_entry_r;
  logic                     offer_probe_r;
  logic                     offer_write_r;
  mshr_idx_t                offer_read;
  mshr_target_t             head_target;
  /* verilator lint_off UNUSEDSIGNAL */
  // the direction in the row is read by the checks only
  mshr_head_t               head_row;
  /* verilator lint_on UNUSEDSIGNAL */

  assign o_ar_grant     = ar_grant;
  assign o_fill_grant   = fill_grant;
  assign o_replay_grant = replay_grant;

  // downstream reads
  cht_mshr_pick #(
      .COUNT(MSHRS)
  ) u_ar_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(i_ar_request),
      .i_advance(ar_load),
      .o_valid  (ar_pick_valid),
      .o_index  (ar_pick)
  );

  assign ar_load = ar_pick_valid && (!ar_valid_r || (i_m_arready && !ar_hold_r));

  always_comb begin
    for (int e = 0; e < MSHRS; e++) begin
      ar_grant[e] = ar_load && (ar_pick == mshr_idx_t'(e));
    end
  end

  // A stale entry's read is held for a cycle while its line is checked, and is dropped when a
  // writeback of the line is found.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      ar_hold_r  <= 1'b0;
      ar_entry_r <= '0;
    end else if (ar_load) begin
      ar_valid_r <= 1'b1;
      ar_hold_r  <= i_stale[ar_pick];
      ar_entry_r <= ar_pick;
    end else if (ar_hold_r) begin
      if (i_check_grant) begin
        ar_valid_r <= !i_check_hit;
        ar_hold_r  <= 1'b0;
      end
    end else if (i_m_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  // the read data holds the address while AR waits
  cht_ram_1r1w #(
      .DEPTH(MSHRS),
      .WIDTH(LINE_ADDR_BITS)
  ) u_ar_line_ram (
      .i_clk  (i_clk),
      .i_re   (ar_load),
      .i_raddr(ar_pick),
      .o_rdata(ar_line),
      .i_we   (i_head_write),
      .i_waddr(i_head_entry),
      .i_wdata(i_head_line)
  );

  assign o_m_arvalid = ar_valid_r && !ar_hold_r;
  assign o_m_arid    = ID_BITS'(ar_entry_r);
  assign o_m_araddr  = {ar_line, {OFFSET_BITS{1'b0}}};
  assign o_m_arlen   = AR_LEN;
  assign o_m_arsize  = AR_SIZE;
  assign o_m_arburst = BURST_INCR;

  // fill requests
  // The offer is a register, so an entry is offered from the cycle after its pick while it still
  // asks in that cycle. It is withheld while the decide stage may merge into the entry, which is
  // applied to the offer rather than to the pick, to keep the line CAM off the pick.
  // The valid and the fields are registers too. The valid is formed from the next stale and claim
  // flags of both the pick and the offered entry, so the grant only selects between the two. The
  // fields are taken at the pick, because an entry keeps them while it asks and is not claimed.
  assign fill_load = !fill_offer_valid_r || i_fill_issue;

  always_comb begin
    fill_ready = i_fill_request & ~i_claim;
    fill_candidate = fill_ready;
    if (fill_offer_valid_r) begin
      fill_candidate[fill_offer_r] = 1'b0;
    end
  end

  cht_mshr_pick #(
      .COUNT(MSHRS)
  ) u_fill_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(fill_candidate),
      .i_advance(fill_load && fill_pick_valid),
      .o_valid  (fill_pick_valid),
      .o_index  (fill_pick)
  );

  assign fill_read = fill_load ? fill_pick : fill_offer_r;
  assign fill_keep = fill_ready[fill_offer_r] && !fill_drop;

  // next stale flag of an entry that asks, with the check's grant last
  assign fill_stale_base = i_wb_set_valid || i_wb_coming;
  assign fill_pick_stale = (i_check_grant && (o_check_entry == fill_pick)) ? i_wb_coming :
      (i_stale[fill_pick] || fill_stale_base);
  assign fill_offer_stale = (i_check_grant && (o_check_entry == fill_offer_r)) ? i_wb_coming :
      (i_stale[fill_offer_r] || fill_stale_base);
  assign fill_pick_clear = !fill_pick_stale && !i_claim_nxt[fill_pick];
  assign fill_offer_clear = !fill_offer_stale && !i_claim_nxt[fill_offer_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_offer_valid_r <= 1'b0;
      fill_offer_r       <= '0;
      fill_valid_r       <= 1'b0;
      fill_domain_r      <= '0;
      fill_dirty_r       <= 1'b0;
      fill_retried_r     <= 1'b0;
    end else if (fill_load) begin
      fill_offer_valid_r <= fill_pick_valid;
      fill_offer_r       <= fill_pick;
      fill_valid_r       <= fill_pick_valid && fill_pick_clear;
      fill_domain_r      <= i_owner[fill_pick];
      fill_dirty_r       <= i_dirty[fill_pick];
      fill_retried_r     <= i_retried[fill_pick];
    end else begin
      fill_offer_valid_r <= fill_keep;
      fill_valid_r       <= fill_keep && fill_offer_clear;
    end
  end

  cht_ram_1r1w #(
      .DEPTH(MSHRS),
      .WIDTH(LINE_ADDR_BITS)
  ) u_fill_line_ram (
      .i_clk  (i_clk),
      .i_re   (1'b1),
      .i_raddr(fill_read),
      .o_rdata(fill_line),
      .i_we   (i_head_write),
      .i_waddr(i_head_entry),
      .i_wdata(i_head_line)
  );

  // line check, the read first
  assign ar_check = ar_valid_r && ar_hold_r;
  assign fill_check = fill_offer_valid_r && i_stale[fill_offer_r];
  assign fill_drop = i_check_grant && !ar_check && i_check_hit;
  assign o_check_valid = ar_check || fill_check;
  assign o_check_entry = ar_check ? ar_entry_r : fill_offer_r;
  assign o_check_line = ar_check ? ar_line : fill_line;
  assign o_check_read = ar_check;

  always_comb begin
    o_fill_valid = fill_valid_r;
    o_fill_op = '0;
    o_fill_op.entry = fill_offer_r;
    o_fill_op.req.line = fill_line;
    o_fill_op.req.domain = fill_domain_r;
    o_fill_op.fill_dirty = fill_dirty_r;
    o_fill_op.retried = fill_retried_r;
    for (int e = 0; e < MSHRS; e++) begin
      fill_grant[e] = i_fill_issue && (fill_offer_r == mshr_idx_t'(e));
    end
  end

  // replay and probe requests
  // The offer is a register, so an entry is offered from the cycle after its pick and stays
  // offered while it asks. A probe offer can outlast the walk by a cycle, and the entry keeps a
  // probe issued in that cycle. An entry stays a probe or a waiter while it asks, so its kind and
  // direction are taken into flops at the pick, which keeps the arbiter's inputs off the muxes.
  assign replay_load = !offer_valid_r || i_replay_issue;

  always_comb begin
    replay_ready = i_replay_request;
    replay_candidate = replay_ready;
    if (offer_valid_r) begin
      replay_candidate[offer_entry_r] = 1'b0;
    end
  end

  cht_mshr_pick #(
      .COUNT(MSHRS)
  ) u_replay_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(replay_candidate),
      .i_advance(replay_load && replay_pick_valid),
      .o_valid  (replay_pick_valid),
      .o_index  (replay_pick)
  );

  assign offer_read = replay_load ? replay_pick : offer_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r <= 1'b0;
      offer_entry_r <= '0;
      offer_probe_r <= 1'b0;
      offer_write_r <= 1'b0;
    end else if (replay_load) begin
      offer_valid_r <= replay_pick_valid;
      offer_entry_r <= replay_pick;
      offer_probe_r <= i_is_probe[replay_pick];
      offer_write_r <= i_next_write[replay_pick] && !i_is_probe[replay_pick];
    end else begin
      offer_valid_r <= replay_ready[offer_entry_r];
    end
  end

  // a probe's row holds its domain alone, as the op is offered
  always_comb begin
    head_target = i_head_target;
    if (i_head_probe) begin
      head_target = '0;
      head_target.domain = i_head_target.domain;
    end
  end

  cht_ram_1r1w #(
      .DEPTH(MSHRS),
      .WIDTH($bits(mshr_head_t))
  ) u_head_ram (
      .i_clk  (i_clk),
      .i_re   (1'b1),
      .i_raddr(offer_read),
      .o_rdata(head_row),
      .i_we   (i_head_write),
      .i_waddr(i_head_entry),
      .i_wdata({i_head_line, head_target})
  );

  always_comb begin
    o_replay_valid             = offer_valid_r;
    o_replay_is_probe          = offer_probe_r;
    o_replay_op                = '0;
    o_replay_op.entry          = offer_entry_r;
    o_replay_op.req.line       = head_row.line;
    o_replay_op.req.is_write   = offer_write_r;
    o_replay_op.req.is_error   = head_row.target.is_error;
    o_replay_op.req.first_half = head_row.target.first_half;
    o_replay_op.req.len        = head_row.target.len;
    o_replay_op.req.full_line  = head_row.target.full_line;
    o_replay_op.req.id         = head_row.target.id;
    o_replay_op.req.domain     = head_row.target.domain;
    o_replay_op.req.wdb_slot   = head_row.target.wdb_slot;
    o_replay_op.req.order_slot = head_row.target.ticket.slot;
    o_replay_op.ticket         = head_row.target.ticket;
    for (int e = 0; e < MSHRS; e++) begin
      replay_grant[e] = i_replay_issue && (offer_entry_r == mshr_idx_t'(e));
    end
  end

`ifndef SYNTHESIS
  a_ar_no_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_load |-> !i_hazard[ar_pick]);
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_arvalid && !i_m_arready |=> o_m_arvalid && $stable(
      o_m_arid
  ) && $stable(
      o_m_araddr
  ));
  a_fill_issue_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fill_issue |-> o_fill_valid);
  a_replay_issue_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_replay_issue |-> o_replay_valid);
  a_fill_no_hazard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_issue |-> !i_hazard[fill_offer_r]);
  a_fill_offer_asks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_valid |-> i_fill_request[fill_offer_r] && !i_claim[fill_offer_r]);
  a_replay_offer_asks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_replay_valid |-> i_replay_request[offer_entry_r] || i_is_probe[offer_entry_r]);

  // the read rows against a copy of the heads kept in flops
  mshr_target_t [MSHRS-1:0] shadow_r;
  line_addr_t               ar_expect_r;
  logic         [MSHRS-1:0] head_written_r;

  always_ff @(posedge i_clk) begin
    if (i_head_write) begin
      shadow_r[i_head_entry] <= i_head_target;
    end
    if (ar_load) begin
      ar_expect_r <= i_line[ar_pick];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_written_r <= '0;
    end else begin
      head_written_r <= '0;
      if (i_head_write) begin
        head_written_r[i_head_entry] <= 1'b1;
      end
    end
  end

  // the offers as the entries show them
  mshr_op_t replay_expect;

  always_comb begin
    replay_expect = '0;
    replay_expect.entry = offer_entry_r;
    replay_expect.req.line = i_line[offer_entry_r];
    if (i_is_probe[offer_entry_r]) begin
      replay_expect.req.domain = i_owner[offer_entry_r];
    end else begin
      replay_expect.req.is_write   = shadow_r[offer_entry_r].is_write;
      replay_expect.req.is_error   = shadow_r[offer_entry_r].is_error;
      replay_expect.req.first_half = shadow_r[offer_entry_r].first_half;
      replay_expect.req.len        = shadow_r[offer_entry_r].len;
      replay_expect.req.full_line  = shadow_r[offer_entry_r].full_line;
      replay_expect.req.id         = shadow_r[offer_entry_r].id;
      replay_expect.req.domain     = shadow_r[offer_entry_r].domain;
      replay_expect.req.wdb_slot   = shadow_r[offer_entry_r].wdb_slot;
      replay_expect.req.order_slot = shadow_r[offer_entry_r].ticket.slot;
      replay_expect.ticket         = shadow_r[offer_entry_r].ticket;
    end
  end

  a_replay_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_replay_valid |-> (o_replay_op == replay_expect) && !head_written_r[offer_entry_r] &&
      (head_row.target.is_write == o_replay_op.req.is_write));
  a_replay_probe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_replay_valid |-> o_replay_is_probe == i_is_probe[offer_entry_r]);
  a_fill_valid_formed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_valid == (fill_offer_valid_r && !i_stale[fill_offer_r] && !i_claim[fill_offer_r]));
  a_fill_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_valid |-> (fill_domain_r == i_owner[fill_offer_r]) &&
      (fill_dirty_r == i_dirty[fill_offer_r]) && (fill_retried_r == i_retried[fill_offer_r]));
  a_next_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> i_claim == $past(i_claim_nxt));
  a_next_stale_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_pick_valid |=> i_stale[$past(
      fill_pick
  )] == $past(
      fill_pick_stale
  ));
  a_next_stale_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_offer_valid_r && fill_ready[fill_offer_r] |=> i_stale[$past(
      fill_offer_r
  )] == $past(
      fill_offer_stale
  ));
  a_fill_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_valid |-> fill_line == i_line[fill_offer_r]);
  a_ar_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_arvalid |-> ar_line == ar_expect_r);
  a_replay_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_replay_issue |-> offer_valid_r);
`endif

endmodule
