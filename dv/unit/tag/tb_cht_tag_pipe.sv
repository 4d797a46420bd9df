module tb_cht_tag_pipe;
  import cht_pkg::*;

  localparam int unsigned R_FREE_BITS = $clog2(RQ_LINES + 1);
  localparam int unsigned B_FREE_BITS = $clog2(BQ_DEPTH + 1);
  localparam int unsigned DQ_FREE_BITS = $clog2(DQ_DEPTH + 1);

  typedef struct {
    mshr_op_t op;
    bit       probe;
  } replay_item_t;

  typedef struct {
    bank_t  bank;
    index_t set;
  } walk_item_t;

  typedef struct {
    op_t op;
    int  cycle;
  } flight_t;

  // dut ports
  logic                                        clk = 1'b0;
  logic                                        rst_n;
  logic                                        sweep_done;
  salt_t      [             1:0][       R-1:0] salt;
  logic                                        salts_valid;
  logic                                        epoch;
  logic                                        hold;
  logic                                        idle;
  logic       [            31:0]               lfsr_seed;
  logic                                        lfsr_load;
  logic                                        new_valid;
  req_t                                        new_req;
  logic                                        new_issue;
  logic                                        fill_valid;
  mshr_op_t                                    fill_op;
  logic                                        fill_issue;
  logic                                        replay_valid;
  mshr_op_t                                    replay_op;
  logic                                        replay_is_probe;
  logic                                        replay_issue;
  logic                                        walk_valid;
  bank_t                                       walk_bank;
  index_t                                      walk_set;
  logic                                        walk_issue;
  logic       [ R_FREE_BITS-1:0]               r_free;
  logic       [ B_FREE_BITS-1:0]               b_free;
  logic                                        rsv_r;
  logic                                        rsv_b;
  logic       [DQ_FREE_BITS-1:0]               dq_free;
  logic       [             1:0]               mshr_dq_rsv;
  logic                                        mshr_r_booked;
  logic                                        mshr_b_booked;
  logic                                        mshr_r_call;
  logic                                        mshr_b_call;
  logic                                        issue;
  logic       [       WB_BITS:0]               wb_free;
  logic                                        rsv_wb;
  logic                                        compare_valid;
  op_t                                         compare_op;
  logic                                        decide_valid;
  op_t                                         decide_op;
  mshr_view_t                                  view;
  dec_t                                        decide_pre;
  dec_class_t                                  decide_class;
  dec_t                                        dec_nxt;
  dec_t                                        dec;
  way_mask_t  [     DOMAINS-1:0]               way_mask;
  logic       [     DOMAINS-1:0][OCC_BITS-1:0] occ_cap;
  logic       [     DOMAINS-1:0][OCC_BITS-1:0] occupancy;

  always #5 clk = ~clk;

  cht_tag_pipe dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .o_sweep_done     (sweep_done),
      .i_salt           (salt),
      .i_salts_valid    (salts_valid),
      .i_epoch          (epoch),
      .i_hold           (hold),
      .o_idle           (idle),
      .i_lfsr_seed      (lfsr_seed),
      .i_lfsr_load      (lfsr_load),
      .i_new_valid      (new_valid),
      .i_new_req        (new_req),
      .o_new_issue      (new_issue),
      .i_fill_valid     (fill_valid),
      .i_fill_op        (fill_op),
      .o_fill_issue     (fill_issue),
      .i_replay_valid   (replay_valid),
      .i_replay_op      (replay_op),
      .i_replay_is_probe(replay_is_probe),
      .o_replay_issue   (replay_issue),
      .i_walk_valid     (walk_valid),
      .i_walk_bank      (walk_bank),
      .i_walk_set       (walk_set),
      .o_walk_issue     (walk_issue),
      .i_r_free         (r_free),
      .i_b_free         (b_free),
      .o_rsv_r          (rsv_r),
      .o_rsv_b          (rsv_b),
      .i_dq_free        (dq_free),
      .i_mshr_dq_rsv    (mshr_dq_rsv),
      .i_mshr_r_booked  (mshr_r_booked),
      .i_mshr_b_booked  (mshr_b_booked),
      .i_mshr_r_call    (mshr_r_call),
      .i_mshr_b_call    (mshr_b_call),
      .o_issue          (issue),
      .i_wb_free        (wb_free),
      .o_rsv_wb         (rsv_wb),
      .o_compare_valid  (compare_valid),
      .o_compare_op     (compare_op),
      .o_decide_valid   (decide_valid),
      .o_decide_op      (decide_op),
      .i_mshr_view      (view),
      .o_decide_pre     (decide_pre),
      .o_decide_class   (decide_class),
      .o_dec            (dec),
      .i_way_mask       (way_mask),
      .i_occ_cap        (occ_cap),
      .o_occupancy      (occupancy)
  );

  // decision as the MSHR file and the data path form it from the early decision ports
  assign dec_nxt = dec_final(decide_valid, decide_pre, decide_class, view);

  // stimulus queues
  req_t                         new_q           [          $];
  mshr_op_t                     fill_q          [          $];
  replay_item_t                 replay_q        [          $];
  walk_item_t                   walk_q          [          $];
  flight_t                      flight          [          $];
  flight_t                      issued          [          $];
  dec_t                         decided         [          $];
  int                           retried_issues  [          $];

  // salts as the model sees them
  logic         [         63:0] salt_left       [          2] [   R];
  index_t                       salt_right      [          2] [   R];

  // golden tag state
  tag_entry_t                   m_tag           [          R] [SETS] [WAYS];
  bit                           m_valid         [          R] [SETS] [WAYS];
  bit                           m_dirty         [          R] [SETS] [WAYS];
  logic         [PLRU_BITS-1:0] m_plru          [          R] [SETS];
  logic         [         31:0] m_lfsr;
  int                           m_occ           [    DOMAINS];

  // mshr view stand-in
  mshr_view_t                   line_view       [line_addr_t];
  bit                           not_due         [line_addr_t];
  bit                           fill_pending    [line_addr_t];
  ticket_t                      ticket_count;
  mshr_idx_t                    free_count;

  // arbiter reference
  int                           cycle;
  int                           release_cycle;
  bit                           fill_ago        [          3];
  bit                           prev_issue;
  bit                           prev_fill_open;
  bit                           prev_other_ok;
  bit                           prev_rsv_r;
  bit                           prev_rsv_b;
  bit                           prev_rsv_wb;
  int                           retries;
  int                           starve;
  bit                           random_free;
  bit                           prev_dec_valid;
  dec_t                         prev_dec;
  bit                           victim_due;
  tag_entry_t                   victim_expected;
  string                        victim_kind;

  int                           errors;
  int                           decisions;
  int                           kind_count      [         16];
  index_t                       hot_key;

  // last decision seen per line, for directed checks
  dec_t                         last_dec;

  // row the op decided one cycle ahead may write, a hit counted even when it waits
  int                           ahead_cycle;
  int                           ahead_bank;
  int                           ahead_set;
  int                           decide_cycle;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // hash from the lfsr column definition
  function automatic index_t model_hash(tag_t tag, logic [63:0] left);
    logic   [63:0] state;
    index_t        h;
    logic          feedback;
    state = left;
    h     = '0;
    for (int j = 0; j < TAG_BITS; j++) begin
      if (tag[j]) begin
        h = h ^ state[INDEX_BITS-1:0];
      end
      feedback = state[63] ^ state[62] ^ state[60] ^ state[59];
      state = {state[62:0], feedback};
    end
    return h;
  endfunction

  function automatic keystream_t model_ks(logic [63:0] left);
    keystream_t        ks;
    logic       [63:0] state;
    logic              feedback;
    ks = '0;
    for (int m = 0; m < INDEX_BITS; m++) begin
      ks[INDEX_BITS-1-m] = left[m];
    end
    state = left;
    for (int k = 1; k < TAG_BITS; k++) begin
      feedback = state[63] ^ state[62] ^ state[60] ^ state[59];
      state = {state[62:0], feedback};
      ks[INDEX_BITS-1+k] = state[0];
    end
    return ks;
  endfunction

  function automatic index_t model_set(line_addr_t line, int e, int bank);
    tag_t   tag;
    index_t index;
    tag   = line[LINE_ADDR_BITS-1:INDEX_BITS];
    index = line[INDEX_BITS-1:0];
    return model_hash(tag, salt_left[e][bank]) ^ salt_right[e][bank] ^ index;
  endfunction

  // tree plru, node n has children 2n+1 and 2n+2, a 1 sends the victim right
  function automatic logic [PLRU_BITS-1:0] model_touch(logic [PLRU_BITS-1:0] plru, int way);
    int node;
    int low;
    int span;
    node = 0;
    low  = 0;
    span = WAYS;
    while (span > 1) begin
      span = span / 2;
      if (way >= low + span) begin
        plru[node] = 1'b0;
        node = 2 * node + 2;
        low = low + span;
      end else begin
        plru[node] = 1'b1;
        node = 2 * node + 1;
      end
    end
    return plru;
  endfunction

  function automatic int model_victim(logic [PLRU_BITS-1:0] plru, logic [WAYS-1:0] eligible);
    int node;
    int low;
    int span;
    bit left_has;
    bit right_has;
    node = 0;
    low  = 0;
    span = WAYS;
    while (span > 1) begin
      span      = span / 2;
      left_has  = 0;
      right_has = 0;
      for (int w = 0; w < span; w++) begin
        left_has  = left_has | eligible[low+w];
        right_has = right_has | eligible[low+span+w];
      end
      if (!left_has || (plru[node] && right_has)) begin
        node = 2 * node + 2;
        low  = low + span;
      end else begin
        node = 2 * node + 1;
      end
    end
    return low;
  endfunction

  function automatic logic [31:0] model_lfsr_step8(logic [31:0] state);
    for (int k = 0; k < 8; k++) begin
      state = state[0] ? ((state >> 1) ^ 32'h8020_0003) : (state >> 1);
    end
    return state;
  endfunction

  function automatic int draw_of(logic [31:0] state);
    return (R > 1) ? int'(state % R) : 0;
  endfunction

  // lookup in the model, returns 1 on a hit
  function automatic bit model_lookup(line_addr_t line, int e, output int bank, output int set,
                                      output int way);
    tag_t tag;
    int   hits;
    tag  = line[LINE_ADDR_BITS-1:INDEX_BITS];
    hits = 0;
    bank = 0;
    set  = 0;
    way  = 0;
    for (int i = 0; i < R; i++) begin
      int s;
      s = int'(model_set(line, e, i));
      for (int w = 0; w < WAYS; w++) begin
        if (m_valid[i][s][w] && m_tag[i][s][w].tag == tag && m_tag[i][s][w].epoch == e[0]) begin
          hits++;
          bank = i;
          set  = s;
          way  = w;
        end
      end
    end
    if (hits > 1) begin
      fail($sformatf("model holds line %h %0d times", line, hits));
    end
    return hits != 0;
  endfunction

  function automatic bit resident(line_addr_t line);
    int b;
    int s;
    int w;
    return model_lookup(line, int'(epoch), b, s, w);
  endfunction

  function automatic mshr_view_t view_of(op_t op);
    mshr_view_t v;
    v = '0;
    if (line_view.exists(op.req.line)) begin
      v = line_view[op.req.line];
    end
    v.due         = !not_due.exists(op.req.line);
    v.next_ticket = ticket_count;
    v.free_entry  = free_count;
    return v;
  endfunction

  // expected decision of one op against the model, applied to the model
  function automatic void model_decide(op_t op, mshr_view_t v, dec_t got);
    dec_t exp;
    bit   hit;
    int   bank;
    int   set;
    int   way;
    bit   check_slot;
    bit   check_hit;
    bit   written;
    exp        = '0;
    written    = 0;
    exp.valid  = 1'b1;
    exp.op     = op.op;
    check_slot = 0;
    check_hit  = 0;
    hit        = 0;
    case (op.op)
      OP_NEW, OP_REPLAY: begin
        hit           = model_lookup(op.req.line, int'(epoch), bank, set, way);
        written       = hit && !(op.op == OP_NEW && op.req.is_error);
        exp.first     = (op.op == OP_NEW);
        exp.ticket    = (op.op == OP_NEW) ? v.next_ticket : op.ticket;
        exp.entry     = (op.op == OP_NEW) ? v.free_entry : op.entry;
        exp.src_entry = (op.op == OP_NEW) ? '0 : op.entry;
        exp.wait_pred = v.line_entry;
        if (op.op == OP_NEW && op.req.is_error) begin
          exp.kind = v.due ? DEC_ERR : DEC_ERR_HOLD;
          hit = 0;
          check_hit = 1;
        end else if (op.op == OP_NEW && v.wait_hit) begin
          exp.kind = DEC_WAIT;
          exp.wait_pred = v.wait_tail;
          exp.wait_on_wait = 1'b1;
          hit = 0;
        end else if (hit) begin
          exp.kind   = v.due ? DEC_HIT : DEC_HIT_HOLD;
          exp.bank   = bank_t'(bank);
          exp.set    = index_t'(set);
          exp.way    = way_t'(way);
          check_slot = 1;
          check_hit  = 1;
          m_plru[bank][set] = model_touch(m_plru[bank][set], way);
          if (op.req.is_write) begin
            m_dirty[bank][set][way] = 1;
          end
        end else begin
          check_hit = 1;
          if (v.line_hit && v.line_accepts) begin
            exp.kind   = DEC_MISS_MERGE;
            exp.entry  = v.line_entry;
            exp.target = v.line_next_target;
          end else if (v.line_hit) begin
            exp.kind = DEC_WAIT;
          end else begin
            exp.kind = DEC_MISS_ALLOC;
          end
        end
        exp.hit = hit;
      end
      OP_FILL: begin
        logic [WAYS-1:0] invalid;
        int              victim_way;
        bit              retry;
        if (model_lookup(op.req.line, int'(epoch), bank, set, way)) begin
          fail($sformatf("fill of resident line %h", op.req.line));
        end
        retry = (ahead_cycle == decide_cycle - 1) &&
            (int'(model_set(op.req.line, int'(epoch), ahead_bank)) == ahead_set);
        exp.entry = op.entry;
        exp.src_entry = op.entry;
        if (retry) begin
          exp.kind = DEC_FILL_RETRY;
        end else begin
          m_lfsr = model_lfsr_step8(m_lfsr);
          bank = draw_of(m_lfsr);
          set = int'(model_set(op.req.line, int'(epoch), bank));
          invalid = '0;
          for (int w = WAYS - 1; w >= 0; w--) begin
            invalid[w] = !m_valid[bank][set][w];
          end
          victim_way = -1;
          for (int w = WAYS - 1; w >= 0; w--) begin
            if (invalid[w]) begin
              victim_way = w;
            end
          end
          if (victim_way < 0) begin
            victim_way = model_victim(m_plru[bank][set], '1);
          end
          way              = victim_way;
          exp.kind         = DEC_FILL;
          exp.bank         = bank_t'(bank);
          exp.set          = index_t'(set);
          exp.way          = way_t'(way);
          exp.victim_valid = m_valid[bank][set][way];
          exp.victim_dirty = m_valid[bank][set][way] && m_dirty[bank][set][way];
          exp.victim       = m_tag[bank][set][way];
          check_slot       = 1;
          written          = 1;
          if (m_valid[bank][set][way]) begin
            m_occ[m_tag[bank][set][way].owner]--;
          end
          m_tag[bank][set][way] = '{
              tag: op.req.line[LINE_ADDR_BITS-1:INDEX_BITS],
              epoch: epoch,
              owner: op.req.domain
          };
          m_valid[bank][set][way] = 1;
          m_dirty[bank][set][way] = op.fill_dirty;
          m_plru[bank][set] = model_touch(m_plru[bank][set], way);
          m_occ[op.req.domain]++;
          fill_pending.delete(op.req.line);
        end
      end
      OP_PROBE_OLD: begin
        hit           = model_lookup(op.req.line, int'(!epoch), bank, set, way);
        exp.entry     = op.entry;
        exp.src_entry = op.entry;
        exp.hit       = hit;
        check_hit     = 1;
        exp.kind      = hit ? DEC_PROBE_HIT : DEC_PROBE_MISS;
        written       = hit;
        if (hit) begin
          exp.bank                = bank_t'(bank);
          exp.set                 = index_t'(set);
          exp.way                 = way_t'(way);
          exp.line_dirty          = m_dirty[bank][set][way];
          exp.line_owner          = m_tag[bank][set][way].owner;
          check_slot              = 1;
          m_valid[bank][set][way] = 0;
          m_occ[m_tag[bank][set][way].owner]--;
        end
      end
      OP_WALK: begin
        int dirty_old;
        int first_dirty;
        bank        = int'(op.walk_bank);
        set         = int'(op.walk_set);
        dirty_old   = 0;
        first_dirty = -1;
        for (int w = 0; w < WAYS; w++) begin
          if (m_valid[bank][set][w] && m_tag[bank][set][w].epoch != epoch && m_dirty[bank][set][w]) begin
            dirty_old++;
            if (first_dirty < 0) begin
              first_dirty = w;
            end
          end
        end
        exp.kind         = DEC_WALK;
        exp.bank         = bank_t'(bank);
        exp.set          = index_t'(set);
        exp.walk_clean   = (dirty_old <= 1);
        exp.victim_valid = (dirty_old > 0);
        exp.victim_dirty = (dirty_old > 0);
        if (dirty_old > 0) begin
          exp.way    = way_t'(first_dirty);
          exp.victim = m_tag[bank][set][first_dirty];
          check_slot = 1;
        end
        for (int w = 0; w < WAYS; w++) begin
          if (m_valid[bank][set][w] && m_tag[bank][set][w].epoch != epoch &&
              (!m_dirty[bank][set][w] || w == first_dirty)) begin
            written = 1;
            m_valid[bank][set][w] = 0;
            m_occ[m_tag[bank][set][w].owner]--;
          end
        end
      end
      default: fail("decision for an empty op");
    endcase

    // the row this op may write, for a fill decided in the next cycle
    ahead_cycle = written ? decide_cycle : -2;
    ahead_bank  = bank;
    ahead_set   = set;

    // compare
    if (got.kind != exp.kind) begin
      fail($sformatf(
           "op %s line %h kind %s expected %s",
           op.op.name(),
           op.req.line,
           got.kind.name(),
           exp.kind.name()
           ));
      return;
    end
    if (got.op != exp.op || got.req != op.req) begin
      fail("decision carries another op");
    end
    if (check_hit && got.hit != exp.hit) begin
      fail($sformatf("%s hit %0d expected %0d", exp.kind.name(), got.hit, exp.hit));
    end
    if (check_slot && (got.bank != exp.bank || got.set != exp.set || got.way != exp.way)) begin
      fail($sformatf(
           "%s slot %0d/%h/%0d expected %0d/%h/%0d",
           exp.kind.name(),
           got.bank,
           got.set,
           got.way,
           exp.bank,
           exp.set,
           exp.way
           ));
    end
    if (exp.kind inside {DEC_WALK}) begin
      if (got.bank != exp.bank || got.set != exp.set || got.walk_clean != exp.walk_clean) begin
        fail($sformatf(
             "walk %0d/%h clean %0d expected %0d", got.bank, got.set, got.walk_clean, exp.walk_clean
             ));
      end
    end
    // the victim tag is checked on the port here and a cycle later in the decision register
    if (exp.kind inside {DEC_FILL, DEC_WALK} && exp.victim_valid && got.victim != exp.victim) begin
      fail("victim tag on the decision port");
    end
    if (exp.kind inside {DEC_FILL, DEC_WALK}) begin
      if (got.victim_valid != exp.victim_valid || got.victim_dirty != exp.victim_dirty) begin
        fail($sformatf(
             "%s victim %0d/%0d expected %0d/%0d",
             exp.kind.name(),
             got.victim_valid,
             got.victim_dirty,
             exp.victim_valid,
             exp.victim_dirty
             ));
      end
      victim_due      = exp.victim_valid;
      victim_expected = exp.victim;
      victim_kind     = exp.kind.name();
    end
    if (exp.kind == DEC_PROBE_HIT &&
        (got.line_dirty != exp.line_dirty || got.line_owner != exp.line_owner)) begin
      fail("probe hit line state");
    end
    if (op.op inside {OP_NEW, OP_REPLAY}) begin
      if (got.ticket != exp.ticket || got.first != exp.first) begin
        fail("ticket or first");
      end
      if (exp.kind inside {DEC_MISS_ALLOC, DEC_MISS_MERGE, DEC_WAIT, DEC_HIT_HOLD, DEC_ERR_HOLD} &&
          got.entry != exp.entry) begin
        fail($sformatf("%s entry %0d expected %0d", exp.kind.name(), got.entry, exp.entry));
      end
      if (exp.kind == DEC_MISS_MERGE && got.target != exp.target) begin
        fail("merge target");
      end
      if (exp.kind == DEC_WAIT &&
          (got.wait_pred != exp.wait_pred || got.wait_on_wait != exp.wait_on_wait)) begin
        fail("wait predecessor");
      end
    end
    if (op.op inside {OP_REPLAY, OP_FILL, OP_PROBE_OLD} && got.src_entry != exp.src_entry) begin
      fail("source entry");
    end
    if (op.op inside {OP_FILL, OP_PROBE_OLD} && got.entry != exp.entry) begin
      fail("entry of an mshr op");
    end
  endfunction

  // arbiter reference, computed from the inputs of this cycle
  function automatic void expect_grant(output bit exp_new, output bit exp_fill,
                                       output bit exp_replay, output bit exp_walk,
                                       output bit open, output bit other_ok);
    bit r_ok;
    bit b_ok;
    bit wb_ok;
    bit fill_gap;
    bit fill_gives_way;
    // each count shows the reservations of the previous cycle one cycle late, and target service
    // may take the last response entry while it calls for one
    r_ok = int'(r_free) >= int'(prev_rsv_r) + int'(mshr_r_booked) + int'(mshr_r_call) + 1;
    b_ok = int'(b_free) >= int'(prev_rsv_b) + int'(mshr_b_booked) + int'(mshr_b_call) + 1;
    wb_ok = wb_free > prev_rsv_wb;
    open = (cycle >= release_cycle + int'(SETS)) && salts_valid && !hold &&
        int'(dq_free) >= int'(prev_issue) + int'(mshr_dq_rsv) + 2 && !fill_ago[2];
    fill_gap = fill_valid && wb_ok && fill_op.retried && prev_issue;
    // a fill after a fill's open slot gives way when a replay or new op could issue a cycle ago
    other_ok = (replay_valid && (replay_is_probe || (replay_op.req.is_write ? b_ok : r_ok))) ||
        (new_valid && (new_req.is_write ? b_ok : r_ok));
    fill_gives_way = prev_fill_open && !fill_op.retried && prev_other_ok;
    exp_new = 0;
    exp_fill = 0;
    exp_replay = 0;
    exp_walk = 0;
    if (!open) begin
      return;
    end
    // a retried fill behind a grant waits for an empty slot, which only a starved walk may take
    if (walk_valid && wb_ok && starve >= int'(WALK_STARVE_SLOTS)) begin
      exp_walk = 1;
    end else if (fill_gap) begin
      return;
    end else if (fill_valid && wb_ok && !fill_gives_way) begin
      exp_fill = 1;
    end else if (replay_valid && (replay_is_probe || (replay_op.req.is_write ? b_ok : r_ok))) begin
      exp_replay = 1;
    end else if (new_valid && (new_req.is_write ? b_ok : r_ok)) begin
      exp_new = 1;
    end else if (walk_valid && wb_ok) begin
      exp_walk = 1;
    end
  endfunction

  // inputs for this cycle
  task automatic drive();
    new_valid = new_q.size() != 0;
    new_req = new_valid ? new_q[0] : '0;
    fill_valid = fill_q.size() != 0;
    fill_op = fill_valid ? fill_q[0] : '0;
    replay_valid = replay_q.size() != 0;
    replay_op = replay_valid ? replay_q[0].op : '0;
    replay_is_probe = replay_valid ? replay_q[0].probe : 1'b0;
    walk_valid = walk_q.size() != 0;
    walk_bank = walk_valid ? walk_q[0].bank : '0;
    walk_set = walk_valid ? walk_q[0].set : '0;
    if (random_free) begin
      // a count never drops below the reservation still arriving at it
      r_free = ($urandom_range(3) == 0) ? '0 : R_FREE_BITS'($urandom_range(RQ_LINES, 1));
      b_free = ($urandom_range(3) == 0) ? '0 : B_FREE_BITS'($urandom_range(BQ_DEPTH, 1));
      dq_free = ($urandom_range(7) == 0) ? '0 : DQ_FREE_BITS'($urandom_range(DQ_DEPTH, 1));
      mshr_dq_rsv = 2'($urandom_range(3) == 0 ? $urandom_range(2, 1) : 0);
      mshr_r_booked = $urandom_range(3) == 0;
      mshr_b_booked = !mshr_r_booked && $urandom_range(3) == 0;
      mshr_r_call = $urandom_range(1) == 0;
      mshr_b_call = $urandom_range(1) == 0;
      wb_free = ($urandom_range(3) == 0) ? '0 : (WB_BITS + 1)'($urandom_range(WB_ENTRIES, 1));
      if (int'(r_free) < int'(prev_rsv_r) + int'(mshr_r_booked)) begin
        r_free = R_FREE_BITS'(int'(prev_rsv_r) + int'(mshr_r_booked));
      end
      if (int'(b_free) < int'(prev_rsv_b) + int'(mshr_b_booked)) begin
        b_free = B_FREE_BITS'(int'(prev_rsv_b) + int'(mshr_b_booked));
      end
      dq_free = (prev_issue && dq_free == '0) ? DQ_FREE_BITS'(1) : dq_free;
      wb_free = (prev_rsv_wb && wb_free == '0) ? (WB_BITS + 1)'(1) : wb_free;
    end else begin
      r_free = R_FREE_BITS'(RQ_LINES);
      b_free = B_FREE_BITS'(BQ_DEPTH);
      dq_free = DQ_FREE_BITS'(DQ_DEPTH);
      mshr_dq_rsv = '0;
      mshr_r_booked = 1'b0;
      mshr_b_booked = 1'b0;
      mshr_r_call = 1'b0;
      mshr_b_call = 1'b0;
      wb_free = (WB_BITS + 1)'(WB_ENTRIES);
    end
    view = decide_valid ? view_of(decide_op) : '0;
  endtask

  // outputs of this cycle, sampled before the edge
  task automatic sample ();
    bit       exp_new;
    bit       exp_fill;
    bit       exp_replay;
    bit       exp_walk;
    bit       exp_open;
    bit       exp_other_ok;
    op_t      op;
    bit       reoffer;
    mshr_op_t reoffer_op;

    if (!rst_n) begin
      return;
    end
    reoffer = 0;

    // sweep
    if (sweep_done != (cycle >= release_cycle + int'(SETS))) begin
      fail($sformatf("sweep done %0d after %0d cycles", sweep_done, cycle - release_cycle));
    end

    // idle
    if (idle != (flight.size() == 0 && !prev_dec_valid)) begin
      fail("idle flag");
    end

    // the decision register holds the decision of the previous cycle, with its victim tag
    if (victim_due && dec.victim != victim_expected) begin
      fail($sformatf("%s victim %h expected %h", victim_kind, dec.victim, victim_expected));
    end
    victim_due = 0;
    prev_dec.victim = dec.victim;
    if (dec.valid != prev_dec_valid || (prev_dec_valid && dec != prev_dec)) begin
      fail("decision register differs from the previous decision");
    end
    prev_dec_valid = dec_nxt.valid;
    prev_dec = dec_nxt;

    // registered issue and reservations of the previous cycle
    if (issue != prev_issue || rsv_r != prev_rsv_r || rsv_b != prev_rsv_b || rsv_wb != prev_rsv_wb)
    begin
      fail($sformatf(
           "registered issue and reservations %b%b%b%b expected %b%b%b%b",
           issue,
           rsv_r,
           rsv_b,
           rsv_wb,
           prev_issue,
           prev_rsv_r,
           prev_rsv_b,
           prev_rsv_wb
           ));
    end

    // decision
    if (dec_nxt.valid) begin
      if (flight.size() == 0) begin
        fail("decision without an op");
      end else begin
        flight_t f;
        f = flight.pop_front();
        if (cycle != f.cycle + 4) begin
          fail($sformatf("decision %0d cycles after issue", cycle - f.cycle));
        end
        if (!decide_valid || decide_op != f.op) begin
          fail("decide stage op");
        end
        if (flight.size() != 0 && flight[0].cycle == f.cycle + 1 &&
            (!compare_valid || compare_op != flight[0].op)) begin
          fail("compare stage op");
        end
        decide_cycle = cycle;
        model_decide(f.op, view, dec_nxt);
        decisions++;
        kind_count[int'(dec_nxt.kind)]++;
        last_dec = dec_nxt;
        decided.push_back(dec_nxt);
        if (f.op.op == OP_NEW) begin
          ticket_count.seq++;
          free_count++;
        end
        // the MSHR file offers a retried fill again, flagged, from the next cycle
        if (dec_nxt.kind == DEC_FILL_RETRY) begin
          reoffer = 1;
          reoffer_op = '{
              entry: f.op.entry,
              req: f.op.req,
              ticket: f.op.ticket,
              fill_dirty: f.op.fill_dirty,
              retried: 1'b1
          };
          retries++;
        end
      end
    end else if (decide_valid) begin
      fail("decide stage without a decision");
    end

    // issue
    expect_grant(exp_new, exp_fill, exp_replay, exp_walk, exp_open, exp_other_ok);
    if ({new_issue, fill_issue, replay_issue, walk_issue} != {exp_new, exp_fill, exp_replay, exp_walk})
    begin
      fail($sformatf(
           "issue %b%b%b%b expected %b%b%b%b (en %0d bubble %0d dq %0d wb %0d)",
           new_issue,
           fill_issue,
           replay_issue,
           walk_issue,
           exp_new,
           exp_fill,
           exp_replay,
           exp_walk,
           dut.arb_enable,
           dut.fill_bubble,
           dq_free,
           wb_free
           ));
    end
    prev_issue = exp_new || exp_fill || exp_replay || exp_walk;
    if (exp_open) begin
      prev_fill_open = exp_fill;
    end
    prev_other_ok = exp_other_ok;
    prev_rsv_r = (exp_new && !new_req.is_write) ||
        (exp_replay && !replay_is_probe && !replay_op.req.is_write);
    prev_rsv_b = (exp_new && new_req.is_write) ||
        (exp_replay && !replay_is_probe && replay_op.req.is_write);
    prev_rsv_wb = exp_fill || exp_walk;

    op = '0;
    if (exp_new) begin
      op.op  = OP_NEW;
      op.req = new_q.pop_front();
    end else if (exp_fill) begin
      mshr_op_t m;
      m = fill_q.pop_front();
      op.op = OP_FILL;
      op.req = m.req;
      op.entry = m.entry;
      op.ticket = m.ticket;
      op.fill_dirty = m.fill_dirty;
      if (m.retried) begin
        retried_issues.push_back(cycle);
      end
    end else if (exp_replay) begin
      replay_item_t m;
      m = replay_q.pop_front();
      op.op = m.probe ? OP_PROBE_OLD : OP_REPLAY;
      op.req = m.op.req;
      op.entry = m.op.entry;
      op.ticket = m.op.ticket;
    end else if (exp_walk) begin
      walk_item_t m;
      m = walk_q.pop_front();
      op.op = OP_WALK;
      op.walk_bank = m.bank;
      op.walk_set = m.set;
    end
    if (op.op != OP_NONE) begin
      flight.push_back('{op: op, cycle: cycle});
      issued.push_back('{op: op, cycle: cycle});
    end

    if (reoffer) begin
      fill_q.push_front(reoffer_op);
    end

    // fill history for the tag write bubble
    fill_ago[2] = fill_ago[1];
    fill_ago[1] = fill_ago[0];
    fill_ago[0] = exp_fill;

    // starvation reference
    if (!walk_valid || exp_walk) begin
      starve = 0;
    end else if (exp_new || exp_fill || exp_replay) begin
      starve = (starve < int'(WALK_STARVE_SLOTS)) ? starve + 1 : starve;
    end
  endtask

  // drive after each rising edge and check just before the next one
  initial begin
    @(posedge clk);
    forever begin
      #2;
      drive();
      #6;
      sample ();
      cycle++;
      @(posedge clk);
    end
  end

  // test code runs after the edge and ahead of the driver
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while (new_q.size() || fill_q.size() || replay_q.size() || walk_q.size() || flight.size() ||
           prev_dec_valid) begin
      step();
      guard++;
      if (guard > 20000) begin
        $fatal(1, "pipeline does not drain");
      end
    end
    step();
  endtask

  function automatic req_t make_req(line_addr_t line, bit is_write, owner_t domain);
    req_t r;
    r           = '0;
    r.is_write  = is_write;
    r.line      = line;
    r.len       = 8'd1;
    r.full_line = 1'b1;
    r.id        = axi_id_t'($urandom);
    r.domain    = domain;
    r.wdb_slot  = wdb_idx_t'($urandom);
    return r;
  endfunction

  function automatic mshr_op_t make_fill(line_addr_t line, bit dirty, owner_t domain);
    mshr_op_t m;
    m                  = '0;
    m.entry            = mshr_idx_t'($urandom);
    m.req              = make_req(line, dirty, domain);
    m.ticket.slot      = order_slot_t'($urandom);
    m.ticket.seq       = seq_t'($urandom);
    m.fill_dirty       = dirty;
    fill_pending[line] = 1;
    return m;
  endfunction

  // a line whose candidate row in every bank is row key ^ salt_right, with equal left salts
  function automatic line_addr_t family_line(int e, index_t key);
    tag_t tag;
    tag = tag_t'({$urandom, $urandom});
    return {tag, key ^ model_hash(tag, salt_left[e][0])};
  endfunction

  function automatic line_addr_t fresh_line(int e, index_t key);
    line_addr_t line;
    do begin
      line = family_line(e, key);
    end while (resident(
        line
    ) || fill_pending.exists(
        line
    ));
    return line;
  endfunction

  task automatic load_salts(bit same_left);
    logic [63:0] shared;
    shared = {$urandom, $urandom} | 64'h1;
    for (int e = 0; e < 2; e++) begin
      for (int i = 0; i < R; i++) begin
        salt_left[e][i] = same_left ? (shared ^ 64'(e) << 7) : ({$urandom, $urandom} | 64'h1);
        salt_right[e][i] = index_t'($urandom);
        salt[e][i].ks = model_ks(salt_left[e][i]);
        salt[e][i].salt_right = salt_right[e][i];
      end
    end
  endtask

  task automatic load_seed(logic [31:0] seed);
    lfsr_seed = seed;
    lfsr_load = 1'b1;
    step();
    lfsr_load = 1'b0;
    m_lfsr = seed;
  endtask

  // a seed whose next draws all pick one bank
  function automatic logic [31:0] seed_for_bank(int bank, int draws);
    logic [31:0] seed;
    logic [31:0] state;
    bit          ok;
    do begin
      seed  = $urandom | 32'h1;
      state = seed;
      ok    = 1;
      for (int k = 0; k < draws; k++) begin
        state = model_lfsr_step8(state);
        ok = ok && (draw_of(state) == bank);
      end
    end while (!ok);
    return seed;
  endfunction

  function automatic int old_count(int bank, index_t set);
    int n;
    n = 0;
    for (int w = 0; w < WAYS; w++) begin
      n += int'(m_valid[bank][set][w] && m_tag[bank][set][w].epoch != epoch);
    end
    return n;
  endfunction

  function automatic int row_count(int bank, index_t set);
    int n;
    n = 0;
    for (int w = 0; w < WAYS; w++) begin
      n += int'(m_valid[bank][set][w]);
    end
    return n;
  endfunction

  // fill every candidate row of a key with lines of the current epoch
  task automatic fill_rows(index_t key, bit some_dirty);
    bit full;
    int guard;
    guard = 0;
    do begin
      fill_q.push_back(make_fill(
                       fresh_line(
                           int'(epoch), key
                       ),
                       some_dirty && $urandom_range(
                           1
                       ),
                       owner_t'($urandom_range(
                           DOMAINS - 1))
                       ));
      drain();
      full = 1;
      for (int i = 0; i < R; i++) begin
        full = full && (row_count(i, key ^ salt_right[epoch][i]) == WAYS);
      end
      guard++;
    end while (!full && guard < 40 * R * WAYS);
    if (!full) begin
      fail("rows did not fill");
    end
  endtask

  // lines of the model in one row
  function automatic line_addr_t row_line(int bank, index_t set, int way, int e);
    tag_t   tag;
    index_t index;
    tag   = m_tag[bank][set][way].tag;
    index = set ^ salt_right[e][bank] ^ model_hash(tag, salt_left[e][bank]);
    return {tag, index};
  endfunction

  // compare model and arrays
  task automatic check_arrays();
    ->snap_event;
    #1;
    for (int i = 0; i < R; i++) begin
      for (int s = 0; s < SETS; s++) begin
        tag_entry_t [WAYS-1:0] row;
        state_row_t            state;
        row   = snap_tag[i][s];
        state = snap_state[i][s];
        if (state.plru != m_plru[i][s]) begin
          fail($sformatf("bank %0d set %h plru %h expected %h", i, s, state.plru, m_plru[i][s]));
        end
        for (int w = 0; w < WAYS; w++) begin
          if (state.valid[w] != m_valid[i][s][w]) begin
            fail($sformatf("bank %0d set %h way %0d valid %0d", i, s, w, state.valid[w]));
          end else if (m_valid[i][s][w] && (row[w] != m_tag[i][s][w] || state.dirty[w] != m_dirty[i][s][w]))
          begin
            fail($sformatf(
                 "bank %0d set %h way %0d entry %h/%0d expected %h/%0d",
                 i,
                 s,
                 w,
                 row[w],
                 state.dirty[w],
                 m_tag[i][s][w],
                 m_dirty[i][s][w]
                 ));
          end
        end
      end
    end
    step();
    for (int d = 0; d < DOMAINS; d++) begin
      if (int'(occupancy[d]) != m_occ[d]) begin
        fail($sformatf("domain %0d occupancy %0d expected %0d", d, occupancy[d], m_occ[d]));
      end
    end
  endtask

  // array access through the behavioral models
  event                  snap_event;
  tag_entry_t [WAYS-1:0] snap_tag   [R][SETS];
  state_row_t            snap_state [R][SETS];

  for (genvar i = 0; i < R; i++) begin : g_snap
    always @(snap_event) begin
      for (int s = 0; s < SETS; s++) begin
        snap_tag[i][s]   = dut.g_bank[i].u_tag_ram.mem[s];
        snap_state[i][s] = dut.g_bank[i].u_state_ram.mem[s];
      end
    end
  end

  // last issue cycle and decision of an op class on a line
  function automatic int issue_cycle(op_e op, line_addr_t line);
    for (int k = issued.size() - 1; k >= 0; k--) begin
      if (issued[k].op.op == op && issued[k].op.req.line == line) begin
        return issued[k].cycle;
      end
    end
    fail($sformatf("no %s issued for line %h", op.name(), line));
    return -1;
  endfunction

  function automatic int first_issue_cycle(op_e op, line_addr_t line);
    foreach (issued[k]) begin
      if (issued[k].op.op == op && issued[k].op.req.line == line) begin
        return issued[k].cycle;
      end
    end
    fail($sformatf("no %s issued for line %h", op.name(), line));
    return -1;
  endfunction

  function automatic dec_t decision_of(op_e op, line_addr_t line);
    for (int k = decided.size() - 1; k >= 0; k--) begin
      if (decided[k].op == op && decided[k].req.line == line) begin
        return decided[k];
      end
    end
    fail($sformatf("no %s decided for line %h", op.name(), line));
    return '0;
  endfunction

  task automatic expect_kind(op_e op, line_addr_t line, dec_e kind);
    dec_t d;
    d = decision_of(op, line);
    if (d.kind != kind) begin
      fail($sformatf(
           "%s of %h decided %s, the case needs %s", op.name(), line, d.kind.name(), kind.name()));
    end
  endtask

  // a fill retried once, then allocated from a slot behind an empty one
  task automatic expect_retried(line_addr_t line);
    int passes;
    int retried;
    int last;
    passes  = 0;
    retried = 0;
    foreach (decided[k]) begin
      if (decided[k].op == OP_FILL && decided[k].req.line == line) begin
        passes++;
        retried += int'(decided[k].kind == DEC_FILL_RETRY);
      end
    end
    if (passes != 2 || retried != 1) begin
      fail($sformatf("fill of %h decided %0d times, %0d retried", line, passes, retried));
    end
    expect_kind(OP_FILL, line, DEC_FILL);
    last = issue_cycle(OP_FILL, line);
    foreach (issued[k]) begin
      if (issued[k].cycle == last - 1) begin
        fail("retried fill issued behind an op");
      end
    end
  endtask

  // a fill issued in the cycle after an op of the given class
  task automatic fill_behind(op_e op, mshr_op_t fill);
    int guard;
    guard = 0;
    while (!(issued.size() != 0 && issued[$].op.op == op && issued[$].cycle == cycle - 1)) begin
      step();
      guard++;
      if (guard > 2000) begin
        $fatal(1, "no %s issued", op.name());
      end
    end
    fill_q.push_back(fill);
  endtask

  // victim of the next fill into a full row of a key, drawn bank known
  function automatic line_addr_t next_victim(int bank, index_t key);
    index_t set;
    set = key ^ salt_right[epoch][bank];
    return row_line(bank, set, model_victim(m_plru[bank][set], '1), int'(epoch));
  endfunction

  function automatic line_addr_t random_row_line(index_t key);
    line_addr_t choice[$];
    for (int i = 0; i < R; i++) begin
      index_t set;
      set = key ^ salt_right[epoch][i];
      for (int w = 0; w < WAYS; w++) begin
        if (m_valid[i][set][w] && m_tag[i][set][w].epoch == epoch) begin
          choice.push_back(row_line(i, set, w, int'(epoch)));
        end
      end
    end
    if (choice.size() == 0) begin
      $fatal(1, "no resident line in the rows of key %h", key);
    end
    return choice[$urandom_range(choice.size()-1)];
  endfunction

  task automatic flip_epoch();
    hold = 1'b1;
    step();
    while (!idle) begin
      step();
    end
    epoch = !epoch;
    step();
    hold = 1'b0;
  endtask

  // reset, sweep and the first op
  task automatic test_init();
    line_addr_t line;
    $display("test init sweep");
    line = {tag_t'({$urandom, $urandom}), index_t'($urandom)};
    new_q.push_back(make_req(line, 1'b0, '0));
    while (!sweep_done) begin
      step();
    end
    run(4);
    check_arrays();
    salts_valid = 1'b1;
    load_seed($urandom | 32'h1);
    drain();
    expect_kind(OP_NEW, line, DEC_MISS_ALLOC);
  endtask

  // hits, misses and the mshr view cases with independent salts per bank
  task automatic test_lookup();
    line_addr_t lines[$];
    line_addr_t line;
    mshr_view_t v;
    $display("test lookup and decision table");
    for (int k = 0; k < 4 * R; k++) begin
      do begin
        line = {tag_t'({$urandom, $urandom}), index_t'($urandom)};
      end while (resident(
          line
      ) || fill_pending.exists(
          line
      ));
      lines.push_back(line);
      fill_q.push_back(make_fill(line, k[0], owner_t'($urandom_range(DOMAINS - 1))));
    end
    drain();

    // hit timing, a hit read one cycle after another
    foreach (lines[k]) begin
      new_q.push_back(make_req(lines[k], k[1], owner_t'(0)));
    end
    drain();
    foreach (lines[k]) begin
      expect_kind(OP_NEW, lines[k], DEC_HIT);
    end

    // not due, erroneous, wait behind a wait entry even on a hit
    not_due[lines[0]] = 1;
    new_q.push_back(make_req(lines[0], 1'b0, '0));
    drain();
    expect_kind(OP_NEW, lines[0], DEC_HIT_HOLD);
    begin
      req_t r;
      r = make_req(lines[0], 1'b1, '0);
      r.is_error = 1'b1;
      new_q.push_back(r);
      drain();
      expect_kind(OP_NEW, lines[0], DEC_ERR_HOLD);
      not_due.delete(lines[0]);
      r.line = lines[1];
      new_q.push_back(r);
      drain();
      expect_kind(OP_NEW, lines[1], DEC_ERR);
    end
    v = '0;
    v.wait_hit = 1'b1;
    v.wait_tail = mshr_idx_t'(5);
    v.line_hit = 1'b1;
    v.line_entry = mshr_idx_t'(3);
    line_view[lines[2]] = v;
    new_q.push_back(make_req(lines[2], 1'b0, '0));
    drain();
    expect_kind(OP_NEW, lines[2], DEC_WAIT);
    if (!last_dec.wait_on_wait || last_dec.wait_pred != mshr_idx_t'(5)) begin
      fail("wait behind the wait tail");
    end
    line_view.delete(lines[2]);

    // misses against a line entry
    do begin
      line = {tag_t'({$urandom, $urandom}), index_t'($urandom)};
    end while (resident(
        line
    ));
    v = '0;
    v.line_hit = 1'b1;
    v.line_accepts = 1'b1;
    v.line_entry = mshr_idx_t'(7);
    v.line_next_target = target_idx_t'(2);
    line_view[line] = v;
    new_q.push_back(make_req(line, 1'b0, '0));
    drain();
    expect_kind(OP_NEW, line, DEC_MISS_MERGE);
    v.line_accepts  = 1'b0;
    line_view[line] = v;
    new_q.push_back(make_req(line, 1'b1, '0));
    drain();
    expect_kind(OP_NEW, line, DEC_WAIT);
    if (last_dec.wait_on_wait || last_dec.wait_pred != mshr_idx_t'(7)) begin
      fail("wait on the line entry");
    end
    replay_q.push_back('{op: make_fill(line, 1'b0, '0), probe: 1'b0});
    fill_pending.delete(line);
    drain();
    expect_kind(OP_REPLAY, line, DEC_WAIT);
    line_view.delete(line);
    replay_q.push_back('{op: make_fill(line, 1'b0, '0), probe: 1'b0});
    fill_pending.delete(line);
    replay_q.push_back('{op: make_fill(lines[3], 1'b1, '0), probe: 1'b0});
    fill_pending.delete(lines[3]);
    drain();
    expect_kind(OP_REPLAY, line, DEC_MISS_ALLOC);
    expect_kind(OP_REPLAY, lines[3], DEC_HIT);
    check_arrays();
  endtask

  // misses to lines outside every watched row, so an op issues that many cycles after the one
  // queued ahead of them
  task automatic push_fillers(int gap);
    line_addr_t line;
    for (int k = 1; k < gap && k < 3; k++) begin
      do begin
        line = {tag_t'({$urandom, $urandom}), index_t'($urandom)};
      end while (resident(
          line
      ));
      new_q.push_back(make_req(line, 1'b0, '0));
    end
  endtask

  // design-review case one, every op one, two and four cycles behind a fill of its set
  task automatic test_fill_hazard();
    index_t     key;
    int         bank;
    line_addr_t fill_line;
    line_addr_t second_line;
    line_addr_t victim;
    int         gaps        [3] = '{1, 2, 4};
    $display("test fill hazards");
    key = hot_key;
    load_salts(1'b1);
    fill_rows(key, 1'b1);
    check_arrays();

    for (int round = 0; round < 4; round++) begin
      bank = $urandom_range(R - 1);
      load_seed(seed_for_bank(bank, 4));

      // hit on the filled line and miss on its victim one, two and four cycles after the fill,
      // the third cycle being the tag write bubble
      foreach (gaps[g]) begin
        load_seed(seed_for_bank(bank, 2));
        fill_line = fresh_line(int'(epoch), key);
        fill_q.push_back(make_fill(fill_line, round[0], owner_t'(round % DOMAINS)));
        push_fillers(gaps[g]);
        new_q.push_back(make_req(fill_line, round[1], owner_t'(1)));
        drain();
        expect_kind(OP_NEW, fill_line, DEC_HIT);
        if (issue_cycle(OP_NEW, fill_line) != issue_cycle(OP_FILL, fill_line) + gaps[g]) begin
          fail($sformatf("hit not %0d cycles behind the fill", gaps[g]));
        end

        victim = next_victim(bank, key);
        fill_line = fresh_line(int'(epoch), key);
        fill_q.push_back(make_fill(fill_line, 1'b0, owner_t'(round % DOMAINS)));
        push_fillers(gaps[g]);
        new_q.push_back(make_req(victim, 1'b0, owner_t'(1)));
        drain();
        expect_kind(OP_NEW, victim, DEC_MISS_ALLOC);
        if (issue_cycle(OP_NEW, victim) != issue_cycle(OP_FILL, fill_line) + gaps[g]) begin
          fail($sformatf("victim miss not %0d cycles behind the fill", gaps[g]));
        end
      end

      // back-to-back fills to one set with a read of the first line right behind, the second
      // fill retried, then a hit on the second line
      // The read arrives as the first fill issues, so the second fill has no read to give way to.
      load_seed(seed_for_bank(bank, 4));
      fill_line   = fresh_line(int'(epoch), key);
      second_line = fresh_line(int'(epoch), key);
      fill_q.push_back(make_fill(fill_line, 1'b1, owner_t'(round % DOMAINS)));
      fill_q.push_back(make_fill(second_line, 1'b0, owner_t'((round + 1) % DOMAINS)));
      for (int k = 0; k < 1000 && fill_q.size() == 2; k++) begin
        step();
      end
      new_q.push_back(make_req(fill_line, 1'b1, owner_t'(2)));
      drain();
      if (first_issue_cycle(OP_FILL, second_line) != issue_cycle(OP_FILL, fill_line) + 1) begin
        fail("fills not back to back");
      end
      if (issue_cycle(OP_NEW, fill_line) != first_issue_cycle(OP_FILL, second_line) + 1) begin
        fail("read not right behind the second fill");
      end
      expect_retried(second_line);
      if (decision_of(OP_FILL, second_line).bank != decision_of(OP_FILL, fill_line).bank) begin
        fail("fills not in one bank");
      end
      expect_kind(OP_NEW, fill_line, DEC_HIT);
      new_q.push_back(make_req(second_line, 1'b0, owner_t'(2)));
      drain();
      expect_kind(OP_NEW, second_line, DEC_HIT);

      // replay of the victim one cycle after a fill
      victim = next_victim(bank, key);
      fill_line = fresh_line(int'(epoch), key);
      fill_q.push_back(make_fill(fill_line, 1'b0, owner_t'(round % DOMAINS)));
      replay_q.push_back('{op: make_fill(victim, 1'b0, owner_t'(3)), probe: 1'b0});
      fill_pending.delete(victim);
      drain();
      expect_kind(OP_REPLAY, victim, DEC_MISS_ALLOC);
      check_arrays();
    end
  endtask

  // hits to one line at full rate
  task automatic test_hit_stream(index_t key);
    line_addr_t line;
    line_addr_t other;
    int         first;
    $display("test hit stream");
    line = random_row_line(key);
    do begin
      other = random_row_line(key);
    end while (other == line);
    for (int k = 0; k < 24; k++) begin
      new_q.push_back(make_req(k % 3 == 2 ? other : line, k[0], owner_t'(k % DOMAINS)));
    end
    first = cycle;
    drain();
    for (int k = 0; k < 24; k++) begin
      if (issued[issued.size()-24+k].cycle != issued[issued.size()-24].cycle + k) begin
        fail("hit stream below full rate");
      end
      if (decided[decided.size()-24+k].kind != DEC_HIT) begin
        fail("hit stream op missed");
      end
    end
    if (issued[issued.size()-24].cycle > first + 1) begin
      fail("hit stream started late");
    end
    check_arrays();

    // hits to two ways of one row with a miss between them, so each hit reads in the
    // cycle the previous one writes
    begin
      int         bank;
      index_t     set;
      line_addr_t row  [$];
      bank = $urandom_range(R - 1);
      set  = key ^ salt_right[epoch][bank];
      for (int w = 0; w < WAYS; w++) begin
        if (m_valid[bank][set][w] && m_tag[bank][set][w].epoch == epoch) begin
          row.push_back(row_line(bank, set, w, int'(epoch)));
        end
      end
      row.shuffle();
      for (int k = 0; k < 2 * row.size(); k++) begin
        line_addr_t miss;
        do begin
          miss = {tag_t'({$urandom, $urandom}), index_t'($urandom)};
        end while (resident(
            miss
        ));
        new_q.push_back(make_req(row[k%row.size()], k[1], '0));
        new_q.push_back(make_req(miss, 1'b0, '0));
      end
      drain();
      check_arrays();
    end
  endtask

  // a fill whose candidate row a hit stream to one line keeps busy
  task automatic test_retry_stream(index_t key);
    line_addr_t line;
    line_addr_t fill_line;
    int         first;
    int         last;
    int         retry_cycle;
    int         start;
    int         start_dec;
    $display("test fill retry behind a hit stream");
    start = issued.size();
    start_dec = decided.size();
    line = random_row_line(key);
    for (int k = 0; k < 30; k++) begin
      new_q.push_back(make_req(line, k[0], '0));
    end
    run(6);
    fill_line = fresh_line(int'(epoch), key);
    fill_q.push_back(make_fill(fill_line, 1'b0, owner_t'(1)));
    drain();
    expect_retried(fill_line);
    retry_cycle = first_issue_cycle(OP_FILL, fill_line) + 4;
    if (issue_cycle(OP_FILL, fill_line) != retry_cycle + 2) begin
      fail($sformatf(
           "retried fill issued %0d cycles after its retry",
           issue_cycle(
               OP_FILL, fill_line
           ) - retry_cycle
           ));
    end

    // the stream loses the two fill passes, their tag write bubbles and the empty slot
    first = -1;
    for (int k = start; k < issued.size(); k++) begin
      if (first < 0 && issued[k].op.op == OP_NEW) begin
        first = issued[k].cycle;
      end
    end
    last = issue_cycle(OP_NEW, line);
    if (last - first > 29 + 5) begin
      fail($sformatf("hit stream took %0d cycles for 30 hits", last - first + 1));
    end
    for (int k = start_dec; k < decided.size(); k++) begin
      if (decided[k].op == OP_NEW && decided[k].kind != DEC_HIT) begin
        fail("hit stream op missed");
      end
    end
    check_arrays();
  endtask

  // hits and fills in random order on full rows, victims follow the plru
  task automatic test_plru(index_t key, int ops);
    $display("test plru order");
    for (int k = 0; k < ops; k++) begin
      if ($urandom_range(2) == 0) begin
        fill_q.push_back(
            make_fill(
            fresh_line(int'(epoch), key), $urandom_range(1), owner_t'($urandom_range(DOMAINS - 1))
            ));
      end else begin
        new_q.push_back(make_req(random_row_line(key), $urandom_range(1), '0));
      end
      run($urandom_range(2));
    end
    drain();
    check_arrays();
  endtask

  // random traffic with reservations, holds and mshr views
  task automatic test_random(index_t key, int cycles);
    line_addr_t line;
    mshr_view_t v;
    $display("test random traffic");
    random_free = 1'b1;
    for (int k = 0; k < cycles; k++) begin
      if (new_q.size() < 3 && $urandom_range(1)) begin
        req_t r;
        line = ($urandom_range(3) == 0) ? family_line(int'(epoch), key) : random_row_line(key);
        r = make_req(line, $urandom_range(1), owner_t'($urandom_range(DOMAINS - 1)));
        r.is_error = ($urandom_range(15) == 0);
        if ($urandom_range(7) == 0) begin
          not_due[line] = 1;
        end else begin
          not_due.delete(line);
        end
        if ($urandom_range(5) == 0) begin
          v = mshr_view_t'({$urandom, $urandom, $urandom});
          line_view[line] = v;
        end else begin
          line_view.delete(line);
        end
        new_q.push_back(r);
      end
      if (fill_q.size() < 2 && $urandom_range(3) == 0) begin
        fill_q.push_back(
            make_fill(
            fresh_line(int'(epoch), key), $urandom_range(1), owner_t'($urandom_range(DOMAINS - 1))
            ));
      end
      if (replay_q.size() < 2 && $urandom_range(5) == 0) begin
        replay_q.push_back('{op: make_fill(random_row_line(key), 1'b0, '0), probe: 1'b0});
        fill_pending.delete(replay_q[$].op.req.line);
      end
      hold = ($urandom_range(15) == 0);
      step();
    end
    hold = 1'b0;
    random_free = 1'b0;
    drain();
    line_view.delete();
    not_due.delete();
    check_arrays();
  endtask

  // epoch flip, probes of the old epoch and the walk of every candidate row
  task automatic test_walk(index_t key);
    logic       old_epoch;
    line_addr_t old_line;
    line_addr_t new_line;
    dec_t       d;
    int         dirty_old;
    int         passes;
    $display("test walk");
    old_epoch = epoch;
    old_line  = random_row_line(key);
    flip_epoch();

    // old line misses the current epoch and moves through a probe
    new_q.push_back(make_req(old_line, 1'b0, '0));
    drain();
    expect_kind(OP_NEW, old_line, DEC_MISS_ALLOC);
    // a fill behind the probe that clears one of its candidate rows
    begin
      int         b;
      int         row;
      int         w;
      line_addr_t fill_line;
      if (!model_lookup(old_line, int'(old_epoch), b, row, w)) begin
        fail("old line not resident");
      end
      fill_line = fresh_line(int'(epoch), index_t'(row) ^ salt_right[epoch][b]);
      replay_q.push_back('{op: make_fill(old_line, 1'b0, '0), probe: 1'b1});
      fill_pending.delete(old_line);
      fill_behind(OP_PROBE_OLD, make_fill(fill_line, 1'b1, owner_t'(2)));
      drain();
      expect_kind(OP_PROBE_OLD, old_line, DEC_PROBE_HIT);
      expect_retried(fill_line);
    end
    replay_q.push_back('{op: make_fill(old_line, 1'b0, '0), probe: 1'b1});
    fill_pending.delete(old_line);
    drain();
    expect_kind(OP_PROBE_OLD, old_line, DEC_PROBE_MISS);

    // new epoch lines in flight while the walk runs
    for (int k = 0; k < 2 * WAYS; k++) begin
      fill_q.push_back(
          make_fill(
          fresh_line(int'(epoch), key), $urandom_range(1), owner_t'($urandom_range(DOMAINS - 1))));
    end
    drain();
    new_line = random_row_line(key);

    for (int i = 0; i < R; i++) begin
      index_t set;
      set = key ^ salt_right[old_epoch][i];
      dirty_old = 0;
      for (int w = 0; w < WAYS; w++) begin
        dirty_old += int'(m_valid[i][set][w] && m_tag[i][set][w].epoch == old_epoch &&
                          m_dirty[i][set][w]);
      end
      passes = 0;
      do begin
        line_addr_t fill_line;
        walk_q.push_back('{bank: bank_t'(i), set: set});
        if (i == 0) begin
          for (int k = 0; k < 3 * WALK_STARVE_SLOTS; k++) begin
            new_q.push_back(make_req(new_line, k[0], '0));
          end
        end

        // a fill right behind a starved walk that cleans one of its candidate rows
        fill_line = '0;
        if (i == 0 && passes == 0) begin
          if (old_count(i, set) == 0) begin
            fail("walked row holds no old line");
          end
          fill_line = fresh_line(int'(epoch), set ^ salt_right[epoch][i]);
          fill_behind(OP_WALK, make_fill(fill_line, 1'b0, owner_t'(3)));
        end
        drain();
        if (fill_line != '0) begin
          expect_retried(fill_line);
        end
        d = decided[$];
        for (int k = decided.size() - 1; k >= 0; k--) begin
          if (decided[k].kind == DEC_WALK) begin
            d = decided[k];
            break;
          end
        end
        passes++;
      end while (!d.walk_clean && passes < 2 * WAYS);
      if (passes != ((dirty_old > 1) ? dirty_old : 1)) begin
        fail($sformatf("bank %0d walked %0d times for %0d dirty lines", i, passes, dirty_old));
      end
      for (int w = 0; w < WAYS; w++) begin
        if (m_valid[i][set][w] && m_tag[i][set][w].epoch == old_epoch) begin
          fail("old line left after the walk");
        end
      end
    end

    // a row without old lines walks clean at once
    walk_q.push_back('{bank: bank_t'(0), set: key ^ salt_right[epoch][0]});
    drain();
    check_arrays();
  endtask

  initial begin
    errors = 0;
    decisions = 0;
    hot_key = index_t'($urandom);
    cycle = 0;
    release_cycle = 1 << 30;
    fill_ago = '{0, 0, 0};
    prev_issue = 0;
    prev_fill_open = 0;
    prev_other_ok = 0;
    prev_rsv_r = 0;
    prev_rsv_b = 0;
    prev_rsv_wb = 0;
    retries = 0;
    ahead_cycle = -2;
    decide_cycle = 0;
    starve = 0;
    prev_dec_valid = 0;
    random_free = 0;
    ticket_count = '0;
    free_count = '0;
    for (int i = 0; i < R; i++) begin
      for (int s = 0; s < SETS; s++) begin
        m_plru[i][s] = '0;
        for (int w = 0; w < WAYS; w++) begin
          m_valid[i][s][w] = 0;
          m_dirty[i][s][w] = 0;
          m_tag[i][s][w]   = '0;
        end
      end
    end
    for (int d = 0; d < DOMAINS; d++) begin
      m_occ[d] = 0;
      way_mask[d] = '1;
      occ_cap[d] = '1;
    end
    rst_n = 1'b0;
    salts_valid = 1'b0;
    epoch = 1'b0;
    hold = 1'b0;
    lfsr_seed = '0;
    lfsr_load = 1'b0;
    load_salts(1'b0);
    run(3);
    rst_n = 1'b1;
    release_cycle = cycle;

    test_init();
    test_lookup();
    test_fill_hazard();
    test_hit_stream(hot_key);
    test_retry_stream(hot_key);
    test_plru(hot_key, 300);
    test_random(hot_key, 3000);
    test_walk(hot_key);

    $display("%0d decisions, %0d fill retries, %0d errors", decisions, retries, errors);
    for (int k = 0; k < 16; k++) begin
      if (kind_count[k] != 0) begin
        dec_e kind;
        kind = dec_e'(k);
        $display("  %s %0d", kind.name(), kind_count[k]);
      end
    end
    if (errors != 0) begin
      $fatal(1, "FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule
