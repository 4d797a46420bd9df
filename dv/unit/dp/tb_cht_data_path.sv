module tb_cht_data_path;
  import cht_pkg::*;

  localparam int unsigned CYCLES = 30000;
  localparam int unsigned LINE_SET = 6;
  localparam int unsigned WAY_SPAN = 2;
  localparam int unsigned COUNT_BITS = $clog2(DQ_DEPTH + 1);

  typedef enum {
    E_FREE,
    E_FILLING,
    E_READY,
    E_BUSY
  } entry_state_e;

  typedef struct {
    rsp_t rsp;
    int   at;
  } exp_rsp_t;

  typedef struct {
    line_addr_t line;
    line_data_t data;
  } wb_t;

  typedef struct {
    mshr_idx_t entry;
    logic      err;
  } done_t;

  typedef struct {
    wb_idx_t    idx;
    line_data_t data;
  } w_exp_t;

  logic                               clk;
  logic                               rst_n;

  // dut ports
  salt_t      [           1:0][R-1:0] salt;
  logic                               issue;
  logic       [COUNT_BITS-1:0]        dq_free;
  dec_t                               dec5;
  dec_t                               dec4;
  logic                               decide_valid;
  dec_t                               decide_pre;
  dec_class_t                         decide_class;
  mshr_view_t                         mshr_view;
  logic                               mcmd_valid;
  mcmd_t                              mcmd;
  logic       [     WB_BITS:0]        wb_free;
  logic                               rsv_wb;
  logic                               wb_set_valid;
  wb_idx_t                            wb_set_idx;
  line_addr_t                         wb_set_line;
  logic                               wb_clr_valid;
  wb_idx_t                            wb_clr_idx;
  logic       [WB_ENTRIES-1:0]        wb_line_valid;
  line_addr_t [WB_ENTRIES-1:0]        wb_line;
  logic                               restore_idle;
  logic                               fill_done_valid;
  mshr_idx_t                          fill_done_entry;
  logic                               fill_done_err;
  logic                               fb_release_valid;
  mshr_idx_t                          fb_release_entry;
  logic                               rsp_valid;
  rsp_t                               rsp;
  logic                               wdb_rd_valid;
  wdb_idx_t                           wdb_rd_slot;
  line_data_t                         wdb_rd_data;
  line_strb_t                         wdb_rd_strb;
  logic                               wdb_free_valid;
  wdb_idx_t                           wdb_free_slot;
  logic                               wb_err_valid;
  line_addr_t                         wb_err_line;
  logic                               awvalid;
  logic                               awready;
  logic       [   ID_BITS-1:0]        awid;
  logic       [   PA_BITS-1:0]        awaddr;
  logic       [           7:0]        awlen;
  logic       [           2:0]        awsize;
  logic       [           1:0]        awburst;
  logic                               wvalid;
  logic                               wready;
  logic       [ DATA_BITS-1:0]        wdata;
  logic       [ STRB_BITS-1:0]        wstrb;
  logic                               wlast;
  logic                               bvalid;
  logic                               bready;
  logic       [   ID_BITS-1:0]        bid;
  logic       [           1:0]        bresp;
  logic                               rvalid;
  logic                               rready;
  logic       [   ID_BITS-1:0]        rid;
  logic       [ DATA_BITS-1:0]        rdata;
  logic       [           1:0]        rresp;
  logic                               rlast;

  cht_data_path u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_salt            (salt),
      .i_issue           (issue),
      .o_dq_free         (dq_free),
      .i_decide_valid    (decide_valid),
      .i_decide_pre      (decide_pre),
      .i_decide_class    (decide_class),
      .i_mshr_view       (mshr_view),
      .i_dec             (dec5),
      .i_mcmd_valid      (mcmd_valid),
      .i_mcmd            (mcmd),
      .o_wb_free         (wb_free),
      .i_rsv_wb          (rsv_wb),
      .o_wb_set_valid    (wb_set_valid),
      .o_wb_set_idx      (wb_set_idx),
      .o_wb_set_line     (wb_set_line),
      .o_wb_clr_valid    (wb_clr_valid),
      .o_wb_clr_idx      (wb_clr_idx),
      .o_wb_line_valid   (wb_line_valid),
      .o_wb_line         (wb_line),
      .o_restore_idle    (restore_idle),
      .o_fill_done_valid (fill_done_valid),
      .o_fill_done_entry (fill_done_entry),
      .o_fill_done_err   (fill_done_err),
      .o_fb_release_valid(fb_release_valid),
      .o_fb_release_entry(fb_release_entry),
      .o_rsp_valid       (rsp_valid),
      .o_rsp             (rsp),
      .o_wdb_rd_valid    (wdb_rd_valid),
      .o_wdb_rd_slot     (wdb_rd_slot),
      .i_wdb_rd_data     (wdb_rd_data),
      .i_wdb_rd_strb     (wdb_rd_strb),
      .o_wdb_free_valid  (wdb_free_valid),
      .o_wdb_free_slot   (wdb_free_slot),
      .o_wb_err_valid    (wb_err_valid),
      .o_wb_err_line     (wb_err_line),
      .o_m_awvalid       (awvalid),
      .i_m_awready       (awready),
      .o_m_awid          (awid),
      .o_m_awaddr        (awaddr),
      .o_m_awlen         (awlen),
      .o_m_awsize        (awsize),
      .o_m_awburst       (awburst),
      .o_m_wvalid        (wvalid),
      .i_m_wready        (wready),
      .o_m_wdata         (wdata),
      .o_m_wstrb         (wstrb),
      .o_m_wlast         (wlast),
      .i_m_bvalid        (bvalid),
      .o_m_bready        (bready),
      .i_m_bid           (bid),
      .i_m_bresp         (bresp),
      .i_m_rvalid        (rvalid),
      .o_m_rready        (rready),
      .i_m_rid           (rid),
      .i_m_rdata         (rdata),
      .i_m_rresp         (rresp),
      .i_m_rlast         (rlast)
  );

  // reference state
  line_data_t   arr            [    slot_t];
  tag_entry_t   arr_tag        [    slot_t];
  line_addr_t   arr_line       [    slot_t];
  bank_t        arr_bank       [    slot_t];
  index_t       arr_set        [    slot_t];
  way_t         arr_way        [    slot_t];
  slot_t        installed      [         $];
  line_addr_t   lines          [  LINE_SET];

  entry_state_e est            [     MSHRS];
  line_data_t   fb             [     MSHRS];
  logic         fb_err         [     MSHRS];
  line_data_t   fill_data      [     MSHRS];
  int           beats_sent     [     MSHRS];
  logic         fill_err_acc   [     MSHRS];

  line_data_t   wdb_data       [ WDB_SLOTS];
  line_strb_t   wdb_strb       [ WDB_SLOTS];
  bit           wdb_busy       [ WDB_SLOTS];

  exp_rsp_t     exp_rsp        [         $];
  wdb_idx_t     exp_wdb_free   [         $];
  mshr_idx_t    exp_release    [         $];
  wb_t          exp_wb         [         $];
  done_t        exp_done       [         $];
  w_exp_t       w_exp          [         $];
  bit           set_due;
  line_addr_t   set_due_line;
  bit           restore_due;

  // writeback buffer as seen from memory
  line_addr_t   set_line       [WB_ENTRIES];
  bit           outstanding    [WB_ENTRIES];
  wb_idx_t      pending_b      [         $];
  int           w_beat;

  // stimulus state
  dec_t         pipe           [         4];
  logic         pipe_epoch     [         4];
  int           tb_rsv;
  int           cyc;
  bit           traffic;
  bit           wdb_req_seen;
  wdb_idx_t     wdb_req_slot;
  bit           r_active;
  mshr_idx_t    r_entry;
  bit           b_active;
  int           errors;
  int           checked_rsp;
  int           checked_wb;
  int           checked_fill;
  int           retries;
  int           latency_checks;
  int           latency_at;
  bit           latency_timed;
  int           follow_at;
  int           write_at;
  bit           write_same;

  function automatic line_data_t rand_line();
    line_data_t l;
    for (int i = 0; i < LINE_BITS / 32; i++) begin
      l[i*32+:32] = $urandom;
    end
    return l;
  endfunction

  function automatic line_strb_t rand_strb();
    line_strb_t s;
    s = {$urandom, $urandom};
    if ($urandom_range(0, 3) == 0) s = '1;
    return s;
  endfunction

  function automatic line_data_t merge(line_data_t base, line_data_t data, line_strb_t strb);
    line_data_t m;
    m = base;
    for (int b = 0; b < LINE_STRB_BITS; b++) begin
      if (strb[b]) m[b*8+:8] = data[b*8+:8];
    end
    return m;
  endfunction

  // hash written out column by column
  function automatic index_t column_hash(tag_t tag, keystream_t ks);
    index_t h;
    index_t column;
    h = '0;
    for (int j = 0; j < TAG_BITS; j++) begin
      for (int b = 0; b < INDEX_BITS; b++) begin
        column[b] = ks[j-b+INDEX_BITS-1];
      end
      if (tag[j]) h = h ^ column;
    end
    return h;
  endfunction

  function automatic req_t rand_req(logic is_write);
    req_t r;
    r            = '0;
    r.is_write   = is_write;
    r.line       = lines[$urandom_range(0, LINE_SET-1)];
    r.first_half = $urandom_range(0, 1);
    r.len        = 8'($urandom_range(0, 1));
    r.id         = 8'($urandom);
    r.domain     = 3'($urandom);
    return r;
  endfunction

  function automatic int find_entry(entry_state_e state, bit clean_only);
    int picks[$];
    for (int e = 0; e < MSHRS; e++) begin
      if (est[e] == state && !(clean_only && fb_err[e])) picks.push_back(e);
    end
    if (picks.size() == 0) return -1;
    return picks[$urandom_range(0, picks.size()-1)];
  endfunction

  function automatic int find_wdb();
    int picks[$];
    for (int s = 0; s < WDB_SLOTS; s++) begin
      if (!wdb_busy[s]) picks.push_back(s);
    end
    if (picks.size() == 0) return -1;
    return picks[$urandom_range(0, picks.size()-1)];
  endfunction

  function automatic wdb_idx_t take_wdb(int s);
    wdb_busy[s] = 1'b1;
    wdb_data[s] = rand_line();
    wdb_strb[s] = rand_strb();
    return wdb_idx_t'(s);
  endfunction

  function automatic void error(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, what);
  endfunction

  // inputs of the decide stage that give the intended decision: the early decision, the outcome
  // class and an MSHR view, random where they do not matter
  function automatic void split_dec(input dec_t d, output dec_t pre, output dec_class_t cls,
                                    output mshr_view_t view);
    bit                           is_new;
    logic [$bits(mshr_view_t)-1:0] view_bits;
    for (int i = 0; i < $bits(mshr_view_t); i++) view_bits[i] = 1'($urandom_range(0, 1));
    pre  = d;
    cls  = '0;
    view = view_bits;
    is_new = $urandom_range(0, 1);
    pre.op = is_new ? OP_NEW : OP_REPLAY;
    // the kind of a lookup is left to the view
    pre.kind = dec_e'($urandom_range(0, 13));
    case (d.kind)
      DEC_HIT, DEC_HIT_HOLD: begin
        cls.lookup_hit = 1'b1;
        cls.is_new     = is_new;
        cls.new_fresh  = is_new;
        view.wait_hit  = 1'b0;
        view.due       = (d.kind == DEC_HIT);
        if (is_new) view.free_entry = d.entry;
      end
      DEC_ERR, DEC_ERR_HOLD: begin
        pre.op          = OP_NEW;
        cls.is_new      = 1'b1;
        cls.new_error   = 1'b1;
        view.due        = (d.kind == DEC_ERR);
        view.free_entry = d.entry;
      end
      DEC_WAIT: begin
        if (is_new && $urandom_range(0, 1) == 0) begin
          // a new op behind a waiting one, found in the tag rows or not
          cls.is_new     = 1'b1;
          cls.new_fresh  = 1'b1;
          cls.lookup_hit = $urandom_range(0, 1);
          cls.lookup_miss = !cls.lookup_hit;
          view.wait_hit  = 1'b1;
        end else begin
          cls.is_new        = is_new;
          cls.new_fresh     = is_new;
          cls.lookup_miss   = 1'b1;
          view.wait_hit     = 1'b0;
          view.line_hit     = 1'b1;
          view.line_accepts = 1'b0;
        end
      end
      DEC_MISS_ALLOC, DEC_MISS_MERGE: begin
        cls.is_new        = is_new;
        cls.new_fresh     = is_new;
        cls.lookup_miss   = 1'b1;
        view.wait_hit     = 1'b0;
        view.line_hit     = (d.kind == DEC_MISS_MERGE);
        view.line_accepts = 1'b1;
      end
      default: begin
        pre.op   = OP_FILL;
        pre.kind = d.kind;
      end
    endcase
  endfunction

  // a new op as the tag pipeline would decide it
  function automatic bit make_op(output dec_t d, output bit needs_wb, output logic install_epoch);
    int     choice;
    int     e;
    int     s;
    slot_t  slot;
    bank_t  bank;
    index_t set;
    way_t   way;
    logic   epoch;
    salt_t  sel;
    d = '0;
    for (int i = 0; i < $bits(dec_t) / 32; i++) d[i*32+:32] = $urandom;
    d.valid = 1'b1;
    needs_wb = 1'b0;
    install_epoch = 1'b0;
    choice = $urandom_range(0, 99);
    if (installed.size() == 0 && choice < 70) choice = 70 + $urandom_range(0, 29);
    if (choice < 22) begin
      slot   = installed[$urandom_range(0, installed.size()-1)];
      d.kind = DEC_HIT;
      d.req  = rand_req(1'b0);
      d.bank = arr_bank[slot];
      d.set  = arr_set[slot];
      d.way  = arr_way[slot];
    end else if (choice < 37) begin
      s = find_wdb();
      if (s < 0) return 1'b0;
      slot           = installed[$urandom_range(0, installed.size()-1)];
      d.kind         = ($urandom_range(0, 3) == 0) ? DEC_HIT_HOLD : DEC_HIT;
      d.req          = rand_req(1'b1);
      d.req.wdb_slot = take_wdb(s);
      d.bank         = arr_bank[slot];
      d.set          = arr_set[slot];
      d.way          = arr_way[slot];
    end else if (choice < 45) begin
      e = find_entry(E_FREE, 1'b0);
      if (e < 0) return 1'b0;
      est[e]  = E_BUSY;
      slot    = installed[$urandom_range(0, installed.size() - 1)];
      d.kind  = ($urandom_range(0, 1) == 0) ? DEC_HIT_HOLD : DEC_PROBE_HIT;
      d.req   = rand_req(1'b0);
      d.entry = mshr_idx_t'(e);
      d.bank  = arr_bank[slot];
      d.set   = arr_set[slot];
      d.way   = arr_way[slot];
    end else if (choice < 50) begin
      d.kind = DEC_ERR;
      d.req  = rand_req(1'($urandom_range(0, 1)));
    end else if (choice < 55) begin
      case ($urandom_range(0, 3))
        0: d.kind = DEC_MISS_ALLOC;
        1: d.kind = DEC_MISS_MERGE;
        2: d.kind = DEC_ERR_HOLD;
        default: d.kind = DEC_WAIT;
      endcase
      d.req = rand_req(1'($urandom_range(0, 1)));
    end else if (choice < 62) begin
      if (installed.size() == 0 || wb_free == '0) return 1'b0;
      slot           = installed[$urandom_range(0, installed.size()-1)];
      d.kind         = DEC_WALK;
      d.bank         = arr_bank[slot];
      d.set          = arr_set[slot];
      d.way          = arr_way[slot];
      d.victim       = arr_tag[slot];
      d.victim_valid = ($urandom_range(0, 3) != 0);
      d.victim_dirty = d.victim_valid;
      needs_wb       = 1'b1;
    end else begin
      e = find_entry(E_READY, 1'b1);
      if (e < 0 || wb_free == '0) return 1'b0;
      est[e]   = E_BUSY;
      d.entry  = mshr_idx_t'(e);
      d.req    = rand_req(1'b0);
      needs_wb = 1'b1;
      if ($urandom_range(0, 5) == 0) begin
        // a retried fill, whose victim fields are whatever the rows held
        d.kind         = DEC_FILL_RETRY;
        d.victim_valid = $urandom_range(0, 1);
        d.victim_dirty = d.victim_valid;
      end else if ($urandom_range(0, 4) == 0) begin
        d.kind         = DEC_FILL_BYPASS;
        d.victim_valid = 1'b0;
        d.victim_dirty = 1'b0;
        d.line_dirty   = $urandom_range(0, 1);
      end else begin
        // place the line the way the tag pipeline would
        bank = (R > 1) ? bank_t'($urandom_range(0, R - 1)) : '0;
        epoch = $urandom_range(0, 1);
        way = way_t'($urandom_range(0, WAY_SPAN - 1));
        sel = salt[epoch][bank];
        install_epoch = epoch;
        set = d.req.line[INDEX_BITS-1:0] ^ sel.salt_right ^
            column_hash(d.req.line[LINE_ADDR_BITS-1:INDEX_BITS], sel.ks);
        slot = slot_of(bank, set, way);
        d.kind = DEC_FILL;
        d.bank = bank;
        d.set = set;
        d.way = way;
        d.victim_valid = arr.exists(slot);
        d.victim_dirty = arr.exists(slot) && ($urandom_range(0, 2) != 0);
        d.victim = arr.exists(slot) ? arr_tag[slot] : tag_entry_t'(0);
      end
    end
    return 1'b1;
  endfunction

  // effect of a decision, in command order
  function automatic void apply_dec(dec_t d, logic install_epoch);
    slot_t    slot;
    exp_rsp_t x;
    wb_t      w;
    slot = slot_of(d.bank, d.set, d.way);
    x.at = -1;
    x.rsp = '0;
    x.rsp.id = d.req.id;
    x.rsp.len = d.req.len;
    x.rsp.first_half = d.req.first_half;
    case (d.kind)
      DEC_HIT, DEC_HIT_HOLD: begin
        if (d.req.is_write) begin
          arr[slot] = merge(arr[slot], wdb_data[d.req.wdb_slot], wdb_strb[d.req.wdb_slot]);
          exp_wdb_free.push_back(d.req.wdb_slot);
          if (d.kind == DEC_HIT) begin
            x.rsp.is_b = 1'b1;
            x.rsp.resp = RESP_OKAY;
            exp_rsp.push_back(x);
          end
        end else if (d.kind == DEC_HIT) begin
          x.rsp.resp = RESP_OKAY;
          x.rsp.data = arr[slot];
          // pushed from the collection register two cycles after the decision register
          if (latency_at == cyc && latency_timed) x.at = cyc + 2;
          exp_rsp.push_back(x);
        end else begin
          fb[d.entry] = arr[slot];
          fb_err[d.entry] = 1'b0;
          est[d.entry] = E_READY;
        end
      end
      DEC_PROBE_HIT: begin
        fb[d.entry] = arr[slot];
        fb_err[d.entry] = 1'b0;
        est[d.entry] = E_READY;
      end
      DEC_ERR: begin
        x.rsp.is_b = d.req.is_write;
        x.rsp.resp = RESP_SLVERR;
        exp_rsp.push_back(x);
      end
      DEC_WALK: begin
        if (d.victim_valid && d.victim_dirty) begin
          w.line = arr_line[slot];
          w.data = arr[slot];
          exp_wb.push_back(w);
          set_due = 1'b1;
          set_due_line = w.line;
          restore_due = 1'b1;
        end
      end
      DEC_FILL: begin
        if (d.victim_valid && d.victim_dirty) begin
          w.line = arr_line[slot];
          w.data = arr[slot];
          exp_wb.push_back(w);
          set_due = 1'b1;
          set_due_line = w.line;
          restore_due = 1'b1;
        end
        if (!arr.exists(slot)) installed.push_back(slot);
        arr[slot] = fb[d.entry];
        arr_tag[slot] = '{
            tag: d.req.line[LINE_ADDR_BITS-1:INDEX_BITS],
            epoch: install_epoch,
            owner: d.req.domain
        };
        arr_line[slot] = d.req.line;
        arr_bank[slot] = d.bank;
        arr_set[slot] = d.set;
        arr_way[slot] = d.way;
        exp_release.push_back(d.entry);
      end
      DEC_FILL_RETRY: begin
        est[d.entry] = E_READY;
        retries++;
      end
      DEC_FILL_BYPASS: begin
        if (d.line_dirty) begin
          w.line = d.req.line;
          w.data = fb[d.entry];
          exp_wb.push_back(w);
          set_due = 1'b1;
          set_due_line = w.line;
        end
        exp_release.push_back(d.entry);
      end
      default: begin
      end
    endcase
  endfunction

  // an mshr command for a ready entry, applied when sent
  function automatic bit make_mcmd(output mcmd_t m);
    int       e;
    int       s;
    exp_rsp_t x;
    e = find_entry(E_READY, 1'b0);
    if (e < 0) return 1'b0;
    m       = '0;
    m.entry = mshr_idx_t'(e);
    m.error = fb_err[e];
    m.last  = fb_err[e] ? ($urandom_range(0, 2) == 0) : ($urandom_range(0, 5) == 0);
    case ($urandom_range(
        0, 5
    ))
      0, 1, 2: begin
        m.kind = MCMD_SERVE_READ;
        m.req  = rand_req(1'b0);
      end
      3, 4: begin
        s = find_wdb();
        if (s < 0) return 1'b0;
        m.kind = MCMD_SERVE_WRITE;
        m.req = rand_req(1'b1);
        m.req.wdb_slot = take_wdb(s);
      end
      default: begin
        m.kind = ($urandom_range(0, 1) == 0) ? MCMD_PUSH_B : MCMD_PUSH_ERR;
        m.req  = rand_req(1'($urandom_range(0, 1)));
      end
    endcase
    x.at = -1;
    x.rsp = '0;
    x.rsp.id = m.req.id;
    x.rsp.len = m.req.len;
    x.rsp.first_half = m.req.first_half;
    case (m.kind)
      MCMD_SERVE_READ: begin
        x.rsp.resp = m.error ? RESP_SLVERR : RESP_OKAY;
        x.rsp.data = m.error ? '0 : fb[e];
      end
      MCMD_SERVE_WRITE: begin
        x.rsp.is_b = 1'b1;
        x.rsp.resp = m.error ? RESP_SLVERR : RESP_OKAY;
        if (!m.error) fb[e] = merge(fb[e], wdb_data[m.req.wdb_slot], wdb_strb[m.req.wdb_slot]);
        exp_wdb_free.push_back(m.req.wdb_slot);
      end
      MCMD_PUSH_B: begin
        x.rsp.is_b = 1'b1;
        x.rsp.resp = RESP_OKAY;
      end
      default: begin
        x.rsp.is_b = m.req.is_write;
        x.rsp.resp = RESP_SLVERR;
      end
    endcase
    exp_rsp.push_back(x);
    if (m.last) begin
      est[e] = E_BUSY;
      exp_release.push_back(m.entry);
    end
    return 1'b1;
  endfunction


  // drive inputs in the middle of each cycle
  always @(negedge clk) begin
    dec_t  d;
    mcmd_t m;
    bit    needs_wb;
    logic  epoch;
    int    e;
    issue       = 1'b0;
    rsv_wb      = 1'b0;
    mcmd_valid  = 1'b0;
    mcmd        = '0;
    set_due     = 1'b0;
    restore_due = 1'b0;
    if (!rst_n) begin
      dec5 = '0;
      dec4 = '0;
      decide_valid = 1'b0;
      decide_pre = '0;
      decide_class = '0;
      mshr_view = '0;
      for (int i = 0; i < 4; i++) pipe[i] = '0;
    end else begin
      // decision four cycles after its issue, made from the decide stage inputs a cycle ahead
      dec5 = dec_final(decide_valid, decide_pre, decide_class, mshr_view);
      if (dec5.valid != pipe[3].valid || (dec5.valid && (dec5.kind != pipe[3].kind ||
          (dec5.entry != pipe[3].entry && !(dec5.kind inside {DEC_MISS_ALLOC, DEC_MISS_MERGE, DEC_WAIT}))))) begin
        error($sformatf("decide stage inputs give %s, meant %s", dec5.kind.name(),
                        pipe[3].kind.name()));
      end
      if (dec5.valid) begin
        tb_rsv--;
        apply_dec(dec5, pipe_epoch[3]);
      end
      for (int i = 3; i > 0; i--) begin
        pipe[i] = pipe[i-1];
        pipe_epoch[i] = pipe_epoch[i-1];
      end
      pipe[0] = '0;

      // victims as the tag rows hold them at the decision
      if (pipe[3].valid && (pipe[3].kind == DEC_FILL || pipe[3].kind == DEC_WALK)) begin
        slot_t vs;
        vs = slot_of(pipe[3].bank, pipe[3].set, pipe[3].way);
        pipe[3].victim_valid = pipe[3].victim_valid && arr.exists(vs);
        pipe[3].victim_dirty = pipe[3].victim_dirty && arr.exists(vs);
        if (arr.exists(vs)) pipe[3].victim = arr_tag[vs];
      end
      dec4 = pipe[3];
      decide_valid = dec4.valid;
      decide_pre = '0;
      decide_class = '0;
      mshr_view = '0;
      if (dec4.valid) split_dec(dec4, decide_pre, decide_class, mshr_view);

      // write data one cycle after its request
      if (wdb_req_seen) begin
        wdb_rd_data = wdb_data[wdb_req_slot];
        wdb_rd_strb = wdb_strb[wdb_req_slot];
      end else begin
        wdb_rd_data = rand_line();
        wdb_rd_strb = rand_strb();
      end

      // issue
      if (traffic && (dq_free != '0) && ($urandom_range(0, 99) < 70)) begin
        if (make_op(d, needs_wb, epoch)) begin
          pipe[0] = d;
          pipe_epoch[0] = epoch;
          issue = 1'b1;
          rsv_wb = needs_wb;
          tb_rsv++;
        end
      end else if (write_at == cyc + 4 && installed.size() > 1) begin
        d = '0;
        d.valid = 1'b1;
        d.kind = DEC_HIT;
        d.req = rand_req(1'b1);
        d.req.wdb_slot = take_wdb(find_wdb());
        d.bank = arr_bank[installed[write_same ? 0 : 1]];
        d.set = arr_set[installed[write_same ? 0 : 1]];
        d.way = arr_way[installed[write_same ? 0 : 1]];
        pipe[0] = d;
        pipe_epoch[0] = 1'b0;
        issue = 1'b1;
        tb_rsv++;
      end else if (latency_at == cyc + 4 && installed.size() != 0) begin
        d = '0;
        d.valid = 1'b1;
        d.kind = DEC_HIT;
        d.req = rand_req(1'b0);
        d.bank = arr_bank[installed[0]];
        d.set = arr_set[installed[0]];
        d.way = arr_way[installed[0]];
        pipe[0] = d;
        pipe_epoch[0] = 1'b0;
        issue = 1'b1;
        tb_rsv++;
      end else if (follow_at == cyc + 4 && installed.size() > 1) begin
        d = '0;
        d.valid = 1'b1;
        d.kind = DEC_HIT;
        d.req = rand_req(1'b0);
        d.bank = arr_bank[installed[1]];
        d.set = arr_set[installed[1]];
        d.way = arr_way[installed[1]];
        pipe[0] = d;
        pipe_epoch[0] = 1'b0;
        issue = 1'b1;
        tb_rsv++;
      end

      // mshr command
      if (traffic && (dq_free >= COUNT_BITS'(2)) && ($urandom_range(0, 99) < 30)) begin
        if (make_mcmd(m)) begin
          mcmd_valid = 1'b1;
          mcmd = m;
        end
      end

      // memory read data, beats of entries interleave
      if (!r_active && traffic) begin
        e = find_entry(E_FREE, 1'b0);
        if (e >= 0 && $urandom_range(0, 9) == 0) begin
          est[e] = E_FILLING;
          fill_data[e] = rand_line();
          beats_sent[e] = 0;
          fill_err_acc[e] = 1'b0;
        end
        e = find_entry(E_FILLING, 1'b0);
        if (e >= 0 && beats_sent[e] < 2 && $urandom_range(0, 1) == 0) begin
          r_active = 1'b1;
          r_entry = mshr_idx_t'(e);
          rvalid = 1'b1;
          rid = ID_BITS'(e);
          rdata = fill_data[e][beats_sent[e]*DATA_BITS+:DATA_BITS];
          rresp = ($urandom_range(0, 19) == 0) ? RESP_SLVERR : RESP_OKAY;
          rlast = (beats_sent[e] == 1);
        end
      end
      if (!r_active) begin
        rvalid = 1'b0;
        rdata  = rand_line();
      end

      // write responses in any order
      if (!b_active && pending_b.size() != 0 && $urandom_range(0, 3) == 0) begin
        e = $urandom_range(0, pending_b.size() - 1);
        b_active = 1'b1;
        bvalid = 1'b1;
        bid = ID_BITS'(pending_b[e]);
        bresp = ($urandom_range(0, 15) == 0) ? RESP_SLVERR : RESP_OKAY;
        pending_b.delete(e);
      end else if (!b_active) begin
        bvalid = 1'b0;
      end
      awready = ($urandom_range(0, 9) < 7);
      wready  = ($urandom_range(0, 9) < 7);
    end
  end

  // check at each edge
  always @(posedge clk) begin
    exp_rsp_t  x;
    w_exp_t    we;
    wb_t       w;
    done_t     dn;
    mshr_idx_t ent;
    if (rst_n) begin
      if (rsp_valid) begin
        checked_rsp++;
        if (exp_rsp.size() == 0) begin
          error("unexpected response");
        end else begin
          x = exp_rsp.pop_front();
          if (rsp !== x.rsp) error($sformatf("response %p, expected %p", rsp, x.rsp));
          if (x.at >= 0) begin
            latency_checks++;
            if (x.at != cyc) error($sformatf("hit response in cycle %0d, expected %0d", cyc, x.at));
          end
        end
      end
      if (wdb_free_valid) begin
        if (exp_wdb_free.size() == 0 || exp_wdb_free[0] != wdb_free_slot) begin
          error($sformatf("write buffer free of slot %0d", wdb_free_slot));
        end else begin
          void'(exp_wdb_free.pop_front());
          wdb_busy[wdb_free_slot] = 1'b0;
        end
      end
      if (fb_release_valid) begin
        if (exp_release.size() == 0 || exp_release[0] != fb_release_entry) begin
          error($sformatf("fill buffer release of entry %0d", fb_release_entry));
        end else begin
          void'(exp_release.pop_front());
          est[fb_release_entry] = E_FREE;
        end
      end
      wdb_req_seen = wdb_rd_valid;
      wdb_req_slot = wdb_rd_slot;
      if (wdb_rd_valid && !wdb_busy[wdb_rd_slot]) error("read of an idle write buffer slot");

      if (wb_set_valid != set_due) begin
        error("writeback line announcement");
      end else if (set_due) begin
        if (wb_set_line != set_due_line)
          error($sformatf("restored line %h, expected %h", wb_set_line, set_due_line));
        if (outstanding[wb_set_idx] || wb_line_valid[wb_set_idx]) error("writeback entry reused");
        set_line[wb_set_idx] = wb_set_line;
      end
      if (restore_idle == restore_due) error("restore idle");

      // memory read data
      if (rvalid && rready) begin
        ent = r_entry;
        beats_sent[ent]++;
        fill_err_acc[ent] |= rresp[1];
        r_active = 1'b0;
        if (beats_sent[ent] == 2) begin
          dn.entry = ent;
          dn.err   = fill_err_acc[ent];
          exp_done.push_back(dn);
        end
      end
      if (fill_done_valid) begin
        checked_fill++;
        if (exp_done.size() == 0) begin
          error("unexpected fill done");
        end else begin
          dn = exp_done.pop_front();
          if (dn.entry != fill_done_entry || dn.err != fill_done_err) error("fill done");
          est[dn.entry] = E_READY;
          fb[dn.entry] = fill_data[dn.entry];
          fb_err[dn.entry] = dn.err;
        end
      end

      // write address, data and response
      if (awvalid && awready) begin
        checked_wb++;
        if (exp_wb.size() == 0) begin
          error("unexpected write address");
        end else begin
          w = exp_wb.pop_front();
          if (awaddr != {w.line, 6'b0} || set_line[awid[WB_BITS-1:0]] != w.line)
            error($sformatf("write address %h, expected line %h", awaddr, w.line));
          if (awlen != 8'd1 || awsize != 3'd5 || awburst != BURST_INCR) error("write burst");
          for (int i = 0; i < WB_ENTRIES; i++) begin
            if (outstanding[i] && set_line[i] == w.line) error("same-line writeback overtakes");
          end
          outstanding[awid[WB_BITS-1:0]] = 1'b1;
          we.idx = awid[WB_BITS-1:0];
          we.data = w.data;
          w_exp.push_back(we);
        end
      end
      if (wvalid && wready) begin
        if (w_exp.size() == 0) begin
          error("write data before its address");
        end else begin
          if (wdata != w_exp[0].data[w_beat*DATA_BITS+:DATA_BITS]) error("write data");
          if (wlast != (w_beat == 1) || wstrb != '1) error("write last or strobes");
          w_beat++;
          if (w_beat == 2) begin
            w_beat = 0;
            pending_b.push_back(w_exp[0].idx);
            void'(w_exp.pop_front());
          end
        end
      end
      if (bvalid && bready) begin
        b_active = 1'b0;
        if (!wb_clr_valid || wb_clr_idx != bid[WB_BITS-1:0]) error("writeback clear");
        if (wb_err_valid != bresp[1]) error("writeback error flag");
        if (bresp[1] && wb_err_line != set_line[bid[WB_BITS-1:0]]) error("writeback error line");
        outstanding[bid[WB_BITS-1:0]] = 1'b0;
      end else if (wb_clr_valid) begin
        error("clear without response");
      end
    end
    cyc++;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int    drain;
    logic  epoch;
    salt_t s;
    errors = 0;
    retries = 0;
    cyc = 0;
    tb_rsv = 0;
    traffic = 1'b0;
    latency_at = -1;
    latency_timed = 1'b1;
    follow_at = -1;
    write_at = -1;
    write_same = 1'b0;
    r_active = 1'b0;
    b_active = 1'b0;
    w_beat = 0;
    rvalid = 1'b0;
    bvalid = 1'b0;
    rid = '0;
    rresp = '0;
    rlast = 1'b0;
    bid = '0;
    bresp = '0;
    awready = 1'b0;
    wready = 1'b0;
    issue = 1'b0;
    rsv_wb = 1'b0;
    mcmd_valid = 1'b0;
    mcmd = '0;
    dec5 = '0;
    dec4 = '0;
    decide_valid = 1'b0;
    decide_pre = '0;
    decide_class = '0;
    mshr_view = '0;
    for (int e = 0; e < MSHRS; e++) begin
      est[e] = E_FREE;
      fb_err[e] = 1'b0;
    end
    for (int i = 0; i < WDB_SLOTS; i++) wdb_busy[i] = 1'b0;
    for (int i = 0; i < WB_ENTRIES; i++) outstanding[i] = 1'b0;
    for (int i = 0; i < LINE_SET; i++) begin
      lines[i] = {$urandom, $urandom};
    end
    for (int e = 0; e < 2; e++) begin
      for (int b = 0; b < R; b++) begin
        s.ks = {$urandom, $urandom, $urandom};
        s.salt_right = index_t'($urandom);
        salt[e][b] = s;
      end
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);
    #1 traffic = 1'b1;
    repeat (CYCLES) @(posedge clk);
    #1 traffic = 1'b0;

    // drain, then release every held entry
    drain = 0;
    while ((exp_rsp.size() != 0 || exp_wb.size() != 0 || w_exp.size() != 0 || pending_b.size() != 0 ||
            b_active || exp_release.size() != 0 || tb_rsv != 0) && drain < 5000) begin
      @(posedge clk);
      drain++;
    end
    repeat (10) @(posedge clk);
    if (drain >= 5000) error("drain timed out");
    if (dq_free != COUNT_BITS'(DQ_DEPTH))
      error($sformatf("command slots %0d after drain", dq_free));
    if (wb_free != (WB_BITS + 1)'(WB_ENTRIES) || wb_line_valid != '0)
      error("writeback entries after drain");

    // read hit latency with an idle queue
    for (int i = 0; i < 4; i++) begin
      #1 latency_at = cyc + 6;
      repeat (12) @(posedge clk);
    end

    // read hit decided while a write hit is in execute, collect or complete, of another slot or
    // the same; a read of another slot is timed, a read of the same slot is checked for data
    for (int k = 1; k <= 3; k++) begin
      for (int same = 0; same < 2; same++) begin
        #1 write_at = cyc + 6;
        write_same = 1'(same);
        latency_at = cyc + 6 + k;
        latency_timed = (same == 0);
        repeat (14) @(posedge clk);
      end
    end

    // read of another slot in the complete cycle of a write hit, then a read of the written slot
    // while its write may still be parked
    for (int f = 1; f <= 3; f++) begin
      #1 write_at = cyc + 6;
      write_same = 1'b0;
      latency_at = cyc + 9;
      latency_timed = 1'b1;
      follow_at = cyc + 9 + f;
      repeat (16) @(posedge clk);
    end
    if (latency_checks != 10) error($sformatf("%0d latency checks", latency_checks));
    if (exp_rsp.size() != 0) error("latency responses missing");

    if (retries == 0) error("no retried fill");
    $display("responses %0d, writebacks %0d, fills %0d, retries %0d, latency checks %0d",
             checked_rsp, checked_wb, checked_fill, retries, latency_checks);
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
