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
  tag_entry_t [      R-1:0][          WAYS-1:0] decide_tags_r;
  state_row_t [      R-1:0]                     decide_states_r;
  logic       [      R-1:0][          WAYS-1:0] decide_hit_r;
  logic                                         decide_same_line_r;

  // hash stage
  tag_t                                         hash_tag;
  index_t                                       hash_index;
  index_t     [      R-1:0]                     hash_current;
  index_t     [      R-1:0]                     hash_previous;
  index_t     [      R-1:0]                     hash_set;

  // banks
  logic       [      R-1:0]                     tag_rd_en;
  logic       [      R-1:0]                     tag_wr_en;
  logic       [      R-1:0][  TAG_ROW_BITS-1:0] tag_rdata;
  logic       [      R-1:0][STATE_ROW_BITS-1:0] state_rdata;
  logic       [      R-1:0]                     state_wr_en;

  // compare stage rows after bypass
  tag_entry_t [      R-1:0][          WAYS-1:0] compare_tags;
  state_row_t [      R-1:0]                     compare_states;
  logic       [      R-1:0]                     write_match;
  logic       [      R-1:0]                     late_match;
  logic       [      R-1:0][          WAYS-1:0] compare_hit;
  logic                                         compare_same_line;

  // decide stage rows with the write of the op one ahead
  tag_entry_t [      R-1:0][          WAYS-1:0] decide_tags;
  state_row_t [      R-1:0]                     decide_states;
  logic       [      R-1:0][          WAYS-1:0] decide_hit;
  logic       [      R-1:0]                     ahead_match;
  logic                                         decide_epoch;

  // decision and allocation
  dec_t                                         decision_nxt;
  logic                                         dec_tag_we;
  tag_entry_t [   WAYS-1:0]                     dec_tag_row;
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
  tag_entry_t                                   victim;

  // decision register, also the data command fan-out register, and the array writes
  dec_t                                         decision_r;
  logic                                         tag_we_r;
  tag_entry_t [   WAYS-1:0]                     tag_row_r;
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
    decide_tags_r      <= compare_tags;
    decide_states_r    <= compare_states;
    decide_hit_r       <= compare_hit;
    decide_same_line_r <= compare_same_line;
  end

  // hash stage
  assign hash_tag   = hash_op_r.req.line[LINE_ADDR_BITS-1:INDEX_BITS];
  assign hash_index = hash_op_r.req.line[INDEX_BITS-1:0];

  for (genvar i = 0; i < R; i++) begin : g_cand
    cht_hash u_hash_current (
        .i_tag (hash_tag),
        .i_ks  (i_salt[i_epoch][i].ks),
        .o_hash(hash_current[i])
    );

    cht_hash u_hash_previous (
        .i_tag (hash_tag),
        .i_ks  (i_salt[~i_epoch][i].ks),
        .o_hash(hash_previous[i])
    );

    always_comb begin
      unique case (hash_op_r.op)
        OP_WALK:      hash_set[i] = hash_op_r.walk_set;
        OP_PROBE_OLD: hash_set[i] = hash_previous[i] ^ i_salt[~i_epoch][i].salt_right ^ hash_index;
        default:      hash_set[i] = hash_current[i] ^ i_salt[i_epoch][i].salt_right ^ hash_index;
      endcase
    end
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
    assign compare_tags[i] = (tag_we_r && write_match[i]) ? tag_row_r : tag_rdata[i];
    always_comb begin
      if (state_we_r && write_match[i]) begin
        compare_states[i] = state_row_r;
      end else if (late_match[i]) begin
        compare_states[i] = late_state_row_r;
      end else begin
        compare_states[i] = state_rdata[i];
      end
    end

    // decide stage bypass of the op one ahead, whose decision was made as this op compared
    assign ahead_match[i] = decision_r.valid && (decision_r.bank == bank_t'(i)) &&
        (decision_r.set == decide_set_r[i]);
    assign decide_tags[i] = (tag_we_r && ahead_match[i]) ? tag_row_r : decide_tags_r[i];
    assign decide_states[i] = (state_we_r && ahead_match[i]) ? state_row_r : decide_states_r[i];

    // a fill ahead replaces one way, any write ahead can only clear valid bits
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      always_comb begin
        if (tag_we_r && ahead_match[i] && (decision_r.way == way_t'(w))) begin
          decide_hit[i][w] = decide_same_line_r && (decide_epoch == i_epoch);
        end else begin
          decide_hit[i][w] = decide_hit_r[i][w] && decide_states[i].valid[w];
        end
      end
    end
  end

  // compare
  cht_tag_compare u_compare (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (compare_valid_r),
      .i_op    (compare_op_r),
      .i_epoch (i_epoch),
      .i_tags  (compare_tags),
      .i_states(compare_states),
      .o_hit   (compare_hit)
  );

  // a fill one ahead of this op installs its line between the compare and the decision
  assign compare_same_line = decide_valid_r && (decide_op_r.op == OP_FILL) &&
      (compare_op_r.op != OP_PROBE_OLD) && (compare_op_r.req.line == decide_op_r.req.line);

  assign o_compare_valid = compare_valid_r;
  assign o_compare_op = compare_op_r;
  assign o_decide_valid = decide_valid_r;
  assign o_decide_op = decide_op_r;

  // decision
  assign decide_epoch = (decide_op_r.op == OP_PROBE_OLD) ? ~i_epoch : i_epoch;
  assign fill_decide = decide_valid_r && (decide_op_r.op == OP_FILL);

  cht_tag_lfsr u_lfsr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_load   (i_lfsr_load),
      .i_seed   (i_lfsr_seed),
      .i_advance(fill_decide),
      .o_draw   (bank_draw)
  );

  cht_dom_alloc u_alloc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_fill_valid  (fill_decide),
      .i_domain      (decide_op_r.req.domain),
      .i_bank_draw   (bank_draw),
      .i_tags        (decide_tags),
      .i_states      (decide_states),
      .i_way_mask    (i_way_mask),
      .i_occ_cap     (i_occ_cap),
      .o_alloc       (alloc),
      .o_bank        (alloc_bank),
      .o_way         (alloc_way),
      .o_victim_valid(victim_valid),
      .o_victim_dirty(victim_dirty),
      .o_victim      (victim),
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
      .i_epoch       (i_epoch),
      .i_set         (decide_set_r),
      .i_tags        (decide_tags),
      .i_states      (decide_states),
      .i_hit         (decide_hit),
      .i_view        (i_mshr_view),
      .i_alloc       (alloc),
      .i_alloc_bank  (alloc_bank),
      .i_alloc_way   (alloc_way),
      .i_victim_valid(victim_valid),
      .i_victim_dirty(victim_dirty),
      .i_victim      (victim),
      .o_dec         (decision_nxt),
      .o_tag_we      (dec_tag_we),
      .o_tag_row     (dec_tag_row),
      .o_state_we    (dec_state_we),
      .o_state_row   (dec_state_row),
      .o_inc_valid   (inc_valid),
      .o_inc_owner   (inc_owner),
      .o_dec_count   (dec_count)
  );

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

  for (genvar i = 0; i < R; i++) begin : g_check
    a_tag_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tag_rd_en[i] && tag_wr_en[i]));

`ifndef CHT_ASAP7_MACROS
    // the rows seen at the decision equal the arrays with every older write applied
    a_bypass_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide_valid_r |-> (decide_states[i] == ((state_we_r && ahead_match[i]) ? state_row_r :
        state_row_t'(g_bank[i].u_state_ram.mem[decide_set_r[i]]))));
    a_bypass_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      decide_valid_r |-> (decide_tags[i] == ((tag_we_r && ahead_match[i]) ? tag_row_r :
        g_bank[i].u_tag_ram.mem[decide_set_r[i]])));
`endif
  end
`endif

endmodule
