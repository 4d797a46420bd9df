module cht_data_path
  import cht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // salts by epoch value and bank
    input salt_t [1:0][R-1:0] i_salt,

    // command queue
    input  logic                                i_issue,
    output logic       [$clog2(DQ_DEPTH+1)-1:0] o_dq_free,
    input  logic                                i_decide_valid,
    input  dec_t                                i_decide_pre,
    input  dec_class_t                          i_decide_class,
    input  mshr_view_t                          i_mshr_view,
    input  dec_t                                i_dec,
    input  logic                                i_mcmd_valid,
    input  mcmd_t                               i_mcmd,

    // writeback entries
    output logic       [     WB_BITS:0] o_wb_free,
    input  logic                        i_rsv_wb,
    output logic                        o_wb_set_valid,
    output wb_idx_t                     o_wb_set_idx,
    output line_addr_t                  o_wb_set_line,
    output logic                        o_wb_clr_valid,
    output wb_idx_t                     o_wb_clr_idx,
    output logic       [WB_ENTRIES-1:0] o_wb_line_valid,
    output line_addr_t [WB_ENTRIES-1:0] o_wb_line,
    output logic                        o_restore_idle,

    // fill buffer
    output logic      o_fill_done_valid,
    output mshr_idx_t o_fill_done_entry,
    output logic      o_fill_done_err,
    output logic      o_fb_release_valid,
    output mshr_idx_t o_fb_release_entry,

    // responses and write data
    output logic       o_rsp_valid,
    output rsp_t       o_rsp,
    output logic       o_wdb_rd_valid,
    output wdb_idx_t   o_wdb_rd_slot,
    input  line_data_t i_wdb_rd_data,
    input  line_strb_t i_wdb_rd_strb,
    output logic       o_wdb_free_valid,
    output wdb_idx_t   o_wdb_free_slot,

    // writeback errors
    output logic       o_wb_err_valid,
    output line_addr_t o_wb_err_line,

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

    // downstream read data
    input  logic                 i_m_rvalid,
    output logic                 o_m_rready,
    input  logic [  ID_BITS-1:0] i_m_rid,
    input  logic [DATA_BITS-1:0] i_m_rdata,
    input  logic [          1:0] i_m_rresp,
    input  logic                 i_m_rlast
);

  // data array command for the next cycle
  logic                       array_en;
  logic                       array_we;
  slot_t                      array_addr;
  line_data_t                 array_wdata;
  line_data_t                 array_rdata;

  // fill buffer
  logic                       fb_re;
  mshr_idx_t                  fb_raddr;
  line_data_t                 fb_rdata;
  logic                       fb_we;
  mshr_idx_t                  fb_waddr;
  line_data_t                 fb_wdata;
  logic                       beat_we;
  mshr_idx_t                  beat_entry;
  logic                       beat_half;
  logic       [DATA_BITS-1:0] beat_data;

  // writeback buffer
  logic                       wb_consume;
  logic                       wb_alloc;
  logic                       wb_restore;
  logic                       restore_load;
  wb_idx_t                    wb_alloc_idx;
  line_addr_t                 wb_alloc_line;
  line_addr_t                 restored_line;
  line_addr_t                 dec_line_r;
  logic                       wb_we;
  wb_idx_t                    wb_widx;
  line_data_t                 wb_wdata;

  // command queue and executor
  cht_dp_cmdq u_cmdq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_issue           (i_issue),
      .o_dq_free         (o_dq_free),
      .i_decide_valid    (i_decide_valid),
      .i_decide_pre      (i_decide_pre),
      .i_decide_class    (i_decide_class),
      .i_mshr_view       (i_mshr_view),
      .i_dec             (i_dec),
      .i_mcmd_valid      (i_mcmd_valid),
      .i_mcmd            (i_mcmd),
      .o_restore_load    (restore_load),
      .o_wb_consume      (wb_consume),
      .o_wb_alloc        (wb_alloc),
      .o_wb_restore      (wb_restore),
      .i_wb_alloc_idx    (wb_alloc_idx),
      .o_array_en        (array_en),
      .o_array_we        (array_we),
      .o_array_addr      (array_addr),
      .o_array_wdata     (array_wdata),
      .i_array_rdata     (array_rdata),
      .o_fb_re           (fb_re),
      .o_fb_raddr        (fb_raddr),
      .i_fb_rdata        (fb_rdata),
      .o_fb_we           (fb_we),
      .o_fb_waddr        (fb_waddr),
      .o_fb_wdata        (fb_wdata),
      .o_fb_release_valid(o_fb_release_valid),
      .o_fb_release_entry(o_fb_release_entry),
      .o_wdb_rd_valid    (o_wdb_rd_valid),
      .o_wdb_rd_slot     (o_wdb_rd_slot),
      .i_wdb_rd_data     (i_wdb_rd_data),
      .i_wdb_rd_strb     (i_wdb_rd_strb),
      .o_wdb_free_valid  (o_wdb_free_valid),
      .o_wdb_free_slot   (o_wdb_free_slot),
      .o_wb_we           (wb_we),
      .o_wb_widx         (wb_widx),
      .o_wb_wdata        (wb_wdata),
      .o_rsp_valid       (o_rsp_valid),
      .o_rsp             (o_rsp)
  );

  // data array, addressed from its own command registers
  cht_ram_1rw_staged #(
      .DEPTH(LINES),
      .WIDTH(LINE_BITS)
  ) u_data_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (array_en),
      .i_we   (array_we),
      .i_addr (array_addr),
      .i_wdata(array_wdata),
      .o_rdata(array_rdata)
  );

  // fill buffer
  cht_dp_fill_buf u_fill_buf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_re        (fb_re),
      .i_raddr     (fb_raddr),
      .o_rdata     (fb_rdata),
      .i_line_we   (fb_we),
      .i_line_waddr(fb_waddr),
      .i_line_wdata(fb_wdata),
      .i_beat_we   (beat_we),
      .i_beat_entry(beat_entry),
      .i_beat_half (beat_half),
      .i_beat_data (beat_data)
  );

  // downstream read data
  cht_dp_rd u_rd (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_busy           (fb_we),
      .i_m_rvalid       (i_m_rvalid),
      .o_m_rready       (o_m_rready),
      .i_m_rid          (i_m_rid),
      .i_m_rdata        (i_m_rdata),
      .i_m_rresp        (i_m_rresp),
      .i_m_rlast        (i_m_rlast),
      .o_beat_we        (beat_we),
      .o_beat_entry     (beat_entry),
      .o_beat_half      (beat_half),
      .o_beat_data      (beat_data),
      .o_fill_done_valid(o_fill_done_valid),
      .o_fill_done_entry(o_fill_done_entry),
      .o_fill_done_err  (o_fill_done_err)
  );

  // victim address, from the early decision
  cht_dp_restore u_restore (
      .i_clk   (i_clk),
      .i_load  (restore_load),
      .i_salt  (i_salt),
      .i_bank  (i_decide_pre.bank),
      .i_victim(i_decide_pre.victim),
      .i_set   (i_decide_pre.set),
      .o_line  (restored_line)
  );

  always_ff @(posedge i_clk) begin
    dec_line_r <= i_decide_pre.req.line;
  end

  assign wb_alloc_line  = wb_restore ? restored_line : dec_line_r;
  assign o_restore_idle = !wb_restore;

  // writeback buffer
  cht_dp_wb_buf u_wb_buf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rsv       (i_rsv_wb),
      .i_consume   (wb_consume),
      .i_alloc     (wb_alloc),
      .i_alloc_line(wb_alloc_line),
      .o_alloc_idx (wb_alloc_idx),
      .o_wb_free   (o_wb_free),
      .i_we        (wb_we),
      .i_widx      (wb_widx),
      .i_wdata     (wb_wdata),
      .o_set_valid (o_wb_set_valid),
      .o_set_idx   (o_wb_set_idx),
      .o_set_line  (o_wb_set_line),
      .o_clr_valid (o_wb_clr_valid),
      .o_clr_idx   (o_wb_clr_idx),
      .o_line_valid(o_wb_line_valid),
      .o_line      (o_wb_line),
      .o_err_valid (o_wb_err_valid),
      .o_err_line  (o_wb_err_line),
      .o_m_awvalid (o_m_awvalid),
      .i_m_awready (i_m_awready),
      .o_m_awid    (o_m_awid),
      .o_m_awaddr  (o_m_awaddr),
      .o_m_awlen   (o_m_awlen),
      .o_m_awsize  (o_m_awsize),
      .o_m_awburst (o_m_awburst),
      .o_m_wvalid  (o_m_wvalid),
      .i_m_wready  (i_m_wready),
      .o_m_wdata   (o_m_wdata),
      .o_m_wstrb   (o_m_wstrb),
      .o_m_wlast   (o_m_wlast),
      .i_m_bvalid  (i_m_bvalid),
      .o_m_bready  (o_m_bready),
      .i_m_bid     (i_m_bid),
      .i_m_bresp   (i_m_bresp)
  );

`ifndef SYNTHESIS
  // the restored line as the decision register and the present salts give it
  salt_t      check_salt;
  line_addr_t check_line;

  always_comb begin
    check_salt = i_salt[i_dec.victim.epoch][0];
    for (int i = 1; i < R; i++) begin
      if (i_dec.bank == bank_t'(i)) begin
        check_salt = i_salt[i_dec.victim.epoch][i];
      end
    end
    check_line = {
      i_dec.victim.tag,
      i_dec.set ^ check_salt.salt_right ^ toeplitz(i_dec.victim.tag, check_salt.ks)
    };
  end

  a_restore_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wb_set_valid |-> (o_wb_set_line == (wb_restore ? check_line : i_dec.req.line)));

  // halves of each fill buffer slot written by memory beats since its last fill
  logic [MSHRS-1:0][1:0] beat_halves_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_halves_r <= '0;
    end else begin
      if (o_fill_done_valid) begin
        beat_halves_r[o_fill_done_entry] <= 2'b00;
      end
      if (beat_we) begin
        beat_halves_r[beat_entry][beat_half] <= 1'b1;
      end
    end
  end

  a_fill_both_halves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_done_valid |-> (beat_halves_r[o_fill_done_entry] == 2'b11));
  a_beat_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_we |-> !beat_halves_r[beat_entry][beat_half] ||
      (o_fill_done_valid && (o_fill_done_entry == beat_entry)));
  a_rready_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_m_rready && !o_m_bready);
  a_awvalid_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_m_awvalid && !o_m_wvalid);
`endif

endmodule
