`timescale 1ns / 10ps

module cht_gls_tb;

  localparam int unsigned ID_BITS = 8;
  localparam int unsigned PA_BITS = 48;
  localparam int unsigned USER_BITS = 4;
  localparam int unsigned DATA_BITS = 256;
  localparam int unsigned STRB_BITS = DATA_BITS / 8;
  localparam int unsigned LINE_BITS = 2 * DATA_BITS;
  localparam int unsigned APB_ADDR_BITS = 12;
  localparam int unsigned TRNG_BITS = 32;

  localparam int unsigned MEM_LINE_BITS = 12;
  localparam int unsigned MEM_LINES = 1 << MEM_LINE_BITS;
  localparam int unsigned RESET_CYCLES = 1;
  localparam int unsigned INIT_TIMEOUT = 20000;
  localparam int unsigned STEP_TIMEOUT = 4000;
  localparam int unsigned MEM_LATENCY = 6;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned RANDOM_LINES = 24;

  localparam logic [APB_ADDR_BITS-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_BITS-1:0] REG_STATUS = 12'h008;
  localparam logic [31:0] ID_VALUE = 32'h4348_4C01;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;

  logic                            s_awvalid = 1'b0;
  wire                             s_awready;
  logic        [      ID_BITS-1:0] s_awid = '0;
  logic        [      PA_BITS-1:0] s_awaddr = '0;
  logic        [              7:0] s_awlen = '0;
  logic        [              2:0] s_awsize = '0;
  logic        [              1:0] s_awburst = '0;
  logic        [    USER_BITS-1:0] s_awuser = '0;
  logic                            s_wvalid = 1'b0;
  wire                             s_wready;
  logic        [    DATA_BITS-1:0] s_wdata = '0;
  logic        [    STRB_BITS-1:0] s_wstrb = '0;
  logic                            s_wlast = 1'b0;
  wire                             s_bvalid;
  logic                            s_bready = 1'b0;
  wire         [      ID_BITS-1:0] s_bid;
  wire         [              1:0] s_bresp;
  logic                            s_arvalid = 1'b0;
  wire                             s_arready;
  logic        [      ID_BITS-1:0] s_arid = '0;
  logic        [      PA_BITS-1:0] s_araddr = '0;
  logic        [              7:0] s_arlen = '0;
  logic        [              2:0] s_arsize = '0;
  logic        [              1:0] s_arburst = '0;
  logic        [    USER_BITS-1:0] s_aruser = '0;
  wire                             s_rvalid;
  logic                            s_rready = 1'b0;
  wire         [      ID_BITS-1:0] s_rid;
  wire         [    DATA_BITS-1:0] s_rdata;
  wire         [              1:0] s_rresp;
  wire                             s_rlast;

  wire                             m_awvalid;
  logic                            m_awready = 1'b0;
  wire         [      ID_BITS-1:0] m_awid;
  wire         [      PA_BITS-1:0] m_awaddr;
  wire         [              7:0] m_awlen;
  wire         [              2:0] m_awsize;
  wire         [              1:0] m_awburst;
  wire                             m_wvalid;
  logic                            m_wready = 1'b0;
  wire         [    DATA_BITS-1:0] m_wdata;
  wire         [    STRB_BITS-1:0] m_wstrb;
  wire                             m_wlast;
  logic                            m_bvalid = 1'b0;
  wire                             m_bready;
  logic        [      ID_BITS-1:0] m_bid = '0;
  wire                             m_arvalid;
  logic                            m_arready = 1'b0;
  wire         [      ID_BITS-1:0] m_arid;
  wire         [      PA_BITS-1:0] m_araddr;
  wire         [              7:0] m_arlen;
  wire         [              2:0] m_arsize;
  wire         [              1:0] m_arburst;
  logic                            m_rvalid = 1'b0;
  wire                             m_rready;
  logic        [      ID_BITS-1:0] m_rid = '0;
  logic        [    DATA_BITS-1:0] m_rdata = '0;
  logic                            m_rlast = 1'b0;

  logic                            apb_psel = 1'b0;
  logic                            apb_penable = 1'b0;
  logic                            apb_pwrite = 1'b0;
  logic        [APB_ADDR_BITS-1:0] apb_paddr = '0;
  wire         [             31:0] apb_prdata;
  wire                             apb_pready;
  wire                             apb_pslverr;

  logic                            trng_valid = 1'b0;
  wire                             trng_ready;
  logic        [    TRNG_BITS-1:0] trng_data = 32'h1357_9BDF;
  wire                             irq;

  int unsigned                     errors = 0;
  int unsigned                     checks = 0;
  int unsigned                     beats_checked = 0;
  int unsigned                     writes_checked = 0;
  int unsigned                     cycle = 0;
  logic                            out_of_reset = 1'b0;
  int unsigned                     random_ops = 200;
  int unsigned                     random_reads = 0;
  int unsigned                     random_writes = 0;
  int unsigned                     random_partial = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  cht_llc u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_s_awvalid  (s_awvalid),
      .o_s_awready  (s_awready),
      .i_s_awid     (s_awid),
      .i_s_awaddr   (s_awaddr),
      .i_s_awlen    (s_awlen),
      .i_s_awsize   (s_awsize),
      .i_s_awburst  (s_awburst),
      .i_s_awlock   (1'b0),
      .i_s_awcache  (4'h0),
      .i_s_awprot   (3'h0),
      .i_s_awqos    (4'h0),
      .i_s_awuser   (s_awuser),
      .i_s_wvalid   (s_wvalid),
      .o_s_wready   (s_wready),
      .i_s_wdata    (s_wdata),
      .i_s_wstrb    (s_wstrb),
      .i_s_wlast    (s_wlast),
      .o_s_bvalid   (s_bvalid),
      .i_s_bready   (s_bready),
      .o_s_bid      (s_bid),
      .o_s_bresp    (s_bresp),
      .i_s_arvalid  (s_arvalid),
      .o_s_arready  (s_arready),
      .i_s_arid     (s_arid),
      .i_s_araddr   (s_araddr),
      .i_s_arlen    (s_arlen),
      .i_s_arsize   (s_arsize),
      .i_s_arburst  (s_arburst),
      .i_s_arlock   (1'b0),
      .i_s_arcache  (4'h0),
      .i_s_arprot   (3'h0),
      .i_s_arqos    (4'h0),
      .i_s_aruser   (s_aruser),
      .o_s_rvalid   (s_rvalid),
      .i_s_rready   (s_rready),
      .o_s_rid      (s_rid),
      .o_s_rdata    (s_rdata),
      .o_s_rresp    (s_rresp),
      .o_s_rlast    (s_rlast),
      .o_m_awvalid  (m_awvalid),
      .i_m_awready  (m_awready),
      .o_m_awid     (m_awid),
      .o_m_awaddr   (m_awaddr),
      .o_m_awlen    (m_awlen),
      .o_m_awsize   (m_awsize),
      .o_m_awburst  (m_awburst),
      .o_m_wvalid   (m_wvalid),
      .i_m_wready   (m_wready),
      .o_m_wdata    (m_wdata),
      .o_m_wstrb    (m_wstrb),
      .o_m_wlast    (m_wlast),
      .i_m_bvalid   (m_bvalid),
      .o_m_bready   (m_bready),
      .i_m_bid      (m_bid),
      .i_m_bresp    (RESP_OKAY),
      .o_m_arvalid  (m_arvalid),
      .i_m_arready  (m_arready),
      .o_m_arid     (m_arid),
      .o_m_araddr   (m_araddr),
      .o_m_arlen    (m_arlen),
      .o_m_arsize   (m_arsize),
      .o_m_arburst  (m_arburst),
      .i_m_rvalid   (m_rvalid),
      .o_m_rready   (m_rready),
      .i_m_rid      (m_rid),
      .i_m_rdata    (m_rdata),
      .i_m_rresp    (RESP_OKAY),
      .i_m_rlast    (m_rlast),
      .i_apb_psel   (apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite (apb_pwrite),
      .i_apb_paddr  (apb_paddr),
      .i_apb_pwdata (32'h0),
      .o_apb_prdata (apb_prdata),
      .o_apb_pready (apb_pready),
      .o_apb_pslverr(apb_pslverr),
      .i_trng_valid (trng_valid),
      .o_trng_ready (trng_ready),
      .i_trng_data  (trng_data),
      .o_irq        (irq)
  );

  // inputs change 1 ns after a rising edge and outputs are sampled 2 ns before one
  task automatic sample ();
    @(negedge clk);
    #3;
  endtask

  function automatic void fail(string what);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, what);
    if (errors >= MAX_ERRORS) begin
      $display("stopped after %0d errors", errors);
      $finish;
    end
  endfunction

  function automatic logic [LINE_BITS-1:0] memory_pattern(int unsigned line);
    logic [LINE_BITS-1:0] value;
    for (int word = 0; word < LINE_BITS / 32; word++) begin
      value[word*32+:32] = ((line << 8) | word) * 32'h9E37_79B1 ^ 32'h5A5A_C3C3;
    end
    return value;
  endfunction

  // memory model and the testbench's own copy of every line it writes
  logic [LINE_BITS-1:0] memory  [MEM_LINES];
  logic [LINE_BITS-1:0] expected[MEM_LINES];

  initial begin
    for (int line = 0; line < MEM_LINES; line++) begin
      memory[line]   = memory_pattern(line);
      expected[line] = memory[line];
    end
  end

  function automatic int unsigned memory_line(logic [PA_BITS-1:0] address, string channel);
    if (^address === 1'bx || address[5:0] != 0 || address >> 6 >= MEM_LINES) begin
      fail($sformatf("%s address %h not a line of the memory model", channel, address));
      return 0;
    end
    return int'(address >> 6);
  endfunction

  // control outputs must be known once reset has been released
  always begin
    sample ();
    if (out_of_reset) begin
      if (^{s_awready, s_wready, s_bvalid, s_arready, s_rvalid} === 1'bx) begin
        fail($sformatf(
             "upstream control unknown: awready %b wready %b bvalid %b arready %b rvalid %b",
             s_awready,
             s_wready,
             s_bvalid,
             s_arready,
             s_rvalid
             ));
      end
      if (^{m_awvalid, m_wvalid, m_bready, m_arvalid, m_rready} === 1'bx) begin
        fail($sformatf(
             "downstream control unknown: awvalid %b wvalid %b bready %b arvalid %b rready %b",
             m_awvalid,
             m_wvalid,
             m_bready,
             m_arvalid,
             m_rready
             ));
      end
      if (^{apb_pready, apb_pslverr, irq, trng_ready} === 1'bx) begin
        fail($sformatf(
             "pready %b pslverr %b irq %b trng_ready %b unknown",
             apb_pready,
             apb_pslverr,
             irq,
             trng_ready
             ));
      end
      if (s_bvalid === 1'b1 && ^{s_bid, s_bresp} === 1'bx) fail("B payload unknown");
      if (s_rvalid === 1'b1 && ^{s_rid, s_rresp, s_rlast} === 1'bx) fail("R payload unknown");
      checks++;
    end
  end

  // trng
  always begin
    sample ();
    if (trng_valid && trng_ready === 1'b1) begin
      trng_data <= #3{trng_data[30:0], trng_data[31] ^ trng_data[21] ^ trng_data[1] ^ trng_data[0]};
    end
  end

  // downstream reads, answered in order after a fixed delay
  int unsigned read_line[$];
  logic [ID_BITS-1:0] read_id[$];
  int unsigned read_due[$];
  int unsigned read_beat = 0;

  always begin
    sample ();
    m_arready <= #3 out_of_reset && read_line.size() < 8;
    if (m_arvalid === 1'b1 && m_arready) begin
      if (m_arlen != 1 || m_arsize != 5 || m_arburst != BURST_INCR) begin
        fail($sformatf("AR len %0d size %0d burst %0d", m_arlen, m_arsize, m_arburst));
      end
      read_line.push_back(memory_line(m_araddr, "AR"));
      read_id.push_back(m_arid);
      read_due.push_back(cycle + MEM_LATENCY);
    end
    if (m_rvalid && m_rready === 1'b1) begin
      if (read_beat == 1) begin
        void'(read_line.pop_front());
        void'(read_id.pop_front());
        void'(read_due.pop_front());
        read_beat = 0;
      end else begin
        read_beat = 1;
      end
    end
    if (read_line.size() != 0 && read_due[0] <= cycle) begin
      m_rvalid <= #3 1'b1;
      m_rid    <= #3 read_id[0];
      m_rdata  <= #3 memory[read_line[0]][read_beat*DATA_BITS+:DATA_BITS];
      m_rlast  <= #3 read_beat == 1;
    end else begin
      m_rvalid <= #3 1'b0;
    end
  end

  // downstream writes
  int unsigned write_line[$];
  logic [ID_BITS-1:0] write_id[$];
  logic [DATA_BITS-1:0] write_data[$];
  logic [ID_BITS-1:0] b_id[$];

  always begin
    sample ();
    m_awready <= #3 out_of_reset;
    m_wready  <= #3 out_of_reset;
    if (m_awvalid === 1'b1 && m_awready) begin
      if (m_awlen != 1 || m_awsize != 5 || m_awburst != BURST_INCR) begin
        fail($sformatf("AW len %0d size %0d burst %0d", m_awlen, m_awsize, m_awburst));
      end
      write_line.push_back(memory_line(m_awaddr, "AW"));
      write_id.push_back(m_awid);
    end
    if (m_wvalid === 1'b1 && m_wready) begin
      if (m_wstrb !== '1) fail($sformatf("downstream WSTRB %h", m_wstrb));
      if (m_wlast !== (write_data.size() % 2 == 1)) fail("downstream WLAST out of place");
      write_data.push_back(m_wdata);
    end
    if (m_bvalid && m_bready === 1'b1) void'(b_id.pop_front());
    if (write_line.size() != 0 && write_data.size() >= 2) begin
      memory[write_line[0]] = {write_data[1], write_data[0]};
      b_id.push_back(write_id[0]);
      void'(write_line.pop_front());
      void'(write_id.pop_front());
      void'(write_data.pop_front());
      void'(write_data.pop_front());
    end
    m_bvalid <= #3 b_id.size() != 0;
    if (b_id.size() != 0) m_bid <= #3 b_id[0];
  end

  typedef enum {
    AWREADY,
    WREADY,
    BVALID,
    ARREADY,
    RVALID,
    PREADY
  } wait_e;

  function automatic logic handshake(wait_e what);
    case (what)
      AWREADY: return s_awready;
      WREADY:  return s_wready;
      BVALID:  return s_bvalid;
      ARREADY: return s_arready;
      RVALID:  return s_rvalid;
      default: return apb_pready;
    endcase
  endfunction

  task automatic wait_for(input wait_e what);
    int unsigned waited = 0;
    do begin
      sample ();
      waited++;
      if (waited > STEP_TIMEOUT) begin
        fail($sformatf("timed out waiting for %s", what.name()));
        $finish;
      end
    end while (handshake(
        what
    ) !== 1'b1);
  endtask

  task automatic apb_read(input logic [APB_ADDR_BITS-1:0] address, output logic [31:0] data);
    apb_psel    <= #3 1'b1;
    apb_paddr   <= #3 address;
    apb_pwrite  <= #3 1'b0;
    apb_penable <= #3 1'b0;
    sample ();
    apb_penable <= #3 1'b1;
    wait_for(PREADY);
    data = apb_prdata;
    if (apb_pslverr !== 1'b0) fail($sformatf("PSLVERR reading %h", address));
    apb_psel    <= #3 1'b0;
    apb_penable <= #3 1'b0;
  endtask

  task automatic write_beats(input logic [ID_BITS-1:0] id, input int unsigned line,
                             input int unsigned first, input int unsigned beats,
                             input logic [LINE_BITS-1:0] data,
                             input logic [2*STRB_BITS-1:0] strobes);
    logic [LINE_BITS-1:0] merged;
    s_awvalid <= #3 1'b1;
    s_awid    <= #3 id;
    s_awaddr  <= #3 PA_BITS'(line) << 6 | PA_BITS'(first) << 5;
    s_awlen   <= #3 8'(beats - 1);
    s_awsize  <= #3 3'd5;
    s_awburst <= #3 BURST_INCR;
    s_awuser  <= #3 USER_BITS'(id % 2);
    wait_for(AWREADY);
    s_awvalid <= #3 1'b0;
    for (int beat = first; beat < first + beats; beat++) begin
      s_wvalid <= #3 1'b1;
      s_wdata  <= #3 data[beat*DATA_BITS+:DATA_BITS];
      s_wstrb  <= #3 strobes[beat*STRB_BITS+:STRB_BITS];
      s_wlast  <= #3 beat == first + beats - 1;
      wait_for(WREADY);
    end
    s_wvalid <= #3 1'b0;
    s_bready <= #3 1'b1;
    wait_for(BVALID);
    s_bready <= #3 1'b0;
    writes_checked++;
    if (s_bid !== id || s_bresp !== RESP_OKAY) begin
      fail($sformatf("B for line %h: id %h resp %b, expected id %h OKAY", line, s_bid, s_bresp, id
           ));
    end
    merged = expected[line];
    for (int beat = first; beat < first + beats; beat++) begin
      for (int byte_index = 0; byte_index < STRB_BITS; byte_index++) begin
        if (strobes[beat*STRB_BITS+byte_index]) begin
          merged[(beat*STRB_BITS+byte_index)*8+:8] = data[(beat*STRB_BITS+byte_index)*8+:8];
        end
      end
    end
    expected[line] = merged;
  endtask

  task automatic read_beats(input logic [ID_BITS-1:0] id, input int unsigned line,
                            input int unsigned first, input int unsigned beats);
    s_arvalid <= #3 1'b1;
    s_arid    <= #3 id;
    s_araddr  <= #3 PA_BITS'(line) << 6 | PA_BITS'(first) << 5;
    s_arlen   <= #3 8'(beats - 1);
    s_arsize  <= #3 3'd5;
    s_arburst <= #3 BURST_INCR;
    s_aruser  <= #3 USER_BITS'(id % 2);
    wait_for(ARREADY);
    s_arvalid <= #3 1'b0;
    s_rready  <= #3 1'b1;
    for (int beat = first; beat < first + beats; beat++) begin
      wait_for(RVALID);
      if (s_rid !== id || s_rresp !== RESP_OKAY || s_rlast !== (beat == first + beats - 1)) begin
        fail($sformatf(
             "R beat %0d of line %h: id %h resp %b last %b", beat, line, s_rid, s_rresp, s_rlast));
      end
      beats_checked++;
      if (s_rdata !== expected[line][beat*DATA_BITS+:DATA_BITS]) begin
        fail($sformatf(
             "R beat %0d of line %h: data %h, expected %h",
             beat,
             line,
             s_rdata,
             expected[line][beat*DATA_BITS+:DATA_BITS]
             ));
      end
    end
    s_rready <= #3 1'b0;
  endtask

  // test
  initial begin
    logic [31:0] value;
    logic [LINE_BITS-1:0] data;
    int unsigned waited;

    repeat (RESET_CYCLES) sample ();
    rst_n        <= #3 1'b1;
    trng_valid   <= #3 1'b1;
    out_of_reset <= #3 1'b1;
    sample ();

    apb_read(REG_ID, value);
    if (value !== ID_VALUE) fail($sformatf("ID reads %h", value));
    waited = 0;
    do begin
      apb_read(REG_STATUS, value);
      waited++;
      if (waited > INIT_TIMEOUT / 4) begin
        fail("STATUS.INIT_DONE never set");
        $finish;
      end
    end while (value[0] !== 1'b1);
    $display("init done at cycle %0d", cycle);

    // whole-line writes, then reads of the same lines
    for (int index = 0; index < 8; index++) begin
      for (int word = 0; word < LINE_BITS / 32; word++) data[word*32+:32] = $urandom();
      write_beats(ID_BITS'(index), 16 + 37 * index, 0, 2, data, '1);
    end
    for (int index = 0; index < 8; index++) read_beats(ID_BITS'(8 + index), 16 + 37 * index, 0, 2);

    // read misses, then a partial write and narrow reads of one of them
    for (int index = 0; index < 8; index++) read_beats(ID_BITS'(index), 1000 + 53 * index, 0, 2);
    for (int word = 0; word < LINE_BITS / 32; word++) data[word*32+:32] = $urandom();
    write_beats(8'h21, 1000 + 53 * 3, 1, 1, data, {32'h0000_FFF0, 32'h0});
    read_beats(8'h22, 1000 + 53 * 3, 1, 1);
    read_beats(8'h23, 1000 + 53 * 3, 0, 2);
    write_beats(8'h24, 3000, 0, 1, data, {32'h0, 32'h8000_0001});
    read_beats(8'h25, 3000, 0, 2);

    $display("directed: %0d read beats and %0d write responses checked", beats_checked,
             writes_checked);

    // random reads and writes over a small pool of lines
    void'($value$plusargs("random_ops=%d", random_ops));
    for (int op = 0; op < random_ops; op++) begin
      int unsigned line;
      int unsigned first;
      int unsigned beats;
      logic [2*STRB_BITS-1:0] strobes;
      line  = 2000 + $urandom_range(RANDOM_LINES - 1) * 7;
      first = $urandom_range(1);
      beats = first == 0 ? $urandom_range(2, 1) : 1;
      if ($urandom_range(1) == 0) begin
        read_beats(ID_BITS'($urandom_range(31)), line, first, beats);
        random_reads++;
      end else begin
        for (int word = 0; word < LINE_BITS / 32; word++) data[word*32+:32] = $urandom();
        strobes = '1;
        if ($urandom_range(3) == 0) begin
          strobes = {$urandom(), $urandom()};
          random_partial++;
        end
        write_beats(ID_BITS'(32 + $urandom_range(31)), line, first, beats, data, strobes);
        random_writes++;
      end
    end
    $display("random: %0d reads and %0d writes (%0d with partial strobes) over %0d lines",
             random_reads, random_writes, random_partial, RANDOM_LINES);

    repeat (20) sample ();
    $display(
        "%0d cycles, %0d read beats and %0d write responses checked, %0d known-output checks, %0d errors",
        cycle, beats_checked, writes_checked, checks, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  initial begin
    #50_000_000;
    $display("FAIL: simulation time limit");
    $finish;
  end

endmodule
