module cht_tag_pipe
  import cht_pkg::*;
#(
    localparam int unsigned R_FREE_BITS  = $clog2(RQ_LINES + 1),
    localparam int unsigned B_FREE_BITS  = $clog2(BQ_DEPTH + 1),
    localparam int unsigned DQ_FREE_BITS = $clog2(DQ_DEPTH + 1)
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    output logic                                        o_sweep_done,
    input  salt_t      [             1:0][       R-1:0] i_salt,
    input  logic                                        i_salts_valid,
    input  logic                                        i_epoch,
    input  logic                                        i_hold,
    output logic                                        o_idle,
    input  logic       [            31:0]               i_lfsr_seed,
    input  logic                                        i_lfsr_load,
    input  logic                                        i_new_valid,
    input  req_t                                        i_new_req,
    output logic                                        o_new_issue,
    input  logic                                        i_fill_valid,
    input  mshr_op_t                                    i_fill_op,
    output logic                                        o_fill_issue,
    input  logic                                        i_replay_valid,
    input  mshr_op_t                                    i_replay_op,
    input  logic                                        i_replay_is_probe,
    output logic                                        o_replay_issue,
    input  logic                                        i_walk_valid,
    input  bank_t                                       i_walk_bank,
    input  index_t                                      i_walk_set,
    output logic                                        o_walk_issue,
    input  logic       [ R_FREE_BITS-1:0]               i_r_free,
    input  logic       [ B_FREE_BITS-1:0]               i_b_free,
    output logic                                        o_rsv_r,
    output logic                                        o_rsv_b,
    input  logic       [DQ_FREE_BITS-1:0]               i_dq_free,
    input  logic       [             1:0]               i_mshr_dq_rsv,
    input  logic                                        i_mshr_r_booked,
    input  logic                                        i_mshr_b_booked,
    input  logic                                        i_mshr_r_call,
    input  logic                                        i_mshr_b_call,
    output logic                                        o_issue,
    input  logic       [       WB_BITS:0]               i_wb_free,
    output logic                                        o_rsv_wb,
    output logic                                        o_compare_valid,
    output op_t                                         o_compare_op,
    output logic                                        o_decide_valid,
    output op_t                                         o_decide_op,
    input  mshr_view_t                                  i_mshr_view,
    output dec_t                                        o_decide_pre,
    output dec_class_t                                  o_decide_class,
    output dec_t                                        o_dec,
    input  way_mask_t  [     DOMAINS-1:0]               i_way_mask,
    input  logic       [     DOMAINS-1:0][OCC_BITS-1:0] i_occ_cap,
    output logic       [     DOMAINS-1:0][OCC_BITS-1:0] o_occupancy
);

  // issue
  logic                                         arb_enable;
  logic                                         fill_bubble;
  logic                                         grant;
  logic                                         new_grant_r;
  logic                                         fill_grant_r;
  logic                                         replay_grant_r;
  logic                                         walk_grant_r;
  req_t                                         new_req_r;
  /* verilator lint_off UNUSEDSIGNAL */
  // the retry flag steers only the arbiter
  mshr_op_t                                     fill_op_r;
  // fill_dirty is carried by fill ops only
  mshr_op_t                                     replay_op_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         replay_is_probe_r;
  bank_t                                        walk_bank_r;
  index_t                                       walk_set_r;
  op_t                                          hash_op;

  // pipeline registers, named for the stage they feed
  logic                                         hash_valid_r;
  logic                                         read_valid_r;
  op_t                                          read_op_r;
  index_t     [      R-1:0]                     read_set_r;
  logic                                         compare_valid_r;
  op_t                                          compare_op_r;
  index_t     [      R-1:0]                     compare_set_r;
  logic                                         decide_valid_r;
  op_t                                          decide_op_r;
  index_t     [      R-1:0]                     decide_set_r;
  state_row_t [      R-1:0]                     decide_states_r;
  dec_t                                         decide_pre_r;
  logic                                         decide_new_r;
  logic                                         decide_new_error_r;
  logic                                         decide_new_fresh_r;
  logic                                         decide_lookup_hit_r;
  logic                                         decide_lookup_miss_r;
  tag_entry_t [   WAYS-1:0]                     decide_row_r;
  way_mask_t                                    decide_inval_r;
  logic                                         decide_inc_valid_r;
  owner_t                                       decide_inc_owner_r;
  logic       [DOMAINS-1:0][        WAY_BITS:0] decide_dec_count_r;

  // hash stage
  logic                                         epoch_r;
  logic                                         hash_epoch;
  tag_t                                         hash_tag;
  index_t                                       hash_index;
  index_t     [      R-1:0]                     hash_value;
  index_t     [      R-1:0]                     hash_set;

  // banks
  logic       [      R-1:0]                     tag_rd_en;
  logic       [      R-1:0]                     tag_wr_en;
  logic       [      R-1:0][  TAG_ROW_BITS-1:0] tag_rdata;
  logic       [      R-1:0][STATE_ROW_BITS-1:0] state_rdata;
  logic       [      R-1:0]                     state_wr_en;

  // compare stage rows after bypass
  tag_entry_t [      R-1:0][          WAYS-1:0] compare_tags;
  tag_meta_t  [      R-1:0][          WAYS-1:0] compare_meta;
  logic       [      R-1:0][          WAYS-1:0] compare_patch;
  state_row_t [      R-1:0]                     compare_states;
  logic       [      R-1:0]                     write_match;
  logic       [      R-1:0]                     late_match;
  logic       [      R-1:0][          WAYS-1:0] compare_hit;
  logic                                         compare_same_line;

  // early decision of the compare stage
  logic                                         fill_compare;
  logic                                         fill_retry;
  logic                                         ahead_writes;
  bank_t                                        bank_draw;
  dec_t                                         pre;
  logic                                         pre_new;
  logic                                         pre_new_error;
  logic                                         pre_new_fresh;
  logic                                         pre_lookup_hit;
  logic                                         pre_lookup_miss;
  tag_entry_t [   WAYS-1:0]                     pre_row;
  way_mask_t                                    pre_inval;
  logic                                         pre_inc_valid;
  owner_t                                       pre_inc_owner;
  logic       [DOMAINS-1:0][        WAY_BITS:0] pre_dec_count;
  logic                                         ahead_inc_valid;
  logic       [DOMAINS-1:0][        WAY_BITS:0] ahead_dec_count;
  way_mask_t  [DOMAINS-1:0]                     way_mask_r;
  logic       [DOMAINS-1:0][      OCC_BITS-1:0] occ_cap_r;

  // decide stage rows with the write of the op one ahead
  state_row_t [      R-1:0]                     decide_states;
  logic       [      R-1:0]                     ahead_state_r;

  // decision
  dec_t                                         decision_nxt;
  logic                                         dec_tag_we;
  tag_entry_t [   WAYS-1:0]                     dec_tag_row;
  tag_entry_t                                   dec_tag_entry;
  logic                                         dec_state_we;
  logic                                         dec_state_we_early;
  state_row_t                                   dec_state_row;

  // decision register, also the data command fan-out register, and the array writes
  dec_t                                         decision_r;
  logic                                         tag_we_r;
  tag_entry_t [   WAYS-1:0]                     tag_row_r;
  tag_entry_t                                   tag_entry_r;
  logic                                         state_we_r;
  state_row_t                                   state_row_r;
  logic                                         late_state_we_r;
  bank_t                                        late_bank_r;
  index_t                                       late_set_r;
  state_row_t                                   late_state_row_r;

  // init sweep
  logic                                         sweep_done_r;
  index_t                                       sweep_set_r;

  // arbiter
  assign arb_enable  = sweep_done_r && i_salts_valid && !i_hold;

  // the fill in the compare stage writes its tag row when an op issued now would read
  assign fill_bubble = compare_valid_r && (compare_op_r.op == OP_FILL);

  cht_tag_arb u_arb (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (arb_enable),
      .i_bubble         (fill_bubble),
      .i_new_valid      (i_new_valid),
      .i_new_req        (i_new_req),
      .o_new_issue      (o_new_issue),
      .i_fill_valid     (i_fill_valid),
      .i_fill_retried   (i_fill_op.retried),
      .o_fill_issue     (o_fill_issue),
      .i_replay_valid   (i_replay_valid),
      .i_replay_op      (i_replay_op),
      .i_replay_is_probe(i_replay_is_probe),
      .o_replay_issue   (o_replay_issue),
      .i_walk_valid     (i_walk_valid),
      .o_walk_issue     (o_walk_issue),
      .i_r_free         (i_r_free),
      .i_b_free         (i_b_free),
      .i_dq_free        (i_dq_free),
      .i_mshr_dq_rsv    (i_mshr_dq_rsv),
      .i_mshr_r_booked  (i_mshr_r_booked),
      .i_mshr_b_booked  (i_mshr_b_booked),
      .i_mshr_r_call    (i_mshr_r_call),
      .i_mshr_b_call    (i_mshr_b_call),
      .i_wb_free        (i_wb_free),
      .o_grant          (grant),
      .o_issue          (o_issue),
      .o_rsv_r          (o_rsv_r),
      .o_rsv_b          (o_rsv_b),
      .o_rsv_wb         (o_rsv_wb)
  );

  // The requests are registered as offered and the op is formed behind the grant registers, so a
  // grant drives its port and a few registers only, not the payload mux.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      new_grant_r    <= 1'b0;
      fill_grant_r   <= 1'b0;
      replay_grant_r <= 1'b0;
      walk_grant_r   <= 1'b0;
    end else begin
      new_grant_r    <= o_new_issue;
      fill_grant_r   <= o_fill_issue;
      replay_grant_r <= o_replay_issue;
      walk_grant_r   <= o_walk_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    new_req_r         <= i_new_req;
    fill_op_r         <= i_fill_op;
    replay_op_r       <= i_replay_op;
    replay_is_probe_r <= i_replay_is_probe;
    walk_bank_r       <= i_walk_bank;
    walk_set_r        <= i_walk_set;
  end

  always_comb begin
    hash_op = '0;
    if (fill_grant_r) begin
      hash_op.op         = OP_FILL;
      hash_op.req        = fill_op_r.req;
      hash_op.entry      = fill_op_r.entry;
      hash_op.ticket     = fill_op_r.ticket;
      hash_op.fill_dirty = fill_op_r.fill_dirty;
    end else if (replay_grant_r) begin
      hash_op.op     = replay_is_probe_r ? OP_PROBE_OLD : OP_REPLAY;
      hash_op.req    = replay_op_r.req;
      hash_op.entry  = replay_op_r.entry;
      hash_op.ticket = replay_op_r.ticket;
    end else if (new_grant_r) begin
      hash_op.op  = OP_NEW;
      hash_op.req = new_req_r;
    end else if (walk_grant_r) begin
      hash_op.op        = OP_WALK;
      hash_op.walk_bank = walk_bank_r;
      hash_op.walk_set  = walk_set_r;
    end
  end

  // valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hash_valid_r    <= 1'b0;
      read_valid_r    <= 1'b0;
      compare_valid_r <= 1'b0;
      decide_valid_r  <= 1'b0;
    end else begin
      hash_valid_r    <= grant;
      read_valid_r    <= hash_valid_r;
      compare_valid_r <= read_valid_r;
      decide_valid_r  <= compare_valid_r;
    end
  end

  // payloads
  always_ff @(posedge i_clk) begin
    read_op_r       <= hash_op;
    read_set_r      <= hash_set;
    compare_op_r    <= read_op_r;
    compare_set_r   <= read_set_r;
    decide_op_r     <= compare_op_r;
    decide_set_r    <= compare_set_r;
    decide_states_r <= compare_states;
  end

  // hash stage
  // The epoch is taken a cycle late to keep the salt manager's register off the decision path.
  // It flips only while the pipeline is empty, and an op granted in that cycle hashes a cycle
  // later, so every op sees the new value.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r <= 1'b0;
    end else begin
      epoch_r <= i_epoch;
    end
  end

  assign hash_tag   = hash_op.req.line[LINE_ADDR_BITS-1:INDEX_BITS];
  assign hash_index = hash_op.req.line[INDEX_BITS-1:0];
  assign hash_epoch = (hash_op.op == OP_PROBE_OLD) ? ~epoch_r : epoch_r;

  for (genvar i = 0; i < R; i++) begin : g_cand
    cht_hash u_hash (
        .i_tag (hash_tag),
        .i_ks  (i_salt[hash_epoch][i].ks),
        .o_hash(hash_value[i])
    );

    assign hash_set[i] = (hash_op.op == OP_WALK) ? hash_op.walk_set :
        (hash_value[i] ^ i_salt[hash_epoch][i].salt_right ^ hash_index);
  end

  // banks, read in the read stage and written from the decision register
  for (genvar i = 0; i < R; i++) begin : g_bank
    assign tag_rd_en[i]   = read_valid_r;
    assign tag_wr_en[i]   = tag_we_r && (decision_r.bank == bank_t'(i));
    assign state_wr_en[i] = !sweep_done_r || (state_we_r && (decision_r.bank == bank_t'(i)));

    cht_ram_1rw #(
        .DEPTH(SETS),
        .WIDTH(TAG_ROW_BITS)
    ) u_tag_ram (
        .i_clk  (i_clk),
        .i_en   (tag_rd_en[i] || tag_wr_en[i]),
        .i_we   (tag_wr_en[i]),
        .i_addr (tag_wr_en[i] ? decision_r.set : read_set_r[i]),
        .i_wdata(tag_row_r),
        .o_rdata(tag_rdata[i])
    );

    cht_ram_1r1w #(
        .DEPTH(SETS),
        .WIDTH(STATE_ROW_BITS)
    ) u_state_ram (
        .i_clk  (i_clk),
        .i_re   (read_valid_r),
        .i_raddr(read_set_r[i]),
        .o_rdata(state_rdata[i]),
        .i_we   (state_wr_en[i]),
        .i_waddr(sweep_done_r ? decision_r.set : sweep_set_r),
        .i_wdata(sweep_done_r ? state_row_r : state_row_t'('0))
    );

    // compare stage bypass, the younger write first
    // The write of the decision register lands now, after this op read the banks, and the
    // state write of the cycle before landed in the read cycle itself, which a 1R1W bank
    // does not return.
    assign write_match[i] = decision_r.valid && (decision_r.bank == bank_t'(i)) &&
        (decision_r.set == compare_set_r[i]);
    assign late_match[i] = late_state_we_r && (late_bank_r == bank_t'(i)) &&
        (late_set_r == compare_set_r[i]);
    assign compare_tags[i] = tag_rdata[i];
    always_comb begin
      if (state_we_r && write_match[i]) begin
        compare_states[i] = state_row_r;
      end else if (late_match[i]) begin
        compare_states[i] = late_state_row_r;
      end else begin
        compare_states[i] = state_rdata[i];
      end
    end

    // A tag write changes one way of the row this op read, so only that way is patched. The
    // tags stay as read and the patch is applied in the early decision.
    for (genvar w = 0; w < WAYS; w++) begin : g_compare_way
      assign compare_patch[i][w] = tag_we_r && write_match[i] && (decision_r.way == way_t'(w));
      assign compare_meta[i][w] = compare_patch[i][w] ?
          '{epoch: tag_entry_r.epoch, owner: tag_entry_r.owner} :
          '{epoch: compare_tags[i][w].epoch, owner: compare_tags[i][w].owner};
    end

    // decide stage bypass of the op one ahead, whose decision was made as this op compared
    assign decide_states[i] = ahead_state_r[i] ? state_row_r : decide_states_r[i];
  end

  // The match with the op one ahead is taken from its decision as this op compares, so the
  // decide stage starts from registers.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_state_r <= '0;
    end else begin
      for (int i = 0; i < R; i++) begin
        ahead_state_r[i] <= dec_state_we && decision_nxt.valid &&
            (decision_nxt.bank == bank_t'(i)) && (decision_nxt.set == compare_set_r[i]);
      end
    end
  end

  // compare
  cht_tag_compare u_compare (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (compare_valid_r),
      .i_op         (compare_op_r),
      .i_epoch      (epoch_r),
      .i_tags       (compare_tags),
      .i_patch      (compare_patch),
      .i_patch_tag  (tag_entry_r.tag),
      .i_patch_epoch(tag_entry_r.epoch),
      .i_states     (compare_states),
      .o_hit        (compare_hit)
  );

  // a fill one ahead of this op installs its line between the compare and the decision
  assign compare_same_line = decide_valid_r && (decide_op_r.op == OP_FILL) &&
      (compare_op_r.op != OP_PROBE_OLD) && (compare_op_r.req.line == decide_op_r.req.line);

  assign o_compare_valid = compare_valid_r;
  assign o_compare_op = compare_op_r;
  assign o_decide_valid = decide_valid_r;
  assign o_decide_op = decide_op_r;

  // early decision
  // A new hit counts as a write of its row even when the MSHR view makes it wait, because the
  // view arrives too late for the retry check.
  assign fill_compare = compare_valid_r && (compare_op_r.op == OP_FILL);
  assign ahead_writes = decide_valid_r && (dec_state_we_early || decide_lookup_hit_r);

  cht_tag_lfsr u_lfsr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_load   (i_lfsr_load),
      .i_seed   (i_lfsr_seed),
      .i_advance(fill_compare && !fill_retry),
      .o_draw   (bank_draw)
  );

  // The masks and caps are taken a cycle after the register file to keep its outputs off the
  // allocation path, so a new value applies from the second cycle after the APB write.
  always_ff @(posedge i_clk) begin
    way_mask_r <= i_way_mask;
    occ_cap_r  <= i_occ_cap;
  end

  assign ahead_inc_valid = decide_valid_r && decide_inc_valid_r;
  assign ahead_dec_count = decide_valid_r ? decide_dec_count_r : '0;

  cht_tag_prep u_prep (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          (compare_valid_r),
      .i_op             (compare_op_r),
      .i_epoch          (epoch_r),
      .i_set            (compare_set_r),
      .i_tags           (compare_tags),
      .i_meta           (compare_meta),
      .i_patch          (compare_patch),
      .i_patch_entry    (tag_entry_r),
      .i_states         (compare_states),
      .i_hit            (compare_hit),
      .i_same_line      (compare_same_line),
      .i_ahead_valid    (decide_valid_r),
      .i_ahead_writes   (ahead_writes),
      .i_ahead_state_we (dec_state_we_early),
      .i_ahead_tag_we   (dec_tag_we),
      .i_ahead_bank     (decide_pre_r.bank),
      .i_ahead_set      (decide_pre_r.set),
      .i_ahead_way      (decide_pre_r.way),
      .i_ahead_state_row(dec_state_row),
      .i_ahead_entry    (dec_tag_entry),
      .i_ahead_inc_valid(ahead_inc_valid),
      .i_ahead_inc_owner(decide_inc_owner_r),
      .i_ahead_dec_count(ahead_dec_count),
      .i_bank_draw      (bank_draw),
      .i_way_mask       (way_mask_r),
      .i_occ_cap        (occ_cap_r),
      .o_occupancy      (o_occupancy),
      .o_pre            (pre),
      .o_retry          (fill_retry),
      .o_new            (pre_new),
      .o_new_error      (pre_new_error),
      .o_new_fresh      (pre_new_fresh),
      .o_lookup_hit     (pre_lookup_hit),
      .o_lookup_miss    (pre_lookup_miss),
      .o_row            (pre_row),
      .o_inval          (pre_inval),
      .o_inc_valid      (pre_inc_valid),
      .o_inc_owner      (pre_inc_owner),
      .o_dec_count      (pre_dec_count)
  );

  always_ff @(posedge i_clk) begin
    decide_pre_r         <= pre;
    decide_new_r         <= pre_new;
    decide_new_error_r   <= pre_new_error;
    decide_new_fresh_r   <= pre_new_fresh;
    decide_lookup_hit_r  <= pre_lookup_hit;
    decide_lookup_miss_r <= pre_lookup_miss;
    decide_row_r         <= pre_row;
    decide_inval_r       <= pre_inval;
    decide_inc_valid_r   <= pre_inc_valid;
    decide_inc_owner_r   <= pre_inc_owner;
    decide_dec_count_r   <= pre_dec_count;
  end

  // decision
  cht_tag_decide u_decide (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (decide_valid_r),
      .i_epoch         (epoch_r),
      .i_pre           (decide_pre_r),
      .i_new           (decide_new_r),
      .i_new_error     (decide_new_error_r),
      .i_new_fresh     (decide_new_fresh_r),
      .i_lookup_hit    (decide_lookup_hit_r),
      .i_lookup_miss   (decide_lookup_miss_r),
      .i_row           (decide_row_r),
      .i_state_row     (decide_states[decide_pre_r.bank]),
      .i_inval         (decide_inval_r),
      .i_view          (i_mshr_view),
      .o_dec           (decision_nxt),
      .o_tag_we        (dec_tag_we),
      .o_tag_row       (dec_tag_row),
      .o_tag_entry     (dec_tag_entry),
      .o_state_we      (dec_state_we),
      .o_state_we_early(dec_state_we_early),
      .o_state_row     (dec_state_row)
  );

  // early decision and outcome class, from which the MSHR file and the data path form the decision
  assign o_decide_pre = decide_pre_r;
  assign o_decide_class = '{
          is_new: decide_new_r,
          new_error: decide_new_error_r,
          new_fresh: decide_new_fresh_r,
          lookup_hit: decide_lookup_hit_r,
          lookup_miss: decide_lookup_miss_r
      };

  // decision register and array writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decision_r      <= '0;
      tag_we_r        <= 1'b0;
      state_we_r      <= 1'b0;
      late_state_we_r <= 1'b0;
    end else begin
      decision_r      <= decision_nxt;
      tag_we_r        <= dec_tag_we;
      state_we_r      <= dec_state_we;
      late_state_we_r <= state_we_r;
    end
  end

  always_ff @(posedge i_clk) begin
    tag_row_r        <= dec_tag_row;
    tag_entry_r      <= dec_tag_entry;
    state_row_r      <= dec_state_row;
    late_bank_r      <= decision_r.bank;
    late_set_r       <= decision_r.set;
    late_state_row_r <= state_row_r;
  end

  assign o_dec = decision_r;
  assign o_idle = !(hash_valid_r || read_valid_r || compare_valid_r || decide_valid_r ||
                    decision_r.valid);

  // init sweep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_done_r <= 1'b0;
      sweep_set_r  <= '0;
    end else if (!sweep_done_r) begin
      sweep_set_r <= sweep_set_r + 1'b1;
      if (sweep_set_r == index_t'(SETS - 1)) begin
        sweep_done_r <= 1'b1;
      end
    end
  end

  assign o_sweep_done = sweep_done_r;

`ifndef SYNTHESIS
  a_no_issue_in_bubble :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fill_issue |-> ##3 !grant);
  a_no_issue_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grant |-> (sweep_done_r && i_salts_valid && !i_hold));
  a_decision_follows_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decision_nxt.valid == decide_valid_r);
  a_decision_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 o_dec == $past(decision_nxt));
  a_sweep_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !sweep_done_r |-> !(hash_valid_r || read_valid_r || compare_valid_r || decide_valid_r ||
                        decision_r.valid));
  a_epoch_flip_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_epoch != epoch_r) |-> o_idle);

  // retried fills, followed down the pipeline from the grant
  logic  read_retried_r;
  logic  compare_retried_r;
  logic  decide_retried_r;
  logic  keep_draw_r;
  bank_t draw_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_retried_r    <= 1'b0;
      compare_retried_r <= 1'b0;
      decide_retried_r  <= 1'b0;
      keep_draw_r       <= 1'b0;
    end else begin
      read_retried_r    <= fill_grant_r && fill_op_r.retried;
      compare_retried_r <= read_retried_r;
      decide_retried_r  <= compare_retried_r;
      keep_draw_r       <= fill_retry && !i_lfsr_load;
    end
    draw_r <= bank_draw;
  end

  a_retried_fill_allocates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (decide_valid_r && decide_retried_r) |->
      ((decide_op_r.op == OP_FILL) && (decide_pre_r.kind != DEC_FILL_RETRY)));
  a_retry_only_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (decide_valid_r && (decide_pre_r.kind == DEC_FILL_RETRY)) |->
      ((decide_op_r.op == OP_FILL) && (decide_pre_r.src_entry == decide_op_r.entry) &&
       !decide_pre_r.victim_valid && !decide_inc_valid_r));
  a_retry_keeps_draw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keep_draw_r |-> (bank_draw == draw_r));
  a_pre_follows_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide_valid_r |-> (decide_pre_r.valid && (decide_pre_r.op == decide_op_r.op)));

  for (genvar i = 0; i < R; i++) begin : g_check
    logic ahead_match;

    assign ahead_match = decision_r.valid && (decision_r.bank == bank_t'(i)) &&
        (decision_r.set == decide_set_r[i]);

    a_tag_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tag_rd_en[i] && tag_wr_en[i]));
    a_ahead_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ahead_state_r[i] == (state_we_r && ahead_match));
    // no fill allocates while the op one ahead writes one of its candidate rows
    a_fill_alone_in_rows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (decide_valid_r && (decide_pre_r.kind inside {DEC_FILL, DEC_FILL_BYPASS})) |->
        !((state_we_r || tag_we_r) && ahead_match));

`ifndef CHT_ASAP7_MACROS
    // the rows seen at the decision equal the arrays with every older write applied
    a_bypass_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide_valid_r |-> (decide_states[i] == ((state_we_r && ahead_match) ? state_row_r :
        state_row_t'(g_bank[i].u_state_ram.mem[decide_set_r[i]]))));
    tag_entry_t [WAYS-1:0] array_row;

    assign array_row = (tag_we_r && ahead_match) ? tag_row_r :
        g_bank[i].u_tag_ram.mem[decide_set_r[i]];

    a_bypass_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (decide_valid_r && (decide_op_r.op inside {OP_FILL, OP_WALK}) &&
       (decide_pre_r.bank == bank_t'(i))) |-> (decide_row_r == array_row));
`endif
  end
`endif

endmodule
