module cht_mshr_formal
  import cht_pkg::*;
#(
    localparam int unsigned R_FREE_BITS  = $clog2(RQ_LINES + 1),
    localparam int unsigned B_FREE_BITS  = $clog2(BQ_DEPTH + 1),
    localparam int unsigned DQ_FREE_BITS = $clog2(DQ_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // tag pipeline
    input logic                             i_enable,
    input logic                             i_walking,
    input logic                             i_new_valid,
    input req_t                             i_new_req,
    input logic                             i_walk_valid,
    input bank_t                            i_walk_bank,
    input index_t                           i_walk_set,
    input logic                             i_dq_drain,
    input logic       [WB_BITS:0]           i_wb_free,
    input logic                             i_epoch,
    input index_t     [    R-1:0]           i_set,
    input tag_meta_t  [    R-1:0][WAYS-1:0] i_meta,
    input tag_entry_t [ WAYS-1:0]           i_row,
    input state_row_t [    R-1:0]           i_states,
    input logic       [    R-1:0][WAYS-1:0] i_hit,
    input logic                             i_alloc,
    input bank_t                            i_alloc_bank,
    input way_t                             i_alloc_way,
    input logic                             i_victim_valid,
    input logic                             i_victim_dirty,
    input logic                             i_fill_retry,

    // data path
    input logic                        i_m_arready,
    input logic                        i_fill_done_valid,
    input mshr_idx_t                   i_fill_done_entry,
    input logic                        i_fill_done_err,
    input logic                        i_fb_release_valid,
    input mshr_idx_t                   i_fb_release_entry,
    input logic                        i_wb_set_valid,
    input wb_idx_t                     i_wb_set_idx,
    input line_addr_t                  i_wb_set_line,
    input logic                        i_wb_clr_valid,
    input wb_idx_t                     i_wb_clr_idx,
    input logic       [WB_ENTRIES-1:0] i_wb_line_valid,
    input line_addr_t [WB_ENTRIES-1:0] i_wb_line,

    // upstream response queues
    input logic [R_FREE_BITS-1:0] i_r_held,
    input logic [B_FREE_BITS-1:0] i_b_held,
    input logic [            1:0] i_r_release,
    input logic [            1:0] i_b_release
);

  logic                                      started_r = 1'b0;

  // arbiter
  logic                                      new_issue;
  logic                                      fill_valid;
  mshr_op_t                                  fill_op;
  logic                                      fill_issue;
  logic                                      replay_valid;
  mshr_op_t                                  replay_op;
  logic                                      replay_is_probe;
  logic                                      replay_issue;
  logic                                      walk_issue;
  logic                                      grant;
  op_t                                       issue_op;
  logic                                      issue;
  logic                                      rsv_r;
  logic                                      rsv_b;
  logic                                      rsv_wb;

  // pipeline registers up to the decide stage
  logic                                      hash_valid_r;
  op_t                                       hash_op_r;
  logic                                      read_valid_r;
  op_t                                       read_op_r;
  logic                                      compare_valid_r;
  op_t                                       compare_op_r;
  logic                                      decide_valid_r;
  op_t                                       decide_op_r;

  // decide stage
  mshr_view_t                                view;
  dec_t                                      dec_nxt;
  dec_class_t                                decide_class;
  logic                                      tag_we;
  tag_entry_t [        WAYS-1:0]             tag_row;
  tag_entry_t                                tag_entry;
  logic                                      state_we;
  state_row_t                                state_row;
  logic                                      inc_valid;
  owner_t                                    inc_owner;
  logic       [     DOMAINS-1:0][WAY_BITS:0] dec_count;

  // MSHR outputs
  logic                                      arvalid;
  logic       [     ID_BITS-1:0]             arid;
  logic       [     PA_BITS-1:0]             araddr;
  logic       [             7:0]             arlen;
  logic       [             2:0]             arsize;
  logic       [             1:0]             arburst;
  logic                                      mshr_rsv_r;
  logic                                      mshr_rsv_b;
  logic                                      mshr_r_booked;
  logic                                      mshr_b_booked;
  logic                                      mshr_r_call;
  logic                                      mshr_b_call;
  logic       [             1:0]             mshr_dq_rsv;
  logic                                      mcmd_valid;
  mcmd_t                                     mcmd;
  logic                                      release_valid;
  owner_t                                    release_domain;

  // admission
  logic       [  QUOTA_BITS-1:0]             admitted_r;
  logic                                      returned;

  // command queue
  logic       [  DQ_FREE_BITS:0]             dq_used_r;
  logic       [  DQ_FREE_BITS:0]             dq_used_nxt;
  logic       [DQ_FREE_BITS-1:0]             dq_free;

  // response queues
  logic       [   R_FREE_BITS:0]             r_used_r;
  logic       [   R_FREE_BITS:0]             r_used_nxt;
  logic       [ R_FREE_BITS-1:0]             r_free;
  logic       [   B_FREE_BITS:0]             b_used_r;
  logic       [   B_FREE_BITS:0]             b_used_nxt;
  logic       [ B_FREE_BITS-1:0]             b_free;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // every trace starts in reset
  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // Admission holds one global entry per request from issue until a returning decision or the
  // release of its MSHR entry, and issues no request while MSHRS are held. This is what keeps an
  // allocation from finding the file full.
  assign returned = dec_nxt.valid && (dec_nxt.op == OP_NEW) &&
      ((dec_nxt.kind == DEC_HIT) || (dec_nxt.kind == DEC_ERR) || (dec_nxt.kind == DEC_MISS_MERGE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admitted_r <= '0;
    end else begin
      admitted_r <= admitted_r + QUOTA_BITS'(new_issue) - QUOTA_BITS'(returned) -
          QUOTA_BITS'(release_valid);
    end
  end

  m_admission_entries :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_new_valid || (admitted_r < QUOTA_BITS'(MSHRS)));

  // Requests and writebacks use four lines, and requests two order slots, each with its own ID.
  // The file compares lines and slots only for equality, so four lines show every way that four
  // entries can share one, and two slots show both same-ID order and independence across IDs.
  m_new_line :
  assume property (@(posedge i_clk) i_new_req.line[LINE_ADDR_BITS-1:2] == '0);
  m_new_slot :
  assume property (@(posedge i_clk) i_new_req.order_slot[ORDER_SLOT_BITS-1:1] == '0);
  m_new_id :
  assume property (@(posedge i_clk) i_new_req.id == axi_id_t'(i_new_req.order_slot));
  m_wb_line :
  assume property (@(posedge i_clk) i_wb_set_line[LINE_ADDR_BITS-1:2] == '0);

  // The compare stage finds at most one hit, as its own assertion checks.
  logic [R*WAYS-1:0] hit_bits;

  assign hit_bits = i_hit;

  m_one_hit :
  assume property (@(posedge i_clk) (hit_bits & (hit_bits - 1'b1)) == '0);

  // The command queue takes an arbiter issue and a command at the next edge and drains at most one
  // command a cycle. Both reservers read its free count, and it must never be booked past its depth.
  assign dq_used_nxt = dq_used_r + (DQ_FREE_BITS + 1)'(issue) + (DQ_FREE_BITS + 1)'(mcmd_valid) -
      (DQ_FREE_BITS + 1)'(i_dq_drain);
  assign dq_free = DQ_FREE_BITS'((DQ_FREE_BITS + 1)'(DQ_DEPTH) - dq_used_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dq_used_r <= '0;
    end else begin
      dq_used_r <= dq_used_nxt;
    end
  end

  m_dq_drain :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_dq_drain || (dq_used_r != '0));
  a_dq_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dq_used_nxt <= (DQ_FREE_BITS + 1)'(DQ_DEPTH));

  // The R and B queues of the upstream port are booked by the reservation registers of the arbiter
  // and target service, and free entries as responses leave and unused reservations return. Both
  // units read the one free count of each queue, which takes bookings and releases at the next
  // edge, and neither queue may be booked past its depth.
  assign r_used_nxt = r_used_r + (R_FREE_BITS + 1)'(rsv_r) + (R_FREE_BITS + 1)'(mshr_rsv_r) -
      (R_FREE_BITS + 1)'(i_r_release);
  assign b_used_nxt = b_used_r + (B_FREE_BITS + 1)'(rsv_b) + (B_FREE_BITS + 1)'(mshr_rsv_b) -
      (B_FREE_BITS + 1)'(i_b_release);
  assign r_free = R_FREE_BITS'((R_FREE_BITS + 1)'(RQ_LINES) - r_used_r);
  assign b_free = B_FREE_BITS'((B_FREE_BITS + 1)'(BQ_DEPTH) - b_used_r);

  // Reset loads any occupancy, standing for responses of earlier requests that have not left yet,
  // so short runs also start with little space.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_used_r <= (R_FREE_BITS + 1)'(i_r_held);
      b_used_r <= (B_FREE_BITS + 1)'(i_b_held);
    end else begin
      r_used_r <= r_used_nxt;
      b_used_r <= b_used_nxt;
    end
  end

  m_r_held :
  assume property (@(posedge i_clk) i_r_held <= R_FREE_BITS'(RQ_LINES));
  m_b_held :
  assume property (@(posedge i_clk) i_b_held <= B_FREE_BITS'(BQ_DEPTH));

  // The port sends at most one response and returns at most one reservation a cycle per queue, and
  // frees only entries that are held or booked.
  m_r_release :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_r_release <= 2'd2) && ((R_FREE_BITS + 1)'(i_r_release) <= r_used_r));
  m_b_release :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_b_release <= 2'd2) && ((B_FREE_BITS + 1)'(i_b_release) <= b_used_r));
  a_r_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_used_nxt <= (R_FREE_BITS + 1)'(RQ_LINES));
  a_b_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_used_nxt <= (B_FREE_BITS + 1)'(BQ_DEPTH));

  // The real arbiter, pipeline registers and decision logic are used. The tag and state arrays,
  // the compare, the hashes and the allocator are replaced by free inputs, so any hit, way or
  // victim can occur at any decision.
  cht_tag_arb u_arb (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (i_enable),
      .i_bubble         (compare_valid_r && (compare_op_r.op == OP_FILL)),
      .i_new_valid      (i_new_valid),
      .i_new_req        (i_new_req),
      .o_new_issue      (new_issue),
      .i_fill_valid     (fill_valid),
      .i_fill_retried   (fill_op.retried),
      .o_fill_issue     (fill_issue),
      .i_replay_valid   (replay_valid),
      .i_replay_op      (replay_op),
      .i_replay_is_probe(replay_is_probe),
      .o_replay_issue   (replay_issue),
      .i_walk_valid     (i_walk_valid),
      .o_walk_issue     (walk_issue),
      .i_r_free         (r_free),
      .i_b_free         (b_free),
      .i_dq_free        (dq_free),
      .i_mshr_dq_rsv    (mshr_dq_rsv),
      .i_mshr_r_booked  (mshr_r_booked),
      .i_mshr_b_booked  (mshr_b_booked),
      .i_mshr_r_call    (mshr_r_call),
      .i_mshr_b_call    (mshr_b_call),
      .i_wb_free        (i_wb_free),
      .o_grant          (grant),
      .o_issue          (issue),
      .o_rsv_r          (rsv_r),
      .o_rsv_b          (rsv_b),
      .o_rsv_wb         (rsv_wb)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hash_valid_r    <= 1'b0;
      read_valid_r    <= 1'b0;
      compare_valid_r <= 1'b0;
      decide_valid_r  <= 1'b0;
    end else begin
      hash_valid_r    <= grant;
      read_valid_r    <= hash_valid_r;
      compare_valid_r <= read_valid_r;
      decide_valid_r  <= compare_valid_r;
    end
  end

  always_comb begin
    issue_op = '0;
    if (fill_issue) begin
      issue_op.op         = OP_FILL;
      issue_op.req        = fill_op.req;
      issue_op.entry      = fill_op.entry;
      issue_op.ticket     = fill_op.ticket;
      issue_op.fill_dirty = fill_op.fill_dirty;
    end else if (replay_issue) begin
      issue_op.op     = replay_is_probe ? OP_PROBE_OLD : OP_REPLAY;
      issue_op.req    = replay_op.req;
      issue_op.entry  = replay_op.entry;
      issue_op.ticket = replay_op.ticket;
    end else if (new_issue) begin
      issue_op.op  = OP_NEW;
      issue_op.req = i_new_req;
    end else if (walk_issue) begin
      issue_op.op        = OP_WALK;
      issue_op.walk_bank = i_walk_bank;
      issue_op.walk_set  = i_walk_set;
    end
  end

  always_ff @(posedge i_clk) begin
    hash_op_r    <= issue_op;
    read_op_r    <= hash_op_r;
    compare_op_r <= read_op_r;
    decide_op_r  <= compare_op_r;
  end

  // early decision from the free tag outcome
  dec_t      pre;
  bank_t     hit_bank;
  way_t      hit_way;
  logic      hit_any;
  way_mask_t walk_old;
  way_mask_t walk_dirty;
  way_mask_t walk_inval;
  logic      state_we_early;

  always_comb begin
    hit_bank = '0;
    hit_way  = '0;
    for (int i = 0; i < R; i++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (i_hit[i][w]) begin
          hit_bank = hit_bank | bank_t'(i);
          hit_way  = hit_way | way_t'(w);
        end
      end
    end
    hit_any = |i_hit;
    for (int w = 0; w < WAYS; w++) begin
      walk_old[w] = i_states[decide_op_r.walk_bank].valid[w] &&
          (i_meta[decide_op_r.walk_bank][w].epoch != i_epoch);
    end
    walk_dirty    = walk_old & i_states[decide_op_r.walk_bank].dirty;
    walk_inval    = (walk_old & ~walk_dirty) | (walk_dirty & (~walk_dirty + 1'b1));

    pre           = '0;
    pre.valid     = decide_valid_r;
    pre.op        = decide_op_r.op;
    pre.req       = decide_op_r.req;
    pre.entry     = decide_op_r.entry;
    pre.src_entry = decide_op_r.entry;
    pre.ticket    = decide_op_r.ticket;
    pre.hit       = hit_any;
    pre.bank      = hit_bank;
    pre.set       = i_set[hit_bank];
    pre.way       = hit_way;
    pre.victim    = i_row[hit_way];
    case (decide_op_r.op)
      OP_NEW: begin
        pre.src_entry = '0;
        pre.first     = 1'b1;
        pre.hit       = hit_any && !decide_op_r.req.is_error;
        pre.kind      = DEC_HIT;
      end
      OP_REPLAY: pre.kind = DEC_HIT;
      OP_FILL: begin
        pre.kind         = i_fill_retry ? DEC_FILL_RETRY : i_alloc ? DEC_FILL : DEC_FILL_BYPASS;
        pre.hit          = 1'b0;
        pre.bank         = i_alloc_bank;
        pre.set          = i_set[i_alloc_bank];
        pre.way          = i_alloc_way;
        pre.line_dirty   = decide_op_r.fill_dirty;
        pre.line_owner   = decide_op_r.req.domain;
        pre.victim_valid = !i_fill_retry && i_alloc && i_victim_valid;
        pre.victim_dirty = !i_fill_retry && i_alloc && i_victim_valid && i_victim_dirty;
        pre.victim       = i_row[i_alloc_way];
      end
      OP_PROBE_OLD: begin
        pre.kind       = hit_any ? DEC_PROBE_HIT : DEC_PROBE_MISS;
        pre.line_dirty = hit_any && i_states[hit_bank].dirty[hit_way];
        pre.line_owner = hit_any ? i_meta[hit_bank][hit_way].owner : '0;
      end
      OP_WALK: begin
        pre.kind         = DEC_WALK;
        pre.hit          = 1'b0;
        pre.bank         = decide_op_r.walk_bank;
        pre.set          = decide_op_r.walk_set;
        pre.way          = first_way(walk_dirty);
        pre.victim_valid = (walk_dirty != '0);
        pre.victim_dirty = (walk_dirty != '0);
        pre.walk_clean   = ((walk_dirty & (walk_dirty - 1'b1)) == '0);
        pre.victim       = i_row[first_way(walk_dirty)];
      end
      default:   pre.kind = DEC_NONE;
    endcase
  end

  assign decide_class = '{
          is_new: decide_op_r.op == OP_NEW,
          new_error: (decide_op_r.op == OP_NEW) && decide_op_r.req.is_error,
          new_fresh: (decide_op_r.op == OP_NEW) && !decide_op_r.req.is_error,
          lookup_hit: (decide_op_r.op inside {OP_NEW, OP_REPLAY}) && pre.hit,
          lookup_miss:
          (
          decide_op_r.op inside {OP_NEW, OP_REPLAY}
          ) && !
          pre.hit
          && !(
          (decide_op_r.op == OP_NEW) && decide_op_r.req.is_error
          )
      };

  cht_tag_decide u_decide (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (decide_valid_r),
      .i_epoch         (i_epoch),
      .i_pre           (pre),
      .i_new           (decide_class.is_new),
      .i_new_error     (decide_class.new_error),
      .i_new_fresh     (decide_class.new_fresh),
      .i_lookup_hit    (decide_class.lookup_hit),
      .i_lookup_miss   (decide_class.lookup_miss),
      .i_row           (i_row),
      .i_state_row     (i_states[pre.bank]),
      .i_inval         (walk_inval),
      .i_view          (view),
      .o_dec           (dec_nxt),
      .o_tag_we        (tag_we),
      .o_tag_row       (tag_row),
      .o_tag_entry     (tag_entry),
      .o_state_we      (state_we),
      .o_state_we_early(state_we_early),
      .o_state_row     (state_row)
  );

  cht_mshr u_mshr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_walking         (i_walking),
      .i_compare_valid   (compare_valid_r),
      .i_compare_op      (compare_op_r),
      .i_decide_valid    (decide_valid_r),
      .i_decide_op       (decide_op_r),
      .o_view            (view),
      .i_decide_pre      (pre),
      .i_decide_class    (decide_class),
      .o_fill_valid      (fill_valid),
      .o_fill_op         (fill_op),
      .i_fill_issue      (fill_issue),
      .o_replay_valid    (replay_valid),
      .o_replay_op       (replay_op),
      .o_replay_is_probe (replay_is_probe),
      .i_replay_issue    (replay_issue),
      .o_m_arvalid       (arvalid),
      .i_m_arready       (i_m_arready),
      .o_m_arid          (arid),
      .o_m_araddr        (araddr),
      .o_m_arlen         (arlen),
      .o_m_arsize        (arsize),
      .o_m_arburst       (arburst),
      .i_fill_done_valid (i_fill_done_valid),
      .i_fill_done_entry (i_fill_done_entry),
      .i_fill_done_err   (i_fill_done_err),
      .i_fb_release_valid(i_fb_release_valid),
      .i_fb_release_entry(i_fb_release_entry),
      .i_wb_set_valid    (i_wb_set_valid),
      .i_wb_set_idx      (i_wb_set_idx),
      .i_wb_set_line     (i_wb_set_line),
      .i_wb_clr_valid    (i_wb_clr_valid),
      .i_wb_clr_idx      (i_wb_clr_idx),
      .i_wb_line_valid   (i_wb_line_valid),
      .i_wb_line         (i_wb_line),
      .i_r_free          (r_free),
      .i_b_free          (b_free),
      .i_tag_rsv_r       (rsv_r),
      .i_tag_rsv_b       (rsv_b),
      .o_rsv_r           (mshr_rsv_r),
      .o_rsv_b           (mshr_rsv_b),
      .o_r_booked        (mshr_r_booked),
      .o_b_booked        (mshr_b_booked),
      .o_r_call          (mshr_r_call),
      .o_b_call          (mshr_b_call),
      .i_dq_free         (dq_free),
      .i_tag_issue       (issue),
      .o_dq_rsv          (mshr_dq_rsv),
      .o_mcmd_valid      (mcmd_valid),
      .o_mcmd            (mcmd),
      .o_release_valid   (release_valid),
      .o_release_domain  (release_domain)
  );

  // the line of every entry's first allocation, to see it reused
  logic       [MSHRS-1:0] allocated_r;
  line_addr_t [MSHRS-1:0] first_line_r;
  logic                   new_alloc;

  assign new_alloc = dec_nxt.valid && (dec_nxt.op == OP_NEW) && (dec_nxt.kind == DEC_MISS_ALLOC);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allocated_r <= '0;
    end else if (new_alloc && !allocated_r[dec_nxt.entry]) begin
      allocated_r[dec_nxt.entry] <= 1'b1;
    end
    if (new_alloc && !allocated_r[dec_nxt.entry]) begin
      first_line_r[dec_nxt.entry] <= dec_nxt.req.line;
    end
  end

  // sequences the bounded runs must reach
  c_fill :
  cover property (@(posedge i_clk) i_rst_n && dec_nxt.valid && (dec_nxt.kind == DEC_FILL));
  c_fill_retry :
  cover property (@(posedge i_clk) i_rst_n && fill_issue && fill_op.retried);
  c_release :
  cover property (@(posedge i_clk) i_rst_n && release_valid);
  c_reuse_same_line :
  cover property (@(posedge i_clk) i_rst_n && new_alloc && allocated_r[dec_nxt.entry] &&
                  (first_line_r[dec_nxt.entry] == dec_nxt.req.line));
  c_reuse_other_line :
  cover property (@(posedge i_clk) i_rst_n && new_alloc && allocated_r[dec_nxt.entry] &&
                  (first_line_r[dec_nxt.entry] != dec_nxt.req.line));
  c_merge :
  cover property (@(posedge i_clk) i_rst_n && dec_nxt.valid && (dec_nxt.kind == DEC_MISS_MERGE));
  c_merge_last :
  cover property (@(posedge i_clk) i_rst_n && dec_nxt.valid && (dec_nxt.kind == DEC_MISS_MERGE) &&
                  (dec_nxt.target == target_idx_t'(TARGETS - 1)));
  c_read :
  cover property (@(posedge i_clk) i_rst_n && arvalid && i_m_arready);
  c_serve_read :
  cover property (@(posedge i_clk) i_rst_n && mcmd_valid && !mcmd.req.is_write);
  c_fill_during_writeback :
  cover property (@(posedge i_clk) i_rst_n && fill_issue && (i_wb_line_valid != '0));
  c_wait :
  cover property (@(posedge i_clk) i_rst_n && dec_nxt.valid && (dec_nxt.kind == DEC_WAIT));
  c_wait_on_wait :
  cover property (@(posedge i_clk) i_rst_n && dec_nxt.valid && (dec_nxt.kind == DEC_WAIT) &&
                  dec_nxt.wait_on_wait);

endmodule
