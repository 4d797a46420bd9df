module tb_cht_mshr;
  import cht_pkg::*;

  localparam int unsigned SERIAL_BITS = WDB_BITS + 8;
  localparam int unsigned SERIALS = 1 << SERIAL_BITS;
  localparam int unsigned STALL_LIMIT = 4000;

  // entry states of the reference model
  localparam int E_FREE = 0;
  localparam int E_LINE = 1;
  localparam int E_WAIT = 2;
  localparam int E_HELD = 3;
  localparam int E_DRAIN = 4;
  localparam int E_PEND = 5;

  // probe progress of a line entry
  localparam int P_NONE = 0;
  localparam int P_PENDING = 1;
  localparam int P_ISSUED = 2;
  localparam int P_DONE = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // design under test
  logic                                walking;
  logic                                compare_valid;
  op_t                                 compare_op;
  logic                                decide_valid;
  op_t                                 decide_op;
  mshr_view_t                          view;
  dec_t                                dec_nxt;
  dec_t                                decide_pre;
  dec_class_t                          decide_class;
  logic                                tag_issue;
  logic       [                   1:0] dq_rsv;
  logic                                fill_valid;
  mshr_op_t                            fill_op;
  logic                                fill_issue;
  logic                                replay_valid;
  mshr_op_t                            replay_op;
  logic                                replay_is_probe;
  logic                                replay_issue;
  logic                                arvalid;
  logic                                arready;
  logic       [           ID_BITS-1:0] arid;
  logic       [           PA_BITS-1:0] araddr;
  logic       [                   7:0] arlen;
  logic       [                   2:0] arsize;
  logic       [                   1:0] arburst;
  logic                                fill_done_valid;
  mshr_idx_t                           fill_done_entry;
  logic                                fill_done_err;
  logic                                fb_release_valid;
  mshr_idx_t                           fb_release_entry;
  logic                                wb_set_valid;
  wb_idx_t                             wb_set_idx;
  line_addr_t                          wb_set_line;
  logic                                wb_clr_valid;
  wb_idx_t                             wb_clr_idx;
  logic       [        WB_ENTRIES-1:0] wb_line_valid;
  line_addr_t [        WB_ENTRIES-1:0] wb_line;
  logic       [$clog2(RQ_LINES+1)-1:0] r_free;
  logic       [$clog2(BQ_DEPTH+1)-1:0] b_free;
  logic                                rsv_r;
  logic                                rsv_b;
  logic                                tag_rsv_r;
  logic                                tag_rsv_b;
  logic                                r_booked;
  logic                                b_booked;
  logic                                r_call;
  logic                                b_call;
  logic       [$clog2(DQ_DEPTH+1)-1:0] dq_free;
  logic                                mcmd_valid;
  mcmd_t                               mcmd;
  logic                                release_valid;
  owner_t                              release_domain;

  cht_mshr dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_walking         (walking),
      .i_compare_valid   (compare_valid),
      .i_compare_op      (compare_op),
      .i_decide_valid    (decide_valid),
      .i_decide_op       (decide_op),
      .o_view            (view),
      .i_decide_pre      (decide_pre),
      .i_decide_class    (decide_class),
      .o_fill_valid      (fill_valid),
      .o_fill_op         (fill_op),
      .i_fill_issue      (fill_issue),
      .o_replay_valid    (replay_valid),
      .o_replay_op       (replay_op),
      .o_replay_is_probe (replay_is_probe),
      .i_replay_issue    (replay_issue),
      .o_m_arvalid       (arvalid),
      .i_m_arready       (arready),
      .o_m_arid          (arid),
      .o_m_araddr        (araddr),
      .o_m_arlen         (arlen),
      .o_m_arsize        (arsize),
      .o_m_arburst       (arburst),
      .i_fill_done_valid (fill_done_valid),
      .i_fill_done_entry (fill_done_entry),
      .i_fill_done_err   (fill_done_err),
      .i_fb_release_valid(fb_release_valid),
      .i_fb_release_entry(fb_release_entry),
      .i_wb_set_valid    (wb_set_valid),
      .i_wb_set_idx      (wb_set_idx),
      .i_wb_set_line     (wb_set_line),
      .i_wb_clr_valid    (wb_clr_valid),
      .i_wb_clr_idx      (wb_clr_idx),
      .i_wb_line_valid   (wb_line_valid),
      .i_wb_line         (wb_line),
      .i_r_free          (r_free),
      .i_b_free          (b_free),
      .i_tag_rsv_r       (tag_rsv_r),
      .i_tag_rsv_b       (tag_rsv_b),
      .o_rsv_r           (rsv_r),
      .o_rsv_b           (rsv_b),
      .o_r_booked        (r_booked),
      .o_b_booked        (b_booked),
      .o_r_call          (r_call),
      .o_b_call          (b_call),
      .i_dq_free         (dq_free),
      .i_tag_issue       (tag_issue),
      .o_dq_rsv          (dq_rsv),
      .o_mcmd_valid      (mcmd_valid),
      .o_mcmd            (mcmd),
      .o_release_valid   (release_valid),
      .o_release_domain  (release_domain)
  );

  // requests by serial, carried in {wdb_slot, len}
  typedef struct {
    bit         used;
    bit         is_write;
    bit         is_error;
    bit         full_line;
    axi_id_t    id;
    line_addr_t line;
    owner_t     domain;
    int         ticket;
    bit         decided;
    bit         responded;
    dec_e       first_kind;
  } rec_t;

  rec_t       recs              [    SERIALS];
  int         serial_next = 0;
  int         new_queue         [          $];
  int         admitted = 0;
  int         responses = 0;
  int         errors = 0;
  int         cycle = 0;
  int         last_progress = 0;
  int         tokens = 0;

  // order bookkeeping
  int         tb_issue          [          2] [ORDER_SLOTS];
  int         tb_done           [          2] [ORDER_SLOTS];
  int         done_snap         [          2] [ORDER_SLOTS];
  int         order_log         [          $];

  // reference entries
  int         e_state           [      MSHRS];
  owner_t     e_domain          [      MSHRS];
  line_addr_t e_line            [      MSHRS];
  int         e_targets         [      MSHRS] [          $];
  int         e_served          [      MSHRS];
  bit         e_fill_issued     [      MSHRS];
  bit         e_retried         [      MSHRS];
  bit         e_needs_read      [      MSHRS];
  bit         e_ar_done         [      MSHRS];
  bit         e_data_ready      [      MSHRS];
  bit         e_error           [      MSHRS];
  bit         e_dirty           [      MSHRS];
  owner_t     e_owner           [      MSHRS];
  int         e_probe           [      MSHRS];
  int         e_serial          [      MSHRS];
  int         e_pred            [      MSHRS];
  bit         e_pred_wait       [      MSHRS];
  bit         e_woken           [      MSHRS];
  bit         e_replay_issued   [      MSHRS];
  int         e_wait_seq        [      MSHRS];
  bit         e_fb_busy         [      MSHRS];
  int         wait_seq = 0;

  // token release due from a FILL decision in the next cycle
  int         fill_release_cycle = -1;
  int         fill_release_entry = 0;

  // array contents as the stand-in pipeline sees them
  bit         cache             [line_addr_t];
  bit         old_cache         [line_addr_t];

  // stand-in pipeline stages 1..4 after the issue cycle, compare at 3 and decide at 4
  op_t        stage_op          [          5];
  bit         stage_valid       [          5];
  op_t        issue_op;
  bit         issue_valid;

  // data path model
  typedef struct {
    int        due;
    mshr_idx_t entry;
    bit        err;
  } event_t;
  typedef struct {
    int         due;
    line_addr_t line;
  } wb_event_t;

  event_t      fill_events            [          $];
  event_t      release_events         [          $];
  wb_event_t   wb_events              [          $];
  bit          tb_wb_valid            [ WB_ENTRIES];
  line_addr_t  tb_wb_line             [ WB_ENTRIES];
  int          tb_wb_clear_at         [ WB_ENTRIES];
  bit          ar_prev;

  // command queue model, filled by arbiter issues and commands a cycle after them
  int          dq_used = 0;
  int          dq_drain_pct = 50;
  bit          dq_last_issue;
  bit          dq_last_mcmd;
  bit          dq_rule_ok             [          2];
  int          retry_pct = 0;
  int          seen_retried_fills = 0;

  // the pick cycle of a command, one before the command
  bit          pick_rsv_r;
  bit          pick_rsv_b;
  int          pick_r_free;
  int          pick_b_free;
  bit          pick_tag_rsv_r;
  bit          pick_tag_rsv_b;
  bit          tag_rsv_r_nxt;
  bit          tag_rsv_b_nxt;
  bit          pick_commit;
  bit          pick_commit_write;
  order_slot_t pick_commit_slot;

  // writeback allocated at the next edge, announced by this cycle's decision
  bit          wb_announced;
  line_addr_t  wb_announced_line;

  // a probe offer may outlast the walk by a cycle
  int          walk_end_cycle = -1;
  bit          probe_late             [      MSHRS];

  // levels the free counts move towards
  int          r_free_goal;
  int          b_free_goal;

  // knobs
  bit          generate_random = 1'b0;
  int          fill_error_pct = 6;
  int          fill_delay_min = 4;
  int          fill_delay_max = 40;
  int          bypass_pct = 10;
  int          line_pool = 12;
  int          id_pool = 20;
  int          cache_limit = 6;
  bit          allow_walk = 1'b0;
  int          walk_counter = 0;
  int          ar_count               [line_addr_t];

  // directed control of the stand-in arbiter and memory
  bit          directed_arb = 1'b0;
  int          fill_release = 0;
  int          new_release = 0;
  int          fixed_delay            [line_addr_t];
  int          new_issue_cycle        [int];
  int          fill_issue_cycle       [line_addr_t];

  // stimulus coverage
  int          seen_dec               [      dec_e];
  int          seen_mcmd              [     mcmd_e];
  int          seen_walks = 0;
  int          seen_fill_errors = 0;
  int          seen_wb_sets = 0;
  int          seen_wait_on_wait = 0;
  int          seen_rewait = 0;
  int          seen_busy_holds = 0;
  int          peak_tokens = 0;
  int          random_fill_max = 40;

  function automatic void fail(input string text);
    $display("ERROR cycle %0d: %s", cycle, text);
    errors++;
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic int serial_of(input req_t req);
    return int'({req.wdb_slot, req.len});
  endfunction

  function automatic int chance(input int percent);
    return int'($urandom_range(99, 0) < percent);
  endfunction

  // reference lookups
  function automatic int line_entry_of(input line_addr_t line);
    for (int e = 0; e < MSHRS; e++) begin
      if (e_state[e] == E_LINE && e_line[e] == line) begin
        return e;
      end
    end
    return -1;
  endfunction

  function automatic int wait_tail_of(input line_addr_t line, input int exclude);
    int tail = -1;
    int seq = -1;
    for (int e = 0; e < MSHRS; e++) begin
      if (e != exclude && e_state[e] == E_WAIT && e_line[e] == line && e_wait_seq[e] > seq) begin
        seq  = e_wait_seq[e];
        tail = e;
      end
    end
    return tail;
  endfunction

  function automatic bit wb_pending_for(input line_addr_t line);
    for (int k = 0; k < WB_ENTRIES; k++) begin
      if (tb_wb_valid[k] && tb_wb_line[k] == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void wake_line_waiters(input int pred);
    for (int e = 0; e < MSHRS; e++) begin
      if (e_state[e] == E_WAIT && !e_pred_wait[e] && e_pred[e] == pred) begin
        e_woken[e] = 1'b1;
      end
    end
  endfunction

  function automatic void wake_wait_waiters(input int pred);
    for (int e = 0; e < MSHRS; e++) begin
      if (e_state[e] == E_WAIT && e_pred_wait[e] && e_pred[e] == pred) begin
        e_woken[e] = 1'b1;
      end
    end
  endfunction

  // the port's order table gives one slot per outstanding id, here a fixed map of the id
  function automatic int slot_of_id(input axi_id_t id);
    return int'(id) % ORDER_SLOTS;
  endfunction

  // responses in ticket order, exactly once
  function automatic void respond(input int serial, input string path);
    int dir;
    int bucket;
    if (!recs[serial].used || recs[serial].responded) begin
      fail($sformatf("%s response for serial %0d not outstanding", path, serial));
      return;
    end
    dir = int'(recs[serial].is_write);
    bucket = slot_of_id(recs[serial].id);
    if (recs[serial].ticket != done_snap[dir][bucket]) begin
      fail($sformatf(
           "%s response serial %0d ticket %0d but slot %0d/%0d is at %0d",
           path,
           serial,
           recs[serial].ticket,
           dir,
           bucket,
           done_snap[dir][bucket]
           ));
    end
    tb_done[dir][bucket]   = (tb_done[dir][bucket] + 1) % 256;
    recs[serial].responded = 1'b1;
    responses++;
    last_progress = cycle;
    order_log.push_back(serial);
  endfunction

  function automatic void free_entry(input int e);
    e_state[e] = E_PEND;
  endfunction

  function automatic void schedule_writeback(input line_addr_t line);
    wb_event_t w;
    w.due  = cycle + int'($urandom_range(4, 1));
    w.line = line;
    wb_events.push_back(w);
  endfunction

  // victim choice of the stand-in FILL
  function automatic void install(input line_addr_t line);
    line_addr_t victim;
    int         pick;
    int         k;
    cache[line] = 1'b1;
    if (cache.num() > cache_limit) begin
      pick = int'($urandom_range(cache.num() - 1, 0));
      k = 0;
      foreach (cache[key]) begin
        if (k == pick) begin
          victim = key;
        end
        k++;
      end
      if (victim != line) begin
        cache.delete(victim);
        if (chance(50)) begin
          schedule_writeback(victim);
        end
      end
    end
  endfunction

  // decision of the op at the decide stage, following the decision table
  task automatic decide();
    op_t  op;
    dec_t d;
    int   serial;
    int   dir;
    int   bucket;
    int   ticket;
    bit   due;
    int   le;
    int   tail;
    int   own;
    bit   hit;
    op = stage_op[4];
    d = '0;
    d.valid = 1'b1;
    d.op = op.op;
    d.req = op.req;
    d.src_entry = op.entry;
    dir = int'(op.req.is_write);
    bucket = (op.op == OP_REPLAY) ? int'(op.ticket.slot) : int'(op.req.order_slot);
    unique case (op.op)
      OP_NEW, OP_REPLAY: begin
        serial = serial_of(op.req);
        own = (op.op == OP_REPLAY) ? int'(op.entry) : -1;
        if (op.op == OP_NEW) begin
          ticket = tb_issue[dir][bucket];
          if (int'(view.next_ticket.seq) != ticket || int'(view.next_ticket.slot) != bucket) begin
            fail($sformatf(
                 "next_ticket %0d/%0d expected %0d/%0d",
                 view.next_ticket.slot,
                 view.next_ticket.seq,
                 bucket,
                 ticket
                 ));
          end
          recs[serial].ticket = ticket;
          tb_issue[dir][bucket] = (ticket + 1) % 256;
          d.first = 1'b1;
        end else begin
          ticket = int'(op.ticket.seq);
          if (ticket != recs[serial].ticket) begin
            fail($sformatf("replay of serial %0d carries ticket %0d", serial, ticket));
          end
        end
        d.ticket.slot = order_slot_t'(bucket);
        d.ticket.seq = seq_t'(ticket);
        due = ticket == done_snap[dir][bucket];
        if (view.due != due) begin
          fail($sformatf("view due %0d expected %0d", view.due, due));
        end

        // line entry and wait chain of the view
        le = line_entry_of(op.req.line);
        if (view.line_hit != (le >= 0) || (le >= 0 && int'(view.line_entry) != le)) begin
          fail($sformatf(
               "view line hit %0d entry %0d expected %0d", view.line_hit, view.line_entry, le));
        end
        if (le >= 0) begin
          if (view.line_accepts != (e_targets[le].size() < TARGETS && !e_fill_issued[le])) begin
            fail("view line_accepts");
          end
          if (view.line_accepts && int'(view.line_next_target) != e_targets[le].size()) begin
            fail("view line_next_target");
          end
        end
        tail = wait_tail_of(op.req.line, own);
        if (view.wait_hit != (tail >= 0) || (op.op == OP_NEW && tail >= 0 &&
                                             int'(view.wait_tail) != tail)) begin
          fail($sformatf(
               "view wait hit %0d tail %0d expected %0d", view.wait_hit, view.wait_tail, tail));
        end

        // the expected decision follows the reference entries, only the free entry is the view's
        hit = cache.exists(op.req.line);
        if (op.op == OP_NEW && op.req.is_error) begin
          d.kind = due ? DEC_ERR : DEC_ERR_HOLD;
        end else if (op.op == OP_NEW && tail >= 0) begin
          d.kind = DEC_WAIT;
          d.wait_pred = mshr_idx_t'(tail);
          d.wait_on_wait = 1'b1;
        end else if (hit) begin
          d.kind = due ? DEC_HIT : DEC_HIT_HOLD;
        end else if (le >= 0 && e_targets[le].size() < TARGETS && !e_fill_issued[le]) begin
          d.kind   = DEC_MISS_MERGE;
          d.entry  = mshr_idx_t'(le);
          d.target = target_idx_t'(e_targets[le].size());
        end else if (le >= 0) begin
          d.kind = DEC_WAIT;
          d.wait_pred = mshr_idx_t'(le);
          d.wait_on_wait = 1'b0;
        end else begin
          d.kind = DEC_MISS_ALLOC;
        end
        if (d.kind != DEC_MISS_MERGE) begin
          d.entry = (op.op == OP_REPLAY) ? op.entry : view.free_entry;
        end
        d.hit = hit && !(op.op == OP_NEW && op.req.is_error);
        if (!recs[serial].decided) begin
          recs[serial].first_kind = d.kind;
        end
        recs[serial].decided = 1'b1;
        last_progress = cycle;
        apply_request_decision(d, serial, own);
      end
      OP_FILL: begin
        d.kind = (chance(bypass_pct) != 0) ? DEC_FILL_BYPASS : DEC_FILL;
        le = int'(op.entry);
        if (e_state[le] != E_LINE || !e_fill_issued[le]) begin
          fail($sformatf("FILL decision for entry %0d not filling", le));
        end
        if (chance(retry_pct) != 0) begin
          d.kind = DEC_FILL_RETRY;
        end
      end
      default: begin
      end
    endcase
    if (d.valid && d.kind == DEC_FILL_RETRY) begin
      // a retried FILL is offered again with its targets, and only the flag changes
      le = int'(op.entry);
      e_fill_issued[le] = 1'b0;
      e_retried[le] = 1'b1;
    end else if (d.valid && op.op == OP_FILL) begin
      // the FILL decision returns the token in the next cycle, and the slot stays busy for the
      // entry's next occupant until the FILL's fill buffer release
      le = int'(op.entry);
      e_retried[le] = 1'b0;
      free_entry(le);
      e_fb_busy[le] = 1'b1;
      fill_release_cycle = cycle + 1;
      fill_release_entry = le;
      wake_line_waiters(le);
      if (d.kind == DEC_FILL) begin
        install(e_line[le]);
      end else if (op.fill_dirty) begin
        schedule_writeback(e_line[le]);
      end
      release_events.push_back('{cycle + int'($urandom_range(12, 1)), op.entry, 1'b0});
    end
    unique case (op.op)
      OP_PROBE_OLD: begin
        le = int'(op.entry);
        if (old_cache.exists(op.req.line)) begin
          d.kind = DEC_PROBE_HIT;
          d.line_dirty = old_cache[op.req.line];
          d.line_owner = owner_t'($urandom_range(DOMAINS - 1, 0));
          old_cache.delete(op.req.line);
          e_needs_read[le] = 1'b0;
          e_data_ready[le] = 1'b1;
          e_dirty[le] = e_dirty[le] | d.line_dirty;
          e_owner[le] = d.line_owner;
        end else begin
          d.kind = DEC_PROBE_MISS;
        end
        if (e_probe[le] != P_ISSUED) begin
          fail("probe decision for an entry without a probe in flight");
        end
        e_probe[le] = P_DONE;
      end
      OP_NEW, OP_REPLAY, OP_FILL: begin
      end
      default: begin
        d.valid = 1'b0;
      end
    endcase
    dec_nxt = d;
    if (d.valid) begin
      seen_dec[d.kind] = seen_dec.exists(d.kind) ? seen_dec[d.kind] + 1 : 1;
      if (d.kind == DEC_WAIT && d.wait_on_wait) begin
        seen_wait_on_wait++;
      end
      if (d.kind == DEC_WAIT && d.op == OP_REPLAY) begin
        seen_rewait++;
      end
    end
  endtask

  // reference effects of a NEW or REPLAY decision
  task automatic apply_request_decision(input dec_t d, input int serial, input int own);
    int e;
    int dir;
    int bucket;
    e = int'(d.entry);
    if (own >= 0) begin
      if (e_state[own] != E_WAIT || !e_replay_issued[own]) begin
        fail($sformatf("replay decision for entry %0d not replaying", own));
      end
      e_replay_issued[own] = 1'b0;
      if (d.kind != DEC_WAIT) begin
        wake_wait_waiters(own);
      end
    end else if (d.kind inside {DEC_HIT_HOLD, DEC_ERR_HOLD, DEC_MISS_ALLOC, DEC_WAIT}) begin
      if (e_state[e] != E_FREE) begin
        fail($sformatf("free_entry %0d is not free", e));
      end
      e_domain[e] = d.req.domain;
    end else begin
      tokens--;
    end
    unique case (d.kind)
      DEC_HIT, DEC_ERR: begin
        dir = int'(d.req.is_write);
        bucket = slot_of_id(d.req.id);
        respond(serial, "pipeline");
        if (own >= 0) begin
          free_entry(own);
        end
        if (d.kind == DEC_HIT && d.req.is_write) begin
          cache[d.req.line] = 1'b1;
        end
      end
      DEC_HIT_HOLD, DEC_ERR_HOLD: begin
        e_state[e]  = E_HELD;
        e_serial[e] = serial;
        e_line[e]   = d.req.line;
      end
      DEC_MISS_ALLOC: begin
        e_state[e] = E_LINE;
        e_line[e]  = d.req.line;
        e_targets[e].delete();
        e_targets[e].push_back(serial);
        e_served[e] = 0;
        e_fill_issued[e] = 1'b0;
        e_retried[e] = 1'b0;
        e_needs_read[e] = !(d.req.is_write && d.req.full_line);
        e_data_ready[e] = !e_needs_read[e];
        e_ar_done[e] = 1'b0;
        e_error[e] = 1'b0;
        e_dirty[e] = d.req.is_write;
        e_owner[e] = d.req.domain;
        e_probe[e] = walking ? P_PENDING : P_NONE;
      end
      DEC_MISS_MERGE: begin
        e_targets[e].push_back(serial);
        e_dirty[e] = e_dirty[e] | d.req.is_write;
        if (own >= 0) begin
          free_entry(own);
        end
      end
      DEC_WAIT: begin
        if (own < 0) begin
          e_line[e] = d.req.line;
          e_serial[e] = serial;
          e_wait_seq[e] = wait_seq;
          wait_seq++;
        end
        e_state[e] = E_WAIT;
        e_pred[e] = int'(d.wait_pred);
        e_pred_wait[e] = d.wait_on_wait;
        e_woken[e] = 1'b0;
      end
      default: begin
      end
    endcase
  endtask

  // target service command from the MSHR file
  task automatic check_mcmd();
    int e;
    int serial;
    bit expect_last;
    e = int'(mcmd.entry);
    serial = serial_of(mcmd.req);
    seen_mcmd[mcmd.kind] = seen_mcmd.exists(mcmd.kind) ? seen_mcmd[mcmd.kind] + 1 : 1;
    // the target was picked two cycles earlier, with a command slot left after every reservation
    if (!dq_rule_ok[1]) begin
      fail("command picked without a free command slot");
    end
    if (mcmd.req.is_write ?
        (pick_b_free < int'(pick_tag_rsv_b) + 1 || !pick_rsv_b || pick_rsv_r) :
        (pick_r_free < int'(pick_tag_rsv_r) + 1 || !pick_rsv_r || pick_rsv_b)) begin
      fail("command without response space reserved");
    end
    if (e_state[e] == E_HELD) begin
      if (serial != e_serial[e]) begin
        fail($sformatf("held entry %0d pushed serial %0d, holds %0d", e, serial, e_serial[e]));
      end
      if (recs[serial].is_error) begin
        if (mcmd.kind != MCMD_PUSH_ERR) fail("held error not PUSH_ERR");
        free_entry(e);
      end else if (recs[serial].is_write) begin
        if (mcmd.kind != MCMD_PUSH_B) fail("held write not PUSH_B");
        free_entry(e);
      end else begin
        if (mcmd.kind != MCMD_SERVE_READ || !mcmd.last) fail("held read not SERVE_READ last");
        e_state[e] = E_DRAIN;
        release_events.push_back('{cycle + int'($urandom_range(5, 1)), mcmd.entry, 1'b0});
      end
      respond(serial, "held");
    end else if (e_state[e] == E_LINE) begin
      if (!e_data_ready[e]) begin
        fail($sformatf("entry %0d served before its data", e));
      end
      if (e_served[e] >= e_targets[e].size() || e_targets[e][e_served[e]] != serial) begin
        fail($sformatf("entry %0d served serial %0d out of arrival order", e, serial));
      end
      if (mcmd.kind != (recs[serial].is_write ? MCMD_SERVE_WRITE : MCMD_SERVE_READ)) begin
        fail("target command kind");
      end
      if (mcmd.error != e_error[e]) begin
        fail("target command error flag");
      end
      e_served[e]++;
      expect_last = e_error[e] && e_served[e] == e_targets[e].size();
      if (mcmd.last != expect_last) begin
        fail("target command last flag");
      end
      respond(serial, "target");
      if (expect_last) begin
        e_state[e] = E_DRAIN;
        wake_line_waiters(e);
        release_events.push_back('{cycle + int'($urandom_range(5, 1)), mcmd.entry, 1'b0});
      end
    end else begin
      fail($sformatf("command for entry %0d in reference state %0d", e, e_state[e]));
    end
  endtask

  // arbiter stand-in: FILL, then REPLAY and PROBE_OLD, then NEW
  task automatic arbitrate();
    int e;
    int serial;
    issue_valid = 1'b0;
    issue_op = '0;
    // like the tag arbiter, issue only while two command slots remain after every reservation,
    // and a retried FILL only behind an empty slot
    if (int'(dq_free) < int'(tag_issue) + int'(dq_rsv) + 2) begin
      return;
    end
    if (fill_valid && cycle >= fill_release && !(fill_op.retried && tag_issue) &&
        (directed_arb || chance(
            85
        ) != 0)) begin
      e = int'(fill_op.entry);
      if (fill_op.retried != e_retried[e]) begin
        fail($sformatf("FILL of entry %0d retried flag %0d", e, fill_op.retried));
      end
      seen_retried_fills += int'(fill_op.retried);
      if (e_state[e] != E_LINE || e_fill_issued[e] || e_error[e] ||
          e_served[e] != e_targets[e].size()) begin
        fail($sformatf("FILL requested for entry %0d with targets unserved", e));
      end
      if (fill_op.req.line != e_line[e] || fill_op.req.domain != e_owner[e] ||
          fill_op.fill_dirty != e_dirty[e]) begin
        fail($sformatf("FILL op fields of entry %0d", e));
      end
      if (wb_pending_for(e_line[e]) || (wb_set_valid && wb_set_line == e_line[e])) begin
        fail("FILL issued during a writeback of its line");
      end
      e_fill_issued[e] = 1'b1;
      fill_issue_cycle[e_line[e]] = cycle;
      fill_issue = 1'b1;
      issue_valid = 1'b1;
      issue_op.op = OP_FILL;
      issue_op.entry = fill_op.entry;
      issue_op.req = fill_op.req;
      issue_op.fill_dirty = fill_op.fill_dirty;
    end else if (replay_valid && (directed_arb || chance(85) != 0)) begin
      e = int'(replay_op.entry);
      replay_issue = 1'b1;
      issue_valid = 1'b1;
      issue_op.entry = replay_op.entry;
      issue_op.req = replay_op.req;
      issue_op.ticket = replay_op.ticket;
      if (replay_is_probe) begin
        if (e_state[e] != E_LINE ||
            !((e_probe[e] == P_PENDING && walking) ||
              (e_probe[e] == P_DONE && probe_late[e] && cycle == walk_end_cycle))) begin
          fail($sformatf("probe requested for entry %0d", e));
        end
        if (replay_op.req.line != e_line[e]) begin
          fail("probe line");
        end
        e_probe[e]  = P_ISSUED;
        issue_op.op = OP_PROBE_OLD;
      end else begin
        if (e_state[e] != E_WAIT || !e_woken[e] || e_replay_issued[e]) begin
          fail($sformatf("replay requested for entry %0d before its predecessor", e));
        end
        serial = serial_of(replay_op.req);
        if (serial != e_serial[e] || replay_op.req.line != e_line[e]) begin
          fail("replay op fields");
        end
        e_replay_issued[e] = 1'b1;
        issue_op.op = OP_REPLAY;
      end
    end else if (new_queue.size() > 0 && tokens < MSHRS && cycle >= new_release &&
                 (directed_arb || chance(
            80
        ) != 0)) begin
      serial = new_queue.pop_front();
      new_issue_cycle[serial] = cycle;
      tokens++;
      peak_tokens = (tokens > peak_tokens) ? tokens : peak_tokens;
      issue_valid = 1'b1;
      issue_op.op = OP_NEW;
      issue_op.req.is_write = recs[serial].is_write;
      issue_op.req.is_error = recs[serial].is_error;
      issue_op.req.line = recs[serial].line;
      issue_op.req.full_line = recs[serial].full_line;
      issue_op.req.id = recs[serial].id;
      issue_op.req.order_slot = order_slot_t'(slot_of_id(recs[serial].id));
      issue_op.req.domain = recs[serial].domain;
      {issue_op.req.wdb_slot, issue_op.req.len} = SERIAL_BITS'(serial);
      admitted++;
    end
  endtask

  // downstream read address
  task automatic check_ar();
    int e;
    line_addr_t line;
    e = int'(arid);
    line = araddr[PA_BITS-1:OFFSET_BITS];
    if (arvalid && !ar_prev) begin
      if (wb_pending_for(line)) begin
        fail($sformatf("AR for line %h while its writeback waits", line));
      end
    end
    if (arvalid && e < MSHRS && e_fb_busy[e]) begin
      fail($sformatf("AR offered for entry %0d before the last FILL freed its slot", e));
    end
    if (arvalid && arready) begin
      if (arlen != 8'd1 || arsize != 3'd5 || arburst != 2'(BURST_INCR) || araddr[OFFSET_BITS-1:0] != '0) begin
        fail("AR attributes");
      end
      if (e >= MSHRS || e_state[e] != E_LINE || e_line[e] != line || !e_needs_read[e] ||
          e_ar_done[e] || e_probe[e] == P_ISSUED || e_probe[e] == P_PENDING) begin
        fail($sformatf("AR for entry %0d not expected", e));
      end else begin
        e_ar_done[e] = 1'b1;
        fill_events.push_back('{
                              cycle
                              + (
                              fixed_delay.exists
                              (
                                  line
                              ) ?
                              fixed_delay[line]
                              : int'(
                              $urandom_range(fill_delay_max, fill_delay_min)
                              )
                              ),
                              mshr_idx_t'(e), (chance(fill_error_pct) != 0)});
      end
      if (ar_count.exists(line)) begin
        ar_count[line]++;
      end else begin
        ar_count[line] = 1;
      end
    end
  endtask

  // token return
  task automatic check_release();
    int e;
    e = int'(dut.release_entry_r);
    if (e_state[e] != E_PEND) begin
      fail($sformatf("release of entry %0d not pending", e));
    end else if (release_domain != e_domain[e]) begin
      fail($sformatf("release domain %0d expected %0d", release_domain, e_domain[e]));
    end
    e_state[e] = E_FREE;
    tokens--;
  endtask

  // new request record
  function automatic int make_request(input bit is_write, input bit is_error, input bit full_line,
                                      input int id, input line_addr_t line, input int domain);
    int serial;
    serial = serial_next;
    if (recs[serial].used && !recs[serial].responded) begin
      return -1;
    end
    serial_next = (serial_next + 1) % SERIALS;
    recs[serial] = '{
        used: 1'b1,
        is_write: is_write,
        is_error: is_error,
        full_line: full_line,
        id: axi_id_t'(id),
        line: line,
        domain: owner_t'(domain),
        ticket: -1,
        decided: 1'b0,
        responded: 1'b0,
        first_kind: DEC_NONE
    };
    return serial;
  endfunction

  function automatic void random_request();
    int         serial;
    bit         is_write;
    line_addr_t line;
    is_write = chance(40) != 0;
    line = line_addr_t'(64'h100 + $urandom_range(line_pool - 1, 0));
    serial = make_request(
        is_write,
        chance(
            3
        ) != 0,
        is_write && chance(
            25
        ) != 0,
        int'($urandom_range(
            id_pool - 1, 0
        )),
        line,
        int'($urandom_range(
            DOMAINS - 1, 0))
    );
    if (serial >= 0) begin
      new_queue.push_back(serial);
    end
  endfunction

  // one cycle of every model, inputs settle in steps after the clock edge
  task automatic step();
    event_t ev;
    bit     cleared;
    bit     release_older[MSHRS];

    // data path and walker inputs
    fill_done_valid = 1'b0;
    fill_done_entry = '0;
    fill_done_err   = 1'b0;
    for (int i = 0; i < fill_events.size(); i++) begin
      if (fill_events[i].due <= cycle) begin
        fill_done_valid = 1'b1;
        fill_done_entry = fill_events[i].entry;
        fill_done_err   = fill_events[i].err;
        fill_events.delete(i);
        break;
      end
    end
    // the data path frees one entry's slot in command order, so only the oldest release of an
    // entry may leave
    fb_release_valid = 1'b0;
    fb_release_entry = '0;
    for (int e = 0; e < MSHRS; e++) begin
      release_older[e] = 1'b0;
    end
    for (int i = 0; i < release_events.size(); i++) begin
      if (release_events[i].due <= cycle && !release_older[release_events[i].entry]) begin
        fb_release_valid = 1'b1;
        fb_release_entry = release_events[i].entry;
        release_events.delete(i);
        break;
      end
      release_older[release_events[i].entry] = 1'b1;
    end
    for (int k = 0; k < WB_ENTRIES; k++) begin
      wb_line_valid[k] = tb_wb_valid[k];
      wb_line[k] = tb_wb_line[k];
    end
    wb_set_valid = 1'b0;
    wb_set_idx   = '0;
    wb_set_line  = '0;
    if (wb_announced) begin
      for (int k = 0; k < WB_ENTRIES; k++) begin
        if (!tb_wb_valid[k] && !wb_set_valid) begin
          wb_set_valid = 1'b1;
          wb_set_idx   = wb_idx_t'(k);
          wb_set_line  = wb_announced_line;
        end
      end
      if (!wb_set_valid) begin
        fail("announced writeback without a free entry");
      end
      wb_announced = 1'b0;
    end
    wb_clr_valid = 1'b0;
    wb_clr_idx   = '0;
    for (int k = 0; k < WB_ENTRIES; k++) begin
      if (tb_wb_valid[k] && tb_wb_clear_at[k] <= cycle && !wb_clr_valid) begin
        wb_clr_valid = 1'b1;
        wb_clr_idx   = wb_idx_t'(k);
      end
    end
    // The response counts take the reservations presented in the last cycle, the arbiter's and
    // the service's, and rise at once towards their goals as responses leave. An arbiter
    // stand-in reserves while one entry remains after every reservation on its way, two while the
    // file calls for space, and often while a count is above its goal to bring it down.
    if (cycle % 8 == 0) begin
      r_free_goal  = chance(75) != 0 ? $urandom_range(RQ_LINES, 2) : $urandom_range(1, 0);
      b_free_goal  = chance(75) != 0 ? $urandom_range(BQ_DEPTH, 2) : $urandom_range(1, 0);
      dq_drain_pct = chance(75) != 0 ? 100 : 20;
    end
    r_free = ($clog2(RQ_LINES + 1))
        '(take_free(int'(r_free), int'(tag_rsv_r) + int'(pick_rsv_r), r_free_goal, "R"));
    b_free = ($clog2(BQ_DEPTH + 1))
        '(take_free(int'(b_free), int'(tag_rsv_b) + int'(pick_rsv_b), b_free_goal, "B"));
    tag_rsv_r = tag_rsv_r_nxt;
    tag_rsv_b = tag_rsv_b_nxt;

    // The command queue takes an arbiter issue and a command at the edge after them, and drains
    // at most one command a cycle, slowly in some periods to keep it full.
    dq_used += int'(dq_last_issue) + int'(dq_last_mcmd);
    if (dq_used > DQ_DEPTH) begin
      fail($sformatf("command queue booked %0d slots of %0d", dq_used, DQ_DEPTH));
      dq_used = DQ_DEPTH;
    end
    if (dq_used > 0 && chance(dq_drain_pct) != 0) begin
      dq_used--;
    end
    dq_free = ($clog2(DQ_DEPTH + 1))'(DQ_DEPTH - dq_used);
    arready = chance(70) != 0;
    walk_step();

    // pipeline advance
    for (int s = 4; s > 1; s--) begin
      stage_op[s] = stage_op[s-1];
      stage_valid[s] = stage_valid[s-1];
    end
    stage_op[1] = issue_op;
    stage_valid[1] = issue_valid;
    compare_valid = stage_valid[3];
    compare_op = stage_valid[3] ? stage_op[3] : '0;
    decide_valid = stage_valid[4];
    decide_op = stage_valid[4] ? stage_op[4] : '0;
    tag_issue = stage_valid[1];
    dec_nxt = '0;
    decide_pre = '0;
    decide_class = '0;
    fill_issue = 1'b0;
    replay_issue = 1'b0;
    done_snap = tb_done;

    // a command commits at its pick and is queued ahead of this cycle's decision
    #1;
    if (mcmd_valid) begin
      check_mcmd();
    end
    if (!mcmd_valid && (pick_rsv_r || pick_rsv_b)) begin
      fail("reservation without a command");
    end
    if (mcmd_valid && pick_commit && pick_commit_write == mcmd.req.is_write &&
        pick_commit_slot == mcmd.req.order_slot) begin
      fail("pipeline and MSHR commits in one slot at one edge");
    end
    dq_rule_ok[1] = dq_rule_ok[0];
    dq_rule_ok[0] = int'(dq_free) > int'(tag_issue) + int'(dq_rsv);
    done_snap = tb_done;
    if (decide_valid) begin
      decide();
    end
    announce_writeback();
    drive_decide();
    pick_rsv_r = rsv_r;
    pick_rsv_b = rsv_b;
    pick_r_free = int'(r_free);
    pick_b_free = int'(b_free);
    pick_tag_rsv_r = tag_rsv_r;
    pick_tag_rsv_b = tag_rsv_b;
    tag_rsv_r_nxt = chance((int'(r_free) > r_free_goal) ? 90 : 30) != 0 &&
        (int'(r_free) >= int'(tag_rsv_r) + int'(r_booked) + int'(r_call) + 1);
    tag_rsv_b_nxt = !tag_rsv_r_nxt && chance((int'(b_free) > b_free_goal) ? 90 : 30) != 0 &&
        (int'(b_free) >= int'(tag_rsv_b) + int'(b_booked) + int'(b_call) + 1);
    pick_commit = dec_nxt.valid && (dec_nxt.kind == DEC_HIT || dec_nxt.kind == DEC_ERR);
    pick_commit_write = dec_nxt.req.is_write;
    pick_commit_slot = dec_nxt.ticket.slot;

    #1;
    check_decision();
    arbitrate();
    dq_last_issue = tag_issue;
    dq_last_mcmd  = mcmd_valid;
    check_ar();
    ar_prev = arvalid && !arready;
    if (release_valid) begin
      check_release();
    end
    if (fill_release_cycle == cycle &&
        !(release_valid && int'(dut.release_entry_r) == fill_release_entry)) begin
      fail($sformatf("token of entry %0d not released in the cycle after its FILL decision",
                     fill_release_entry));
    end
    if (fill_valid && e_fb_busy[fill_op.entry]) begin
      fail($sformatf("FILL offered for entry %0d before the last FILL freed its slot",
                     fill_op.entry));
    end
    for (int e = 0; e < MSHRS; e++) begin
      if (e_fb_busy[e] && e_state[e] == E_LINE && e_needs_read[e] && !e_ar_done[e]) begin
        seen_busy_holds++;
      end
    end

    // effects of this cycle's data path inputs
    if (fill_done_valid) begin
      seen_fill_errors += int'(fill_done_err);
      ev.entry = fill_done_entry;
      e_data_ready[ev.entry] = 1'b1;
      e_error[ev.entry] = fill_done_err;
    end
    if (fb_release_valid) begin
      if (e_fb_busy[fb_release_entry]) begin
        e_fb_busy[fb_release_entry] = 1'b0;
      end else if (e_state[fb_release_entry] != E_DRAIN) begin
        fail("fill buffer release of an entry not draining");
      end else begin
        free_entry(int'(fb_release_entry));
      end
    end
    cleared = wb_clr_valid;
    if (cleared) begin
      tb_wb_valid[wb_clr_idx] = 1'b0;
    end
    if (wb_set_valid) begin
      seen_wb_sets++;
      tb_wb_valid[wb_set_idx] = 1'b1;
      tb_wb_line[wb_set_idx] = wb_set_line;
      tb_wb_clear_at[wb_set_idx] = cycle + int'($urandom_range(60, 3));
    end
    if (generate_random && new_queue.size() < 4 && chance(60) != 0) begin
      random_request();
    end
  endtask

  // The early decision and class the tag pipeline registers for the op at the decide stage. Every
  // field that depends on the MSHR view is left for the file to fill in.
  task automatic drive_decide();
    op_t op;
    if (dec_nxt.valid && dec_nxt.op == OP_WALK && !decide_valid) begin
      decide_valid = 1'b1;
      decide_op = '0;
      decide_op.op = OP_WALK;
    end
    if (!decide_valid) begin
      return;
    end
    op = decide_op;
    if (op.op == OP_NEW || op.op == OP_REPLAY) begin
      decide_pre.valid = 1'b1;
      decide_pre.kind = DEC_HIT;
      decide_pre.op = op.op;
      decide_pre.req = op.req;
      decide_pre.entry = op.entry;
      decide_pre.src_entry = op.entry;
      decide_pre.ticket = op.ticket;
      decide_pre.first = op.op == OP_NEW;
      decide_pre.hit = dec_nxt.hit;
      decide_class.is_new = op.op == OP_NEW;
      decide_class.new_error = (op.op == OP_NEW) && op.req.is_error;
      decide_class.new_fresh = (op.op == OP_NEW) && !op.req.is_error;
      decide_class.lookup_hit = dec_nxt.hit;
      decide_class.lookup_miss = !dec_nxt.hit && !decide_class.new_error;
    end else begin
      decide_pre = dec_nxt;
    end
  endtask

  // the file's own decision against the expected one
  task automatic check_decision();
    dec_t got;
    got = dut.decision;
    if (got.valid != dec_nxt.valid || (got.valid && got.kind != dec_nxt.kind)) begin
      fail($sformatf(
           "decision %0d %s expected %0d %s",
           got.valid,
           got.kind.name(),
           dec_nxt.valid,
           dec_nxt.kind.name()
           ));
      return;
    end
    if (!got.valid) begin
      return;
    end
    if (got.op != dec_nxt.op || got.src_entry != dec_nxt.src_entry) begin
      fail("decision op or source entry");
    end
    if ((got.op == OP_NEW || got.op == OP_REPLAY) && got.ticket != dec_nxt.ticket) begin
      fail($sformatf(
           "decision ticket %0d/%0d expected %0d/%0d",
           got.ticket.slot,
           got.ticket.seq,
           dec_nxt.ticket.slot,
           dec_nxt.ticket.seq
           ));
    end
    if (got.kind inside {DEC_HIT_HOLD, DEC_ERR_HOLD, DEC_MISS_ALLOC, DEC_MISS_MERGE, DEC_WAIT} &&
        got.entry != dec_nxt.entry) begin
      fail($sformatf("decision entry %0d expected %0d", got.entry, dec_nxt.entry));
    end
    if (got.kind == DEC_MISS_MERGE && got.target != dec_nxt.target) begin
      fail("decision target");
    end
    if (got.kind == DEC_WAIT && (got.wait_pred != dec_nxt.wait_pred ||
                                 got.wait_on_wait != dec_nxt.wait_on_wait)) begin
      fail("decision wait predecessor");
    end
  endtask

  // A writeback entry is allocated at the edge after a decision that evicts a dirty line, so a due
  // writeback rides on a FILL decision or on a WALK decision in a cycle without one.
  task automatic announce_writeback();
    bit free_entry_seen;
    free_entry_seen = 1'b0;
    for (int k = 0; k < WB_ENTRIES; k++) begin
      if (!tb_wb_valid[k] && !(wb_set_valid && wb_set_idx == wb_idx_t'(k))) begin
        free_entry_seen = 1'b1;
      end
    end
    if (wb_events.size() == 0 || wb_events[0].due > cycle || !free_entry_seen) begin
      return;
    end
    if (dec_nxt.valid && dec_nxt.kind == DEC_FILL) begin
      dec_nxt.victim_valid = 1'b1;
      dec_nxt.victim_dirty = 1'b1;
    end else if (!dec_nxt.valid) begin
      dec_nxt.valid = 1'b1;
      dec_nxt.kind = DEC_WALK;
      dec_nxt.op = OP_WALK;
      dec_nxt.victim_valid = 1'b1;
      dec_nxt.victim_dirty = 1'b1;
    end else begin
      return;
    end
    wb_announced = 1'b1;
    wb_announced_line = wb_events[0].line;
    void'(wb_events.pop_front());
  endtask

  function automatic int take_free(input int count, input int taken, input int goal,
                                   input string name);
    int left;
    left = count - taken;
    if (left < 0) begin
      fail($sformatf("%s space booked %0d entries past the free count", name, -left));
      left = 0;
    end
    return (goal > left) ? goal : left;
  endfunction

  // walker stand-in: old lines leave one by one, the walk ends on an idle pipeline
  task automatic walk_step();
    bit probe_in_flight;
    line_addr_t key;
    if (!allow_walk) begin
      return;
    end
    if (!walking) begin
      if (chance(1) != 0 && cycle > 50) begin
        walking = 1'b1;
        seen_walks++;
        foreach (cache[k]) begin
          old_cache[k] = cache[k];
        end
        cache.delete();
        walk_counter = 0;
      end
      return;
    end
    walk_counter++;
    if (old_cache.num() > 0 && walk_counter % 40 == 0) begin
      void'(old_cache.first(key));
      if (old_cache[key]) begin
        schedule_writeback(key);
      end
      old_cache.delete(key);
    end
    probe_in_flight = 1'b0;
    for (int s = 1; s <= 4; s++) begin
      if (stage_valid[s] && stage_op[s].op == OP_PROBE_OLD) begin
        probe_in_flight = 1'b1;
      end
    end
    if (issue_valid && issue_op.op == OP_PROBE_OLD) begin
      probe_in_flight = 1'b1;
    end
    if (old_cache.num() == 0 && !probe_in_flight) begin
      walking = 1'b0;
      walk_end_cycle = cycle;
      for (int e = 0; e < MSHRS; e++) begin
        probe_late[e] = e_probe[e] == P_PENDING;
        if (e_probe[e] == P_PENDING) begin
          e_probe[e] = P_DONE;
        end
      end
    end
  endtask

  task automatic tick();
    @(posedge clk);
    #1;
    cycle++;
    step();
  endtask

  function automatic bit quiet();
    if (new_queue.size() > 0 || fill_events.size() > 0 || release_events.size() > 0 ||
        issue_valid) begin
      return 1'b0;
    end
    for (int s = 1; s <= 4; s++) begin
      if (stage_valid[s]) begin
        return 1'b0;
      end
    end
    for (int e = 0; e < MSHRS; e++) begin
      if (e_state[e] != E_FREE) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic run_until_quiet(input string name);
    int start;
    start = cycle;
    last_progress = cycle;
    while (!quiet()) begin
      tick();
      if (cycle - last_progress > STALL_LIMIT) begin
        fail($sformatf("%s: no progress for %0d cycles", name, STALL_LIMIT));
        for (int e = 0; e < MSHRS; e++) begin
          if (e_state[e] != E_FREE) begin
            $display("  entry %0d state %0d line %h targets %0d served %0d", e, e_state[e],
                     e_line[e], e_targets[e].size(), e_served[e]);
          end
        end
        $fatal(1, "deadlock");
      end
    end
    for (int i = 0; i < 8; i++) begin
      tick();
    end
  endtask

  // submit and wait for the first decision
  task automatic submit(input bit is_write, input bit full_line, input int id,
                        input line_addr_t line, input int domain, output int serial);
    serial = make_request(is_write, 1'b0, full_line, id, line, domain);
    new_queue.push_back(serial);
  endtask

  task automatic wait_decided(input int serial, input dec_e expected, input string name);
    int start;
    start = cycle;
    while (!recs[serial].decided) begin
      tick();
      if (cycle - start > 200) begin
        $fatal(1, "%s: serial %0d never decided", name, serial);
      end
    end
    if (recs[serial].first_kind != expected) begin
      fail($sformatf(
           "%s: decision %s expected %s", name, recs[serial].first_kind.name(), expected.name()));
    end
  endtask

  function automatic void expect_order(input int expected[$], input string name);
    int got[$];
    foreach (order_log[i]) begin
      foreach (expected[j]) begin
        if (order_log[i] == expected[j]) begin
          got.push_back(order_log[i]);
        end
      end
    end
    if (got != expected) begin
      fail($sformatf("%s: responses %p expected %p", name, got, expected));
    end
  endfunction

  // review case: a request that replays joins behind younger requests of its ID
  task automatic directed_replay_behind_younger();
    int p;
    int a;
    int b;
    int c[3];
    int d;
    int w;
    int f;
    line_addr_t z = line_addr_t'(64'h2000);
    line_addr_t x = line_addr_t'(64'h2001);
    line_addr_t y = line_addr_t'(64'h2002);
    order_log.delete();
    cache.delete();
    cache[y] = 1'b0;
    fill_events.delete();

    submit(1'b0, 1'b0, 3, z, 0, p);
    wait_decided(p, DEC_MISS_ALLOC, "P");
    cache[x] = 1'b0;
    submit(1'b0, 1'b0, 3, x, 1, a);
    wait_decided(a, DEC_HIT_HOLD, "A");
    cache.delete(x);
    submit(1'b0, 1'b0, 3, x, 2, b);
    wait_decided(b, DEC_MISS_ALLOC, "B");
    for (int i = 0; i < 3; i++) begin
      submit(i == 1, 1'b0, 3, x, i, c[i]);
      wait_decided(c[i], DEC_MISS_MERGE, "C");
    end
    submit(1'b0, 1'b0, 3, x, 3, d);
    wait_decided(d, DEC_WAIT, "D");
    submit(1'b0, 1'b0, 5, x, 0, w);
    wait_decided(w, DEC_WAIT, "W");
    submit(1'b0, 1'b0, 3, y, 1, f);
    wait_decided(f, DEC_HIT_HOLD, "F");
    run_until_quiet("replay behind younger");
    expect_order('{p, a, b, c[0], c[1], c[2], d, f}, "replay behind younger");
    if (!recs[w].responded) begin
      fail("W never responded");
    end
  endtask

  // review case: two domains miss on one line at once and share the entry
  task automatic directed_two_domains(input bit during_walk);
    int         r0;
    int         w1;
    line_addr_t line = line_addr_t'(during_walk ? 64'h3001 : 64'h3000);
    ar_count.delete();
    cache.delete();
    if (during_walk) begin
      old_cache.delete();
      old_cache[line] = 1'b1;
      walking = 1'b1;
    end
    r0 = make_request(1'b0, 1'b0, 1'b0, 1, line, 0);
    w1 = make_request(1'b1, 1'b0, 1'b0, 9, line, 1);
    new_queue.push_back(r0);
    new_queue.push_back(w1);
    wait_decided(r0, DEC_MISS_ALLOC, "first domain");
    wait_decided(w1, DEC_MISS_MERGE, "second domain");
    if (during_walk) begin
      while (old_cache.exists(
          line
      )) begin
        tick();
      end
      walking = 1'b0;
    end
    run_until_quiet("two domains");
    if (!recs[r0].responded || !recs[w1].responded) begin
      fail("two domains: a response is missing");
    end
    if (during_walk ? ar_count.exists(line) : (!ar_count.exists(line) || ar_count[line] != 1)) begin
      fail("two domains: memory reads of the shared line");
    end
    if (!cache.exists(line) && fill_events.size() == 0) begin
      $display("two domains: line bypassed");
    end
  endtask

  // design-review case: partial writes issued one to three cycles before and after the FILL pick
  // of their line, and four and five cycles before it
  task automatic directed_fill_pick_race();
    int         offsets  [8] = '{-5, -4, -3, -2, -1, 1, 2, 3};
    int         r;
    int         w;
    int         start;
    int         s_cycle;
    int         f_cycle;
    line_addr_t line;
    dec_e       expected;
    directed_arb = 1'b1;
    foreach (offsets[k]) begin
      line = line_addr_t'(64'h4000 + k);
      cache.delete();
      fill_release = 1 << 30;
      new_release  = 0;
      submit(1'b0, 1'b0, 2, line, 0, r);
      wait_decided(r, DEC_MISS_ALLOC, "race read");
      start = cycle;
      while (!(fill_valid && fill_op.req.line == line)) begin
        tick();
        if (cycle - start > 400) begin
          $fatal(1, "race: no FILL request for line %h", line);
        end
      end
      w = make_request(1'b1, 1'b0, 1'b0, 3, line, 1);
      if (offsets[k] < 0) begin
        new_queue.push_back(w);
        while (!new_issue_cycle.exists(
            w
        )) begin
          tick();
        end
        s_cycle = new_issue_cycle[w];
        fill_release = s_cycle - offsets[k];
        while (!fill_issue_cycle.exists(
            line
        )) begin
          tick();
        end
        f_cycle = fill_issue_cycle[line];
        if (offsets[k] >= -3 && f_cycle != s_cycle - offsets[k]) begin
          fail($sformatf(
               "race %0d: FILL issued %0d cycles after the write", offsets[k], f_cycle - s_cycle));
        end
      end else begin
        new_release  = 1 << 30;
        fill_release = 0;
        while (!fill_issue_cycle.exists(
            line
        )) begin
          tick();
        end
        f_cycle = fill_issue_cycle[line];
        new_release = f_cycle + offsets[k];
        new_queue.push_back(w);
        while (!new_issue_cycle.exists(
            w
        )) begin
          tick();
        end
        s_cycle = new_issue_cycle[w];
        if (s_cycle != f_cycle + offsets[k]) begin
          fail($sformatf(
               "race %0d: write issued %0d cycles after the FILL", offsets[k], s_cycle - f_cycle));
        end
      end

      // A write decides four cycles after its issue. One that decides before the FILL pick
      // merges, one between the pick and the FILL's decision waits, and one after it hits.
      if (offsets[k] > 0) begin
        expected = DEC_HIT;
      end else if (offsets[k] > -4) begin
        expected = DEC_WAIT;
      end else begin
        expected = DEC_MISS_MERGE;
      end
      wait_decided(w, expected, $sformatf("race %0d", offsets[k]));
      fill_release = 0;
      new_release  = 0;
      run_until_quiet($sformatf("race %0d", offsets[k]));
      if (!recs[r].responded || !recs[w].responded) begin
        fail($sformatf("race %0d: a response is missing", offsets[k]));
      end
      fill_issue_cycle.delete();
    end
    directed_arb = 1'b0;
  endtask

  // design-review case: a same-ID hit held in a lower entry than the miss it waits for
  task automatic directed_held_hit_lower_entry();
    int         a;
    int         m;
    int         h;
    int         ea;
    int         em;
    int         eh;
    int         start;
    line_addr_t la = line_addr_t'(64'h5000);
    line_addr_t lm = line_addr_t'(64'h5001);
    line_addr_t lh = line_addr_t'(64'h5002);
    directed_arb = 1'b1;
    order_log.delete();
    cache.delete();
    fixed_delay[la] = 6;
    fixed_delay[lm] = 300;
    submit(1'b0, 1'b0, 11, la, 0, a);
    wait_decided(a, DEC_MISS_ALLOC, "held hit: first miss");
    ea = line_entry_of(la);
    submit(1'b0, 1'b0, 7, lm, 1, m);
    wait_decided(m, DEC_MISS_ALLOC, "held hit: same-ID miss");
    em = line_entry_of(lm);
    start = cycle;
    while (e_state[ea] != E_FREE) begin
      tick();
      if (cycle - start > 200) begin
        $fatal(1, "held hit: entry %0d never freed", ea);
      end
    end
    cache[lh] = 1'b0;
    submit(1'b0, 1'b0, 7, lh, 2, h);
    wait_decided(h, DEC_HIT_HOLD, "held hit: same-ID hit");
    eh = -1;
    for (int e = 0; e < MSHRS; e++) begin
      if (e_state[e] == E_HELD && e_serial[e] == h) begin
        eh = e;
      end
    end
    if (eh < 0 || eh >= em) begin
      fail($sformatf("held hit: hit held in entry %0d, miss in %0d", eh, em));
    end
    run_until_quiet("held hit");
    expect_order('{m, h}, "held hit");
    fixed_delay.delete();
    directed_arb = 1'b0;
  endtask

  initial begin
    int seed;
    int count;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("requests=%d", count)) begin
      count = 4000;
    end
    if (!$value$plusargs("lines=%d", line_pool)) begin
      line_pool = 12;
    end
    if (!$value$plusargs("fill_max=%d", random_fill_max)) begin
      random_fill_max = 40;
    end
    void'($urandom(seed));
    $display("seed %0d requests %0d MSHRS %0d", seed, count, MSHRS);

    for (int e = 0; e < MSHRS; e++) begin
      e_state[e] = E_FREE;
      e_probe[e] = P_NONE;
    end
    tb_issue = '{default: 0};
    tb_done = '{default: 0};
    walking = 1'b0;
    compare_valid = 1'b0;
    compare_op = '0;
    decide_valid = 1'b0;
    decide_op = '0;
    dec_nxt = '0;
    fill_issue = 1'b0;
    replay_issue = 1'b0;
    arready = 1'b0;
    fill_done_valid = 1'b0;
    fill_done_entry = '0;
    fill_done_err = 1'b0;
    fb_release_valid = 1'b0;
    fb_release_entry = '0;
    wb_set_valid = 1'b0;
    wb_set_idx = '0;
    wb_set_line = '0;
    wb_clr_valid = 1'b0;
    wb_clr_idx = '0;
    wb_line_valid = '0;
    wb_line = '0;
    r_free = '0;
    b_free = '0;
    tag_rsv_r = 1'b0;
    tag_rsv_b = 1'b0;
    tag_rsv_r_nxt = 1'b0;
    tag_rsv_b_nxt = 1'b0;
    dq_free = ($clog2(DQ_DEPTH + 1))'(DQ_DEPTH);
    tag_issue = 1'b0;
    decide_pre = '0;
    decide_class = '0;
    issue_valid = 1'b0;
    issue_op = '0;
    for (int s = 0; s < 5; s++) begin
      stage_valid[s] = 1'b0;
      stage_op[s] = '0;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // directed cases
    fill_error_pct = 0;
    bypass_pct = 0;
    fill_delay_min = 150;
    fill_delay_max = 200;
    directed_replay_behind_younger();
    fill_delay_min = 4;
    fill_delay_max = 40;
    directed_two_domains(1'b0);
    directed_two_domains(1'b1);
    directed_fill_pick_race();
    directed_held_hit_lower_entry();

    // random traffic
    fill_error_pct = 6;
    bypass_pct = 10;
    retry_pct = 15;
    fill_delay_max = random_fill_max;
    allow_walk = 1'b1;
    generate_random = 1'b1;
    while (admitted < count) begin
      tick();
      if (cycle - last_progress > STALL_LIMIT) begin
        $fatal(1, "random: no progress for %0d cycles", STALL_LIMIT);
      end
    end
    generate_random = 1'b0;
    allow_walk = 1'b0;
    while (walking) begin
      allow_walk = 1'b1;
      tick();
      allow_walk = 1'b0;
    end
    run_until_quiet("random");

    // every admitted request answered once
    for (int s = 0; s < SERIALS; s++) begin
      if (recs[s].used && !recs[s].responded) begin
        fail($sformatf("serial %0d never responded", s));
      end
    end
    if (tokens != 0) begin
      fail($sformatf("%0d tokens not returned", tokens));
    end
    $display("admitted %0d responses %0d cycles %0d", admitted, responses, cycle);
    $display("peak tokens %0d of %0d", peak_tokens, MSHRS);
    $display("walks %0d fill errors %0d writebacks %0d waits on waits %0d waits again %0d",
             seen_walks, seen_fill_errors, seen_wb_sets, seen_wait_on_wait, seen_rewait);
    $display("retried FILLs issued %0d", seen_retried_fills);
    $display("entry cycles held behind a busy fill buffer slot %0d", seen_busy_holds);
    for (dec_e k = DEC_HIT; k <= DEC_FILL_RETRY; k = dec_e'(int'(k) + 1)) begin
      $display("  %-16s %0d", k.name(), seen_dec.exists(k) ? seen_dec[k] : 0);
      if (count > 0 && k != DEC_WALK && !seen_dec.exists(k)) begin
        fail($sformatf("decision %s never exercised", k.name()));
      end
    end
    for (mcmd_e k = MCMD_SERVE_READ; k <= MCMD_PUSH_ERR; k = mcmd_e'(int'(k) + 1)) begin
      $display("  %-16s %0d", k.name(), seen_mcmd.exists(k) ? seen_mcmd[k] : 0);
      if (count > 0 && !seen_mcmd.exists(k)) begin
        fail($sformatf("command %s never exercised", k.name()));
      end
    end
    if (count > 0 && !$test$plusargs(
            "sparse"
        ) && (seen_walks == 0 || seen_fill_errors == 0 || seen_wb_sets == 0 ||
              seen_wait_on_wait == 0 || seen_rewait == 0 || seen_retried_fills == 0 ||
              seen_busy_holds == 0)) begin
      fail("stimulus missed a case");
    end
    if (errors != 0 || responses != admitted) begin
      $fatal(1, "FAIL errors %0d", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
