module cht_llc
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
    input  logic                 i_s_awlock,
    // cache attributes, protection and qos carry no meaning for a memory-side cache
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [          3:0] i_s_awcache,
    input  logic [          2:0] i_s_awprot,
    input  logic [          3:0] i_s_awqos,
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
    input  logic                 i_s_arlock,
    // cache attributes, protection and qos carry no meaning for a memory-side cache
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [          3:0] i_s_arcache,
    input  logic [          2:0] i_s_arprot,
    input  logic [          3:0] i_s_arqos,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [USER_BITS-1:0] i_s_aruser,

    // upstream read data
    output logic                 o_s_rvalid,
    input  logic                 i_s_rready,
    output logic [  ID_BITS-1:0] o_s_rid,
    output logic [DATA_BITS-1:0] o_s_rdata,
    output logic [          1:0] o_s_rresp,
    output logic                 o_s_rlast,

    // downstream write address
    output logic               o_m_awvalid,
    input  logic               i_m_awready,
    output logic [ID_BITS-1:0] o_m_awid,
    output logic [PA_BITS-1:0] o_m_awaddr,
    output logic [        7:0] o_m_awlen,
    output logic [        2:0] o_m_awsize,
    output logic [        1:0] o_m_awburst,

    // downstream write data
    output logic                 o_m_wvalid,
    input  logic                 i_m_wready,
    output logic [DATA_BITS-1:0] o_m_wdata,
    output logic [STRB_BITS-1:0] o_m_wstrb,
    output logic                 o_m_wlast,

    // downstream write response
    input  logic               i_m_bvalid,
    output logic               o_m_bready,
    input  logic [ID_BITS-1:0] i_m_bid,
    input  logic [        1:0] i_m_bresp,

    // downstream read address
    output logic               o_m_arvalid,
    input  logic               i_m_arready,
    output logic [ID_BITS-1:0] o_m_arid,
    output logic [PA_BITS-1:0] o_m_araddr,
    output logic [        7:0] o_m_arlen,
    output logic [        2:0] o_m_arsize,
    output logic [        1:0] o_m_arburst,

    // downstream read data
    input  logic                 i_m_rvalid,
    output logic                 o_m_rready,
    input  logic [  ID_BITS-1:0] i_m_rid,
    input  logic [DATA_BITS-1:0] i_m_rdata,
    input  logic [          1:0] i_m_rresp,
    input  logic                 i_m_rlast,

    // registers
    input  logic                     i_apb_psel,
    input  logic                     i_apb_penable,
    input  logic                     i_apb_pwrite,
    input  logic [APB_ADDR_BITS-1:0] i_apb_paddr,
    input  logic [             31:0] i_apb_pwdata,
    output logic [             31:0] o_apb_prdata,
    output logic                     o_apb_pready,
    output logic                     o_apb_pslverr,

    // random source
    input  logic                 i_trng_valid,
    output logic                 o_trng_ready,
    input  logic [TRNG_BITS-1:0] i_trng_data,

    output logic o_irq
);

  // configuration
  way_mask_t  [           DOMAINS-1:0]                  way_mask;
  logic       [           DOMAINS-1:0][   OCC_BITS-1:0] occ_cap;
  logic       [           DOMAINS-1:0][   OCC_BITS-1:0] occupancy;
  logic       [           DOMAINS-1:0][ QUOTA_BITS-1:0] quota;
  logic       [           DOMAINS-1:0][ QUOTA_BITS-1:0] in_use;
  logic       [           DOMAINS-1:0][WEIGHT_BITS-1:0] weight;

  // salts and re-key
  salt_t      [                   1:0][          R-1:0] salt;
  logic                                                 salts_valid;
  logic                                                 epoch;
  logic                                                 walking;
  logic       [                  31:0]                  lfsr_seed;
  logic                                                 lfsr_load;
  logic                                                 rekey_start;
  logic                                                 rekey_busy;
  logic                                                 rekey_done;
  logic                                                 hold;
  logic                                                 tag_idle;
  logic                                                 sweep_done;
  logic                                                 init_done;
  logic                                                 walk_valid;
  bank_t                                                walk_bank;
  index_t                                               walk_set;
  logic                                                 walk_issue;

  // admission, visible to the testbench for the admission-wait measurement
  logic                                                 new_valid  /* verilator public_flat_rd */;
  req_t                                                 new_req  /* verilator public_flat_rd */;
  logic                                                 new_issue  /* verilator public_flat_rd */;

  // mshr ops
  logic                                                 fill_valid;
  mshr_op_t                                             fill_op;
  logic                                                 fill_issue;
  logic                                                 replay_valid;
  mshr_op_t                                             replay_op;
  logic                                                 replay_is_probe;
  logic                                                 replay_issue;

  // compare and decide stages, decisions
  logic                                                 compare_valid;
  op_t                                                  compare_op;
  logic                                                 decide_valid;
  op_t                                                  decide_op;
  mshr_view_t                                           mshr_view;
  dec_t                                                 decide_pre;
  dec_class_t                                           decide_class;
  dec_t                                                 dec;

  // reservations
  logic       [$clog2(RQ_LINES+1)-1:0]                  r_free;
  logic       [$clog2(BQ_DEPTH+1)-1:0]                  b_free;
  logic                                                 tag_rsv_r;
  logic                                                 tag_rsv_b;
  logic                                                 mshr_rsv_r;
  logic                                                 mshr_rsv_b;
  logic                                                 mshr_r_booked;
  logic                                                 mshr_b_booked;
  logic                                                 mshr_r_call;
  logic                                                 mshr_b_call;
  logic                                                 op_issue;
  logic       [$clog2(DQ_DEPTH+1)-1:0]                  dq_free;
  logic       [                   1:0]                  mshr_dq_rsv;
  logic       [             WB_BITS:0]                  wb_free;
  logic                                                 tag_rsv_wb;

  // mshr and data path
  logic                                                 mcmd_valid;
  mcmd_t                                                mcmd;
  logic                                                 fill_done_valid;
  mshr_idx_t                                            fill_done_entry;
  logic                                                 fill_done_err;
  logic                                                 fb_release_valid;
  mshr_idx_t                                            fb_release_entry;
  logic                                                 release_valid;
  logic                                                 release_error;
  owner_t                                               release_domain;
  logic                                                 wb_set_valid;
  wb_idx_t                                              wb_set_idx;
  line_addr_t                                           wb_set_line;
  logic                                                 wb_clr_valid;
  wb_idx_t                                              wb_clr_idx;
  logic       [        WB_ENTRIES-1:0]                  wb_line_valid;
  line_addr_t [        WB_ENTRIES-1:0]                  wb_line;
  logic                                                 restore_idle;
  logic                                                 wb_err_valid;
  line_addr_t                                           wb_err_line;

  // responses and write data
  logic                                                 rsp_valid;
  rsp_t                                                 rsp;
  logic                                                 wdb_rd_valid;
  wdb_idx_t                                             wdb_rd_slot;
  line_data_t                                           wdb_rd_data;
  line_strb_t                                           wdb_rd_strb;
  logic                                                 wdb_free_valid;
  wdb_idx_t                                             wdb_free_slot;

  assign init_done = sweep_done & salts_valid;

  cht_up_port u_up (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s_awvalid     (i_s_awvalid),
      .o_s_awready     (o_s_awready),
      .i_s_awid        (i_s_awid),
      .i_s_awaddr      (i_s_awaddr),
      .i_s_awlen       (i_s_awlen),
      .i_s_awsize      (i_s_awsize),
      .i_s_awburst     (i_s_awburst),
      .i_s_awlock      (i_s_awlock),
      .i_s_awuser      (i_s_awuser),
      .i_s_wvalid      (i_s_wvalid),
      .o_s_wready      (o_s_wready),
      .i_s_wdata       (i_s_wdata),
      .i_s_wstrb       (i_s_wstrb),
      .i_s_wlast       (i_s_wlast),
      .o_s_bvalid      (o_s_bvalid),
      .i_s_bready      (i_s_bready),
      .o_s_bid         (o_s_bid),
      .o_s_bresp       (o_s_bresp),
      .i_s_arvalid     (i_s_arvalid),
      .o_s_arready     (o_s_arready),
      .i_s_arid        (i_s_arid),
      .i_s_araddr      (i_s_araddr),
      .i_s_arlen       (i_s_arlen),
      .i_s_arsize      (i_s_arsize),
      .i_s_arburst     (i_s_arburst),
      .i_s_arlock      (i_s_arlock),
      .i_s_aruser      (i_s_aruser),
      .o_s_rvalid      (o_s_rvalid),
      .i_s_rready      (i_s_rready),
      .o_s_rid         (o_s_rid),
      .o_s_rdata       (o_s_rdata),
      .o_s_rresp       (o_s_rresp),
      .o_s_rlast       (o_s_rlast),
      .i_init_done     (init_done),
      .i_quota         (quota),
      .i_weight        (weight),
      .o_in_use        (in_use),
      .o_new_valid     (new_valid),
      .o_new_req       (new_req),
      .i_new_issue     (new_issue),
      .i_dec           (dec),
      .i_mcmd_valid    (mcmd_valid),
      .i_mcmd_write    (mcmd.req.is_write),
      .i_mcmd_slot     (mcmd.req.order_slot),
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

  cht_tag_pipe u_tag (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_sweep_done     (sweep_done),
      .i_salt           (salt),
      .i_salts_valid    (salts_valid),
      .i_epoch          (epoch),
      .i_hold           (hold),
      .o_idle           (tag_idle),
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
      .o_rsv_r          (tag_rsv_r),
      .o_rsv_b          (tag_rsv_b),
      .i_dq_free        (dq_free),
      .i_mshr_dq_rsv    (mshr_dq_rsv),
      .i_mshr_r_booked  (mshr_r_booked),
      .i_mshr_b_booked  (mshr_b_booked),
      .i_mshr_r_call    (mshr_r_call),
      .i_mshr_b_call    (mshr_b_call),
      .o_issue          (op_issue),
      .i_wb_free        (wb_free),
      .o_rsv_wb         (tag_rsv_wb),
      .o_compare_valid  (compare_valid),
      .o_compare_op     (compare_op),
      .o_decide_valid   (decide_valid),
      .o_decide_op      (decide_op),
      .i_mshr_view      (mshr_view),
      .o_decide_pre     (decide_pre),
      .o_decide_class   (decide_class),
      .o_dec            (dec),
      .i_way_mask       (way_mask),
      .i_occ_cap        (occ_cap),
      .o_occupancy      (occupancy)
  );

  cht_mshr u_mshr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_walking         (walking),
      .i_compare_valid   (compare_valid),
      .i_compare_op      (compare_op),
      .i_decide_valid    (decide_valid),
      .i_decide_op       (decide_op),
      .o_view            (mshr_view),
      .i_decide_pre      (decide_pre),
      .i_decide_class    (decide_class),
      .o_fill_valid      (fill_valid),
      .o_fill_op         (fill_op),
      .i_fill_issue      (fill_issue),
      .o_replay_valid    (replay_valid),
      .o_replay_op       (replay_op),
      .o_replay_is_probe (replay_is_probe),
      .i_replay_issue    (replay_issue),
      .o_m_arvalid       (o_m_arvalid),
      .i_m_arready       (i_m_arready),
      .o_m_arid          (o_m_arid),
      .o_m_araddr        (o_m_araddr),
      .o_m_arlen         (o_m_arlen),
      .o_m_arsize        (o_m_arsize),
      .o_m_arburst       (o_m_arburst),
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
      .o_rsv_r           (mshr_rsv_r),
      .o_rsv_b           (mshr_rsv_b),
      .o_r_booked        (mshr_r_booked),
      .o_b_booked        (mshr_b_booked),
      .o_r_call          (mshr_r_call),
      .o_b_call          (mshr_b_call),
      .i_dq_free         (dq_free),
      .i_tag_issue       (op_issue),
      .o_dq_rsv          (mshr_dq_rsv),
      .o_mcmd_valid      (mcmd_valid),
      .o_mcmd            (mcmd),
      .o_release_valid   (release_valid),
      .o_release_error   (release_error),
      .o_release_domain  (release_domain)
  );

  cht_data_path u_dp (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_salt            (salt),
      .i_issue           (op_issue),
      .o_dq_free         (dq_free),
      .i_decide_valid    (decide_valid),
      .i_decide_pre      (decide_pre),
      .i_decide_class    (decide_class),
      .i_mshr_view       (mshr_view),
      .i_dec             (dec),
      .i_mcmd_valid      (mcmd_valid),
      .i_mcmd            (mcmd),
      .o_wb_free         (wb_free),
      .i_rsv_wb          (tag_rsv_wb),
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
      .o_m_awvalid       (o_m_awvalid),
      .i_m_awready       (i_m_awready),
      .o_m_awid          (o_m_awid),
      .o_m_awaddr        (o_m_awaddr),
      .o_m_awlen         (o_m_awlen),
      .o_m_awsize        (o_m_awsize),
      .o_m_awburst       (o_m_awburst),
      .o_m_wvalid        (o_m_wvalid),
      .i_m_wready        (i_m_wready),
      .o_m_wdata         (o_m_wdata),
      .o_m_wstrb         (o_m_wstrb),
      .o_m_wlast         (o_m_wlast),
      .i_m_bvalid        (i_m_bvalid),
      .o_m_bready        (o_m_bready),
      .i_m_bid           (i_m_bid),
      .i_m_bresp         (i_m_bresp),
      .i_m_rvalid        (i_m_rvalid),
      .o_m_rready        (o_m_rready),
      .i_m_rid           (i_m_rid),
      .i_m_rdata         (i_m_rdata),
      .i_m_rresp         (i_m_rresp),
      .i_m_rlast         (i_m_rlast)
  );

  cht_salt_mgr u_salt (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_trng_valid  (i_trng_valid),
      .o_trng_ready  (o_trng_ready),
      .i_trng_data   (i_trng_data),
      .o_salt        (salt),
      .o_salts_valid (salts_valid),
      .o_epoch       (epoch),
      .o_walking     (walking),
      .o_lfsr_seed   (lfsr_seed),
      .o_lfsr_load   (lfsr_load),
      .i_rekey_start (rekey_start),
      .o_rekey_busy  (rekey_busy),
      .o_rekey_done  (rekey_done),
      .o_hold        (hold),
      .i_tag_idle    (tag_idle),
      .i_restore_idle(restore_idle),
      .o_walk_valid  (walk_valid),
      .o_walk_bank   (walk_bank),
      .o_walk_set    (walk_set),
      .i_walk_issue  (walk_issue),
      .i_dec         (dec)
  );

  cht_apb_regs u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_apb_psel    (i_apb_psel),
      .i_apb_penable (i_apb_penable),
      .i_apb_pwrite  (i_apb_pwrite),
      .i_apb_paddr   (i_apb_paddr),
      .i_apb_pwdata  (i_apb_pwdata),
      .o_apb_prdata  (o_apb_prdata),
      .o_apb_pready  (o_apb_pready),
      .o_apb_pslverr (o_apb_pslverr),
      .o_way_mask    (way_mask),
      .o_occ_cap     (occ_cap),
      .o_quota       (quota),
      .o_weight      (weight),
      .i_occupancy   (occupancy),
      .i_in_use      (in_use),
      .i_dec         (dec),
      .i_init_done   (init_done),
      .i_epoch       (epoch),
      .i_walking     (walking),
      .o_rekey_start (rekey_start),
      .i_rekey_busy  (rekey_busy),
      .i_rekey_done  (rekey_done),
      .i_wb_err_valid(wb_err_valid),
      .i_wb_err_line (wb_err_line),
      .o_irq         (o_irq)
  );

endmodule
