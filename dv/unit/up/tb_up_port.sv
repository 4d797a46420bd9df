module tb_up_port;
  import cht_pkg::*;

  localparam int unsigned REQUESTS = 3000;
  localparam int unsigned INIT_CYCLES = 20;
  localparam int unsigned TIMEOUT = 200000;
  localparam int unsigned DEC_DELAY = 4;

  typedef struct {
    logic [47:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [3:0]  user;
    logic [7:0]  id;
  } axi_req_t;

  typedef struct {
    line_addr_t line;
    logic       first_half;
    logic [7:0] len;
    logic       error;
    logic [3:0] user;
    line_data_t data;
    line_strb_t strb;
  } expect_t;

  typedef struct {
    logic [DATA_BITS-1:0] data;
    logic [STRB_BITS-1:0] strb;
    logic                 last;
  } beat_t;

  typedef struct {
    req_t   req;
    dec_e   kind;
    longint due;
    int     phase;
    int     seq;
    bit     frees_entry;
  } job_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // dut ports
  logic awvalid = 0, awready, awlock = 0;
  logic [  ID_BITS-1:0] awid = 0;
  logic [  PA_BITS-1:0] awaddr = 0;
  logic [          7:0] awlen = 0;
  logic [          2:0] awsize = 0;
  logic [          1:0] awburst = 0;
  logic [USER_BITS-1:0] awuser = 0;
  logic wvalid = 0, wready, wlast = 0;
  logic [DATA_BITS-1:0] wdata = 0;
  logic [STRB_BITS-1:0] wstrb = 0;
  logic bvalid, bready = 0;
  logic [ID_BITS-1:0] bid;
  logic [        1:0] bresp;
  logic arvalid = 0, arready, arlock = 0;
  logic [  ID_BITS-1:0] arid = 0;
  logic [  PA_BITS-1:0] araddr = 0;
  logic [          7:0] arlen = 0;
  logic [          2:0] arsize = 0;
  logic [          1:0] arburst = 0;
  logic [USER_BITS-1:0] aruser = 0;
  logic rvalid, rready = 0, rlast;
  logic [  ID_BITS-1:0]                  rid;
  logic [DATA_BITS-1:0]                  rdata;
  logic [          1:0]                  rresp;
  logic                                  init_done = 0;
  logic [  DOMAINS-1:0][ QUOTA_BITS-1:0] quota;
  logic [  DOMAINS-1:0][WEIGHT_BITS-1:0] weight;
  logic [  DOMAINS-1:0][ QUOTA_BITS-1:0] in_use;
  logic new_valid, new_issue = 0;
  req_t                            new_req;
  dec_t                            dec5 = '0;
  logic                            mcmd_valid = 0;
  logic                            mcmd_write = 0;
  order_slot_t                     mcmd_slot = '0;
  logic                            release_valid = 0;
  logic                            release_error = 0;
  owner_t                          release_domain = '0;
  logic   [$clog2(RQ_LINES+1)-1:0] r_free;
  logic   [$clog2(BQ_DEPTH+1)-1:0] b_free;
  logic tag_rsv_r = 0, tag_rsv_b = 0, mshr_rsv_r = 0, mshr_rsv_b = 0;
  logic       rsp_valid = 0;
  rsp_t       rsp = '0;
  logic       wdb_rd_valid = 0;
  wdb_idx_t   wdb_rd_slot = '0;
  line_data_t wdb_rd_data;
  line_strb_t wdb_rd_strb;
  logic       wdb_free_valid = 0;
  wdb_idx_t   wdb_free_slot = '0;

  cht_up_port u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_s_awvalid     (awvalid),
      .o_s_awready     (awready),
      .i_s_awid        (awid),
      .i_s_awaddr      (awaddr),
      .i_s_awlen       (awlen),
      .i_s_awsize      (awsize),
      .i_s_awburst     (awburst),
      .i_s_awlock      (awlock),
      .i_s_awuser      (awuser),
      .i_s_wvalid      (wvalid),
      .o_s_wready      (wready),
      .i_s_wdata       (wdata),
      .i_s_wstrb       (wstrb),
      .i_s_wlast       (wlast),
      .o_s_bvalid      (bvalid),
      .i_s_bready      (bready),
      .o_s_bid         (bid),
      .o_s_bresp       (bresp),
      .i_s_arvalid     (arvalid),
      .o_s_arready     (arready),
      .i_s_arid        (arid),
      .i_s_araddr      (araddr),
      .i_s_arlen       (arlen),
      .i_s_arsize      (arsize),
      .i_s_arburst     (arburst),
      .i_s_arlock      (arlock),
      .i_s_aruser      (aruser),
      .o_s_rvalid      (rvalid),
      .i_s_rready      (rready),
      .o_s_rid         (rid),
      .o_s_rdata       (rdata),
      .o_s_rresp       (rresp),
      .o_s_rlast       (rlast),
      .i_init_done     (init_done),
      .i_quota         (quota),
      .i_weight        (weight),
      .o_in_use        (in_use),
      .o_new_valid     (new_valid),
      .o_new_req       (new_req),
      .i_new_issue     (new_issue),
      .i_dec           (dec5),
      .i_mcmd_valid    (mcmd_valid),
      .i_mcmd_write    (mcmd_write),
      .i_mcmd_slot     (mcmd_slot),
      .i_release_valid (release_valid),
      .i_release_error (release_error),
      .i_release_domain(release_domain),
      .o_r_free        (r_free),
      .o_b_free        (b_free),
      .i_tag_rsv_r     (tag_rsv_r),
      .i_tag_rsv_b     (tag_rsv_b),
      .i_mshr_rsv_r    (mshr_rsv_r),
      .i_mshr_rsv_b    (mshr_rsv_b),
      .i_rsp_valid     (rsp_valid),
      .i_rsp           (rsp),
      .i_wdb_rd_valid  (wdb_rd_valid),
      .i_wdb_rd_slot   (wdb_rd_slot),
      .o_wdb_rd_data   (wdb_rd_data),
      .o_wdb_rd_strb   (wdb_rd_strb),
      .i_wdb_free_valid(wdb_free_valid),
      .i_wdb_free_slot (wdb_free_slot)
  );

  // reference model state
  longint         cycle = 0;
  int             errors = 0;
  expect_t        read_admit_q    [      256] [      $];
  expect_t        write_admit_q   [      256] [      $];
  expect_t        read_rsp_q      [      256] [      $];
  logic     [1:0] write_rsp_q     [      256] [      $];
  expect_t        slot_expect     [WDB_SLOTS];
  beat_t          w_send_q        [        $];
  axi_req_t       ar_todo_q       [        $];
  axi_req_t       aw_todo_q       [        $];
  job_t           pipe_q          [        $];
  job_t           cmd_q           [        $];
  job_t           held_q          [        $];
  int             id_q            [        2] [    256] [$];
  int             out_count       [        2] [    256];
  order_slot_t    out_slot        [        2] [    256];
  int             seq = 0;
  int             model_in_use    [  DOMAINS];
  int             shown_in_use    [  DOMAINS];
  int             model_total = 0;
  int             model_errors = 0;
  int             admitted_last = -1;
  int ar_accepted = 0, aw_accepted = 0, r_done = 0, b_done = 0;
  int      r_beat       [256];
  expect_t r_cur        [256];
  bit      r_busy       [256];
  int      unit_lines   [256];
  int      r_open = 0;
  int      unit_total = 0;
  int      interleaved = 0;
  int      bypasses = 0;
  int      same_cycle = 0;
  bit      first_due = 0;
  logic    [ID_BITS-1:0] first_due_id;
  bit      r_held = 0;
  logic    [ID_BITS+DATA_BITS+2:0] r_held_beat;
  int      issues_per_domain[DOMAINS + 1];
  int holds = 0, misses = 0, error_reads = 0, error_writes = 0, full_lines = 0;

  // requests of one id that are outstanding at once share an order slot, other ids use others
  function automatic void check_slot(req_t r);
    int dir;
    dir = int'(r.is_write);
    if (out_count[dir][r.id] != 0) begin
      if (r.order_slot != out_slot[dir][r.id])
        fail($sformatf("id %0h admitted with slot %0d, its outstanding requests have %0d", r.id,
                       r.order_slot, out_slot[dir][r.id]));
    end else begin
      for (int i = 0; i < 256; i++) begin
        if (out_count[dir][i] != 0 && out_slot[dir][i] == r.order_slot)
          fail($sformatf("id %0h admitted with slot %0d of outstanding id %0h", r.id, r.order_slot, i));
      end
    end
    if (int'(r.order_slot) >= ORDER_SLOTS) fail("order slot out of range");
    out_slot[dir][r.id] = r.order_slot;
    out_count[dir][r.id]++;
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // independent statement of the legal request shapes
  function automatic bit is_legal(axi_req_t r);
    if (int'(r.user) >= DOMAINS) return 0;
    if (r.burst == 2'b01 && r.len == 0) return r.size <= 3'd5;
    if (r.burst == 2'b01 && r.len == 1) return r.size == 3'd5 && r.addr[5] == 1'b0;
    if (r.burst == 2'b10 && r.len == 1) return r.size == 3'd5 && r.addr[4:0] == 5'd0;
    return 0;
  endfunction

  function automatic logic [DATA_BITS-1:0] memory_half(line_addr_t line, logic half);
    logic [DATA_BITS-1:0] d;
    for (int w = 0; w < DATA_BITS / 32; w++) begin
      d[w*32+:32] = line[31:0] ^ (32'h9e37_79b9 * (w + 1)) ^ {31'd0, half} ^ {line[LINE_ADDR_BITS-1:32], 22'd0};
    end
    return d;
  endfunction

  function automatic axi_req_t random_req();
    axi_req_t r;
    int shape;
    r.addr = {$urandom, $urandom};
    r.addr[47:14] = '0;
    r.addr[13:6] = 8'($urandom_range(0, 15));
    r.id = 8'($urandom_range(0, 5)) | ($urandom_range(0, 3) == 0 ? 8'h10 : 8'h00);
    r.user = ($urandom_range(0, 19) == 0) ? 4'($urandom_range(DOMAINS, 15)) :
        4'($urandom_range(0, DOMAINS - 1));
    shape = $urandom_range(0, 19);
    r.burst = 2'b01;
    r.size = 3'd5;
    r.len = 8'd1;
    case (shape)
      0, 1, 2, 3, 4, 5: begin
        r.addr[5] = 1'b0;
        if ($urandom_range(0, 3) == 0) r.addr[4:0] = 5'($urandom);
      end
      6, 7, 8, 9: begin
        r.burst = 2'b10;
        r.addr[4:0] = '0;
      end
      10, 11, 12, 13: begin
        r.len  = 8'd0;
        r.size = 3'($urandom_range(0, 5));
      end
      14: r.burst = 2'b00;
      15: begin
        r.burst = 2'b10;
        r.len   = 8'd0;
      end
      16: r.len = 8'($urandom_range(2, 5));
      17: r.size = 3'($urandom_range(0, 4));
      18: r.addr[5] = 1'b1;
      default: begin
        r.burst = 2'b10;
        r.addr[4:0] = 5'($urandom_range(1, 31));
      end
    endcase
    return r;
  endfunction

  // reset, init, stimulus
  initial begin
    for (int d = 0; d < DOMAINS; d++) begin
      quota[d] = QUOTA_BITS'((d % 3 == 0) ? 1 : MSHRS / DOMAINS);
      weight[d] = WEIGHT_BITS'(d % 4);
      model_in_use[d] = 0;
      shown_in_use[d] = 0;
    end
    for (int n = 0; n < REQUESTS; n++) begin
      ar_todo_q.push_back(random_req());
      aw_todo_q.push_back(random_req());
    end
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (INIT_CYCLES) @(posedge clk);
    #1 init_done = 1'b1;
  end

  // readiness while closed
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if ((!rst_n || !init_done) && (arready || awready || wready)) fail("ready while closed");
  end

  // upstream master, driven on the falling edge
  always @(negedge clk) begin
    if (!arvalid && ar_todo_q.size() != 0 && $urandom_range(0, 3) != 0) begin
      axi_req_t r;
      r = ar_todo_q[0];
      arvalid <= 1'b1;
      araddr  <= r.addr;
      arlen   <= r.len;
      arsize  <= r.size;
      arburst <= r.burst;
      aruser  <= r.user;
      arid    <= r.id;
      arlock  <= 1'($urandom);
    end
    if (!awvalid && aw_todo_q.size() != 0 && $urandom_range(0, 3) != 0) begin
      axi_req_t r;
      r = aw_todo_q[0];
      awvalid <= 1'b1;
      awaddr  <= r.addr;
      awlen   <= r.len;
      awsize  <= r.size;
      awburst <= r.burst;
      awuser  <= r.user;
      awid    <= r.id;
      awlock  <= 1'($urandom);
    end
    if (!wvalid && w_send_q.size() != 0 && $urandom_range(0, 4) != 0) begin
      wvalid <= 1'b1;
      wdata  <= w_send_q[0].data;
      wstrb  <= w_send_q[0].strb;
      wlast  <= w_send_q[0].last;
    end
    rready <= ($urandom_range(0, 4) != 0);
    bready <= ($urandom_range(0, 3) != 0);
  end

  // address handshakes and the expected responses
  always @(posedge clk) begin
    if (arvalid && arready) begin
      axi_req_t r;
      expect_t  e;
      r = ar_todo_q.pop_front();
      e.line = r.addr[PA_BITS-1:OFFSET_BITS];
      e.first_half = r.addr[5];
      e.len = r.len;
      e.error = !is_legal(r);
      e.user = r.user;
      e.data = '0;
      e.strb = '0;
      read_admit_q[r.id].push_back(e);
      read_rsp_q[r.id].push_back(e);
      ar_accepted++;
      arvalid <= 1'b0;
    end
    if (awvalid && awready) begin
      axi_req_t r;
      expect_t  e;
      r = aw_todo_q.pop_front();
      e.line = r.addr[PA_BITS-1:OFFSET_BITS];
      e.first_half = r.addr[5];
      e.len = r.len;
      e.error = !is_legal(r);
      e.user = r.user;
      e.data = '0;
      e.strb = '0;
      for (int k = 0; k <= int'(r.len); k++) begin
        beat_t b;
        logic  half;
        b.data = {8{$urandom}};
        case ($urandom_range(
            0, 3
        ))
          0: b.strb = '1;
          1: b.strb = STRB_BITS'({$urandom});
          default: b.strb = ($urandom_range(0, 1) == 0) ? '1 : STRB_BITS'({$urandom, $urandom});
        endcase
        b.last = (k == int'(r.len));
        w_send_q.push_back(b);
        half = r.addr[5] ^ k[0];
        if (!e.error) begin
          e.data[half*DATA_BITS+:DATA_BITS] = b.data;
          e.strb[half*STRB_BITS+:STRB_BITS] = b.strb;
        end
      end
      write_admit_q[r.id].push_back(e);
      write_rsp_q[r.id].push_back(e.error ? RESP_SLVERR : RESP_OKAY);
      aw_accepted++;
      awvalid <= 1'b0;
    end
    if (wvalid && wready) begin
      void'(w_send_q.pop_front());
      wvalid <= 1'b0;
    end
  end

  // R and B checks
  always @(posedge clk) begin
    // a beat that is not taken stays
    if (r_held && (!rvalid || {rid, rdata, rresp, rlast} !== r_held_beat))
      fail("R beat changed before it was taken");
    r_held = rvalid && !rready;
    r_held_beat = {rid, rdata, rresp, rlast};

    // a fresh response of an ID with no line in the port leaves in its own cycle or the next
    if (first_due && !(rvalid && rid == first_due_id && !r_busy[first_due_id]))
      fail($sformatf("first beat of id %0h held behind other ids", first_due_id));
    first_due = rsp_valid && !rsp.is_b && rsp.len <= 8'd1 && (!rvalid || rready)
        && (unit_lines[rsp.id] == 0
            || (unit_lines[rsp.id] == 1 && rvalid && rready && rlast && rid == rsp.id));
    first_due_id = rsp.id;
    if (first_due && unit_lines[rsp.id] == 0 && rvalid && rid == rsp.id) begin
      first_due = 0;
      same_cycle++;
    end
    bypasses += int'(first_due && unit_total > int'(rvalid && rready && rlast));

    if (rvalid && rready) begin
      logic [DATA_BITS-1:0] want;
      if (!r_busy[rid]) begin
        if (read_rsp_q[rid].size() == 0) begin
          fail($sformatf("R burst for id %0h with nothing outstanding", rid));
        end else begin
          r_cur[rid] = read_rsp_q[rid].pop_front();
        end
        interleaved += int'(r_open != 0);
        r_busy[rid] = 1;
        r_beat[rid] = 0;
        r_open++;
      end
      want = r_cur[rid].error ? '0 : memory_half(r_cur[rid].line, r_cur[rid].first_half ^ r_beat[rid][0]);
      if (rdata !== want) fail($sformatf("R data id %0h beat %0d", rid, r_beat[rid]));
      if (rresp !== (r_cur[rid].error ? RESP_SLVERR : RESP_OKAY)) fail($sformatf("R resp id %0h", rid));
      if (rlast !== (r_beat[rid] == int'(r_cur[rid].len)))
        fail($sformatf("R last id %0h beat %0d", rid, r_beat[rid]));
      r_beat[rid]++;
      if (rlast) begin
        r_busy[rid] = 0;
        r_open--;
        r_done++;
        unit_lines[rid]--;
        unit_total--;
      end
    end
    if (rsp_valid && !rsp.is_b) begin
      unit_lines[rsp.id]++;
      unit_total++;
    end
    if (bvalid && bready) begin
      if (write_rsp_q[bid].size() == 0) begin
        fail($sformatf("B for id %0h with nothing outstanding", bid));
      end else begin
        logic [1:0] want;
        want = write_rsp_q[bid].pop_front();
        if (bresp !== want) fail($sformatf("B resp id %0h", bid));
      end
      b_done++;
    end
  end

  // admission, tag pipeline and data path stand-in
  always @(posedge clk) begin
    if (rst_n) begin
      if (new_issue) begin
        expect_t e;
        job_t j;
        int d;
        if (!new_valid) fail("issue without valid");
        d = new_req.is_error ? DOMAINS : int'(new_req.domain);
        issues_per_domain[d]++;
        if (new_req.is_write) begin
          if (write_admit_q[new_req.id].size() == 0) begin
            fail("admitted write not outstanding");
          end else begin
            e = write_admit_q[new_req.id].pop_front();
          end
        end else begin
          if (read_admit_q[new_req.id].size() == 0) begin
            fail("admitted read not outstanding");
          end else begin
            e = read_admit_q[new_req.id].pop_front();
          end
        end
        if (new_req.is_error !== e.error) fail($sformatf("admitted error flag id %0h", new_req.id));
        if (!e.error) begin
          if (new_req.line !== e.line || new_req.first_half !== e.first_half || new_req.len !== e.len)
            fail($sformatf("admitted request fields id %0h", new_req.id));
          if (int'(new_req.domain) != int'(e.user)) fail("admitted domain");
        end else begin
          if (new_req.len !== e.len) fail("admitted error length");
        end
        if (new_req.is_write && !e.error) begin
          bit full;
          full = (e.strb == '1);
          if (new_req.full_line !== full) fail($sformatf("full_line id %0h", new_req.id));
          full_lines += int'(full);
          slot_expect[new_req.wdb_slot] = e;
        end
        check_slot(new_req);
        j.req   = new_req;
        j.due   = cycle + DEC_DELAY;
        j.phase = 0;
        if (new_req.is_error) begin
          j.kind = DEC_ERR;
        end else begin
          case ($urandom_range(
              0, 19
          ))
            0, 1, 2, 3, 4: j.kind = DEC_MISS_ALLOC;
            5, 6, 7: j.kind = DEC_MISS_MERGE;
            default: j.kind = DEC_HIT;
          endcase
        end
        pipe_q.push_back(j);
      end

      // Tokens are taken when admission moves a head into the offer register, ahead of the
      // arbiter's issue, and the registers count that a cycle later.
      if (u_dut.take) begin
        req_t t;
        t = u_dut.take_req;
        if (model_total >= MSHRS) fail("admitted past the global count");
        if (t.is_error && model_errors >= ERR_ALLOWANCE) fail("error admitted past its allowance");
        if (!t.is_error && model_in_use[int'(t.domain)] >= int'(quota[t.domain])) fail("admitted past quota");
        if (!t.is_error) model_in_use[int'(t.domain)]++;
        if (t.is_error) model_errors++;
        model_total++;
      end
      if (admitted_last >= 0) shown_in_use[admitted_last]++;
      admitted_last = (u_dut.take && !u_dut.take_req.is_error) ? int'(u_dut.take_req.domain) : -1;

      // returns, after the token check that saw the counts before them; errors never touch a domain
      if (dec5.valid && dec5.op == OP_NEW) begin
        if ((dec5.kind == DEC_HIT || dec5.kind == DEC_MISS_MERGE) && !dec5.req.is_error) begin
          model_in_use[int'(dec5.req.domain)]--;
          shown_in_use[int'(dec5.req.domain)]--;
        end
        if (dec5.kind == DEC_HIT || dec5.kind == DEC_ERR || dec5.kind == DEC_MISS_MERGE)
          model_total--;
        if (dec5.kind == DEC_ERR) model_errors--;
      end
      if (release_valid) begin
        if (release_error) begin
          model_errors--;
        end else begin
          model_in_use[int'(release_domain)]--;
          shown_in_use[int'(release_domain)]--;
        end
        model_total--;
      end
    end
  end

  // token counts as the registers see them
  always @(negedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < DOMAINS; d++) begin
        if (int'(in_use[d]) != shown_in_use[d])
          fail($sformatf("in_use[%0d] %0d, model %0d", d, in_use[d], shown_in_use[d]));
      end
    end
  end

  always @(negedge clk) begin
    dec5           <= '0;
    mcmd_valid     <= 1'b0;
    new_issue      <= 1'b0;
    tag_rsv_r      <= 1'b0;
    tag_rsv_b      <= 1'b0;
    mshr_rsv_r     <= 1'b0;
    mshr_rsv_b     <= 1'b0;
    rsp_valid      <= 1'b0;
    wdb_rd_valid   <= 1'b0;
    wdb_free_valid <= 1'b0;
    release_valid  <= 1'b0;
    if (rst_n) begin
      // the arbiter takes the request most cycles when its response space is free
      if (new_valid && (new_req.is_write ? (b_free != '0) : (r_free != '0)) && $urandom_range(0, 4) != 0) begin
        new_issue <= 1'b1;
        tag_rsv_r <= !new_req.is_write;
        tag_rsv_b <= new_req.is_write;
      end

      // decision: a hit or error that is not next for its id is held
      if (pipe_q.size() != 0 && pipe_q[0].due <= cycle) begin
        job_t j;
        int   dir;
        j = pipe_q.pop_front();
        dir = int'(j.req.is_write);
        j.seq = seq++;
        id_q[dir][j.req.id].push_back(j.seq);
        if (id_q[dir][j.req.id][0] != j.seq) begin
          if (j.kind == DEC_HIT) j.kind = DEC_HIT_HOLD;
          if (j.kind == DEC_ERR) j.kind = DEC_ERR_HOLD;
        end
        dec5.valid <= 1'b1;
        dec5.op    <= OP_NEW;
        dec5.kind  <= j.kind;
        dec5.req   <= j.req;
        dec5.ticket.slot <= j.req.order_slot;
        j.phase = 0;
        if (j.kind == DEC_HIT || j.kind == DEC_ERR) begin
          void'(id_q[dir][j.req.id].pop_front());
          out_count[dir][j.req.id]--;
          j.frees_entry = 0;
          j.due = cycle + 1;
          cmd_q.push_back(j);
        end else begin
          j.frees_entry = (j.kind != DEC_MISS_MERGE);
          j.due = cycle +
              ((j.kind == DEC_HIT_HOLD || j.kind == DEC_ERR_HOLD) ? 1 : $urandom_range(5, 40));
          if (j.kind == DEC_MISS_ALLOC || j.kind == DEC_MISS_MERGE) misses++;
          else holds++;
          held_q.push_back(j);
        end
      end

      // an MSHR entry that is next for its id reserves space and queues its command
      foreach (held_q[n]) begin
        int dir;
        dir = int'(held_q[n].req.is_write);
        if (held_q[n].due <= cycle && id_q[dir][held_q[n].req.id][0] == held_q[n].seq) begin
          if (dir == 1 ? (b_free >= 2) : (r_free >= 2)) begin
            job_t j;
            j = held_q[n];
            held_q.delete(n);
            void'(id_q[dir][j.req.id].pop_front());
            out_count[dir][j.req.id]--;
            mshr_rsv_r <= (dir == 0);
            mshr_rsv_b <= (dir == 1);
            mcmd_valid <= 1'b1;
            mcmd_write <= j.req.is_write;
            mcmd_slot  <= j.req.order_slot;
            j.due = cycle + 1;
            cmd_q.push_back(j);
          end
          break;
        end
      end

      // data path commands in order, one push a cycle
      if (cmd_q.size() != 0 && cmd_q[0].due <= cycle) begin
        if (cmd_q[0].phase == 0 && cmd_q[0].req.is_write && !cmd_q[0].req.is_error) begin
          wdb_rd_valid <= 1'b1;
          wdb_rd_slot  <= cmd_q[0].req.wdb_slot;
          cmd_q[0].phase = 1;
          cmd_q[0].due   = cycle + 1;
        end else begin
          job_t j;
          j = cmd_q.pop_front();
          if (j.phase == 1) begin
            expect_t e;
            e = slot_expect[j.req.wdb_slot];
            if (wdb_rd_strb !== e.strb) fail($sformatf("wdb strobes slot %0d", j.req.wdb_slot));
            for (int b = 0; b < LINE_BITS / 8; b++) begin
              if (e.strb[b] && wdb_rd_data[b*8+:8] !== e.data[b*8+:8]) begin
                fail($sformatf("wdb data slot %0d byte %0d", j.req.wdb_slot, b));
                break;
              end
            end
            wdb_free_valid <= 1'b1;
            wdb_free_slot  <= j.req.wdb_slot;
          end
          rsp_valid <= 1'b1;
          rsp.is_b <= j.req.is_write;
          rsp.id <= j.req.id;
          rsp.resp <= j.req.is_error ? RESP_SLVERR : RESP_OKAY;
          rsp.len <= j.req.len;
          rsp.first_half <= j.req.first_half;
          // the data path clears the data of an error response
          rsp.data <= j.req.is_error ? '0 :
              {memory_half(j.req.line, 1'b1), memory_half(j.req.line, 1'b0)};
          if (j.req.is_error) begin
            if (j.req.is_write) error_writes++;
            else error_reads++;
          end
          if (j.frees_entry) begin
            release_valid  <= 1'b1;
            release_error  <= j.req.is_error;
            release_domain <= j.req.domain;
          end
        end
      end
    end
  end

  // end of test
  initial begin
    wait (init_done);
    while ((ar_todo_q.size() != 0 || aw_todo_q.size() != 0 || r_done < ar_accepted || b_done < aw_accepted)
           && cycle < TIMEOUT) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (cycle >= TIMEOUT) begin
      fail("timeout");
      $display("  pipe %0d commands %0d held %0d r_free %0d b_free %0d w beats %0d", pipe_q.size(),
               cmd_q.size(), held_q.size(), r_free, b_free, w_send_q.size());
      if (cmd_q.size() != 0)
        $display(
            "  head phase %0d due %0d kind %s write %0d",
            cmd_q[0].phase,
            cmd_q[0].due,
            cmd_q[0].kind.name(),
            cmd_q[0].req.is_write
        );
    end
    if (r_done != REQUESTS || b_done != REQUESTS)
      fail($sformatf("completed %0d reads, %0d writes", r_done, b_done));
    for (int d = 0; d < DOMAINS; d++) begin
      if (in_use[d] != '0) fail($sformatf("in_use[%0d] left at %0d", d, in_use[d]));
    end
    if (r_free != ($clog2(RQ_LINES + 1))'(RQ_LINES) || b_free != ($clog2(BQ_DEPTH + 1))'(BQ_DEPTH))
      fail("space not returned");
    if (holds == 0 || misses == 0 || error_reads == 0 || error_writes == 0 || full_lines == 0
        || interleaved == 0 || bypasses == 0)
      fail("a case was not reached");
    $display(
        "cycles %0d reads %0d writes %0d misses %0d held %0d error reads %0d error writes %0d full lines %0d",
        cycle, r_done, b_done, misses, holds, error_reads, error_writes, full_lines);
    $display("  interleaved first beats %0d, first beats ahead of a waiting line %0d, in the push cycle %0d",
             interleaved, bypasses, same_cycle);
    for (int d = 0; d <= DOMAINS; d++)
    $display("  participant %0d issues %0d", d, issues_per_domain[d]);
    if (errors == 0) $display("PASS");
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
