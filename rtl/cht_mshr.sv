module cht_mshr
  import cht_pkg::*;
#(
    localparam int unsigned DEC_KINDS = 2 ** $bits(dec_e)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_walking,

    // compare and decide stages
    input  logic       i_compare_valid,
    input  op_t        i_compare_op,
    input  logic       i_decide_valid,
    input  op_t        i_decide_op,
    output mshr_view_t o_view,
    input  dec_t       i_decide_pre,
    input  dec_class_t i_decide_class,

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
    output logic [        1:0] o_m_arburst,

    // data path events
    input logic      i_fill_done_valid,
    input mshr_idx_t i_fill_done_entry,
    input logic      i_fill_done_err,
    input logic      i_fb_release_valid,
    input mshr_idx_t i_fb_release_entry,

    // writeback hazards
    input logic                        i_wb_set_valid,
    input wb_idx_t                     i_wb_set_idx,
    input line_addr_t                  i_wb_set_line,
    input logic                        i_wb_clr_valid,
    input wb_idx_t                     i_wb_clr_idx,
    input logic       [WB_ENTRIES-1:0] i_wb_line_valid,
    input line_addr_t [WB_ENTRIES-1:0] i_wb_line,

    // target service
    input  logic  [$clog2(RQ_LINES+1)-1:0] i_r_free,
    input  logic  [$clog2(BQ_DEPTH+1)-1:0] i_b_free,
    input  logic                           i_tag_rsv_r,
    input  logic                           i_tag_rsv_b,
    output logic                           o_rsv_r,
    output logic                           o_rsv_b,
    output logic                           o_r_booked,
    output logic                           o_b_booked,
    output logic                           o_r_call,
    output logic                           o_b_call,
    input  logic  [$clog2(DQ_DEPTH+1)-1:0] i_dq_free,
    input  logic                           i_tag_issue,
    output logic  [                   1:0] o_dq_rsv,
    output logic                           o_mcmd_valid,
    output mcmd_t                          o_mcmd,

    // token return
    output logic   o_release_valid,
    output logic   o_release_error,
    output owner_t o_release_domain
);

  // Payloads are qualified by their valid bits, because the registers behind them are not reset.
  // The decision and the writeback lines are used as they are, since every use is gated by a valid.
  /* verilator lint_off UNUSEDSIGNAL */
  // only the line, order slot, ticket and entry of the ops are looked up
  op_t                             compare_op;
  op_t                             decide_op;
  /* verilator lint_on UNUSEDSIGNAL */
  dec_t                            decision;
  logic           [ DEC_KINDS-1:0] dec_kind;
  logic                            dec_replay;
  logic                            dec_full_write;
  logic           [     MSHRS-1:0] fill_done;
  logic                            fill_done_err;
  logic           [     MSHRS-1:0] fb_release;
  wb_idx_t                         wb_set_idx;
  logic           [WB_ENTRIES-1:0] wb_clr;

  // entry status
  logic           [     MSHRS-1:0] free;
  logic           [     MSHRS-1:0] live;
  logic           [     MSHRS-1:0] line_hit;
  logic           [     MSHRS-1:0] accepts;
  target_idx_t    [     MSHRS-1:0] next_target;
  logic           [     MSHRS-1:0] wait_hit;
  logic           [     MSHRS-1:0] waiting;
  logic           [     MSHRS-1:0] tail;
  logic           [     MSHRS-1:0] hazard;
  line_addr_t     [     MSHRS-1:0] line;
  owner_t         [     MSHRS-1:0] owner;
  logic           [     MSHRS-1:0] dirty;
  owner_t         [     MSHRS-1:0] token_domain;
  logic           [     MSHRS-1:0] ar_request;
  logic           [     MSHRS-1:0] fill_request;
  logic           [     MSHRS-1:0] replay_request;
  logic           [     MSHRS-1:0] is_probe;
  logic           [     MSHRS-1:0] head_error;
  logic           [     MSHRS-1:0] next_write;
  logic           [     MSHRS-1:0] serve_request;
  logic           [     MSHRS-1:0] due;
  logic           [     MSHRS-1:0] held;
  logic           [     MSHRS-1:0] fill_error;
  logic           [     MSHRS-1:0] last;
  target_idx_t    [     MSHRS-1:0] next_index;
  target_ticket_t [     MSHRS-1:0] next_ticket;
  logic           [     MSHRS-1:0] retried;
  logic           [     MSHRS-1:0] loading;
  logic           [     MSHRS-1:0] release_request;
  logic           [     MSHRS-1:0] fb_busy;

  // grants and events
  logic           [     MSHRS-1:0] ar_grant;
  logic           [     MSHRS-1:0] fill_grant;
  logic           [     MSHRS-1:0] replay_grant;
  logic           [     MSHRS-1:0] serve_grant;
  logic           [     MSHRS-1:0] release_grant;
  logic                            dec_line_end;
  logic                            dec_wait_end;
  logic                            serve_end_valid;
  logic           [     MSHRS-1:0] claim;
  logic           [     MSHRS-1:0] wait_match;

  logic           [WB_ENTRIES-1:0] wb_match;
  logic                            alloc_decision;
  logic                            check_valid;
  mshr_idx_t                       check_entry;
  line_addr_t                      check_line;
  logic                            check_read;
  logic                            check_hit;
  logic                            read_dropped;
  logic                            read_drop_r;
  mshr_idx_t                       read_drop_entry_r;
  logic           [     MSHRS-1:0] read_drop;
  logic                            check_grant;
  line_addr_t                      match_line;
  logic           [     MSHRS-1:0] stale;
  logic           [     MSHRS-1:0] check;
  logic           [     MSHRS-1:0] dec_on_entry;
  logic           [     MSHRS-1:0] dec_on_source;
  logic           [     MSHRS-1:0] dec_on_pred;


  // order slot of the compare stage, looked up for the decide stage
  logic                            compare_write;
  order_slot_t                     compare_slot;
  seq_t                            compare_issue;
  seq_t                            compare_done;
  logic                            take_match;
  logic                            commit_match;
  logic                            compare_replay;
  seq_t                            compare_seq;
  seq_t                            compare_seq_next;
  seq_t                            compare_seq_skip;
  logic                            seq_step;
  logic                            due_nxt;
  order_slot_t                     view_slot_r;
  logic                            view_write_r;
  seq_t                            view_seq_r;
  seq_t                            view_succ_r;
  seq_t                            view_done_base_r;
  logic                            view_commit_r;
  logic                            view_due_r;
  logic                            claim_nxt;
  logic                            wb_coming;
  logic           [     MSHRS-1:0] claim_r;
  logic           [     MSHRS-1:0] claim_set;
  logic                            head_probe;

  // line CAM of the compare stage, registered for the decide stage
  mshr_idx_t                       free_first;
  mshr_idx_t                       free_second;
  mshr_idx_t                       cam_line_entry;
  mshr_idx_t                       cam_wait_tail;
  logic                            same_line;
  logic                            cam_line_hit_r;
  mshr_idx_t                       cam_line_entry_r;
  logic                            cam_wait_hit_r;
  mshr_idx_t                       cam_wait_tail_r;
  mshr_idx_t                       cam_free_first_r;
  mshr_idx_t                       cam_free_second_r;
  logic                            same_line_r;

  // decision of the op one ahead
  logic                            ahead_valid_r;
  op_e                             ahead_op_r;
  dec_e                            ahead_kind_r;
  mshr_idx_t                       ahead_entry_r;
  logic                            ahead_alloc;
  logic                            ahead_wait;
  logic                            ahead_taken;

  // token release
  logic                            release_pick_valid;
  mshr_idx_t                       release_pick;
  logic                            fill_release;
  mshr_idx_t                       release_entry;
  logic                            release_fill_r;
  logic                            release_valid_r;
  mshr_idx_t                       release_entry_r;
  logic                            release_error_r;
  owner_t                          release_domain_r;

  // target rows
  logic                            target_write;
  logic                            head_write;
  target_idx_t                     write_index;
  mshr_target_t                    incoming;
  logic           [     MSHRS-1:0] entry_write;

  // due tracking
  logic                            incoming_due;
  logic                            load_due;
  logic           [           1:0] due_valid;
  target_ticket_t [           1:0] due_ticket;
  target_ticket_t                  load_ticket;
  seq_t                            load_done;

  // commits, takes and service
  logic                            pipe_commit;
  logic                            take_ticket;
  logic                            serve_valid;
  mshr_idx_t                       serve_pick;
  target_ticket_t                  serve_ticket;
  seq_t                            serve_succ;

  // qualified payloads
  always_comb begin
    compare_op    = i_compare_valid ? i_compare_op : '0;
    decide_op     = i_decide_valid ? i_decide_op : '0;
    decision      = dec_final(i_decide_valid, i_decide_pre, i_decide_class, o_view);
    fill_done_err = i_fill_done_valid && i_fill_done_err;
    wb_set_idx    = i_wb_set_valid ? i_wb_set_idx : '0;
  end

  // decision kind and entries, decoded once for the file
  always_comb begin
    for (int k = 0; k < DEC_KINDS; k++) begin
      dec_kind[k] = decision.valid && (decision.kind == dec_e'(k));
    end
    dec_replay     = decision.op == OP_REPLAY;
    dec_full_write = decision.req.is_write && decision.req.full_line;
    for (int e = 0; e < MSHRS; e++) begin
      dec_on_entry[e]  = decision.valid && (decision.entry == mshr_idx_t'(e));
      dec_on_source[e] = decision.valid && (decision.src_entry == mshr_idx_t'(e));
      dec_on_pred[e]   = decision.wait_pred == mshr_idx_t'(e);
      fill_done[e]     = i_fill_done_valid && (i_fill_done_entry == mshr_idx_t'(e));
      fb_release[e]    = i_fb_release_valid && (i_fb_release_entry == mshr_idx_t'(e));
    end
    for (int k = 0; k < WB_ENTRIES; k++) begin
      wb_clr[k] = i_wb_clr_valid && (i_wb_clr_idx == wb_idx_t'(k));
    end
  end

  // entries
  for (genvar e = 0; e < MSHRS; e++) begin : g_entry
    cht_mshr_entry #(
        .INDEX(e)
    ) u_entry (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_walking        (i_walking),
        .i_compare_line   (i_compare_op.req.line),
        .i_dec_nxt        (decision),
        .i_dec_kind       (dec_kind),
        .i_dec_replay     (dec_replay),
        .i_dec_full_write (dec_full_write),
        .i_wb_match       (wb_match),
        .i_dec_on_entry   (dec_on_entry[e]),
        .i_dec_on_source  (dec_on_source[e]),
        .i_dec_on_pred    (dec_on_pred[e]),
        .i_wb_set_valid   (i_wb_set_valid),
        .i_wb_coming      (wb_coming),
        .i_wb_clr         (wb_clr),
        .i_check          (check[e]),
        .i_read_drop      (read_drop[e]),
        .i_fill_done      (fill_done[e]),
        .i_fill_done_err  (fill_done_err),
        .i_fb_release     (fb_release[e]),
        .i_ar_grant       (ar_grant[e]),
        .i_fill_grant     (fill_grant[e]),
        .i_replay_grant   (replay_grant[e]),
        .i_serve          (serve_grant[e]),
        .i_release_grant  (release_grant[e]),
        .i_dec_line_end   (dec_line_end),
        .i_dec_wait_end   (dec_wait_end),
        .i_serve_end_valid(serve_end_valid),
        .i_serve_end_entry(serve_pick),
        .i_write          (entry_write[e]),
        .i_write_index    (write_index),
        .i_incoming       (incoming),
        .i_incoming_due   (incoming_due),
        .i_load_ticket    (load_ticket),
        .i_load_due       (load_due),
        .i_due_valid      (due_valid),
        .i_due_ticket     (due_ticket),
        .o_free           (free[e]),
        .o_live           (live[e]),
        .o_line_hit       (line_hit[e]),
        .o_accepts        (accepts[e]),
        .o_next_target    (next_target[e]),
        .o_wait_hit       (wait_hit[e]),
        .o_waiting        (waiting[e]),
        .o_tail           (tail[e]),
        .o_hazard         (hazard[e]),
        .o_stale          (stale[e]),
        .o_line           (line[e]),
        .o_owner          (owner[e]),
        .o_dirty          (dirty[e]),
        .o_token_domain   (token_domain[e]),
        .o_ar_request     (ar_request[e]),
        .o_fill_request   (fill_request[e]),
        .o_replay_request (replay_request[e]),
        .o_is_probe       (is_probe[e]),
        .o_head_error     (head_error[e]),
        .o_serve_request  (serve_request[e]),
        .o_due            (due[e]),
        .o_held           (held[e]),
        .o_fill_error     (fill_error[e]),
        .o_last           (last[e]),
        .o_next_index     (next_index[e]),
        .o_next_ticket    (next_ticket[e]),
        .o_loading        (loading[e]),
        .o_release_request(release_request[e]),
        .o_retried        (retried[e]),
        .o_fb_busy        (fb_busy[e])
    );
  end

  // order tickets
  assign take_ticket = decision.valid && (decision.op == OP_NEW) && decision.first;
  assign pipe_commit = decision.valid && ((decision.kind == DEC_HIT) || (decision.kind == DEC_ERR));

  cht_order_tickets u_order (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_take_valid       (take_ticket),
      .i_take_write       (decision.req.is_write),
      .i_take_slot        (decision.ticket.slot),
      .i_take_seq         (decision.ticket.seq),
      .i_take_next        (view_succ_r),
      .i_pipe_commit_valid(pipe_commit),
      .i_pipe_commit_write(decision.req.is_write),
      .i_pipe_commit_slot (view_slot_r),
      .i_pipe_commit_seq  (decision.ticket.seq),
      .i_pipe_commit_next (view_succ_r),
      .i_mshr_commit_valid(serve_valid),
      .i_mshr_commit_write(serve_ticket.is_write),
      .i_mshr_commit_slot (serve_ticket.ticket.slot),
      .i_mshr_commit_seq  (serve_ticket.ticket.seq),
      .i_mshr_commit_next (serve_succ),
      .i_compare_write    (compare_write),
      .i_compare_slot     (compare_slot),
      .o_compare_issue    (compare_issue),
      .o_compare_done     (compare_done),
      .i_load_write       (load_ticket.is_write),
      .i_load_slot        (load_ticket.ticket.slot),
      .o_load_done        (load_done)
  );

  // target rows, one write a decision
  assign target_write = decision.valid &&
      ((decision.kind == DEC_HIT_HOLD) || (decision.kind == DEC_ERR_HOLD) ||
       (decision.kind == DEC_MISS_ALLOC) || (decision.kind == DEC_MISS_MERGE) ||
       ((decision.kind == DEC_WAIT) && (decision.op != OP_REPLAY)));
  assign write_index = (decision.kind == DEC_MISS_MERGE) ? decision.target : '0;
  assign head_write = target_write && (write_index == '0);

  always_comb begin
    incoming.is_write   = decision.req.is_write;
    incoming.is_error   = decision.req.is_error || (decision.kind == DEC_ERR_HOLD);
    incoming.first_half = decision.req.first_half;
    incoming.len        = decision.req.len;
    incoming.full_line  = decision.req.full_line;
    incoming.id         = decision.req.id;
    incoming.domain     = decision.req.domain;
    incoming.wdb_slot   = decision.req.wdb_slot;
    incoming.ticket     = decision.ticket;
    for (int e = 0; e < MSHRS; e++) begin
      entry_write[e] = target_write && dec_on_entry[e];
    end
  end

  // due tracking
  // A commit makes the ticket one above it due. A target that becomes the next one of its entry
  // looks up its slot once: the decision's target through the decide stage's lookup, the target
  // behind a served one when its ticket arrives from the rows. The pipeline's commit broadcasts
  // the successor of its ticket from the view registers, and the service's adds one to the
  // ticket read at its pick.
  always_comb begin
    due_valid[0] = pipe_commit;
    due_ticket[0].is_write = decision.req.is_write;
    due_ticket[0].ticket.slot = view_slot_r;
    due_ticket[0].ticket.seq = view_succ_r;
    due_valid[1] = serve_valid;
    due_ticket[1].is_write = serve_ticket.is_write;
    due_ticket[1].ticket.slot = serve_ticket.ticket.slot;
    due_ticket[1].ticket.seq = serve_succ;
    incoming_due = view_due_r || (due_valid[1] && (due_ticket[1] == {view_write_r, view_slot_r,
                                                                      view_seq_r}));
    load_due = (load_ticket.ticket.seq == load_done) ||
        (due_valid[0] && (due_ticket[0] == load_ticket)) ||
        (due_valid[1] && (due_ticket[1] == load_ticket));
  end

  // line CAM at the compare stage
  // The CAM reads the line and entry of the compare stage's op unqualified and qualifies what it
  // registers, to keep the valid's fanout off the compare.
  always_comb begin
    for (int e = 0; e < MSHRS; e++) begin
      wait_match[e] = wait_hit[e] &&
          !((i_compare_op.op == OP_REPLAY) && (i_compare_op.entry == mshr_idx_t'(e)));
    end
  end

  // lowest two free entries, the decision one ahead can take the first
  always_comb begin
    free_first  = '0;
    free_second = '0;
    for (int e = MSHRS - 1; e >= 0; e--) begin
      if (free[e]) begin
        free_second = free_first;
        free_first  = mshr_idx_t'(e);
      end
    end
  end

  always_comb begin
    cam_line_entry = '0;
    cam_wait_tail  = '0;
    for (int e = 0; e < MSHRS; e++) begin
      if (line_hit[e]) begin
        cam_line_entry = cam_line_entry | mshr_idx_t'(e);
      end
      if (wait_match[e] && tail[e]) begin
        cam_wait_tail = cam_wait_tail | mshr_idx_t'(e);
      end
    end
  end

  assign same_line = i_compare_valid && i_decide_valid &&
      (i_compare_op.req.line == i_decide_op.req.line);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cam_line_hit_r    <= 1'b0;
      cam_line_entry_r  <= '0;
      cam_wait_tail_r   <= '0;
      cam_wait_hit_r    <= 1'b0;
      cam_free_first_r  <= '0;
      cam_free_second_r <= '0;
      same_line_r       <= 1'b0;
      claim_r           <= '0;
      ahead_valid_r     <= 1'b0;
      ahead_op_r        <= OP_NONE;
      ahead_kind_r      <= DEC_NONE;
      ahead_entry_r     <= '0;
    end else begin
      cam_line_hit_r    <= i_compare_valid && (line_hit != '0);
      cam_line_entry_r  <= cam_line_entry & {MSHR_BITS{i_compare_valid}};
      cam_wait_tail_r   <= cam_wait_tail & {MSHR_BITS{i_compare_valid}};
      cam_wait_hit_r    <= i_compare_valid && (wait_match != '0);
      cam_free_first_r  <= free_first;
      cam_free_second_r <= free_second;
      same_line_r       <= same_line;
      claim_r           <= claim_set;
      ahead_valid_r     <= decision.valid;
      ahead_op_r        <= decision.op;
      ahead_kind_r      <= decision.kind;
      ahead_entry_r     <= decision.entry;
    end
  end

  // view at the decide stage
  // The CAM ran a cycle ago, before the decision one ahead updated the entries. That decision
  // is forwarded by line, and the entries the CAM found are checked again by index.
  assign ahead_alloc = ahead_valid_r && same_line_r && (ahead_kind_r == DEC_MISS_ALLOC);
  assign ahead_wait = ahead_valid_r && same_line_r && (ahead_op_r == OP_NEW) &&
      (ahead_kind_r == DEC_WAIT);
  assign ahead_taken = ahead_valid_r && (ahead_op_r == OP_NEW) &&
      ((ahead_kind_r == DEC_MISS_ALLOC) || (ahead_kind_r == DEC_WAIT) ||
       (ahead_kind_r == DEC_HIT_HOLD) || (ahead_kind_r == DEC_ERR_HOLD));

  // order slot of the op that decides next cycle
  // The lookup is made at the compare stage and brought up to date with the ticket taken and the
  // commits made at this edge, so the decide stage reads registers only.
  assign compare_write = compare_op.req.is_write;
  assign compare_slot = (compare_op.op == OP_REPLAY) ? compare_op.ticket.slot :
      compare_op.req.order_slot;
  assign take_match = take_ticket && (decision.req.is_write == compare_write) &&
      (decision.ticket.slot == compare_slot);
  assign commit_match = (pipe_commit && (decision.req.is_write == compare_write) &&
                         (decision.ticket.slot == compare_slot)) ||
      (serve_valid && (serve_ticket.is_write == compare_write) &&
       (serve_ticket.ticket.slot == compare_slot));
  // the due compare is made for each way the two counts can move, to keep the adders off the
  // paths of the late matches
  assign compare_replay = compare_op.op == OP_REPLAY;
  assign compare_seq = compare_replay ? compare_op.ticket.seq : compare_issue;
  assign seq_step = take_match && !compare_replay;
  assign compare_seq_next = compare_seq + 1'b1;
  assign compare_seq_skip = compare_seq + seq_t'(2);

  always_comb begin
    if (seq_step == commit_match) begin
      due_nxt = compare_seq == compare_done;
    end else if (seq_step) begin
      due_nxt = compare_seq + 1'b1 == compare_done;
    end else begin
      due_nxt = compare_seq == compare_done + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      view_slot_r      <= '0;
      view_write_r     <= 1'b0;
      view_seq_r       <= '0;
      view_succ_r      <= '0;
      view_done_base_r <= '0;
      view_commit_r    <= 1'b0;
      view_due_r       <= 1'b0;
    end else begin
      view_slot_r      <= compare_slot;
      view_write_r     <= compare_write;
      view_seq_r       <= seq_step ? compare_seq_next : compare_seq;
      view_succ_r      <= seq_step ? compare_seq_skip : compare_seq_next;
      view_done_base_r <= compare_done;
      view_commit_r    <= commit_match;
      view_due_r       <= due_nxt;
    end
  end

  always_comb begin
    o_view = '0;
    o_view.line_hit = ahead_alloc || (cam_line_hit_r && live[cam_line_entry_r]);
    o_view.line_entry = ahead_alloc ? ahead_entry_r : cam_line_entry_r;
    o_view.line_accepts = o_view.line_hit && accepts[o_view.line_entry];
    o_view.line_next_target = next_target[o_view.line_entry];
    o_view.wait_hit = ahead_wait || (cam_wait_hit_r && waiting[cam_wait_tail_r]);
    o_view.wait_tail = ahead_wait ? ahead_entry_r : cam_wait_tail_r;
    o_view.next_ticket.slot = view_slot_r;
    o_view.next_ticket.seq = view_seq_r;
    o_view.due = view_due_r;
    o_view.free_entry  = (ahead_taken && (ahead_entry_r == cam_free_first_r)) ?
        cam_free_second_r : cam_free_first_r;
  end

  // an entry the decide stage may merge into neither fills nor closes this cycle
  assign claim_nxt = i_compare_valid && ((compare_op.op == OP_NEW) || (compare_op.op == OP_REPLAY));
  assign claim_set = line_hit & {MSHRS{claim_nxt}};
  assign claim = claim_r;

  // writeback lines against the line of an entry allocated at this edge, else against the line
  // of a stale entry's offer, which then waits a cycle for a decision that does not allocate
  assign alloc_decision = decision.valid && (decision.kind == DEC_MISS_ALLOC);
  assign check_grant = check_valid && !alloc_decision;
  assign match_line = check_grant ? check_line : i_decide_op.req.line;

  always_comb begin
    for (int k = 0; k < WB_ENTRIES; k++) begin
      wb_match[k] = (i_wb_line_valid[k] && (i_wb_line[k] == match_line)) ||
          (i_wb_set_valid && (wb_set_idx == wb_idx_t'(k)) && (i_wb_set_line == match_line));
    end
    for (int e = 0; e < MSHRS; e++) begin
      check[e] = check_grant && (check_entry == mshr_idx_t'(e));
    end
  end

  assign check_hit = wb_match != '0;
  assign read_dropped = check_grant && check_read && check_hit;

  // the entry of a dropped read asks again a cycle later, to keep the compare off its flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_drop_r       <= 1'b0;
      read_drop_entry_r <= '0;
    end else begin
      read_drop_r       <= read_dropped;
      read_drop_entry_r <= check_entry;
    end
  end

  always_comb begin
    for (int e = 0; e < MSHRS; e++) begin
      read_drop[e] = read_drop_r && (read_drop_entry_r == mshr_idx_t'(e));
    end
  end

  // wake events
  assign dec_line_end = decision.valid &&
      ((decision.kind == DEC_FILL) || (decision.kind == DEC_FILL_BYPASS));
  assign dec_wait_end = decision.valid && (decision.op == OP_REPLAY) &&
      (decision.kind != DEC_WAIT) && (decision.kind != DEC_NONE);

  // A writeback entry is allocated at the edge after a decision that writes a line back. Only
  // FILL and WALK ops write lines back, and their kinds come from the early decision alone, so the
  // flag is taken from there.
  assign wb_coming = i_decide_valid &&
      ((((i_decide_pre.kind == DEC_FILL) || (i_decide_pre.kind == DEC_WALK)) &&
        i_decide_pre.victim_valid && i_decide_pre.victim_dirty) ||
       ((i_decide_pre.kind == DEC_FILL_BYPASS) &&
        (i_decide_pre.victim_dirty || i_decide_pre.line_dirty))) &&
      ((i_decide_pre.op == OP_FILL) || (i_decide_pre.op == OP_WALK));

  // an entry allocated during a walk is a probe until the walk ends
  assign head_probe = dec_kind[DEC_MISS_ALLOC] && i_walking;

  // a waiting entry is never served, so its next ticket is its head target's
  always_comb begin
    for (int e = 0; e < MSHRS; e++) begin
      next_write[e] = next_ticket[e].is_write;
    end
  end

  // downstream reads, fill and replay offers
  cht_mshr_offer u_offer (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_head_write     (head_write),
      .i_head_entry     (decision.entry),
      .i_head_line      (decision.req.line),
      .i_head_target    (incoming),
      .i_head_probe     (head_probe),
      .i_ar_request     (ar_request),
      .i_fill_request   (fill_request),
      .i_replay_request (replay_request),
      .i_claim          (claim),
      .i_claim_nxt      (claim_set),
      .i_is_probe       (is_probe),
      .i_next_write     (next_write),
      .i_owner          (owner),
      .i_dirty          (dirty),
      .i_retried        (retried),
      .i_hazard         (hazard),
      .i_stale          (stale),
      .i_wb_set_valid   (i_wb_set_valid),
      .i_wb_coming      (wb_coming),
      .o_check_valid    (check_valid),
      .o_check_entry    (check_entry),
      .o_check_line     (check_line),
      .o_check_read     (check_read),
      .i_check_grant    (check_grant),
      .i_check_hit      (check_hit),
      .i_line           (line),
      .o_ar_grant       (ar_grant),
      .o_fill_grant     (fill_grant),
      .o_replay_grant   (replay_grant),
      .o_fill_valid     (o_fill_valid),
      .o_fill_op        (o_fill_op),
      .i_fill_issue     (i_fill_issue),
      .o_replay_valid   (o_replay_valid),
      .o_replay_op      (o_replay_op),
      .o_replay_is_probe(o_replay_is_probe),
      .i_replay_issue   (i_replay_issue),
      .o_m_arvalid      (o_m_arvalid),
      .i_m_arready      (i_m_arready),
      .o_m_arid         (o_m_arid),
      .o_m_araddr       (o_m_araddr),
      .o_m_arlen        (o_m_arlen),
      .o_m_arsize       (o_m_arsize),
      .o_m_arburst      (o_m_arburst)
  );

  // target service, one due target a cycle
  cht_mshr_serve u_serve (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_write          (target_write),
      .i_write_entry    (decision.entry),
      .i_write_index    (write_index),
      .i_incoming       (incoming),
      .i_serve_request  (serve_request),
      .i_due            (due),
      .i_next_ticket    (next_ticket),
      .i_next_index     (next_index),
      .i_held           (held),
      .i_head_error     (head_error),
      .i_fill_error     (fill_error),
      .i_last           (last),
      .i_loading        (loading),
      .i_claim          (claim),
      .i_r_free         (i_r_free),
      .i_b_free         (i_b_free),
      .i_tag_rsv_r      (i_tag_rsv_r),
      .i_tag_rsv_b      (i_tag_rsv_b),
      .o_rsv_r          (o_rsv_r),
      .o_rsv_b          (o_rsv_b),
      .o_r_booked       (o_r_booked),
      .o_b_booked       (o_b_booked),
      .o_r_call         (o_r_call),
      .o_b_call         (o_b_call),
      .i_dq_free        (i_dq_free),
      .i_tag_issue      (i_tag_issue),
      .o_dq_rsv         (o_dq_rsv),
      .o_serve_valid    (serve_valid),
      .o_serve_entry    (serve_pick),
      .o_serve_grant    (serve_grant),
      .o_serve_ticket   (serve_ticket),
      .o_serve_next     (serve_succ),
      .o_serve_end_valid(serve_end_valid),
      .o_load_ticket    (load_ticket),
      .o_mcmd_valid     (o_mcmd_valid),
      .o_mcmd           (o_mcmd)
  );
  // token release, one a cycle
  // A FILL decision frees its entry at once and takes the release register ahead of the picker.
  // Its kind and source entry are read from the early decision, which the view never changes for
  // a FILL, to keep the decision mux off this path.
  assign fill_release = i_decide_valid &&
      ((i_decide_pre.kind == DEC_FILL) || (i_decide_pre.kind == DEC_FILL_BYPASS));
  assign release_entry = fill_release ? i_decide_pre.src_entry : release_pick;

  cht_mshr_pick #(
      .COUNT(MSHRS)
  ) u_release_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(release_request & ~release_grant),
      .i_advance(release_pick_valid && !fill_release),
      .o_valid  (release_pick_valid),
      .o_index  (release_pick)
  );

  // the release leaves from registers, and a picked entry is freed a cycle after its pick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r  <= 1'b0;
      release_fill_r   <= 1'b0;
      release_entry_r  <= '0;
      release_error_r  <= 1'b0;
      release_domain_r <= '0;
    end else begin
      release_valid_r  <= release_pick_valid || fill_release;
      release_fill_r   <= fill_release;
      release_entry_r  <= release_entry;
      release_error_r  <= head_error[release_entry];
      release_domain_r <= token_domain[release_entry];
    end
  end

  assign o_release_valid  = release_valid_r;
  assign o_release_domain = release_domain_r;
  assign o_release_error  = release_error_r;

  always_comb begin
    for (int e = 0; e < MSHRS; e++) begin
      release_grant[e] = release_valid_r && !release_fill_r && (release_entry_r == mshr_idx_t'(e));
    end
  end

`ifndef SYNTHESIS
  logic      wb_coming_r;
  logic      fill_release_r;
  mshr_idx_t fill_entry_r;
  logic      fill_error_r;
  owner_t    fill_domain_r;

  // token fields of a FILL decision's entry, for its release a cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_release_r <= 1'b0;
    end else begin
      fill_release_r <= fill_release;
    end
    fill_entry_r  <= decision.src_entry;
    fill_error_r  <= head_error[decision.src_entry];
    fill_domain_r <= token_domain[decision.src_entry];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_coming_r <= 1'b0;
    end else begin
      wb_coming_r <= wb_coming;
    end
  end

  // ticket counters of every order slot, kept apart from the order table for the checks
  seq_t [1:0][ORDER_SLOTS-1:0] issue_count;
  seq_t [1:0][ORDER_SLOTS-1:0] done_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_count <= '0;
      done_count  <= '0;
    end else begin
      if (take_ticket) begin
        issue_count[decision.req.is_write][decision.ticket.slot] <=
            issue_count[decision.req.is_write][decision.ticket.slot] + 1'b1;
      end
      if (pipe_commit) begin
        done_count[decision.req.is_write][decision.ticket.slot] <=
            done_count[decision.req.is_write][decision.ticket.slot] + 1'b1;
      end
      if (serve_valid) begin
        done_count[serve_ticket.is_write][serve_ticket.ticket.slot] <=
            done_count[serve_ticket.is_write][serve_ticket.ticket.slot] + 1'b1;
      end
    end
  end

  logic                    duplicate_line;
  logic        [MSHRS-1:0] line_owner;
  logic        [MSHRS-1:0] wait_owner;
  logic                    decide_write;
  order_slot_t             decide_slot;
  seq_t                    decide_seq;

  // the registered view against a lookup at the decide stage
  assign decide_write = decide_op.req.is_write;
  assign decide_slot = (decide_op.op == OP_REPLAY) ? decide_op.ticket.slot :
      decide_op.req.order_slot;
  assign decide_seq = (decide_op.op == OP_REPLAY) ? decide_op.ticket.seq :
      issue_count[decide_write][decide_slot];

  a_view_ticket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_decide_valid |-> (o_view.next_ticket.slot == decide_slot) &&
      ((decide_op.op == OP_REPLAY) || (o_view.next_ticket.seq == issue_count[decide_write][decide_slot])) &&
      (view_done_base_r + seq_t'(view_commit_r) == done_count[decide_write][decide_slot]) &&
      (o_view.due == (decide_seq == done_count[decide_write][decide_slot])));
  a_view_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      claim
  ) && ((claim != '0) == (cam_line_hit_r && i_decide_valid &&
                          ((decide_op.op == OP_NEW) || (decide_op.op == OP_REPLAY)))));

  // the forwarded view against a CAM of the live entries
  always_comb begin
    for (int e = 0; e < MSHRS; e++) begin
      line_owner[e] = live[e] && (line[e] == decide_op.req.line);
      wait_owner[e] = waiting[e] && (line[e] == decide_op.req.line) &&
          !((decide_op.op == OP_REPLAY) && (decide_op.entry == mshr_idx_t'(e)));
    end
  end

  always_comb begin
    duplicate_line = 1'b0;
    for (int a = 0; a < MSHRS; a++) begin
      for (int b = a + 1; b < MSHRS; b++) begin
        if (live[a] && live[b] && (line[a] == line[b])) begin
          duplicate_line = 1'b1;
        end
      end
    end
  end

  a_unique_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !duplicate_line);
  a_line_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(line_hit));
  a_wait_tail_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_compare_valid && (compare_op.op == OP_NEW) && (wait_match != '0) |-> $onehot(
      wait_match & tail
  ));
  a_view_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_decide_valid |-> (o_view.line_hit == (line_owner != '0)) &&
      (!o_view.line_hit || line_owner[o_view.line_entry]));
  a_view_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_decide_valid && (decide_op.op == OP_NEW) |->
      (o_view.wait_hit == (wait_owner != '0)) &&
      (!o_view.wait_hit || (wait_owner[o_view.wait_tail] && tail[o_view.wait_tail])));
  a_view_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_decide_valid && (decide_op.op == OP_NEW) |-> free[o_view.free_entry]);
  a_serve_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    serve_valid |-> serve_ticket.ticket.seq ==
      done_count[serve_ticket.is_write][serve_ticket.ticket.slot]);
  a_view_successor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_decide_valid && ((decide_op.op == OP_NEW) || (decide_op.op == OP_REPLAY)) |->
      (decision.ticket.slot == view_slot_r) && (decision.req.is_write == view_write_r) &&
      (decision.ticket.seq == view_seq_r) && (view_succ_r == view_seq_r + 1'b1) &&
      (o_view.due == (view_seq_r == view_done_base_r + seq_t'(view_commit_r))));
  a_wb_set_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_set_valid |-> wb_coming_r);
  a_wb_coming :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb_coming == (decision.valid &&
                  ((((decision.kind == DEC_FILL) || (decision.kind == DEC_WALK)) &&
                    decision.victim_valid && decision.victim_dirty) ||
                   ((decision.kind == DEC_FILL_BYPASS) &&
                    (decision.victim_dirty || decision.line_dirty)))));
  a_release_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_release_valid && !release_fill_r |-> release_request[release_entry_r] &&
      (o_release_error == head_error[release_entry_r]) &&
      (o_release_domain == token_domain[release_entry_r]));
  a_fill_release_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_release == (dec_kind[DEC_FILL] || dec_kind[DEC_FILL_BYPASS]) &&
      (!fill_release || (i_decide_pre.src_entry == decision.src_entry)));
  a_fill_release_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_release_r |-> o_release_valid && release_fill_r && free[release_entry_r] &&
      fb_busy[release_entry_r] && (release_entry_r == fill_entry_r) &&
      (o_release_error == fill_error_r) && (o_release_domain == fill_domain_r));
  a_decide_ticket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    target_write |-> i_decide_valid && (decision.ticket.slot == decide_slot) &&
      (decision.req.is_write == decide_write));
  a_pipe_commit_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pipe_commit |-> decision.ticket.seq ==
      done_count[decision.req.is_write][decision.ticket.slot]);
  a_release_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(release_grant));
  a_take_ticket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_ticket |-> decision.ticket.seq ==
      issue_count[decision.req.is_write][decision.ticket.slot]);
  a_alloc_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decision.valid && (decision.kind == DEC_MISS_ALLOC) |->
      i_decide_valid && (decision.req.line == decide_op.req.line) && !o_view.line_hit);
  a_convert_in_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decision.valid && (decision.op == OP_REPLAY) &&
    ((decision.kind == DEC_MISS_ALLOC) || (decision.kind == DEC_WAIT) ||
     (decision.kind == DEC_HIT_HOLD) || (decision.kind == DEC_ERR_HOLD)) |->
      decision.entry == decision.src_entry);
  a_new_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decision.valid && (decision.op == OP_NEW) &&
    ((decision.kind == DEC_MISS_ALLOC) || (decision.kind == DEC_WAIT) ||
     (decision.kind == DEC_HIT_HOLD) || (decision.kind == DEC_ERR_HOLD)) |->
      free[decision.entry]);

  // fill buffer slot releases owed to each entry by the commands that free its slot
  // The data path frees a slot in command order, so with two owed the first is the last
  // occupant's FILL, whose release clears the busy flag.
  logic [MSHRS-1:0][1:0] fb_owed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fb_owed <= '0;
    end else begin
      for (int e = 0; e < MSHRS; e++) begin
        fb_owed[e] <= fb_owed[e] + 2'(fill_release && (i_decide_pre.src_entry == mshr_idx_t'(e))) +
            2'(o_mcmd_valid && o_mcmd.last && (o_mcmd.entry == mshr_idx_t'(e))) - 2'(fb_release[e]);
      end
    end
  end

  for (genvar e = 0; e < MSHRS; e++) begin : g_fb_check
    a_fb_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!fb_release[e] || (fb_owed[e] != '0)) && (fb_owed[e] != 2'd3) &&
        (!fb_busy[e] || (fb_owed[e] != '0)) && ((fb_owed[e] != 2'd2) || fb_busy[e]));
  end

  // the due flags against a lookup of every entry's slot
  for (genvar e = 0; e < MSHRS; e++) begin : g_due_check
    a_due_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      serve_request[e] && !loading[e] |-> due[e] == (next_ticket[e].ticket.seq ==
        done_count[next_ticket[e].is_write][next_ticket[e].ticket.slot]));
  end
`endif

endmodule
