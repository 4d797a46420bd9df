module cht_cov_llc
  import cht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // upstream requests
    input logic                   i_s_arvalid,
    input logic                   i_s_arready,
    input logic [OFFSET_BITS-1:0] i_s_araddr,
    input logic [            7:0] i_s_arlen,
    input logic [            2:0] i_s_arsize,
    input logic [            1:0] i_s_arburst,
    input logic [  USER_BITS-1:0] i_s_aruser,
    input logic                   i_s_awvalid,
    input logic                   i_s_awready,
    input logic [OFFSET_BITS-1:0] i_s_awaddr,
    input logic [            7:0] i_s_awlen,
    input logic [            2:0] i_s_awsize,
    input logic [            1:0] i_s_awburst,
    input logic [  USER_BITS-1:0] i_s_awuser,

    // downstream handshakes
    input logic       i_m_arvalid,
    input logic       i_m_arready,
    input logic       i_m_rvalid,
    input logic       i_m_rready,
    input logic [1:0] i_m_rresp,
    input logic       i_m_rlast,
    input logic       i_m_bvalid,
    input logic       i_m_bready,
    input logic [1:0] i_m_bresp,

    // registers
    input logic                     i_apb_psel,
    input logic                     i_apb_penable,
    input logic                     i_apb_pwrite,
    input logic [APB_ADDR_BITS-1:0] i_apb_paddr,
    input logic                     i_apb_pslverr,

    // tag pipeline and decisions
    input logic       i_new_valid,
    input logic       i_new_issue,
    input logic       i_fill_issue,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       i_walk_valid,
    input logic       i_walk_issue,
    input logic       i_decide_valid,
    input op_t        i_decide_op,
    input mshr_view_t i_mshr_view,
    input dec_t       i_decide_pre,
    input dec_class_t i_decide_class,
    input dec_t       i_dec,
    /* verilator lint_on UNUSEDSIGNAL */

    // re-key
    input logic i_rekey_start,
    input logic i_epoch,
    input logic i_walking,

    // space and occupancy
    input logic [$clog2(RQ_LINES+1)-1:0]                 i_r_free,
    input logic [$clog2(DQ_DEPTH+1)-1:0]                 i_dq_free,
    input logic [             WB_BITS:0]                 i_wb_free,
    input logic [           DOMAINS-1:0][QUOTA_BITS-1:0] i_quota,
    input logic [           DOMAINS-1:0][QUOTA_BITS-1:0] i_in_use,
    input logic [           DOMAINS-1:0][  OCC_BITS-1:0] i_occupancy,
    input logic [             DOMAINS:0]                 i_rd_full,
    input logic [             DOMAINS:0]                 i_wr_full,
    input logic                                          i_wdb_slot_avail,
    input logic                                          i_w_order_full,
    input logic                                          i_r_queue_full,
    input logic                                          i_b_queue_full,
    input logic                                          i_r_first_ahead,
    input logic [             MSHRS-1:0]                 i_mshr_free,
    input logic                                          i_ar_order_ok,
    input logic                                          i_aw_order_ok,

    // MSHR holds of a FILL request
    input logic [MSHRS-1:0] i_fill_request,
    input logic [MSHRS-1:0] i_fill_claim,

    // command slots
    input logic                          i_dq_issue,
    input logic                          i_mcmd_valid,
    input logic [$clog2(DQ_DEPTH+1)-1:0] i_dq_free_nxt,
    input logic                          i_dq_head_merge,

    // data path events
    input logic                        i_fill_done_valid,
    input mshr_idx_t                   i_fill_done_entry,
    input logic                        i_fb_release_valid,
    input mshr_idx_t                   i_fb_release_entry,
    input logic                        i_wb_set_valid,
    input wb_idx_t                     i_wb_set_idx,
    input line_addr_t                  i_wb_set_line,
    input logic                        i_wb_clr_valid,
    input wb_idx_t                     i_wb_clr_idx,
    input logic       [WB_ENTRIES-1:0] i_wb_line_valid,
    input line_addr_t [WB_ENTRIES-1:0] i_wb_line
);

  localparam int unsigned READS_BITS = $clog2(MSHRS + 1) + 1;
  localparam int unsigned AGE_BITS = 3;
  localparam logic [AGE_BITS-1:0] AGE_MAX = '1;
  localparam logic [2:0] HALF_SIZE = 3'd5;
  localparam int unsigned HALF_BIT = OFFSET_BITS - 1;
  localparam logic [APB_ADDR_BITS-1:0] DOMAIN_BASE = 12'h100;
  localparam int unsigned DOMAIN_STRIDE = 32;
  localparam int unsigned FLIGHT_BITS = 4;

  logic                              reset_edge;
  logic       [ READS_BITS-1:0]      reads_r;
  logic       [      MSHRS-1:0]      free_r;
  logic       [      MSHRS-1:0]      freed;
  logic       [      MSHRS-1:0]      miss_r;
  owner_t     [      MSHRS-1:0]      miss_domain_r;
  logic       [      MSHRS-1:0]      miss_epoch_r;
  logic       [      MSHRS-1:0]      probe_r;
  logic       [      MSHRS-1:0][2:0] targets_r;
  logic       [      MSHRS-1:0]      held_r;
  bank_t      [      MSHRS-1:0]      held_bank_r;
  index_t     [      MSHRS-1:0]      held_set_r;
  way_t       [      MSHRS-1:0]      held_way_r;
  logic       [      MSHRS-1:0]      fill_line_r;
  logic       [   AGE_BITS-1:0]      fill_age_r;
  bank_t                             fill_bank_r;
  index_t                            fill_set_r;
  logic       [   AGE_BITS-1:0]      merge_age_r;
  line_addr_t                        merge_line_r;
  logic                              fill_issue_r;
  logic       [ WB_ENTRIES-1:0]      walk_wb_r;

  logic                              ar_take;
  logic                              aw_take;
  logic                              r_last;
  logic                              dec_walk;
  logic                              decide_request;
  logic                              decide_read;
  logic                              decide_write;
  logic                              read_in_writeback;
  logic                              write_in_walk_writeback;
  logic                              other_domain_line;
  logic                              other_domain_miss;
  logic                              tokens_left;
  logic                              held_evicted;
  logic                              occupied;
  logic                              ar_burst_ok;
  logic                              aw_burst_ok;
  logic                              ar_domain_ok;
  logic                              aw_domain_ok;
  logic                              apb_refused;
  logic                              apb_global;
  logic                              apb_domain_ok;
  logic       [            4:0]      apb_offset;
  dec_t                              dec_nxt;

  // ops issued and not yet decided, and one op marked among them
  logic       [FLIGHT_BITS-1:0]      undecided_r;
  logic                              new_grant_r;
  logic                              new_issue_r;
  logic       [FLIGHT_BITS-1:0]      new_ahead_r;
  logic                              last_slots;
  logic                              mark_r;
  logic       [FLIGHT_BITS-1:0]      mark_ahead_r;
  logic                              mark_decided;
  logic       [      MSHRS-1:0]      fill_held;

  // op at the decide stage that writes its row, as seen by the FILL at compare
  logic                              decide_lookup_hit;
  logic                              ahead_read_hit_r;
  logic                              ahead_write_hit_r;
  logic                              ahead_fill_r;
  logic                              ahead_walk_r;
  logic                              ahead_probe_hit_r;
  logic                              fill_retry;
  logic       [      MSHRS-1:0]      retried_r;
  logic       [      MSHRS-1:0]      retried_again_r;

  // the reset of the previous cycle marks the first reset cycle, and starts low because the
  // testbench starts in reset
  /* verilator lint_off PROCASSINIT */
  logic                              rst_n_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  assign reset_edge = rst_n_r && !i_rst_n;

  // handshakes and decision classes
  assign ar_take = i_s_arvalid && i_s_arready;
  assign aw_take = i_s_awvalid && i_s_awready;
  assign r_last = i_m_rvalid && i_m_rready && i_m_rlast;
  assign dec_walk = i_dec.valid && i_dec.kind == DEC_WALK;
  assign decide_request = i_decide_valid && (i_decide_op.op == OP_NEW || i_decide_op.op == OP_REPLAY)
                      && !i_decide_op.req.is_error;
  assign decide_read = decide_request && !i_decide_op.req.is_write;
  assign decide_write = decide_request && i_decide_op.req.is_write;
  assign freed = i_mshr_free & ~free_r;
  assign dec_nxt = dec_final(i_decide_valid, i_decide_pre, i_decide_class, i_mshr_view);

  // entry and event tracking
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_r       <= '0;
      free_r        <= '1;
      miss_r        <= '0;
      miss_domain_r <= '0;
      miss_epoch_r  <= '0;
      probe_r       <= '0;
      targets_r     <= '0;
      held_r        <= '0;
      held_bank_r   <= '0;
      held_set_r    <= '0;
      held_way_r    <= '0;
      fill_line_r   <= '0;
      fill_age_r    <= AGE_MAX;
      fill_bank_r   <= '0;
      fill_set_r    <= '0;
      merge_age_r   <= AGE_MAX;
      merge_line_r  <= '0;
      fill_issue_r  <= 1'b0;
      walk_wb_r     <= '0;
    end else begin
      reads_r      <= reads_r + READS_BITS'(i_m_arvalid && i_m_arready) - READS_BITS'(r_last);
      free_r       <= i_mshr_free;
      fill_issue_r <= i_fill_issue;

      // freed entries
      miss_r       <= miss_r & ~freed;
      probe_r      <= probe_r & ~freed;
      held_r       <= held_r & ~freed;
      fill_line_r  <= fill_line_r & ~freed;

      // decisions
      if (i_dec.valid && i_dec.kind == DEC_MISS_ALLOC) begin
        miss_r[i_dec.entry]        <= 1'b1;
        miss_domain_r[i_dec.entry] <= i_dec.req.domain;
        miss_epoch_r[i_dec.entry]  <= i_epoch;
        probe_r[i_dec.entry]       <= i_walking;
        targets_r[i_dec.entry]     <= 3'd1;
      end
      if (i_dec.valid && i_dec.kind == DEC_MISS_MERGE && targets_r[i_dec.entry] != '1) begin
        targets_r[i_dec.entry] <= targets_r[i_dec.entry] + 3'd1;
      end
      if (i_dec.valid && (i_dec.kind == DEC_PROBE_HIT || i_dec.kind == DEC_PROBE_MISS)) begin
        probe_r[i_dec.entry] <= 1'b0;
      end
      if (i_dec.valid && i_dec.kind == DEC_HIT_HOLD) begin
        held_r[i_dec.entry]      <= 1'b1;
        held_bank_r[i_dec.entry] <= i_dec.bank;
        held_set_r[i_dec.entry]  <= i_dec.set;
        held_way_r[i_dec.entry]  <= i_dec.way;
      end

      // last fill and last partial write hit
      if (i_dec.valid && i_dec.kind == DEC_FILL) begin
        fill_age_r  <= AGE_BITS'(1);
        fill_bank_r <= i_dec.bank;
        fill_set_r  <= i_dec.set;
      end else if (fill_age_r != AGE_MAX) begin
        fill_age_r <= fill_age_r + AGE_BITS'(1);
      end
      if (i_dec.valid && i_dec.kind == DEC_HIT && i_dec.req.is_write && !i_dec.req.full_line) begin
        merge_age_r  <= AGE_BITS'(1);
        merge_line_r <= i_dec.req.line;
      end else if (merge_age_r != AGE_MAX) begin
        merge_age_r <= merge_age_r + AGE_BITS'(1);
      end

      // fill buffer slots, written by a memory fill, a held read hit or a line found under the
      // old salts
      if (i_fill_done_valid) begin
        fill_line_r[i_fill_done_entry] <= 1'b1;
      end
      if (i_dec.valid && ((i_dec.kind == DEC_HIT_HOLD && !i_dec.req.is_write)
          || i_dec.kind == DEC_PROBE_HIT)) begin
        fill_line_r[i_dec.entry] <= 1'b1;
      end
      if (i_fb_release_valid) begin
        fill_line_r[i_fb_release_entry] <= 1'b0;
      end

      // writeback entries taken by the walker, allocated in the cycle of the walk decision
      if (i_wb_clr_valid) begin
        walk_wb_r[i_wb_clr_idx] <= 1'b0;
      end
      if (i_wb_set_valid) begin
        walk_wb_r[i_wb_set_idx] <= dec_walk;
      end
    end
  end

  // line and entry matches
  always_comb begin
    read_in_writeback       = 1'b0;
    write_in_walk_writeback = 1'b0;
    for (int k = 0; k < WB_ENTRIES; k++) begin
      if (i_wb_line_valid[k] && i_wb_line[k] == i_decide_op.req.line) begin
        read_in_writeback       = read_in_writeback || decide_read;
        write_in_walk_writeback = write_in_walk_writeback || (decide_write && walk_wb_r[k]);
      end
    end
  end

  always_comb begin
    other_domain_miss = 1'b0;
    held_evicted      = 1'b0;
    for (int e = 0; e < MSHRS; e++) begin
      if (miss_r[e] && !i_mshr_free[e] && miss_domain_r[e] != i_dec.req.domain) begin
        other_domain_miss = 1'b1;
      end
      if (held_r[e] && i_dec.victim_valid && held_bank_r[e] == i_dec.bank
          && held_set_r[e] == i_dec.set && held_way_r[e] == i_dec.way) begin
        held_evicted = 1'b1;
      end
    end
    other_domain_line = i_mshr_view.line_hit && miss_r[i_mshr_view.line_entry]
                        && miss_domain_r[i_mshr_view.line_entry] != i_decide_op.req.domain;
  end

  always_comb begin
    tokens_left = 1'b0;
    occupied    = 1'b0;
    for (int d = 0; d < DOMAINS; d++) begin
      tokens_left = tokens_left || i_in_use[d] < i_quota[d];
      occupied    = occupied || i_occupancy[d] != '0;
    end
  end

  // accepted bursts per the interface table
  assign ar_burst_ok = (i_s_arburst == BURST_INCR && i_s_arlen == 8'd0 && i_s_arsize <= HALF_SIZE)
      || (i_s_arburst == BURST_INCR && i_s_arlen == 8'd1 && i_s_arsize == HALF_SIZE
          && !i_s_araddr[HALF_BIT])
      || (i_s_arburst == BURST_WRAP && i_s_arlen == 8'd1 && i_s_arsize == HALF_SIZE
          && i_s_araddr[HALF_BIT-1:0] == '0);
  assign aw_burst_ok = (i_s_awburst == BURST_INCR && i_s_awlen == 8'd0 && i_s_awsize <= HALF_SIZE)
      || (i_s_awburst == BURST_INCR && i_s_awlen == 8'd1 && i_s_awsize == HALF_SIZE
          && !i_s_awaddr[HALF_BIT])
      || (i_s_awburst == BURST_WRAP && i_s_awlen == 8'd1 && i_s_awsize == HALF_SIZE
          && i_s_awaddr[HALF_BIT-1:0] == '0);
  assign ar_domain_ok = 32'(i_s_aruser) < DOMAINS;
  assign aw_domain_ok = 32'(i_s_awuser) < DOMAINS;

  // refused register writes by offset
  assign apb_refused = i_apb_psel && i_apb_penable && i_apb_pwrite && i_apb_pslverr;
  assign apb_global = i_apb_paddr < DOMAIN_BASE;
  assign apb_domain_ok = 32'(i_apb_paddr - DOMAIN_BASE) < DOMAINS * DOMAIN_STRIDE;
  assign apb_offset = i_apb_paddr[4:0];

  // Entries that wait for their FILL and hold a writeback hazard. The state is read from the
  // entries, because the file exports only the request, which the hazard masks.
  for (genvar e = 0; e < MSHRS; e++) begin : g_fill_held
    assign fill_held[e] = u_mshr.g_entry[e].u_entry.state_r == u_mshr.g_entry[e].u_entry.ST_FILLQ
        && u_mshr.g_entry[e].u_entry.o_hazard;
  end

  // The arbiter leaves two slots after every reservation in flight, so a new op and a target
  // command that arrive together leave one. The last slot goes to a target command in the cycle
  // after the new op's issue, and that op is followed to its decision, which comes in issue order.
  assign last_slots = new_issue_r && i_mcmd_valid && !i_dq_issue && i_dq_free_nxt == '0
      && i_dq_head_merge;
  assign mark_decided = mark_r && i_decide_valid && mark_ahead_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      undecided_r  <= '0;
      new_grant_r  <= 1'b0;
      new_issue_r  <= 1'b0;
      new_ahead_r  <= '0;
      mark_r       <= 1'b0;
      mark_ahead_r <= '0;
    end else begin
      undecided_r <= undecided_r + FLIGHT_BITS'(i_dq_issue) - FLIGHT_BITS'(i_decide_valid);
      new_grant_r <= i_new_issue;
      new_issue_r <= i_dq_issue && new_grant_r;
      new_ahead_r <= undecided_r - FLIGHT_BITS'(i_decide_valid);
      if (mark_r) begin
        if (mark_decided) begin
          mark_r <= 1'b0;
        end else if (i_decide_valid) begin
          mark_ahead_r <= mark_ahead_r - 1'b1;
        end
      end else if (last_slots) begin
        mark_r       <= 1'b1;
        mark_ahead_r <= new_ahead_r - FLIGHT_BITS'(i_decide_valid);
      end
    end
  end

  // FILL retries by the op one ahead, and the entries whose FILL was retried
  assign decide_lookup_hit = i_decide_valid && i_decide_class.lookup_hit
      && (i_decide_op.op == OP_NEW || i_decide_op.op == OP_REPLAY);
  assign fill_retry = i_decide_valid && i_decide_op.op == OP_FILL
      && i_decide_pre.kind == DEC_FILL_RETRY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_read_hit_r  <= 1'b0;
      ahead_write_hit_r <= 1'b0;
      ahead_fill_r      <= 1'b0;
      ahead_walk_r      <= 1'b0;
      ahead_probe_hit_r <= 1'b0;
      retried_r         <= '0;
      retried_again_r   <= '0;
    end else begin
      ahead_read_hit_r <= decide_lookup_hit && !i_decide_op.req.is_write;
      ahead_write_hit_r <= decide_lookup_hit && i_decide_op.req.is_write;
      ahead_fill_r <= i_decide_valid && i_decide_op.op == OP_FILL && i_decide_pre.kind == DEC_FILL;
      ahead_walk_r <= i_decide_valid && i_decide_op.op == OP_WALK;
      ahead_probe_hit_r <= i_decide_valid && i_decide_op.op == OP_PROBE_OLD
          && i_decide_pre.kind == DEC_PROBE_HIT;

      if (i_dec.valid && i_dec.kind == DEC_FILL_RETRY) begin
        retried_r[i_dec.entry]       <= 1'b1;
        retried_again_r[i_dec.entry] <= retried_r[i_dec.entry];
      end
      if (i_dec.valid && (i_dec.kind == DEC_FILL || i_dec.kind == DEC_FILL_BYPASS)) begin
        retried_r[i_dec.entry]       <= 1'b0;
        retried_again_r[i_dec.entry] <= 1'b0;
      end
    end
  end

  // corner cases
  c_rekey_with_miss_in_flight :
  cover property (@(posedge i_clk) i_rst_n && i_rekey_start && reads_r != '0);
  c_read_of_line_in_writeback :
  cover property (@(posedge i_clk) i_rst_n && read_in_writeback);
  c_write_to_line_walk_evicts :
  cover property (@(posedge i_clk) i_rst_n && write_in_walk_writeback);
  c_two_domains_miss_same_line :
  cover property (@(posedge i_clk) i_rst_n && decide_request && other_domain_line
    && (dec_nxt.kind == DEC_MISS_MERGE || dec_nxt.kind == DEC_WAIT));
  c_reset_every_mshr_busy :
  cover property (@(posedge i_clk) reset_edge && i_mshr_free == '0);

  // design review cases
  c_dr1_op_after_fill_same_set :
  cover property (@(posedge i_clk) i_rst_n && i_dec.valid && fill_age_r <= AGE_BITS'(2)
    && i_dec.bank == fill_bank_r && i_dec.set == fill_set_r);
  c_dr2_op_behind_merged_write :
  cover property (@(posedge i_clk) i_rst_n && i_dec.valid && merge_age_r <= AGE_BITS'(4)
    && (i_dec.op == OP_NEW || i_dec.op == OP_REPLAY) && i_dec.req.line == merge_line_r);
  c_dr3_fill_held_for_writeback_response :
  cover property (@(posedge i_clk) i_rst_n && |fill_held);
  c_dr4_bucket_held_at_port :
  cover property (@(posedge i_clk) i_rst_n && ((i_s_arvalid && !i_ar_order_ok)
    || (i_s_awvalid && !i_aw_order_ok)));
  c_dr5_miss_behind_same_bucket :
  cover property (@(posedge i_clk) i_rst_n && decide_request && dec_nxt.kind == DEC_MISS_ALLOC
    && !i_mshr_view.due);
  c_dr6_held_hit :
  cover property (@(posedge i_clk) i_rst_n && i_dec.valid && i_dec.kind == DEC_HIT_HOLD);
  c_dr7_merge_into_probe :
  cover property (@(posedge i_clk) i_rst_n && i_dec.valid && i_dec.kind == DEC_MISS_MERGE
    && probe_r[i_dec.entry]);
  c_dr8_fill_after_epoch_flip :
  cover property (@(posedge i_clk) i_rst_n && i_dec.valid
    && (i_dec.kind == DEC_FILL || i_dec.kind == DEC_FILL_BYPASS) && miss_r[i_dec.entry]
    && miss_epoch_r[i_dec.entry] != i_epoch);
  c_dr9_entries_out_tokens_left :
  cover property (@(posedge i_clk) i_rst_n && i_mshr_free == '0 && tokens_left);
  c_dr10_hit_beside_other_miss :
  cover property (@(posedge i_clk) i_rst_n && i_dec.valid && i_dec.kind == DEC_HIT
    && !i_dec.req.is_write && other_domain_miss);
  c_dr11_new_waits_after_fill :
  cover property (@(posedge i_clk) i_rst_n && fill_issue_r && i_new_valid && !i_new_issue);
  c_dr12_reset_with_lines :
  cover property (@(posedge i_clk) reset_edge && occupied);
  c_sr1_held_hit_line_evicted :
  cover property (@(posedge i_clk) i_rst_n && i_dec.valid && held_evicted);
  c_sr2_fill_targets_above_space :
  cover property (@(posedge i_clk) i_rst_n && i_dec.valid && i_dec.kind == DEC_FILL
    && targets_r[i_dec.entry] >= 3'd2 && 32'(i_r_free) < 32'(targets_r[i_dec.entry]));
  c_sr3_dirty_old_line_bypass :
  cover property (@(posedge i_clk) i_rst_n && i_decide_valid && i_decide_op.op == OP_FILL
    && i_decide_op.fill_dirty && dec_nxt.kind == DEC_FILL_BYPASS);
  c_sr4_walk_pass_repeats :
  cover property (@(posedge i_clk) i_rst_n && dec_walk && !i_dec.walk_clean);
  c_sr5_walk_waits_writeback :
  cover property (@(posedge i_clk) i_rst_n && i_walk_valid && !i_walk_issue && i_wb_free == '0);
  c_pm1_miss_at_writeback_announce :
  cover property (@(posedge i_clk) i_rst_n && decide_request && dec_nxt.kind == DEC_MISS_ALLOC
    && i_wb_set_valid && i_wb_set_line == i_decide_op.req.line);
  c_pm2_fill_withheld_for_decide_op :
  cover property (@(posedge i_clk) i_rst_n && |(i_fill_request & i_fill_claim));
  c_tr1_new_hit_and_target_take_last_slots :
  cover property (@(posedge i_clk) i_rst_n && mark_decided && i_decide_op.op == OP_NEW
    && (dec_nxt.kind == DEC_HIT || dec_nxt.kind == DEC_HIT_HOLD));
  c_tr2_retry_behind_read_hit :
  cover property (@(posedge i_clk) i_rst_n && fill_retry && ahead_read_hit_r);
  c_tr2_retry_behind_write_hit :
  cover property (@(posedge i_clk) i_rst_n && fill_retry && ahead_write_hit_r);
  c_tr2_retry_behind_fill :
  cover property (@(posedge i_clk) i_rst_n && fill_retry && ahead_fill_r);
  c_tr2_retry_behind_walk :
  cover property (@(posedge i_clk) i_rst_n && fill_retry && ahead_walk_r);
  c_tr2_retry_behind_probe_hit :
  cover property (@(posedge i_clk) i_rst_n && fill_retry && ahead_probe_hit_r);
  c_tr2_retried_fill_allocates :
  cover property (@(posedge i_clk) i_rst_n && i_dec.valid && i_dec.kind == DEC_FILL
    && retried_r[i_dec.entry] && !retried_again_r[i_dec.entry]);

  // queues and buffers full
  c_full_read_ingress :
  cover property (@(posedge i_clk) i_rst_n && |i_rd_full[DOMAINS-1:0]);
  c_full_write_ingress :
  cover property (@(posedge i_clk) i_rst_n && |i_wr_full[DOMAINS-1:0]);
  c_full_read_error_queue :
  cover property (@(posedge i_clk) i_rst_n && i_rd_full[DOMAINS]);
  c_full_write_error_queue :
  cover property (@(posedge i_clk) i_rst_n && i_wr_full[DOMAINS]);
  c_full_write_data_buffer :
  cover property (@(posedge i_clk) i_rst_n && !i_wdb_slot_avail);
  c_full_write_order :
  cover property (@(posedge i_clk) i_rst_n && i_w_order_full);
  c_full_r_queue :
  cover property (@(posedge i_clk) i_rst_n && i_r_queue_full);
  c_full_b_queue :
  cover property (@(posedge i_clk) i_rst_n && i_b_queue_full);
  c_r_first_beat_ahead :
  cover property (@(posedge i_clk) i_rst_n && i_r_first_ahead);
  c_full_command_queue :
  cover property (@(posedge i_clk) i_rst_n && i_dq_free == '0);
  c_full_writeback_buffer :
  cover property (@(posedge i_clk) i_rst_n && i_wb_free == '0);
  c_full_fill_buffer :
  cover property (@(posedge i_clk) i_rst_n && &fill_line_r);
  c_full_mshr_file :
  cover property (@(posedge i_clk) i_rst_n && i_mshr_free == '0);

  // error responses
  c_error_read_burst :
  cover property (@(posedge i_clk) i_rst_n && ar_take && !ar_burst_ok && ar_domain_ok);
  c_error_write_burst :
  cover property (@(posedge i_clk) i_rst_n && aw_take && !aw_burst_ok && aw_domain_ok);
  c_error_read_domain :
  cover property (@(posedge i_clk) i_rst_n && ar_take && !ar_domain_ok);
  c_error_write_domain :
  cover property (@(posedge i_clk) i_rst_n && aw_take && !aw_domain_ok);
  c_error_fill_slverr :
  cover property (@(posedge i_clk) i_rst_n && i_m_rvalid && i_m_rready && i_m_rresp == RESP_SLVERR);
  c_error_fill_decerr :
  cover property (@(posedge i_clk) i_rst_n && i_m_rvalid && i_m_rready && i_m_rresp == RESP_DECERR);
  c_error_writeback :
  cover property (@(posedge i_clk) i_rst_n && i_m_bvalid && i_m_bready
    && (i_m_bresp == RESP_SLVERR || i_m_bresp == RESP_DECERR));
  c_apb_refused_unmapped :
  cover property (@(posedge i_clk) i_rst_n && apb_refused && (i_apb_paddr[1:0] != '0
    || (apb_global && i_apb_paddr > 12'h01C) || (!apb_global && !apb_domain_ok)));
  c_apb_refused_read_only :
  cover property (@(posedge i_clk) i_rst_n && apb_refused && i_apb_paddr[1:0] == '0
    && ((apb_global && (i_apb_paddr <= 12'h008 || i_apb_paddr == 12'h018
    || i_apb_paddr == 12'h01C)) || (!apb_global && apb_domain_ok && apb_offset >= 5'h10)));
  c_apb_refused_rekey :
  cover property (@(posedge i_clk) i_rst_n && apb_refused && i_apb_paddr == 12'h00C);
  c_apb_refused_quota :
  cover property (@(posedge i_clk) i_rst_n && apb_refused && !apb_global && apb_domain_ok
    && apb_offset == 5'h08);

endmodule
