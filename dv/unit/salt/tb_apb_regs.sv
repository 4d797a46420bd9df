module tb_apb_regs;
  import cht_pkg::*;

  localparam int unsigned ACCESSES = 6000;

  logic                                            clk;
  logic                                            rst_n;
  logic                                            psel;
  logic                                            penable;
  logic                                            pwrite;
  logic       [APB_ADDR_BITS-1:0]                  paddr;
  logic       [             31:0]                  pwdata;
  logic       [             31:0]                  prdata;
  logic                                            pready;
  logic                                            pslverr;
  way_mask_t  [      DOMAINS-1:0]                  way_mask;
  logic       [      DOMAINS-1:0][   OCC_BITS-1:0] occ_cap;
  logic       [      DOMAINS-1:0][ QUOTA_BITS-1:0] quota;
  logic       [      DOMAINS-1:0][WEIGHT_BITS-1:0] weight;
  logic       [      DOMAINS-1:0][   OCC_BITS-1:0] occupancy;
  logic       [      DOMAINS-1:0][ QUOTA_BITS-1:0] in_use;
  dec_t                                            dec5;
  logic                                            init_done;
  logic                                            epoch;
  logic                                            walking;
  logic                                            rekey_start;
  logic                                            rekey_busy;
  logic                                            rekey_done;
  logic                                            wb_err_valid;
  line_addr_t                                      wb_err_line;
  logic                                            irq;

  cht_apb_regs u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_apb_psel    (psel),
      .i_apb_penable (penable),
      .i_apb_pwrite  (pwrite),
      .i_apb_paddr   (paddr),
      .i_apb_pwdata  (pwdata),
      .o_apb_prdata  (prdata),
      .o_apb_pready  (pready),
      .o_apb_pslverr (pslverr),
      .o_way_mask    (way_mask),
      .o_occ_cap     (occ_cap),
      .o_quota       (quota),
      .o_weight      (weight),
      .i_occupancy   (occupancy),
      .i_in_use      (in_use),
      .i_dec        (dec5),
      .i_init_done   (init_done),
      .i_epoch       (epoch),
      .i_walking     (walking),
      .o_rekey_start (rekey_start),
      .i_rekey_busy  (rekey_busy),
      .i_rekey_done  (rekey_done),
      .i_wb_err_valid(wb_err_valid),
      .i_wb_err_line (wb_err_line),
      .o_irq         (irq)
  );

  int unsigned errors;
  int unsigned slverrs;
  int unsigned starts;

  task automatic fail(input string what);
    $display("ERROR %0t: %s", $time, what);
    errors++;
  endtask

  // register model
  longint unsigned       m_mask       [DOMAINS];
  longint unsigned       m_cap        [DOMAINS];
  longint unsigned       m_quota      [DOMAINS];
  longint unsigned       m_weight     [DOMAINS];
  longint unsigned       m_hit        [DOMAINS];
  longint unsigned       m_miss       [DOMAINS];
  bit              [1:0] m_status;
  bit              [1:0] m_enable;
  longint unsigned       m_err_addr;
  bit                    m_start;
  bit                    m_start_next;
  bit                    start_seen;

  task automatic model_reset();
    for (int d = 0; d < DOMAINS; d++) begin
      m_mask[d]   = (64'd1 << WAYS) - 1;
      m_cap[d]    = R * SETS * WAYS;
      m_quota[d]  = MSHRS / DOMAINS;
      m_weight[d] = 1;
      m_hit[d]    = 0;
      m_miss[d]   = 0;
    end
    m_status   = 0;
    m_enable   = 0;
    m_err_addr = 0;
    m_start    = 0;
    m_start_next = 0;
  endtask

  function automatic int log2(input int value);
    int n;
    n = 0;
    while ((1 << n) < value) n++;
    return n;
  endfunction

  // expected read: data and error
  function automatic void model_read(input int addr, output longint unsigned data, output bit err);
    int d;
    int field;
    data = 0;
    err  = 0;
    if (addr >= 'h100 && addr < 'h100 + 'h20 * DOMAINS && addr % 4 == 0) begin
      d     = (addr - 'h100) / 'h20;
      field = (addr % 'h20) / 4;
      case (field)
        0: data = m_mask[d];
        1: data = m_cap[d];
        2: data = m_quota[d];
        3: data = m_weight[d];
        4: data = occupancy[d];
        5: data = m_hit[d] & 32'hFFFF_FFFF;
        6: data = m_miss[d] & 32'hFFFF_FFFF;
        default: data = in_use[d];
      endcase
      return;
    end
    case (addr)
      'h000: data = 'h4348_4C01;
      'h004:
      data = log2(R) | (WAYS << 4) | (MSHRS << 9) | (DOMAINS << 16) | ((INDEX_BITS - 6) << 20) |
          ((R * SETS * WAYS * 64 / 65536) << 24);
      'h008: data = {epoch, walking, rekey_busy, init_done};
      'h00C: data = 0;
      'h010: data = m_status;
      'h014: data = m_enable;
      'h018: data = m_err_addr & 32'hFFFF_FFFF;
      'h01C: data = m_err_addr >> 32;
      default: err = 1;
    endcase
  endfunction

  // expected write: error, and the model updated when accepted
  function automatic bit model_write(input int addr, input longint unsigned data);
    int d;
    int field;
    if (addr >= 'h100 && addr < 'h100 + 'h20 * DOMAINS && addr % 4 == 0) begin
      d     = (addr - 'h100) / 'h20;
      field = (addr % 'h20) / 4;
      case (field)
        0: m_mask[d] = data & ((64'd1 << WAYS) - 1);
        1: m_cap[d] = data & ((64'd1 << OCC_BITS) - 1);
        2: begin
          longint unsigned sum;
          longint unsigned value;
          value = data & ((64'd1 << QUOTA_BITS) - 1);
          sum   = value;
          for (int e = 0; e < DOMAINS; e++) if (e != d) sum += m_quota[e];
          if (sum > MSHRS) return 1;
          m_quota[d] = value;
        end
        3: m_weight[d] = data & 'hF;
        default: return 1;
      endcase
      return 0;
    end
    case (addr)
      'h00C: begin
        if (data[0]) begin
          if (rekey_busy || m_start || !init_done) return 1;
          m_start_next = 1;
        end
        return 0;
      end
      'h010: begin
        m_status &= ~data[1:0];
        return 0;
      end
      'h014: begin
        m_enable = data[1:0];
        return 0;
      end
      default: return 1;
    endcase
  endfunction

  // apb master with the model applied at the access edge
  task automatic access (input bit write, input int addr, input longint unsigned data);
    longint unsigned exp_data;
    bit exp_err;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = APB_ADDR_BITS'(addr);
    pwdata  = 32'(data);
    @(negedge clk);
    penable = 1'b1;
    if (write && addr == 'h010 && data[1]) err_in_access = $urandom_range(1);
    #1;
    if (!pready) fail("pready low out of reset");
    if (write) begin
      exp_err = model_write(addr, data & 32'hFFFF_FFFF);
      if (pslverr !== exp_err)
        fail($sformatf("write %h data %h: pslverr %0b expected %0b", addr, data, pslverr, exp_err));
    end else begin
      model_read(addr, exp_data, exp_err);
      if (pslverr !== exp_err || prdata !== 32'(exp_data)) begin
        fail($sformatf(
             "read %h: %h/%0b expected %h/%0b", addr, prdata, pslverr, 32'(exp_data), exp_err));
      end
    end
    if (exp_err) slverrs++;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // events each cycle, counted by the model at the rising edge
  always @(posedge clk) begin
    m_start      = m_start_next;
    m_start_next = 0;
    if (rst_n) begin
      if (dec5.valid && dec5.op == OP_NEW && !dec5.req.is_error) begin
        if (dec5.kind == DEC_HIT || dec5.kind == DEC_HIT_HOLD) m_hit[dec5.req.domain]++;
        if (dec5.kind == DEC_MISS_ALLOC || dec5.kind == DEC_MISS_MERGE || dec5.kind == DEC_WAIT) begin
          m_miss[dec5.req.domain]++;
        end
      end
      if (wb_err_valid && !m_status[1]) m_err_addr = {wb_err_line, 6'b0};
      if (rekey_done) m_status[0] = 1;
      if (wb_err_valid) m_status[1] = 1;
    end
  end

  // outputs against the model
  always @(negedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < DOMAINS; d++) begin
        if (way_mask[d] !== WAYS'(m_mask[d]) || occ_cap[d] !== OCC_BITS'(m_cap[d])
            || quota[d] !== QUOTA_BITS'(m_quota[d]) || weight[d] !== WEIGHT_BITS'(m_weight[d])) begin
          fail($sformatf("domain %0d configuration outputs", d));
        end
      end
      if (irq !== |(m_status & m_enable)) fail("irq");
      if (rekey_start !== m_start) fail("rekey start pulse");
    end
  end

  // salt manager, tag pipeline and data path stand-ins
  int busy_left;
  bit err_in_access;

  // inputs change just after the falling edge, so an access phase can be paired with an event
  always @(negedge clk) begin
    #2;
    rekey_done = 1'b0;
    if (start_seen) begin
      starts++;
      start_seen = 0;
      rekey_busy = 1'b1;
      busy_left  = $urandom_range(40, 2);
    end else if (m_start) begin
      start_seen = 1;
    end else if (rekey_busy) begin
      busy_left--;
      if (busy_left == 0) begin
        rekey_busy = 1'b0;
        rekey_done = 1'b1;
      end
    end
    epoch   = 1'($urandom);
    walking = 1'($urandom);
    for (int d = 0; d < DOMAINS; d++) begin
      occupancy[d] = OCC_BITS'($urandom);
      in_use[d]    = QUOTA_BITS'($urandom);
    end
    dec5              = '0;
    dec5.valid        = $urandom_range(3) != 0;
    dec5.op           = op_e'($urandom_range(5));
    dec5.kind         = dec_e'($urandom_range(12));
    dec5.req.domain   = owner_t'($urandom_range(DOMAINS - 1));
    dec5.req.is_error = $urandom_range(7) == 0;
    if ($urandom_range(1)) dec5.op = OP_NEW;
    wb_err_valid  = $urandom_range(30) == 0 || err_in_access;
    err_in_access = 0;
    wb_err_line   = line_addr_t'({$urandom, $urandom});
  end

  function automatic int random_addr();
    int choice;
    choice = $urandom_range(9);
    if (choice < 5) return 'h100 + 'h20 * $urandom_range(DOMAINS - 1) + 4 * $urandom_range(7);
    if (choice < 8) return 4 * $urandom_range(7);
    if (choice == 8) return 'h100 + 'h20 * $urandom_range(7) + $urandom_range('h1F);
    return $urandom_range('hFFF);
  endfunction

  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n         = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    init_done     = 1'b0;
    rekey_busy    = 1'b0;
    busy_left     = 0;
    start_seen    = 0;
    err_in_access = 0;
    model_reset();
    repeat (3) @(negedge clk);
    #1;
    if (pready) fail("pready in reset");
    rst_n = 1'b1;

    // before initialization a re-key is refused
    access (1, 'h00C, 1);
    access (0, 'h000, 0);
    access (0, 'h004, 0);
    init_done = 1'b1;

    // every mapped register, then random traffic
    for (int addr = 0; addr < 'h20; addr += 4) access (0, addr, 0);
    for (int addr = 'h100; addr < 'h100 + 'h20 * DOMAINS; addr += 4) access (0, addr, 0);
    access (1, 'h108, MSHRS);
    begin
      longint unsigned others;
      others = 0;
      for (int d = 1; d < DOMAINS; d++) others += m_quota[d];
      access (1, 'h108, MSHRS - others);
      access (1, 'h108, MSHRS - others + 1);
      access (1, 'h108, 0);
    end
    access (1, 'h00C, 1);
    access (1, 'h00C, 1);
    access (1, 'h014, 3);
    for (int n = 0; n < ACCESSES; n++) begin
      bit write;
      int addr;
      longint unsigned data;
      write = $urandom_range(1);
      addr  = random_addr();
      data  = {$urandom};
      if (addr % 'h20 == 8 && $urandom_range(1)) data = $urandom_range(MSHRS / 2);
      if (addr == 'h00C && $urandom_range(3) == 0) data = 0;
      if ($urandom_range(4) == 0) repeat ($urandom_range(3)) @(negedge clk);
      access (write, addr, data);
    end

    if (starts < 10 || slverrs < 100)
      fail($sformatf("too few re-keys (%0d) or errors (%0d)", starts, slverrs));
    if (errors == 0)
      $display("PASS tb_apb_regs: %0d re-keys, %0d error responses", starts, slverrs);
    else $display("FAIL tb_apb_regs: %0d errors", errors);
    $finish;
  end

endmodule
