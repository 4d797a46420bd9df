module cht_mshr_serve
  import cht_pkg::*;
#(
    localparam int unsigned R_FREE_BITS  = $clog2(RQ_LINES + 1),
    localparam int unsigned B_FREE_BITS  = $clog2(BQ_DEPTH + 1),
    localparam int unsigned DQ_FREE_BITS = $clog2(DQ_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // target rows written by the decision
    input logic         i_write,
    input mshr_idx_t    i_write_entry,
    input target_idx_t  i_write_index,
    input mshr_target_t i_incoming,

    // entry status
    input logic           [MSHRS-1:0] i_serve_request,
    input logic           [MSHRS-1:0] i_due,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the direction is used, the ticket is read by the checks
    input target_ticket_t [MSHRS-1:0] i_next_ticket,
    /* verilator lint_on UNUSEDSIGNAL */
    input target_idx_t    [MSHRS-1:0] i_next_index,
    input logic           [MSHRS-1:0] i_held,
    input logic           [MSHRS-1:0] i_head_error,
    input logic           [MSHRS-1:0] i_fill_error,
    input logic           [MSHRS-1:0] i_last,
    input logic           [MSHRS-1:0] i_loading,
    input logic           [MSHRS-1:0] i_claim,

    // response space and command slots
    input  logic [ R_FREE_BITS-1:0] i_r_free,
    input  logic [ B_FREE_BITS-1:0] i_b_free,
    input  logic                    i_tag_rsv_r,
    input  logic                    i_tag_rsv_b,
    output logic                    o_rsv_r,
    output logic                    o_rsv_b,
    output logic                    o_r_booked,
    output logic                    o_b_booked,
    output logic                    o_r_call,
    output logic                    o_b_call,
    input  logic [DQ_FREE_BITS-1:0] i_dq_free,
    input  logic                    i_tag_issue,
    output logic [             1:0] o_dq_rsv,

    // service of the picked target
    output logic                       o_serve_valid,
    output mshr_idx_t                  o_serve_entry,
    output logic           [MSHRS-1:0] o_serve_grant,
    output target_ticket_t             o_serve_ticket,
    output seq_t                       o_serve_next,
    output logic                       o_serve_end_valid,
    output target_ticket_t             o_load_ticket,

    // command to the data path
    output logic  o_mcmd_valid,
    output mcmd_t o_mcmd
);

  logic                            pick_valid;
  mshr_idx_t                       pick_index;
  logic           [     MSHRS-1:0] next_write;
  logic           [     MSHRS-1:0] call;
  logic           [     MSHRS-1:0] serve_candidate;
  logic           [     MSHRS-1:0] serve_grant;

  // pick register
  logic                            serve_pick_valid;
  mshr_idx_t                       serve_pick;
  target_idx_t                     serve_index_r;
  logic                            serve_write_r;
  logic                            serve_fail_last_r;
  ticket_t                         serve_row_ticket;
  logic                            serve_cancel;
  logic                            serve_valid;
  target_ticket_t                  serve_ticket;
  mcmd_e                           serve_kind;

  // response space
  logic                            r_space;
  logic                            b_space;
  logic                            r_booked;
  logic                            b_booked;
  logic                            r_booked_r;
  logic                            b_booked_r;
  logic           [           1:0] dq_rsv_r;
  logic                            r_call_r;
  logic                            b_call_r;
  logic                            dq_space;
  logic           [DQ_FREE_BITS:0] dq_booked;

  // command register
  logic                            mcmd_valid_r;
  mshr_idx_t                       mcmd_entry_r;
  mcmd_e                           mcmd_kind_r;
  logic                            mcmd_error_r;
  logic                            mcmd_last_r;
  mshr_target_t                    served_row;
  target_ticket_t                  load_row;

  // A target is picked a cycle ahead and served from the pick register. The service reserves
  // response space, commits the ticket and updates the entry, and its command leaves a cycle later
  // with the target's row.
  // Response space is shared as the command slots are, and both sides count the arbiter's
  // reservation register and the pick register. A due target raises a registered call for its
  // direction. While the call is up the tag arbiter leaves the last R or B entry, and the pick may
  // take it. Without a call the arbiter may take the last entry, so the pick then needs two.
  always_comb begin
    for (int e = 0; e < MSHRS; e++) begin
      next_write[e] = i_next_ticket[e].is_write;
      call[e] = i_serve_request[e] && i_due[e];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_call_r <= 1'b0;
      b_call_r <= 1'b0;
    end else begin
      r_call_r <= (call & ~next_write) != '0;
      b_call_r <= (call & next_write) != '0;
    end
  end

  // bookings of the pick register, registered apart so that the arbiter reads them from flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_booked_r <= 1'b0;
      b_booked_r <= 1'b0;
      dq_rsv_r   <= '0;
    end else begin
      r_booked_r <= pick_valid && !next_write[pick_index];
      b_booked_r <= pick_valid && next_write[pick_index];
      dq_rsv_r   <= 2'(pick_valid) + 2'(serve_valid);
    end
  end

  assign r_booked = r_booked_r;
  assign b_booked = b_booked_r;
  assign r_space = (R_FREE_BITS + 1)'(i_r_free) >= (R_FREE_BITS + 1)'(i_tag_rsv_r) +
      (R_FREE_BITS + 1)'(r_booked) + (R_FREE_BITS + 1)'(!r_call_r) + (R_FREE_BITS + 1)'(1);
  assign b_space = (B_FREE_BITS + 1)'(i_b_free) >= (B_FREE_BITS + 1)'(i_tag_rsv_b) +
      (B_FREE_BITS + 1)'(b_booked) + (B_FREE_BITS + 1)'(!b_call_r) + (B_FREE_BITS + 1)'(1);
  assign o_r_booked = r_booked;
  assign o_b_booked = b_booked;
  assign o_r_call = r_call_r;
  assign o_b_call = b_call_r;

  // The tag arbiter issues only while two command slots remain after every reservation in flight,
  // and service may take the last one. The free count shows an arbiter issue, a pick and a
  // command only after the command register, so both sides count these registers.
  assign dq_booked = (DQ_FREE_BITS + 1)'(i_tag_issue) + (DQ_FREE_BITS + 1)'(serve_pick_valid) +
      (DQ_FREE_BITS + 1)'(mcmd_valid_r);
  assign dq_space = (DQ_FREE_BITS + 1)'(i_dq_free) > dq_booked;

  assign o_dq_rsv = dq_rsv_r;

  // the entry in service is left out
  always_comb begin
    for (int e = 0; e < MSHRS; e++) begin
      serve_candidate[e] = i_serve_request[e] && i_due[e] && dq_space && !serve_grant[e] &&
          (next_write[e] ? b_space : r_space);
    end
  end

  cht_mshr_pick #(
      .COUNT(MSHRS)
  ) u_serve_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(serve_candidate),
      .i_advance(pick_valid),
      .o_valid  (pick_valid),
      .o_index  (pick_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      serve_pick_valid <= 1'b0;
      serve_pick <= '0;
    end else begin
      serve_pick_valid <= pick_valid;
      serve_pick <= pick_index;
    end
  end

  // the picked target's row index and direction
  always_ff @(posedge i_clk) begin
    serve_index_r     <= i_next_index[pick_index];
    serve_write_r     <= next_write[pick_index];
    serve_fail_last_r <= i_fill_error[pick_index] && i_last[pick_index];
  end

  // The ticket is read from the rows at the pick rather than held in the pick register, which
  // would take a wide mux of every entry's ticket. A picked entry's row is never written in its
  // pick cycle.
  cht_ram_1r1w #(
      .DEPTH(MSHRS * TARGETS),
      .WIDTH($bits(ticket_t))
  ) u_serve_ticket_ram (
      .i_clk  (i_clk),
      .i_re   (pick_valid),
      .i_raddr({pick_index, i_next_index[pick_index]}),
      .o_rdata(serve_row_ticket),
      .i_we   (i_write),
      .i_waddr({i_write_entry, i_write_index}),
      .i_wdata(i_incoming.ticket)
  );

  assign serve_ticket = {serve_write_r, serve_row_ticket};

  // The last target of a failed fill closes its entry, so its service is dropped when the decide
  // stage may merge behind it. The check is made at the service from the claim register, to keep
  // the line CAM of the compare stage off the pick, and the target is picked again later.
  assign serve_cancel = serve_fail_last_r && i_claim[serve_pick];
  assign serve_valid  = serve_pick_valid && !serve_cancel;

  always_comb begin
    serve_kind = serve_write_r ? MCMD_SERVE_WRITE : MCMD_SERVE_READ;
    if (i_held[serve_pick]) begin
      if (i_head_error[serve_pick]) begin
        serve_kind = MCMD_PUSH_ERR;
      end else if (serve_write_r) begin
        serve_kind = MCMD_PUSH_B;
      end
    end
    for (int e = 0; e < MSHRS; e++) begin
      serve_grant[e] = serve_valid && (serve_pick == mshr_idx_t'(e));
    end
  end

  assign o_rsv_r = serve_valid && !serve_write_r;
  assign o_rsv_b = serve_valid && serve_write_r;

  assign o_serve_valid = serve_valid;
  assign o_serve_entry = serve_pick;
  assign o_serve_grant = serve_grant;
  assign o_serve_ticket = serve_ticket;
  assign o_serve_next = serve_row_ticket.seq + 1'b1;
  assign o_serve_end_valid = serve_valid && !i_held[serve_pick] && i_fill_error[serve_pick] &&
      i_last[serve_pick];

  // every target for the command, while the offer path keeps its own copies of the heads and
  // lines
  cht_ram_1r1w #(
      .DEPTH(MSHRS * TARGETS),
      .WIDTH($bits(mshr_target_t))
  ) u_target_ram (
      .i_clk  (i_clk),
      .i_re   (serve_valid),
      .i_raddr({serve_pick, serve_index_r}),
      .o_rdata(served_row),
      .i_we   (i_write),
      .i_waddr({i_write_entry, i_write_index}),
      .i_wdata(i_incoming)
  );

  // the ticket behind the served target, for the entry to load a cycle later
  cht_ram_1r1w #(
      .DEPTH(MSHRS * TARGETS),
      .WIDTH($bits(target_ticket_t))
  ) u_ticket_ram (
      .i_clk  (i_clk),
      .i_re   (serve_valid),
      .i_raddr({serve_pick, serve_index_r + 1'b1}),
      .o_rdata(load_row),
      .i_we   (i_write),
      .i_waddr({i_write_entry, i_write_index}),
      .i_wdata({i_incoming.is_write, i_incoming.ticket})
  );

  // a row that no entry loads may never have been written
  assign o_load_ticket = (mcmd_valid_r && i_loading[mcmd_entry_r]) ? load_row : '0;

  // command register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mcmd_valid_r <= 1'b0;
      mcmd_entry_r <= '0;
      mcmd_kind_r  <= MCMD_SERVE_READ;
      mcmd_error_r <= 1'b0;
      mcmd_last_r  <= 1'b0;
    end else begin
      mcmd_valid_r <= serve_valid;
      mcmd_entry_r <= serve_pick;
      mcmd_kind_r <= serve_kind;
      mcmd_error_r <= i_held[serve_pick] ? i_head_error[serve_pick] : i_fill_error[serve_pick];
      mcmd_last_r <= i_held[serve_pick] ? !serve_write_r && !i_head_error[serve_pick] :
          i_fill_error[serve_pick] && i_last[serve_pick];
    end
  end

  always_comb begin
    o_mcmd_valid          = mcmd_valid_r;
    o_mcmd                = '0;
    o_mcmd.kind           = mcmd_kind_r;
    o_mcmd.entry          = mcmd_entry_r;
    o_mcmd.error          = mcmd_error_r;
    o_mcmd.last           = mcmd_last_r;
    o_mcmd.req.is_write   = served_row.is_write;
    o_mcmd.req.is_error   = served_row.is_error;
    o_mcmd.req.first_half = served_row.first_half;
    o_mcmd.req.len        = served_row.len;
    o_mcmd.req.full_line  = served_row.full_line;
    o_mcmd.req.id         = served_row.id;
    o_mcmd.req.domain     = served_row.domain;
    o_mcmd.req.wdb_slot   = served_row.wdb_slot;
    o_mcmd.req.order_slot = served_row.ticket.slot;
  end

`ifndef SYNTHESIS
  a_booked_formed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (r_booked == (serve_pick_valid && !serve_write_r)) &&
      (b_booked == (serve_pick_valid && serve_write_r)) &&
      (o_dq_rsv == 2'(serve_pick_valid) + 2'(mcmd_valid_r)));
  a_dq_booked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (DQ_FREE_BITS + 1)'(i_dq_free) >= dq_booked);
  a_serve_registers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    serve_pick_valid |-> (serve_ticket == i_next_ticket[serve_pick]) &&
      (serve_index_r == i_next_index[serve_pick]));
  a_serve_row_unwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_valid && i_write |-> {i_write_entry, i_write_index} !=
      {pick_index, i_next_index[pick_index]});
  // the free counts never go below the reservations on their way
  a_r_free_booked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (R_FREE_BITS + 1)'(i_r_free) >= (R_FREE_BITS + 1)'(i_tag_rsv_r) + (R_FREE_BITS + 1)'(r_booked));
  a_b_free_booked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (B_FREE_BITS + 1)'(i_b_free) >= (B_FREE_BITS + 1)'(i_tag_rsv_b) + (B_FREE_BITS + 1)'(b_booked));
  a_serve_still_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    serve_pick_valid |-> i_serve_request[serve_pick] && i_due[serve_pick] &&
      (serve_fail_last_r || !(i_fill_error[serve_pick] && i_last[serve_pick])) &&
      !(serve_valid && i_claim[serve_pick] && i_fill_error[serve_pick] &&
        i_last[serve_pick]));

  // the served rows against a copy of the targets kept in flops
  mshr_target_t [MSHRS-1:0][TARGETS-1:0] shadow_r;
  mshr_target_t                          serve_expect_r;

  always_ff @(posedge i_clk) begin
    if (i_write) begin
      shadow_r[i_write_entry][i_write_index] <= i_incoming;
    end
    if (serve_valid) begin
      serve_expect_r <= shadow_r[serve_pick][serve_index_r];
    end
  end

  a_mcmd_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mcmd_valid |-> served_row == serve_expect_r);
  a_mcmd_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    serve_valid |=> o_mcmd_valid && (o_mcmd.req.order_slot == $past(
      serve_ticket.ticket.slot
  )) && (o_mcmd.req.is_write == $past(
      serve_ticket.is_write
  )));
`endif

endmodule
