module cht_up_port
  import cht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // upstream write address
    input  logic                 i_s_awvalid,
    output logic                 o_s_awready,
    input  logic [  ID_BITS-1:0] i_s_awid,
    input  logic [  PA_BITS-1:0] i_s_awaddr,
    input  logic [          7:0] i_s_awlen,
    input  logic [          2:0] i_s_awsize,
    input  logic [          1:0] i_s_awburst,
    // exclusive access is served as a normal access
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 i_s_awlock,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [USER_BITS-1:0] i_s_awuser,

    // upstream write data
    input  logic                 i_s_wvalid,
    output logic                 o_s_wready,
    input  logic [DATA_BITS-1:0] i_s_wdata,
    input  logic [STRB_BITS-1:0] i_s_wstrb,
    input  logic                 i_s_wlast,

    // upstream write response
    output logic               o_s_bvalid,
    input  logic               i_s_bready,
    output logic [ID_BITS-1:0] o_s_bid,
    output logic [        1:0] o_s_bresp,

    // upstream read address
    input  logic                 i_s_arvalid,
    output logic                 o_s_arready,
    input  logic [  ID_BITS-1:0] i_s_arid,
    input  logic [  PA_BITS-1:0] i_s_araddr,
    input  logic [          7:0] i_s_arlen,
    input  logic [          2:0] i_s_arsize,
    input  logic [          1:0] i_s_arburst,
    // exclusive access is served as a normal access
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 i_s_arlock,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [USER_BITS-1:0] i_s_aruser,

    // upstream read data
    output logic                 o_s_rvalid,
    input  logic                 i_s_rready,
    output logic [  ID_BITS-1:0] o_s_rid,
    output logic [DATA_BITS-1:0] o_s_rdata,
    output logic [          1:0] o_s_rresp,
    output logic                 o_s_rlast,

    // configuration
    input  logic                                i_init_done,
    input  logic [DOMAINS-1:0][ QUOTA_BITS-1:0] i_quota,
    input  logic [DOMAINS-1:0][WEIGHT_BITS-1:0] i_weight,
    output logic [DOMAINS-1:0][ QUOTA_BITS-1:0] o_in_use,

    // admission
    output logic o_new_valid,
    output req_t o_new_req,
    input  logic i_new_issue,

    // token and space returns, and responses pushed by the MSHR file
    input dec_t        i_dec,
    input logic        i_mcmd_valid,
    input logic        i_mcmd_write,
    input order_slot_t i_mcmd_slot,
    input logic        i_release_valid,
    input logic        i_release_error,
    input owner_t      i_release_domain,

    // response space
    output logic [$clog2(RQ_LINES+1)-1:0] o_r_free,
    output logic [$clog2(BQ_DEPTH+1)-1:0] o_b_free,
    input  logic                          i_tag_rsv_r,
    input  logic                          i_tag_rsv_b,
    input  logic                          i_mshr_rsv_r,
    input  logic                          i_mshr_rsv_b,
    input  logic                          i_rsp_valid,
    input  rsp_t                          i_rsp,

    // write data buffer
    input  logic       i_wdb_rd_valid,
    input  wdb_idx_t   i_wdb_rd_slot,
    output line_data_t o_wdb_rd_data,
    output line_strb_t o_wdb_rd_strb,
    input  logic       i_wdb_free_valid,
    input  wdb_idx_t   i_wdb_free_slot
);

  // one participant per domain, then the error queues
  localparam int unsigned PARTS = DOMAINS + 1;
  localparam int unsigned PART_BITS = $clog2(PARTS);
  localparam logic [PART_BITS-1:0] ERR_PART = PART_BITS'(DOMAINS);
  localparam int unsigned ERR_DEPTH = 2;
  localparam int unsigned ERR_COUNT_BITS = $clog2(ERR_DEPTH + 1);
  localparam int unsigned ENTRY_BITS = $clog2(INGRESS_DEPTH);
  localparam int unsigned ROWS = PARTS * INGRESS_DEPTH;

  logic                                                  port_open;

  logic                                                  ar_error;
  logic                                                  ar_first_half;
  owner_t                                                ar_domain;
  logic          [     PART_BITS-1:0]                    ar_part;
  logic                                                  ar_order_ok;
  logic                                                  ar_join;
  order_slot_t                                           ar_join_slot;
  logic                                                  ar_accept;
  ingress_data_t                                         ar_data;
  order_slot_t                                           ar_slot;

  logic                                                  aw_error;
  logic                                                  aw_first_half;
  owner_t                                                aw_domain;
  logic          [     PART_BITS-1:0]                    aw_part;
  logic                                                  aw_order_ok;
  logic                                                  aw_join;
  order_slot_t                                           aw_join_slot;
  logic                                                  aw_accept;
  ingress_data_t                                         aw_data;
  order_slot_t                                           aw_slot;
  wdb_idx_t                                              aw_wdb_slot;

  logic                                                  slot_avail;
  wdb_idx_t                                              alloc_slot;
  logic                                                  w_order_full;
  logic          [     WDB_SLOTS-1:0]                    slot_done;
  logic          [     WDB_SLOTS-1:0]                    slot_full;
  logic                                                  error_w_done;
  logic                                                  w_done_valid;
  wdb_idx_t                                              w_done_slot;
  logic          [         PARTS-1:0][INGRESS_DEPTH-1:0] ar_match;
  logic          [         PARTS-1:0][INGRESS_DEPTH-1:0] aw_match;
  logic          [         PARTS-1:0]                    rd_head_after;
  logic          [         PARTS-1:0]                    wr_head_after;
  // read queues and the error queue track no write data
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [         PARTS-1:0]                    rd_head_done;
  logic          [         PARTS-1:0]                    wr_head_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [ERR_COUNT_BITS-1:0]                    error_w_ready_r;

  logic          [         PARTS-1:0]                    rd_full;
  logic          [         PARTS-1:0]                    rd_empty;
  logic          [         PARTS-1:0]                    rd_pop;
  axi_id_t       [         PARTS-1:0]                    rd_head_id;
  order_slot_t   [         PARTS-1:0]                    rd_head_slot;
  logic          [         PARTS-1:0][   ENTRY_BITS-1:0] rd_head;
  logic          [         PARTS-1:0][   ENTRY_BITS-1:0] rd_tail;
  ingress_data_t                                         rd_ram_data;
  logic          [         PARTS-1:0]                    rd_join;
  logic          [         PARTS-1:0][INGRESS_DEPTH-1:0] rd_queued;
  axi_id_t       [         PARTS-1:0][INGRESS_DEPTH-1:0] rd_queued_id;
  logic          [               1:0]                    rd_free_valid;
  order_slot_t   [               1:0]                    rd_free_slot;
  logic          [         PARTS-1:0]                    wr_full;
  logic          [         PARTS-1:0]                    wr_empty;
  logic          [         PARTS-1:0]                    wr_pop;
  axi_id_t       [         PARTS-1:0]                    wr_head_id;
  order_slot_t   [         PARTS-1:0]                    wr_head_slot;
  wdb_idx_t      [         PARTS-1:0]                    wr_head_wdb_slot;
  logic          [         PARTS-1:0][   ENTRY_BITS-1:0] wr_head;
  logic          [         PARTS-1:0][   ENTRY_BITS-1:0] wr_tail;
  ingress_data_t                                         wr_ram_data;
  logic          [         PARTS-1:0]                    wr_join;
  logic          [         PARTS-1:0][INGRESS_DEPTH-1:0] wr_queued;
  axi_id_t       [         PARTS-1:0][INGRESS_DEPTH-1:0] wr_queued_id;
  logic          [               1:0]                    wr_free_valid;
  order_slot_t   [               1:0]                    wr_free_slot;

  logic          [         PARTS-1:0]                    rd_part_free;
  order_slot_t   [         PARTS-1:0]                    rd_part_slot;
  logic          [         PARTS-1:0]                    wr_part_free;
  order_slot_t   [         PARTS-1:0]                    wr_part_slot;
  logic          [         PARTS-1:0]                    rd_admit_here;
  logic          [         PARTS-1:0]                    wr_admit_here;
  logic          [         PARTS-1:0]                    rd_after;
  logic          [         PARTS-1:0]                    wr_after;
  logic          [         PARTS-1:0]                    rd_order_ok;
  logic          [         PARTS-1:0]                    wr_order_ok;
  order_slot_t   [         PARTS-1:0]                    rd_slot;
  order_slot_t   [         PARTS-1:0]                    wr_slot;

  logic          [         PARTS-1:0]                    rd_ready;
  logic          [         PARTS-1:0]                    wr_ready;
  logic                                                  win_valid;
  logic                                                  take;
  logic          [     PART_BITS-1:0]                    win_part;
  logic                                                  win_write;
  logic          [         PARTS-1:0]                    win_grant;
  logic          [         PARTS-1:0]                    pick_write;
  req_t          [         PARTS-1:0]                    part_req;
  req_t                                                  win_req;
  req_t                                                  take_req;
  logic          [         PARTS-1:0]                    part_alloc;
  logic                                                  win_alloc;

  logic                                                  admit_valid_r;
  logic          [         PARTS-1:0]                    rd_popped_r;
  logic          [         PARTS-1:0]                    wr_popped_r;
  logic                                                  admit_write;
  logic          [     PART_BITS-1:0]                    admit_part_r;
  logic                                                  admit_alloc_r;
  axi_id_t                                               admit_id;
  order_slot_t                                           admit_slot;
  logic                                                  pipe_done;

  logic                                                  offer_valid_r;
  // the request fields of the ingress RAMs are read from their outputs
  /* verilator lint_off UNUSEDSIGNAL */
  req_t                                                  offer_req_r;
  /* verilator lint_on UNUSEDSIGNAL */
  ingress_data_t                                         offer_data;

  assign port_open = i_rst_n && i_init_done;

  // read address
  cht_up_check u_ar_check (
      .i_offset    (i_s_araddr[OFFSET_BITS-1:0]),
      .i_len       (i_s_arlen),
      .i_size      (i_s_arsize),
      .i_burst     (i_s_arburst),
      .i_user      (i_s_aruser),
      .o_error     (ar_error),
      .o_first_half(ar_first_half),
      .o_domain    (ar_domain)
  );

  assign ar_part = ar_error ? ERR_PART : PART_BITS'(ar_domain);

  cht_up_guard u_ar_guard (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_s_arvalid),
      .i_id       (i_s_arid),
      .i_queue    (ar_part),
      .i_queued   (rd_queued),
      .i_queued_id(rd_queued_id),
      .o_ok       (ar_order_ok),
      .o_match    (ar_match)
  );

  assign ar_data.line       = i_s_araddr[PA_BITS-1:OFFSET_BITS];
  assign ar_data.first_half = ar_first_half;
  assign ar_data.len        = i_s_arlen;
  assign ar_data.domain     = ar_domain;
  assign ar_slot            = ar_join ? ar_join_slot : '0;

  assign o_s_arready        = port_open && ar_order_ok && !rd_full[ar_part];
  assign ar_accept          = i_s_arvalid && o_s_arready;

  // write address
  cht_up_check u_aw_check (
      .i_offset    (i_s_awaddr[OFFSET_BITS-1:0]),
      .i_len       (i_s_awlen),
      .i_size      (i_s_awsize),
      .i_burst     (i_s_awburst),
      .i_user      (i_s_awuser),
      .o_error     (aw_error),
      .o_first_half(aw_first_half),
      .o_domain    (aw_domain)
  );

  assign aw_part = aw_error ? ERR_PART : PART_BITS'(aw_domain);

  cht_up_guard u_aw_guard (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_s_awvalid),
      .i_id       (i_s_awid),
      .i_queue    (aw_part),
      .i_queued   (wr_queued),
      .i_queued_id(wr_queued_id),
      .o_ok       (aw_order_ok),
      .o_match    (aw_match)
  );

  assign aw_data.line = i_s_awaddr[PA_BITS-1:OFFSET_BITS];
  assign aw_data.first_half = aw_first_half;
  assign aw_data.len = i_s_awlen;
  assign aw_data.domain = aw_domain;
  assign aw_slot = aw_join ? aw_join_slot : '0;
  assign aw_wdb_slot = aw_error ? '0 : alloc_slot;

  assign o_s_awready = port_open && aw_order_ok && !wr_full[aw_part] && !w_order_full
                    && (aw_error || slot_avail);
  assign aw_accept = i_s_awvalid && o_s_awready;

  // write data
  cht_up_wdb u_wdb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_open         (port_open),
      .o_slot_avail   (slot_avail),
      .o_alloc_slot   (alloc_slot),
      .o_order_full   (w_order_full),
      .i_aw_push      (aw_accept),
      .i_aw_error     (aw_error),
      .i_aw_first_half(aw_first_half),
      .i_aw_len       (i_s_awlen),
      .i_s_wvalid     (i_s_wvalid),
      .o_s_wready     (o_s_wready),
      .i_s_wdata      (i_s_wdata),
      .i_s_wstrb      (i_s_wstrb),
      .i_s_wlast      (i_s_wlast),
      .o_slot_done    (slot_done),
      .o_slot_full    (slot_full),
      .o_error_done   (error_w_done),
      .o_done_valid   (w_done_valid),
      .o_done_slot    (w_done_slot),
      .i_rd_valid     (i_wdb_rd_valid),
      .i_rd_slot      (i_wdb_rd_slot),
      .o_rd_data      (o_wdb_rd_data),
      .o_rd_strb      (o_wdb_rd_strb),
      .i_free_valid   (i_wdb_free_valid),
      .i_free_slot    (i_wdb_free_slot)
  );

  // erroneous writes whose data has been dropped, oldest first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_w_ready_r <= '0;
    end else begin
      error_w_ready_r <= error_w_ready_r + ERR_COUNT_BITS'(error_w_done) - ERR_COUNT_BITS'(wr_pop[ERR_PART]);
    end
  end

  // ingress queues
  for (genvar p = 0; p < PARTS; p++) begin : g_queue
    localparam int unsigned DEPTH = (p == DOMAINS) ? ERR_DEPTH : INGRESS_DEPTH;
    localparam int unsigned PTR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    logic     [   DEPTH-1:0] rd_valid;
    axi_id_t  [   DEPTH-1:0] rd_id;
    logic     [PTR_BITS-1:0] rd_tail_ptr;
    logic     [PTR_BITS-1:0] rd_head_ptr;
    // a read carries no write data slot
    /* verilator lint_off UNUSEDSIGNAL */
    wdb_idx_t                rd_wdb_slot;
    /* verilator lint_on UNUSEDSIGNAL */
    logic     [   DEPTH-1:0] wr_valid;
    axi_id_t  [   DEPTH-1:0] wr_id;
    logic     [PTR_BITS-1:0] wr_tail_ptr;
    logic     [PTR_BITS-1:0] wr_head_ptr;

    cht_up_queue #(
        .DEPTH(DEPTH),
        .WRITE(1'b0)
    ) u_rd_queue (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_push         (ar_accept && (ar_part == PART_BITS'(p))),
        .i_id           (i_s_arid),
        .i_order_slot   (ar_slot),
        .i_wdb_slot     ('0),
        .i_join         (ar_join),
        .o_full         (rd_full[p]),
        .o_tail         (rd_tail_ptr),
        .i_pop          (rd_pop[p]),
        .o_empty        (rd_empty[p]),
        .o_head         (rd_head_ptr),
        .o_head_id      (rd_head_id[p]),
        .o_head_slot    (rd_head_slot[p]),
        .o_head_wdb_slot(rd_wdb_slot),
        .o_head_join    (rd_join[p]),
        .o_head_after   (rd_head_after[p]),
        .o_head_done    (rd_head_done[p]),
        .i_push_match   (DEPTH'(ar_match[p])),
        .i_done_valid   (1'b0),
        .i_done_slot    ('0),
        .o_valid        (rd_valid),
        .o_id           (rd_id),
        .i_admit_valid  (rd_admit_here[p]),
        .i_admit_slot   (admit_slot),
        .i_free_valid   (rd_free_valid),
        .i_free_slot    (rd_free_slot)
    );

    cht_up_queue #(
        .DEPTH(DEPTH),
        .WRITE(1'b1)
    ) u_wr_queue (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_push         (aw_accept && (aw_part == PART_BITS'(p))),
        .i_id           (i_s_awid),
        .i_order_slot   (aw_slot),
        .i_wdb_slot     (aw_wdb_slot),
        .i_join         (aw_join),
        .o_full         (wr_full[p]),
        .o_tail         (wr_tail_ptr),
        .i_pop          (wr_pop[p]),
        .o_empty        (wr_empty[p]),
        .o_head         (wr_head_ptr),
        .o_head_id      (wr_head_id[p]),
        .o_head_slot    (wr_head_slot[p]),
        .o_head_wdb_slot(wr_head_wdb_slot[p]),
        .o_head_join    (wr_join[p]),
        .o_head_after   (wr_head_after[p]),
        .o_head_done    (wr_head_done[p]),
        .i_push_match   (DEPTH'(aw_match[p])),
        .i_done_valid   (w_done_valid),
        .i_done_slot    (w_done_slot),
        .o_valid        (wr_valid),
        .o_id           (wr_id),
        .i_admit_valid  (wr_admit_here[p]),
        .i_admit_slot   (admit_slot),
        .i_free_valid   (wr_free_valid),
        .i_free_slot    (wr_free_slot)
    );

    assign rd_queued[p] = INGRESS_DEPTH'(rd_valid);
    assign rd_queued_id[p] = (INGRESS_DEPTH * ID_BITS)'(rd_id);
    assign wr_queued[p] = INGRESS_DEPTH'(wr_valid);
    assign wr_queued_id[p] = (INGRESS_DEPTH * ID_BITS)'(wr_id);
    assign rd_tail[p] = ENTRY_BITS'(rd_tail_ptr);
    assign rd_head[p] = ENTRY_BITS'(rd_head_ptr);
    assign wr_tail[p] = ENTRY_BITS'(wr_tail_ptr);
    assign wr_head[p] = ENTRY_BITS'(wr_head_ptr);

    // order slot of each head, the queue takes the slot of an admission in flight a cycle late
    assign rd_admit_here[p] = rd_popped_r[p];
    assign wr_admit_here[p] = wr_popped_r[p];
    assign rd_after[p] = rd_head_after[p];
    assign wr_after[p] = wr_head_after[p];
    assign rd_order_ok[p] = rd_after[p] || rd_join[p] || rd_part_free[p];
    assign wr_order_ok[p] = wr_after[p] || wr_join[p] || wr_part_free[p];
    assign rd_slot[p] = rd_after[p] ? admit_slot : rd_join[p] ? rd_head_slot[p] : rd_part_slot[p];
    assign wr_slot[p] = wr_after[p] ? admit_slot : wr_join[p] ? wr_head_slot[p] : wr_part_slot[p];

    // a write head waits for its last data beat
    assign rd_ready[p] = !rd_empty[p] && rd_order_ok[p];
    if (p == DOMAINS) begin : g_error
      assign wr_ready[p] = !wr_empty[p] && wr_order_ok[p] && (error_w_ready_r != '0);
    end else begin : g_domain
      assign wr_ready[p] = !wr_empty[p] && wr_order_ok[p] && wr_head_done[p];
    end

    assign rd_pop[p] = take && win_grant[p] && !pick_write[p];
    assign wr_pop[p] = take && win_grant[p] && pick_write[p];
  end

  // Queued request data, one row per entry. A push writes its row, and admission reads the
  // winner's row into the RAM output, which holds it as the offer's data while the offer waits.
  cht_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH($bits(ingress_data_t))
  ) u_rd_ram (
      .i_clk  (i_clk),
      .i_re   (take && !win_write),
      .i_raddr({win_part, rd_head[win_part]}),
      .o_rdata(rd_ram_data),
      .i_we   (ar_accept),
      .i_waddr({ar_part, rd_tail[ar_part]}),
      .i_wdata(ar_data)
  );

  cht_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH($bits(ingress_data_t))
  ) u_wr_ram (
      .i_clk  (i_clk),
      .i_re   (take && win_write),
      .i_raddr({win_part, wr_head[win_part]}),
      .o_rdata(wr_ram_data),
      .i_we   (aw_accept),
      .i_waddr({aw_part, wr_tail[aw_part]}),
      .i_wdata(aw_data)
  );

  // per-id order tables
  assign pipe_done = i_dec.valid && ((i_dec.kind == DEC_HIT) || (i_dec.kind == DEC_ERR));

  cht_up_order u_rd_order (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_lookup_id      (i_s_arid),
      .o_lookup_join    (ar_join),
      .o_lookup_slot    (ar_join_slot),
      .i_issue_valid    (take && !win_write),
      .i_issue_slot     (take_req.order_slot),
      .i_admit_valid    (admit_valid_r && !admit_write),
      .i_admit_alloc    (admit_alloc_r),
      .i_admit_id       (admit_id),
      .i_admit_slot     (admit_slot),
      .i_pipe_done_valid(pipe_done && !i_dec.req.is_write),
      .i_pipe_done_slot (i_dec.ticket.slot),
      .i_mshr_done_valid(i_mcmd_valid && !i_mcmd_write),
      .i_mshr_done_slot (i_mcmd_slot),
      .o_free_valid     (rd_free_valid),
      .o_free_slot      (rd_free_slot),
      .o_part_free      (rd_part_free),
      .o_part_slot      (rd_part_slot)
  );

  cht_up_order u_wr_order (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_lookup_id      (i_s_awid),
      .o_lookup_join    (aw_join),
      .o_lookup_slot    (aw_join_slot),
      .i_issue_valid    (take && win_write),
      .i_issue_slot     (take_req.order_slot),
      .i_admit_valid    (admit_valid_r && admit_write),
      .i_admit_alloc    (admit_alloc_r),
      .i_admit_id       (admit_id),
      .i_admit_slot     (admit_slot),
      .i_pipe_done_valid(pipe_done && i_dec.req.is_write),
      .i_pipe_done_slot (i_dec.ticket.slot),
      .i_mshr_done_valid(i_mcmd_valid && i_mcmd_write),
      .i_mshr_done_slot (i_mcmd_slot),
      .o_free_valid     (wr_free_valid),
      .o_free_slot      (wr_free_slot),
      .o_part_free      (wr_part_free),
      .o_part_slot      (wr_part_slot)
  );

  // admission
  cht_up_admit u_admit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_head       (rd_ready),
      .i_wr_head       (wr_ready),
      .i_r_free        (o_r_free),
      .i_b_free        (o_b_free),
      .i_quota         (i_quota),
      .i_weight        (i_weight),
      .o_in_use        (o_in_use),
      .o_valid         (win_valid),
      .o_part          (win_part),
      .o_is_write      (win_write),
      .o_grant         (win_grant),
      .o_pick_write    (pick_write),
      .i_issue         (take),
      .i_dec           (i_dec),
      .i_release_valid (i_release_valid),
      .i_release_error (i_release_error),
      .i_release_domain(i_release_domain)
  );

  // Request of each participant in the direction it would take, selected by the one-hot grant.
  // The offer takes the line, first half, AxLEN and domain from the RAM output instead. A legal
  // request's domain is that of its queue, which its row holds as well.
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      part_req[p]          = '0;
      part_req[p].is_error = (p == DOMAINS);
      part_req[p].domain   = (p == DOMAINS) ? '0 : owner_t'(p);
      if (pick_write[p]) begin
        part_req[p].is_write   = 1'b1;
        part_req[p].id         = wr_head_id[p];
        part_req[p].wdb_slot   = wr_head_wdb_slot[p];
        part_req[p].order_slot = wr_slot[p];
        part_alloc[p]          = !(wr_after[p] || wr_join[p]);
      end else begin
        part_req[p].id         = rd_head_id[p];
        part_req[p].order_slot = rd_slot[p];
        part_alloc[p]          = !(rd_after[p] || rd_join[p]);
      end
    end
  end

  always_comb begin
    win_req   = '0;
    win_alloc = 1'b0;
    for (int p = 0; p < PARTS; p++) begin
      win_req   = win_req | ({$bits(req_t) {win_grant[p]}} & part_req[p]);
      win_alloc = win_alloc | (win_grant[p] && part_alloc[p]);
    end
  end

  always_comb begin
    take_req           = win_req;
    take_req.full_line = win_req.is_write && !win_req.is_error && slot_full[win_req.wdb_slot];
  end

  // Offer register. Admission fills it when it is empty or when the arbiter takes the request it
  // holds, so the arbiter's grant only enables registers and never reaches admission's choice.
  assign take = win_valid && (!offer_valid_r || i_new_issue);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r <= 1'b0;
    end else if (!offer_valid_r || i_new_issue) begin
      offer_valid_r <= win_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      offer_req_r <= take_req;
    end
  end

  // offer data from the RAM of its direction
  assign offer_data = offer_req_r.is_write ? wr_ram_data : rd_ram_data;

  always_comb begin
    o_new_req            = offer_req_r;
    o_new_req.line       = offer_data.line;
    o_new_req.first_half = offer_data.first_half;
    o_new_req.len        = offer_data.len;
    o_new_req.domain     = offer_data.domain;
  end

  assign o_new_valid = offer_valid_r;

  // Admission seen by the order tables a cycle late. The queue it popped is kept one-hot, so that
  // the heads' order checks decode no participant.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      admit_valid_r <= 1'b0;
      rd_popped_r   <= '0;
      wr_popped_r   <= '0;
    end else begin
      admit_valid_r <= take;
      rd_popped_r   <= rd_pop;
      wr_popped_r   <= wr_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    admit_part_r  <= win_part;
    admit_alloc_r <= win_alloc;
  end

  // the admission in flight is the request last loaded into the offer register
  assign admit_write = offer_req_r.is_write;
  assign admit_id    = offer_req_r.id;
  assign admit_slot  = offer_req_r.order_slot;

  // response queues
  cht_up_rsp u_rsp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rsp_valid (i_rsp_valid),
      .i_rsp       (i_rsp),
      .o_r_free    (o_r_free),
      .o_b_free    (o_b_free),
      .i_tag_rsv_r (i_tag_rsv_r),
      .i_tag_rsv_b (i_tag_rsv_b),
      .i_mshr_rsv_r(i_mshr_rsv_r),
      .i_mshr_rsv_b(i_mshr_rsv_b),
      .i_dec       (i_dec),
      .o_s_bvalid  (o_s_bvalid),
      .i_s_bready  (i_s_bready),
      .o_s_bid     (o_s_bid),
      .o_s_bresp   (o_s_bresp),
      .o_s_rvalid  (o_s_rvalid),
      .i_s_rready  (i_s_rready),
      .o_s_rid     (o_s_rid),
      .o_s_rdata   (o_s_rdata),
      .o_s_rresp   (o_s_rresp),
      .o_s_rlast   (o_s_rlast)
  );

`ifndef SYNTHESIS
  // an offer that the arbiter leaves waits unchanged
  logic offer_wait_r;
  req_t offer_seen_r;

  always_ff @(posedge i_clk) begin
    offer_wait_r <= i_rst_n && o_new_valid && !i_new_issue;
    offer_seen_r <= o_new_req;
  end

  // every queued row in flops, to check the offer's data against
  ingress_data_t [ROWS-1:0] rd_rows_r;
  ingress_data_t [ROWS-1:0] wr_rows_r;
  ingress_data_t            offer_seen_data_r;

  always_ff @(posedge i_clk) begin
    if (ar_accept) begin
      rd_rows_r[{ar_part, rd_tail[ar_part]}] <= ar_data;
    end
    if (aw_accept) begin
      wr_rows_r[{aw_part, wr_tail[aw_part]}] <= aw_data;
    end
    if (take) begin
      offer_seen_data_r <= win_write ? wr_rows_r[{win_part, wr_head[win_part]}] :
          rd_rows_r[{win_part, rd_head[win_part]}];
    end
  end

  a_closed_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_awready && !o_s_wready && !o_s_arready);
  a_closed_in_init :
  assert property (@(posedge i_clk) !i_init_done |-> !o_s_awready && !o_s_wready && !o_s_arready);
  a_new_issue_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_new_issue |-> o_new_valid);
  a_new_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    offer_wait_r |-> o_new_valid && (o_new_req == offer_seen_r));
  a_take_write_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && win_write && !take_req.is_error |-> slot_done[take_req.wdb_slot]);
  a_offer_write_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_new_valid && o_new_req.is_write && !o_new_req.is_error |-> slot_done[o_new_req.wdb_slot]);
  a_error_w_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(error_w_ready_r) <= ERR_DEPTH);
  a_error_w_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_pop[ERR_PART] |-> (error_w_ready_r != '0));
  a_popped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    admit_valid_r |-> (admit_write ? wr_popped_r : rd_popped_r) == (PARTS'(1) << admit_part_r));
  a_one_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({rd_pop, wr_pop}));
  for (genvar p = 0; p < PARTS; p++) begin : g_head_check
    a_rd_after :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !rd_empty[p] |-> rd_after[p] == (rd_admit_here[p] && (admit_id == rd_head_id[p])));
    a_wr_after :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !wr_empty[p] |-> wr_after[p] == (wr_admit_here[p] && (admit_id == wr_head_id[p])));
    if (p < DOMAINS) begin : g_done
      a_wr_done :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !wr_empty[p] |-> wr_head_done[p] == slot_done[wr_head_wdb_slot[p]]);
    end
  end
  a_legal_rd_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_accept && !ar_error |-> i_s_arlen <= 8'd1);
  a_legal_wr_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_accept && !aw_error |-> i_s_awlen <= 8'd1);
  a_offer_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_new_valid |-> offer_data == offer_seen_data_r);
  a_offer_domain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_new_valid && !o_new_req.is_error |-> o_new_req.domain == offer_req_r.domain);
  a_win_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    win_valid |-> 32'(take_req.order_slot) < ORDER_SLOTS);
`endif

endmodule
