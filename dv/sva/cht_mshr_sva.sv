module cht_mshr_sva
  import cht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // only the fields that the checks name are read
    /* verilator lint_off UNUSEDSIGNAL */

    // decisions and pushes
    input dec_t  i_dec,
    input logic  i_mcmd_valid,
    input mcmd_t i_mcmd,

    // downstream reads and fills
    input logic                   i_arvalid,
    input logic                   i_arready,
    input logic     [ID_BITS-1:0] i_arid,
    input logic     [PA_BITS-1:0] i_araddr,
    input logic                   i_fill_issue,
    input mshr_op_t               i_fill_op,
    /* verilator lint_on UNUSEDSIGNAL */

    // data path events
    input logic      i_fill_done_valid,
    input mshr_idx_t i_fill_done_entry,
    input logic      i_fb_release_valid,
    input mshr_idx_t i_fb_release_entry,

    // writeback events
    input logic                        i_wb_set_valid,
    input wb_idx_t                     i_wb_set_idx,
    input line_addr_t                  i_wb_set_line,
    input logic                        i_wb_clr_valid,
    input wb_idx_t                     i_wb_clr_idx,
    input logic       [WB_ENTRIES-1:0] i_wb_line_valid,
    input line_addr_t [WB_ENTRIES-1:0] i_wb_line,

    // entry status
    input logic       [MSHRS-1:0] i_free,
    input logic       [MSHRS-1:0] i_live,
    input line_addr_t [MSHRS-1:0] i_line
);

  localparam int unsigned COUNT_BITS = TARGET_BITS + 1;

  typedef struct packed {
    logic        is_write;
    axi_id_t     id;
    order_slot_t slot;
    seq_t        seq;
  } target_t;

  // requests accepted by each entry in arrival order, and how many have pushed or left
  target_t    [     MSHRS-1:0][    TARGETS-1:0] target_r;
  target_t    [     MSHRS-1:0][    TARGETS-1:0] target_nxt;
  logic       [     MSHRS-1:0][ COUNT_BITS-1:0] count_r;
  logic       [     MSHRS-1:0][ COUNT_BITS-1:0] count_nxt;
  logic       [     MSHRS-1:0][ COUNT_BITS-1:0] served_r;
  logic       [     MSHRS-1:0][ COUNT_BITS-1:0] served_nxt;

  // order tickets taken and pushed per direction and order slot
  seq_t       [           1:0][ORDER_SLOTS-1:0] taken_r;
  seq_t       [           1:0][ORDER_SLOTS-1:0] taken_nxt;
  seq_t       [           1:0][ORDER_SLOTS-1:0] pushed_r;
  seq_t       [           1:0][ORDER_SLOTS-1:0] pushed_nxt;

  // writebacks without B, reads without data, fill buffer slot releases owed to each entry
  logic       [WB_ENTRIES-1:0]                  wb_out_r;
  line_addr_t [WB_ENTRIES-1:0]                  wb_line_r;
  logic       [     MSHRS-1:0]                  read_out_r;
  logic       [     MSHRS-1:0][            1:0] owed_r;
  logic                                         ar_wait_r;

  // decision decode
  logic                                         decide_new;
  logic                                         decide_replay;
  logic                                         push_kind;
  logic                                         keep_kind;
  logic                                         merge_kind;
  target_t                                      incoming;
  target_t                                      replayed;
  logic                                         replay_has;
  target_t                                      moved;
  logic                                         move_valid;
  target_t                                      served;
  logic                                         serve_has;

  // checks raised by the update
  logic                                         alloc_ok;
  logic                                         merge_ok;
  logic                                         replay_ok;
  logic                                         serve_ok;
  logic                                         pipe_order_ok;
  logic                                         mshr_order_ok;

  assign decide_new = i_dec.valid && (i_dec.op == OP_NEW);
  assign decide_replay = i_dec.valid && (i_dec.op == OP_REPLAY);
  assign push_kind = (i_dec.kind == DEC_HIT) || (i_dec.kind == DEC_ERR);
  assign keep_kind = (i_dec.kind == DEC_MISS_ALLOC) || (i_dec.kind == DEC_WAIT) ||
      (i_dec.kind == DEC_HIT_HOLD) || (i_dec.kind == DEC_ERR_HOLD);
  assign merge_kind = i_dec.kind == DEC_MISS_MERGE;

  always_comb begin
    incoming.is_write = i_dec.req.is_write;
    incoming.id       = i_dec.req.id;
    incoming.slot     = i_dec.req.order_slot;
    incoming.seq      = taken_r[i_dec.req.is_write][i_dec.req.order_slot];
  end

  assign replayed = target_r[i_dec.src_entry][served_r[i_dec.src_entry][TARGET_BITS-1:0]];
  assign replay_has = served_r[i_dec.src_entry] < count_r[i_dec.src_entry];
  assign served = target_r[i_mcmd.entry][served_r[i_mcmd.entry][TARGET_BITS-1:0]];
  assign serve_has = served_r[i_mcmd.entry] < count_r[i_mcmd.entry];

  always_comb begin
    target_nxt    = target_r;
    count_nxt     = count_r;
    served_nxt    = served_r;
    taken_nxt     = taken_r;
    pushed_nxt    = pushed_r;
    alloc_ok      = 1'b1;
    merge_ok      = 1'b1;
    replay_ok     = 1'b1;
    serve_ok      = 1'b1;
    pipe_order_ok = 1'b1;
    mshr_order_ok = 1'b1;
    moved         = incoming;
    move_valid    = 1'b0;

    // push from the MSHR file, the oldest target of its entry, queued ahead of the decision of
    // the same cycle
    if (i_mcmd_valid) begin
      serve_ok = serve_has && (served.is_write == i_mcmd.req.is_write) &&
          (served.id == i_mcmd.req.id);
      mshr_order_ok = (served.slot == i_mcmd.req.order_slot) &&
          (served.seq == pushed_r[served.is_write][served.slot]);
      served_nxt[i_mcmd.entry] = served_r[i_mcmd.entry] + 1'b1;
      pushed_nxt[served.is_write][served.slot] = served.seq + 1'b1;
    end

    // new request, takes its ticket at its first decision
    if (decide_new) begin
      taken_nxt[incoming.is_write][incoming.slot] = incoming.seq + 1'b1;
      if (push_kind) begin
        pipe_order_ok = (i_dec.ticket.slot == incoming.slot) &&
            (incoming.seq == pushed_nxt[incoming.is_write][incoming.slot]);
        pushed_nxt[incoming.is_write][incoming.slot] = incoming.seq + 1'b1;
      end
      move_valid = keep_kind || merge_kind;
    end

    // replay of a waiting request, which leaves its entry unless it is kept in place
    if (decide_replay) begin
      replay_ok = replay_has && (replayed.is_write == i_dec.req.is_write) &&
          (replayed.id == i_dec.req.id) && (replayed.slot == i_dec.ticket.slot);
      moved = replayed;
      if (push_kind) begin
        pipe_order_ok = replayed.seq == pushed_nxt[replayed.is_write][replayed.slot];
        pushed_nxt[replayed.is_write][replayed.slot] = replayed.seq + 1'b1;
      end
      if (push_kind || merge_kind || (keep_kind && (i_dec.entry != i_dec.src_entry))) begin
        served_nxt[i_dec.src_entry] = served_nxt[i_dec.src_entry] + 1'b1;
        move_valid = merge_kind || keep_kind;
      end
    end

    // the request joins its entry
    if (move_valid && keep_kind) begin
      alloc_ok = served_nxt[i_dec.entry] == count_nxt[i_dec.entry];
      target_nxt[i_dec.entry][0] = moved;
      count_nxt[i_dec.entry] = COUNT_BITS'(1);
      served_nxt[i_dec.entry] = '0;
    end
    if (move_valid && merge_kind) begin
      merge_ok = (count_r[i_dec.entry] != '0) && (count_r[i_dec.entry] < COUNT_BITS'(TARGETS));
      target_nxt[i_dec.entry][count_r[i_dec.entry][TARGET_BITS-1:0]] = moved;
      count_nxt[i_dec.entry] = count_r[i_dec.entry] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r  <= '0;
      served_r <= '0;
      taken_r  <= '0;
      pushed_r <= '0;
    end else begin
      count_r  <= count_nxt;
      served_r <= served_nxt;
      taken_r  <= taken_nxt;
      pushed_r <= pushed_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    target_r <= target_nxt;
  end

  // writeback, read and slot release tracking
  // A FILL decision frees its entry before the data path frees the slot, so the next occupant's
  // last command can owe a second release behind it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_out_r   <= '0;
      read_out_r <= '0;
      owed_r     <= '0;
      ar_wait_r  <= 1'b0;
    end else begin
      ar_wait_r <= i_arvalid && !i_arready;
      if (i_wb_set_valid) begin
        wb_out_r[i_wb_set_idx] <= 1'b1;
      end
      if (i_wb_clr_valid) begin
        wb_out_r[i_wb_clr_idx] <= 1'b0;
      end
      if (i_arvalid && i_arready) begin
        read_out_r[i_arid[MSHR_BITS-1:0]] <= 1'b1;
      end
      if (i_fill_done_valid) begin
        read_out_r[i_fill_done_entry] <= 1'b0;
      end
      for (int e = 0; e < MSHRS; e++) begin
        owed_r[e] <= owed_r[e] +
            2'(i_dec.valid && ((i_dec.kind == DEC_FILL) || (i_dec.kind == DEC_FILL_BYPASS)) &&
               (i_dec.src_entry == mshr_idx_t'(e))) +
            2'(i_mcmd_valid && i_mcmd.last && (i_mcmd.entry == mshr_idx_t'(e))) -
            2'(i_fb_release_valid && (i_fb_release_entry == mshr_idx_t'(e)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wb_set_valid) begin
      wb_line_r[i_wb_set_idx] <= i_wb_set_line;
    end
  end

  // The writeback buffer announces each writeback once and clears it at its B, and its line
  // table lists exactly the announced ones. Its own checker proves this.
  // The writeback entry of a decision that evicts a dirty line is allocated at the next edge, and
  // the fill offer relies on it.
  logic wb_announced_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_announced_r <= 1'b0;
    end else begin
      wb_announced_r <= i_dec.valid &&
          ((((i_dec.kind == DEC_FILL) || (i_dec.kind == DEC_WALK)) && i_dec.victim_valid &&
            i_dec.victim_dirty) ||
           ((i_dec.kind == DEC_FILL_BYPASS) && (i_dec.victim_dirty || i_dec.line_dirty)));
    end
  end

  m_wb_set_announced :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_wb_set_valid || wb_announced_r);
  m_wb_set_idle :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_wb_set_valid || !wb_out_r[i_wb_set_idx]);
  m_wb_clr_out :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_wb_clr_valid || wb_out_r[i_wb_clr_idx]);
  for (genvar k = 0; k < WB_ENTRIES; k++) begin : g_wb
    m_wb_table :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_wb_line_valid[k] == wb_out_r[k]) && (!wb_out_r[k] || (i_wb_line[k] == wb_line_r[k])));
  end

  // The data path reports a fill only for a read it received, and frees a fill buffer slot only
  // after a command that last reads it. One entry's releases are alike, so command order needs
  // only the count.
  m_fill_after_read :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_fill_done_valid || read_out_r[i_fill_done_entry]);
  m_release_after_drain :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_fb_release_valid || (owed_r[i_fb_release_entry] != '0));

  // at most two releases owed to an entry, the second only behind its last occupant's FILL
  for (genvar e = 0; e < MSHRS; e++) begin : g_owed
    a_owed_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r[e] <= 2'd2);
    a_no_read_while_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_arvalid && (i_arid[MSHR_BITS-1:0] == mshr_idx_t'(e)) && (owed_r[e] != '0)));
    a_no_fill_while_owed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(i_fill_issue && (i_fill_op.entry == mshr_idx_t'(e)) && (owed_r[e] != '0)));
  end

  // no two live entries hold one line
  for (genvar a = 0; a < MSHRS; a++) begin : g_line
    for (genvar b = a + 1; b < MSHRS; b++) begin : g_other
      a_unique_line :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(i_live[a] && i_live[b] && (i_line[a] == i_line[b])));
    end
  end

  // every accepted request is pushed exactly once, in arrival order within its entry
  a_alloc_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_ok);
  a_merge_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_ok);
  a_replay_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) replay_ok);
  a_push_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) serve_ok);
  for (genvar e = 0; e < MSHRS; e++) begin : g_entry
    a_free_served :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_free[e] || (served_r[e] == count_r[e]));
  end

  // responses of one direction and order slot push in decision order
  a_pipe_push_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pipe_order_ok);
  a_mshr_push_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mshr_order_ok);

  // no read and no fill of a line while a writeback of it waits for B
  logic ar_new;
  logic ar_wb_hit;
  logic fill_wb_hit;

  assign ar_new = i_arvalid && !ar_wait_r;
  always_comb begin
    ar_wb_hit   = 1'b0;
    fill_wb_hit = i_wb_set_valid && (i_wb_set_line == i_fill_op.req.line);
    for (int k = 0; k < WB_ENTRIES; k++) begin
      if (wb_out_r[k] && (wb_line_r[k] == i_araddr[PA_BITS-1:OFFSET_BITS])) begin
        ar_wb_hit = 1'b1;
      end
      if (wb_out_r[k] && (wb_line_r[k] == i_fill_op.req.line)) begin
        fill_wb_hit = 1'b1;
      end
    end
  end

  a_read_after_writeback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ar_new || !ar_wb_hit);
  a_fill_after_writeback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_fill_issue || !fill_wb_hit);

endmodule

bind cht_mshr cht_mshr_sva u_mshr_sva (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_dec             (decision),
    .i_mcmd_valid      (o_mcmd_valid),
    .i_mcmd            (o_mcmd),
    .i_arvalid         (o_m_arvalid),
    .i_arready         (i_m_arready),
    .i_arid            (o_m_arid),
    .i_araddr          (o_m_araddr),
    .i_fill_issue      (i_fill_issue),
    .i_fill_op         (o_fill_op),
    .i_fill_done_valid (i_fill_done_valid),
    .i_fill_done_entry (i_fill_done_entry),
    .i_fb_release_valid(i_fb_release_valid),
    .i_fb_release_entry(i_fb_release_entry),
    .i_wb_set_valid    (i_wb_set_valid),
    .i_wb_set_idx      (i_wb_set_idx),
    .i_wb_set_line     (i_wb_set_line),
    .i_wb_clr_valid    (i_wb_clr_valid),
    .i_wb_clr_idx      (i_wb_clr_idx),
    .i_wb_line_valid   (i_wb_line_valid),
    .i_wb_line         (i_wb_line),
    .i_free            (free),
    .i_live            (live),
    .i_line            (line)
);
