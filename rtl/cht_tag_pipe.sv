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
    output logic                                        o_t4_valid,
    output op_t                                         o_t4_op,
    input  mshr_view_t                                  i_mshr_view,
    output dec_t                                        o_dec4,
    output dec_t                                        o_dec,
    input  way_mask_t  [     DOMAINS-1:0]               i_way_mask,
    input  logic       [     DOMAINS-1:0][OCC_BITS-1:0] i_occ_cap,
    output logic       [     DOMAINS-1:0][OCC_BITS-1:0] o_occupancy
);

  // issue
  logic                                         arb_enable;
  logic                                         fill_bubble;
  op_t                                          issue_op;

  // pipeline registers
  logic                                         t1_valid_r;
  op_t                                          t1_op_r;
  logic                                         t2_valid_r;
  op_t                                          t2_op_r;
  index_t     [      R-1:0]                     t2_set_r;
  logic                                         t3_valid_r;
  op_t                                          t3_op_r;
  index_t     [      R-1:0]                     t3_set_r;

  // hash stage
  tag_t                                         t1_tag;
  index_t                                       t1_index;
  index_t     [      R-1:0]                     hash_current;
  index_t     [      R-1:0]                     hash_previous;
  index_t     [      R-1:0]                     t1_set;

  // banks
  logic       [      R-1:0]                     tag_rd_en;
  logic       [      R-1:0]                     tag_wr_en;
  logic       [      R-1:0][  TAG_ROW_BITS-1:0] tag_rdata;
  logic       [      R-1:0][STATE_ROW_BITS-1:0] state_rdata;
  logic       [      R-1:0]                     state_wr_en;

  // compare stage rows after bypass
  tag_entry_t [      R-1:0][          WAYS-1:0] t4_tags;
  state_row_t [      R-1:0]                     t4_states;
  logic       [      R-1:0]                     t5_match;
  logic       [      R-1:0]                     t6_match;

  // decision and allocation
  dec_t                                         dec4;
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

  // act stage writes
  dec_t                                         dec5_r;
  logic                                         t5_tag_we_r;
  tag_entry_t [   WAYS-1:0]                     t5_tag_row_r;
  logic                                         t5_state_we_r;
  state_row_t                                   t5_state_row_r;
  logic                                         t6_state_we_r;
  bank_t                                        t6_bank_r;
  index_t                                       t6_set_r;
  state_row_t                                   t6_state_row_r;

  // init sweep
  logic                                         sweep_done_r;
  index_t                                       sweep_set_r;

  // arbiter
  assign arb_enable  = sweep_done_r && i_salts_valid && !i_hold;

  // the fill in the read stage writes its tag row when an op issued now would read
  assign fill_bubble = t2_valid_r && (t2_op_r.op == OP_FILL);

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
      .o_issue          (o_issue),
      .o_op             (issue_op),
      .o_rsv_r          (o_rsv_r),
      .o_rsv_b          (o_rsv_b),
      .o_rsv_wb         (o_rsv_wb)
  );

  // valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t1_valid_r <= 1'b0;
      t2_valid_r <= 1'b0;
      t3_valid_r <= 1'b0;
    end else begin
      t1_valid_r <= o_issue;
      t2_valid_r <= t1_valid_r;
      t3_valid_r <= t2_valid_r;
    end
  end

  // payloads
  always_ff @(posedge i_clk) begin
    t1_op_r  <= issue_op;
    t2_op_r  <= t1_op_r;
    t2_set_r <= t1_set;
    t3_op_r  <= t2_op_r;
    t3_set_r <= t2_set_r;
  end

  // hash stage
  assign t1_tag   = t1_op_r.req.line[LINE_ADDR_BITS-1:INDEX_BITS];
  assign t1_index = t1_op_r.req.line[INDEX_BITS-1:0];

  for (genvar i = 0; i < R; i++) begin : g_cand
    cht_hash u_hash_current (
        .i_tag (t1_tag),
        .i_ks  (i_salt[i_epoch][i].ks),
        .o_hash(hash_current[i])
    );

    cht_hash u_hash_previous (
        .i_tag (t1_tag),
        .i_ks  (i_salt[~i_epoch][i].ks),
        .o_hash(hash_previous[i])
    );

    always_comb begin
      unique case (t1_op_r.op)
        OP_WALK:      t1_set[i] = t1_op_r.walk_set;
        OP_PROBE_OLD: t1_set[i] = hash_previous[i] ^ i_salt[~i_epoch][i].salt_right ^ t1_index;
        default:      t1_set[i] = hash_current[i] ^ i_salt[i_epoch][i].salt_right ^ t1_index;
      endcase
    end
  end

  // banks, read from t2 and written from t5
  for (genvar i = 0; i < R; i++) begin : g_bank
    assign tag_rd_en[i]   = t2_valid_r;
    assign tag_wr_en[i]   = t5_tag_we_r && (dec5_r.bank == bank_t'(i));
    assign state_wr_en[i] = !sweep_done_r || (t5_state_we_r && (dec5_r.bank == bank_t'(i)));

    cht_ram_1rw #(
        .DEPTH(SETS),
        .WIDTH(TAG_ROW_BITS)
    ) u_tag_ram (
        .i_clk  (i_clk),
        .i_en   (tag_rd_en[i] || tag_wr_en[i]),
        .i_we   (tag_wr_en[i]),
        .i_addr (tag_wr_en[i] ? dec5_r.set : t2_set_r[i]),
        .i_wdata(t5_tag_row_r),
        .o_rdata(tag_rdata[i])
    );

    cht_ram_1r1w #(
        .DEPTH(SETS),
        .WIDTH(STATE_ROW_BITS)
    ) u_state_ram (
        .i_clk  (i_clk),
        .i_re   (t2_valid_r),
        .i_raddr(t2_set_r[i]),
        .o_rdata(state_rdata[i]),
        .i_we   (state_wr_en[i]),
        .i_waddr(sweep_done_r ? dec5_r.set : sweep_set_r),
        .i_wdata(sweep_done_r ? t5_state_row_r : state_row_t'('0))
    );

    // bypass, the younger write first
    assign t5_match[i] = dec5_r.valid && (dec5_r.bank == bank_t'(i)) && (dec5_r.set == t3_set_r[i]);
    assign t6_match[i] = t6_state_we_r && (t6_bank_r == bank_t'(i)) && (t6_set_r == t3_set_r[i]);
    assign t4_tags[i] = (t5_tag_we_r && t5_match[i]) ? t5_tag_row_r : tag_rdata[i];
    always_comb begin
      if (t5_state_we_r && t5_match[i]) begin
        t4_states[i] = t5_state_row_r;
      end else if (t6_match[i]) begin
        t4_states[i] = t6_state_row_r;
      end else begin
        t4_states[i] = state_rdata[i];
      end
    end
  end

  // compare and decision
  assign o_t4_valid  = t3_valid_r;
  assign o_t4_op     = t3_op_r;
  assign fill_decide = t3_valid_r && (t3_op_r.op == OP_FILL);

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
      .i_domain      (t3_op_r.req.domain),
      .i_bank_draw   (bank_draw),
      .i_tags        (t4_tags),
      .i_states      (t4_states),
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
      .i_valid       (t3_valid_r),
      .i_op          (t3_op_r),
      .i_epoch       (i_epoch),
      .i_set         (t3_set_r),
      .i_tags        (t4_tags),
      .i_states      (t4_states),
      .i_view        (i_mshr_view),
      .i_alloc       (alloc),
      .i_alloc_bank  (alloc_bank),
      .i_alloc_way   (alloc_way),
      .i_victim_valid(victim_valid),
      .i_victim_dirty(victim_dirty),
      .i_victim      (victim),
      .o_dec         (dec4),
      .o_tag_we      (dec_tag_we),
      .o_tag_row     (dec_tag_row),
      .o_state_we    (dec_state_we),
      .o_state_row   (dec_state_row),
      .o_inc_valid   (inc_valid),
      .o_inc_owner   (inc_owner),
      .o_dec_count   (dec_count)
  );

  assign o_dec4 = dec4;

  // act stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec5_r        <= '0;
      t5_tag_we_r   <= 1'b0;
      t5_state_we_r <= 1'b0;
      t6_state_we_r <= 1'b0;
    end else begin
      dec5_r        <= dec4;
      t5_tag_we_r   <= dec_tag_we;
      t5_state_we_r <= dec_state_we;
      t6_state_we_r <= t5_state_we_r;
    end
  end

  always_ff @(posedge i_clk) begin
    t5_tag_row_r   <= dec_tag_row;
    t5_state_row_r <= dec_state_row;
    t6_bank_r      <= dec5_r.bank;
    t6_set_r       <= dec5_r.set;
    t6_state_row_r <= t5_state_row_r;
  end

  assign o_dec  = dec5_r;
  assign o_idle = !(t1_valid_r || t2_valid_r || t3_valid_r || dec5_r.valid);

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fill_issue |-> ##2 !o_issue);
  a_no_issue_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_issue |-> (sweep_done_r && i_salts_valid && !i_hold));
  a_decision_follows_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec4.valid == o_t4_valid);
  a_dec5_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 o_dec == $past(o_dec4));
  a_sweep_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !sweep_done_r |-> !(t1_valid_r || t2_valid_r || t3_valid_r || dec5_r.valid));

  for (genvar i = 0; i < R; i++) begin : g_check
    a_tag_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tag_rd_en[i] && tag_wr_en[i]));

`ifndef CHT_ASAP7_MACROS
    // the rows seen at compare equal the arrays with every older write applied
    a_bypass_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      t3_valid_r |-> (t4_states[i] == ((t5_state_we_r && t5_match[i]) ? t5_state_row_r :
        state_row_t'(g_bank[i].u_state_ram.mem[t3_set_r[i]]))));
    a_bypass_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      t3_valid_r |-> (t4_tags[i] == ((t5_tag_we_r && t5_match[i]) ? t5_tag_row_r :
        g_bank[i].u_tag_ram.mem[t3_set_r[i]])));
`endif
  end
`endif

endmodule
