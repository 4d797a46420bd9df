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
    output logic                                        o_issue,
    input  logic       [       WB_BITS:0]               i_wb_free,
    output logic                                        o_rsv_wb,
    output logic                                        o_compare_valid,
    output op_t                                         o_compare_op,
    output logic                                        o_decide_valid,
    output op_t                                         o_decide_op,
    input  mshr_view_t                                  i_mshr_view,
    output dec_t                                        o_dec_nxt,
    output dec_t                                        o_dec,
    input  way_mask_t  [     DOMAINS-1:0]               i_way_mask,
    input  logic       [     DOMAINS-1:0][OCC_BITS-1:0] i_occ_cap,
    output logic       [     DOMAINS-1:0][OCC_BITS-1:0] o_occupancy
);

  // issue
  logic                                         arb_enable;
  logic                                         fill_bubble;
  logic                                         grant;
  op_t                                          issue_op;

  // pipeline registers, named for the stage they feed
  logic                                         hash_valid_r;
  op_t                                          hash_op_r;
  logic                                         read_valid_r;
  op_t                                          read_op_r;
  index_t     [      R-1:0]                     read_set_r;
  logic                                         compare_valid_r;
  op_t                                          compare_op_r;
  index_t     [      R-1:0]                     compare_set_r;
  logic                                         decide_valid_r;
  op_t                                          decide_op_r;
  index_t     [      R-1:0]                     decide_set_r;
  tag_t       [      R-1:0][          WAYS-1:0] decide_tags_r;
  tag_meta_t  [      R-1:0][          WAYS-1:0] decide_meta_r;
  logic       [      R-1:0]                     decide_patch_r;
  way_t                                         decide_patch_way_r;
  tag_t                                         decide_patch_tag_r;
  state_row_t [      R-1:0]                     decide_states_r;
  logic       [      R-1:0][          WAYS-1:0] decide_hit_r;
  logic                                         decide_same_line_r;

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

  // decide stage rows with the write of the op one ahead
  tag_meta_t  [      R-1:0][          WAYS-1:0] decide_meta;
  state_row_t [      R-1:0]                     decide_states;
  logic       [      R-1:0][          WAYS-1:0] decide_hit;
  logic       [      R-1:0]                     ahead_state_r;
  logic       [      R-1:0][          WAYS-1:0] ahead_patch_r;
  logic                                         decide_epoch;
  bank_t                                        row_bank;
  tag_entry_t [   WAYS-1:0]                     row_view;
  tag_entry_t [      R-1:0][          WAYS-1:0] alloc_tags;
  way_mask_t  [DOMAINS-1:0]                     way_mask_r;
  logic       [DOMAINS-1:0][      OCC_BITS-1:0] occ_cap_r;

  // decision and allocation
  dec_t                                         decision_nxt;
  logic                                         dec_tag_we;
  tag_entry_t [   WAYS-1:0]                     dec_tag_row;
  tag_entry_t                                   dec_tag_entry;
  logic                                         dec_state_we;
  state_row_t                                   dec_state_row;
  logic                                         inc_valid;
  owner_t                                       inc_owner;
  logic       [DOMAINS-1:0][        WAY_BITS:0] dec_count;
  logic                                         fill_decide;
  bank_t                                        bank_draw;
  logic                                         alloc;
  bank_t                                        alloc_bank;
  way_t                                         alloc_way;
  logic                                         victim_valid;
  logic                                         victim_dirty;
  /* verilator lint_off UNUSEDSIGNAL */
  tag_entry_t                                   alloc_victim;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .i_fill_op        (i_fill_op),
      .o_fill_issue     (o_fill_issue),
      .i_replay_valid   (i_replay_valid),
      .i_replay_op      (i_replay_op),
      .i_replay_is_probe(i_replay_is_probe),
      .o_replay_issue   (o_replay_issue),
      .i_walk_valid     (i_walk_valid),
      .i_walk_bank      (i_walk_bank),
      .i_walk_set       (i_walk_set),
      .o_walk_issue     (o_walk_issue),
      .i_r_free         (i_r_free),
      .i_b_free         (i_b_free),
      .i_dq_free        (i_dq_free),
      .i_wb_free        (i_wb_free),
      .o_grant          (grant),
      .o_op             (issue_op),
      .o_issue          (o_issue),
      .o_rsv_r          (o_rsv_r),
      .o_rsv_b          (o_rsv_b),
      .o_rsv_wb         (o_rsv_wb)
  );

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
    hash_op_r          <= issue_op;
    read_op_r          <= hash_op_r;
    read_set_r         <= hash_set;
    compare_op_r       <= read_op_r;
    compare_set_r      <= read_set_r;
    decide_op_r        <= compare_op_r;
    decide_set_r       <= compare_set_r;
    decide_states_r    <= compare_states;
    decide_hit_r       <= compare_hit;
    decide_same_line_r <= compare_same_line;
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

  assign hash_tag   = hash_op_r.req.line[LINE_ADDR_BITS-1:INDEX_BITS];
  assign hash_index = hash_op_r.req.line[INDEX_BITS-1:0];
  assign hash_epoch = (hash_op_r.op == OP_PROBE_OLD) ? ~epoch_r : epoch_r;

  for (genvar i = 0; i < R; i++) begin : g_cand
    cht_hash u_hash (
        .i_tag (hash_tag),
        .i_ks  (i_salt[hash_epoch][i].ks),
        .o_hash(hash_value[i])
    );

    assign hash_set[i] = (hash_op_r.op == OP_WALK) ? hash_op_r.walk_set :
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
    // tags stay as read and the patch travels with them to the decide stage.
    for (genvar w = 0; w < WAYS; w++) begin : g_compare_way
      assign compare_patch[i][w] = tag_we_r && write_match[i] && (decision_r.way == way_t'(w));
      assign compare_meta[i][w] = compare_patch[i][w] ?
          '{epoch: tag_entry_r.epoch, owner: tag_entry_r.owner} :
          '{epoch: compare_tags[i][w].epoch, owner: compare_tags[i][w].owner};
    end

    // decide stage bypass of the op one ahead, whose decision was made as this op compared
    assign decide_states[i] = ahead_state_r[i] ? state_row_r : decide_states_r[i];

    // a fill ahead replaces one way, any write ahead can only clear valid bits
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      assign decide_meta[i][w] = ahead_patch_r[i][w] ?
          '{epoch: tag_entry_r.epoch, owner: tag_entry_r.owner}
          : decide_meta_r[i][w];

      always_comb begin
        if (ahead_patch_r[i][w]) begin
          decide_hit[i][w] = decide_same_line_r && (decide_epoch == epoch_r);
        end else begin
          decide_hit[i][w] = decide_hit_r[i][w] && decide_states[i].valid[w];
        end
      end
    end
  end

  // The match with the op one ahead is taken from its decision as this op compares, so the
  // decide stage starts from registers.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_state_r <= '0;
      ahead_patch_r <= '0;
    end else begin
      for (int i = 0; i < R; i++) begin
        ahead_state_r[i] <= dec_state_we && decision_nxt.valid &&
            (decision_nxt.bank == bank_t'(i)) && (decision_nxt.set == compare_set_r[i]);
        for (int w = 0; w < WAYS; w++) begin
          ahead_patch_r[i][w] <= dec_tag_we && decision_nxt.valid &&
              (decision_nxt.bank == bank_t'(i)) && (decision_nxt.set == compare_set_r[i]) &&
              (decision_nxt.way == way_t'(w));
        end
      end
    end
  end

  // tags and patch into the decide stage
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < R; i++) begin
      for (int w = 0; w < WAYS; w++) begin
        decide_tags_r[i][w] <= compare_tags[i][w].tag;
      end
      decide_patch_r[i] <= tag_we_r && write_match[i];
    end
    decide_meta_r      <= compare_meta;
    decide_patch_way_r <= decision_r.way;
    decide_patch_tag_r <= tag_entry_r.tag;
  end

  // The full tags are needed for one row only, that of the fill's bank or the walk's bank. It is
  // chosen after the allocation and then patched with the writes of the two ops ahead.
  assign row_bank = (decide_op_r.op == OP_WALK) ? decide_op_r.walk_bank : alloc_bank;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      row_view[w].tag = decide_tags_r[row_bank][w];
      if (decide_patch_r[row_bank] && (decide_patch_way_r == way_t'(w))) begin
        row_view[w].tag = decide_patch_tag_r;
      end
      if (ahead_patch_r[row_bank][w]) begin
        row_view[w].tag = tag_entry_r.tag;
      end
      row_view[w].epoch = decide_meta[row_bank][w].epoch;
      row_view[w].owner = decide_meta[row_bank][w].owner;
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

  // decision
  assign decide_epoch = (decide_op_r.op == OP_PROBE_OLD) ? ~epoch_r : epoch_r;
  assign fill_decide = decide_valid_r && (decide_op_r.op == OP_FILL);

  cht_tag_lfsr u_lfsr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_load   (i_lfsr_load),
      .i_seed   (i_lfsr_seed),
      .i_advance(fill_decide),
      .o_draw   (bank_draw)
  );

  // The allocator reads only owners and valid bits. It gets the tags as read, so its victim is
  // not used and the victim is taken from the patched row instead.
  always_comb begin
    for (int i = 0; i < R; i++) begin
      for (int w = 0; w < WAYS; w++) begin
        alloc_tags[i][w] = '{
            tag: decide_tags_r[i][w],
            epoch: decide_meta[i][w].epoch,
            owner: decide_meta[i][w].owner
        };
      end
    end
  end

  // The masks and caps are taken a cycle after the register file to keep its outputs off the
  // decision path, so a new value applies from the second cycle after the APB write.
  always_ff @(posedge i_clk) begin
    way_mask_r <= i_way_mask;
    occ_cap_r  <= i_occ_cap;
  end

  cht_dom_alloc u_alloc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_fill_valid  (fill_decide),
      .i_domain      (decide_op_r.req.domain),
      .i_bank_draw   (bank_draw),
      .i_tags        (alloc_tags),
      .i_states      (decide_states),
      .i_way_mask    (way_mask_r),
      .i_occ_cap     (occ_cap_r),
      .o_alloc       (alloc),
      .o_bank        (alloc_bank),
      .o_way         (alloc_way),
      .o_victim_valid(victim_valid),
      .o_victim_dirty(victim_dirty),
      .o_victim      (alloc_victim),
      .i_inc_valid   (inc_valid),
      .i_inc_owner   (inc_owner),
      .i_dec_count   (dec_count),
      .o_occupancy   (o_occupancy)
  );

  cht_tag_decide u_decide (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (decide_valid_r),
      .i_op          (decide_op_r),
      .i_epoch       (epoch_r),
      .i_set         (decide_set_r),
      .i_meta        (decide_meta),
      .i_row         (row_view),
      .i_states      (decide_states),
      .i_hit         (decide_hit),
      .i_view        (i_mshr_view),
      .i_alloc       (alloc),
      .i_alloc_bank  (alloc_bank),
      .i_alloc_way   (alloc_way),
      .i_victim_valid(victim_valid),
      .i_victim_dirty(victim_dirty),
      .o_dec         (decision_nxt),
      .o_tag_we      (dec_tag_we),
      .o_tag_row     (dec_tag_row),
      .o_tag_entry   (dec_tag_entry),
      .o_state_we    (dec_state_we),
      .o_state_row   (dec_state_row),
      .o_inc_valid   (inc_valid),
      .o_inc_owner   (inc_owner),
      .o_dec_count   (dec_count)
  );

  // the data path registers the victim's salt and tag from this port to restore its address
  assign o_dec_nxt = decision_nxt;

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

  for (genvar i = 0; i < R; i++) begin : g_check
    logic ahead_match;

    assign ahead_match = decision_r.valid && (decision_r.bank == bank_t'(i)) &&
        (decision_r.set == decide_set_r[i]);

    a_tag_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tag_rd_en[i] && tag_wr_en[i]));
    a_ahead_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ahead_state_r[i] == (state_we_r && ahead_match));
    for (genvar w = 0; w < WAYS; w++) begin : g_way_check
      a_ahead_patch :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ahead_patch_r[i][w] == (tag_we_r && ahead_match && (decision_r.way == way_t'(w))));
    end

`ifndef CHT_ASAP7_MACROS
    // the rows seen at the decision equal the arrays with every older write applied
    a_bypass_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide_valid_r |-> (decide_states[i] == ((state_we_r && ahead_match) ? state_row_r :
        state_row_t'(g_bank[i].u_state_ram.mem[decide_set_r[i]]))));
    tag_entry_t [WAYS-1:0] array_row;
    logic                  meta_equal;

    assign array_row = (tag_we_r && ahead_match) ? tag_row_r :
        g_bank[i].u_tag_ram.mem[decide_set_r[i]];

    always_comb begin
      meta_equal = 1'b1;
      for (int w = 0; w < WAYS; w++) begin
        meta_equal = meta_equal && (decide_meta[i][w].epoch == array_row[w].epoch) &&
            (decide_meta[i][w].owner == array_row[w].owner);
      end
    end

    a_bypass_meta :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) decide_valid_r |-> meta_equal);
    a_bypass_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (decide_valid_r && (row_bank == bank_t'(i))) |-> (row_view == array_row));
`endif
  end
`endif

endmodule
