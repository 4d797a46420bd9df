module cht_tag_prep
  import cht_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // fill_error never reaches the tag pipeline
    input  op_t                                    i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   i_epoch,
    input  index_t     [      R-1:0]               i_set,
    input  tag_entry_t [      R-1:0][    WAYS-1:0] i_tags,
    input  tag_meta_t  [      R-1:0][    WAYS-1:0] i_meta,
    input  logic       [      R-1:0][    WAYS-1:0] i_patch,
    input  tag_entry_t                             i_patch_entry,
    input  state_row_t [      R-1:0]               i_states,
    input  logic       [      R-1:0][    WAYS-1:0] i_hit,
    input  logic                                   i_same_line,
    input  logic                                   i_ahead_valid,
    input  logic                                   i_ahead_writes,
    input  logic                                   i_ahead_state_we,
    input  logic                                   i_ahead_tag_we,
    input  bank_t                                  i_ahead_bank,
    input  index_t                                 i_ahead_set,
    input  way_t                                   i_ahead_way,
    input  state_row_t                             i_ahead_state_row,
    input  tag_entry_t                             i_ahead_entry,
    input  logic                                   i_ahead_inc_valid,
    input  owner_t                                 i_ahead_inc_owner,
    input  logic       [DOMAINS-1:0][  WAY_BITS:0] i_ahead_dec_count,
    input  bank_t                                  i_bank_draw,
    input  way_mask_t  [DOMAINS-1:0]               i_way_mask,
    input  logic       [DOMAINS-1:0][OCC_BITS-1:0] i_occ_cap,
    output logic       [DOMAINS-1:0][OCC_BITS-1:0] o_occupancy,
    output dec_t                                   o_pre,
    output logic                                   o_retry,
    output logic                                   o_new,
    output logic                                   o_new_error,
    output logic                                   o_new_fresh,
    output logic                                   o_lookup_hit,
    output logic                                   o_lookup_miss,
    output tag_entry_t [   WAYS-1:0]               o_row,
    output way_mask_t                              o_inval,
    output logic                                   o_inc_valid,
    output owner_t                                 o_inc_owner,
    output logic       [DOMAINS-1:0][  WAY_BITS:0] o_dec_count
);

  // rows with the write of the op one ahead
  logic       [R-1:0]           ahead_row;
  logic       [R-1:0]           ahead_state;
  logic       [R-1:0][WAYS-1:0] ahead_patch;
  state_row_t [R-1:0]           states;
  tag_meta_t  [R-1:0][WAYS-1:0] meta;
  logic       [R-1:0][WAYS-1:0] hit;

  for (genvar i = 0; i < R; i++) begin : g_bank
    assign ahead_row[i] = i_ahead_valid && (i_ahead_bank == bank_t'(i)) &&
        (i_ahead_set == i_set[i]);
    assign ahead_state[i] = ahead_row[i] && i_ahead_state_we;
    assign states[i] = ahead_state[i] ? i_ahead_state_row : i_states[i];

    // a fill ahead replaces one way, any write ahead can only clear valid bits
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      assign ahead_patch[i][w] = ahead_row[i] && i_ahead_tag_we && (i_ahead_way == way_t'(w));
      assign meta[i][w] = ahead_patch[i][w] ?
          '{epoch: i_ahead_entry.epoch, owner: i_ahead_entry.owner}
          : i_meta[i][w];
      assign hit[i][w] = ahead_patch[i][w] ? i_same_line : (i_hit[i][w] && states[i].valid[w]);
    end
  end

  // hit position, at most one way hits
  logic   hit_any;
  bank_t  hit_bank;
  way_t   hit_way;
  index_t hit_set;

  always_comb begin
    hit_bank = '0;
    hit_way  = '0;
    for (int i = 0; i < R; i++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (hit[i][w]) begin
          hit_bank = hit_bank | bank_t'(i);
          hit_way  = hit_way | way_t'(w);
        end
      end
    end
  end

  assign hit_any = |hit;
  assign hit_set = i_set[hit_bank];

  // allocation
  // A fill whose candidate rows include the row the op ahead may write is retried, so the
  // allocator reads the rows without that op's write and stays off the decide stage.
  logic  fill;
  logic  retry;
  logic  alloc;
  bank_t alloc_bank;
  way_t  alloc_way;
  logic  alloc_victim_valid;
  logic  alloc_victim_dirty;

  assign fill  = i_valid && (i_op.op == OP_FILL);
  assign retry = fill && i_ahead_writes && (ahead_row != '0);

  cht_dom_alloc u_alloc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_fill_valid  (fill && !retry),
      .i_domain      (i_op.req.domain),
      .i_bank_draw   (i_bank_draw),
      .i_meta        (i_meta),
      .i_states      (i_states),
      .i_way_mask    (i_way_mask),
      .i_occ_cap     (i_occ_cap),
      .o_alloc       (alloc),
      .o_bank        (alloc_bank),
      .o_way         (alloc_way),
      .o_victim_valid(alloc_victim_valid),
      .o_victim_dirty(alloc_victim_dirty),
      .i_inc_valid   (i_ahead_inc_valid),
      .i_inc_owner   (i_ahead_inc_owner),
      .i_dec_count   (i_ahead_dec_count),
      .o_occupancy   (o_occupancy)
  );

  // walk row
  tag_meta_t [WAYS-1:0] walk_meta;
  way_mask_t            walk_valid;
  way_mask_t            walk_written;
  way_mask_t            walk_old;
  way_mask_t            walk_dirty;
  way_mask_t            walk_victim;
  way_mask_t            walk_inval;
  logic                 walk;

  assign walk = i_valid && (i_op.op == OP_WALK);
  assign walk_meta = meta[i_op.walk_bank];
  assign walk_valid = states[i_op.walk_bank].valid;
  assign walk_written = states[i_op.walk_bank].dirty;
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      walk_old[w] = walk_valid[w] && (walk_meta[w].epoch != i_epoch);
    end
  end
  assign walk_dirty = walk_old & walk_written;
  assign walk_victim = walk_dirty & (~walk_dirty + 1'b1);
  assign walk_inval = (walk_old & ~walk_dirty) | walk_victim;
  assign o_inval = walk_inval;

  // The full tags are needed for one row only, that of the fill's bank or the walk's bank, and
  // they are patched after the bank is chosen.
  bank_t row_bank;
  way_t  victim_way;

  assign row_bank   = (i_op.op == OP_WALK) ? i_op.walk_bank : alloc_bank;
  assign victim_way = (i_op.op == OP_WALK) ? first_way(walk_dirty) : alloc_way;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      o_row[w] = i_tags[row_bank][w];
      if (i_patch[row_bank][w]) begin
        o_row[w] = i_patch_entry;
      end
      if (ahead_patch[row_bank][w]) begin
        o_row[w] = i_ahead_entry;
      end
    end
  end

  // decision as far as it is known without the MSHR view
  always_comb begin
    o_pre           = '0;
    o_pre.valid     = i_valid;
    o_pre.op        = i_op.op;
    o_pre.req       = i_op.req;
    o_pre.entry     = i_op.entry;
    o_pre.src_entry = i_op.entry;
    o_pre.ticket    = i_op.ticket;
    o_pre.hit       = hit_any;
    o_pre.bank      = hit_bank;
    o_pre.set       = hit_set;
    o_pre.way       = hit_way;
    unique case (i_op.op)
      OP_NEW: begin
        o_pre.src_entry = '0;
        o_pre.first     = 1'b1;
        o_pre.hit       = hit_any && !i_op.req.is_error;
        o_pre.kind      = DEC_HIT;
      end
      OP_REPLAY: begin
        o_pre.kind = DEC_HIT;
      end
      OP_FILL: begin
        o_pre.kind         = retry ? DEC_FILL_RETRY : (alloc ? DEC_FILL : DEC_FILL_BYPASS);
        o_pre.hit          = 1'b0;
        o_pre.bank         = alloc_bank;
        o_pre.set          = i_set[alloc_bank];
        o_pre.way          = alloc_way;
        o_pre.line_dirty   = i_op.fill_dirty;
        o_pre.line_owner   = i_op.req.domain;
        o_pre.victim_valid = alloc && alloc_victim_valid;
        o_pre.victim_dirty = alloc && alloc_victim_valid && alloc_victim_dirty;
      end
      OP_PROBE_OLD: begin
        o_pre.kind       = hit_any ? DEC_PROBE_HIT : DEC_PROBE_MISS;
        o_pre.line_dirty = hit_any && states[hit_bank].dirty[hit_way];
        o_pre.line_owner = hit_any ? meta[hit_bank][hit_way].owner : '0;
      end
      OP_WALK: begin
        o_pre.kind         = DEC_WALK;
        o_pre.hit          = 1'b0;
        o_pre.bank         = i_op.walk_bank;
        o_pre.set          = i_op.walk_set;
        o_pre.way          = first_way(walk_dirty);
        o_pre.victim_valid = (walk_dirty != '0);
        o_pre.victim_dirty = (walk_dirty != '0);
        o_pre.walk_clean   = ((walk_dirty & (walk_dirty - 1'b1)) == '0);
      end
      default: begin
        o_pre.kind = DEC_NONE;
      end
    endcase

    o_pre.victim = o_row[victim_way];
  end

  assign o_retry = retry;

  // outcome class of a lookup, for the choices made with the MSHR view
  logic lookup;

  assign lookup        = (i_op.op == OP_NEW) || (i_op.op == OP_REPLAY);
  assign o_new         = (i_op.op == OP_NEW);
  assign o_new_error   = o_new && i_op.req.is_error;
  assign o_new_fresh   = o_new && !i_op.req.is_error;
  assign o_lookup_hit  = lookup && o_pre.hit;
  assign o_lookup_miss = lookup && !o_pre.hit && !o_new_error;

  // occupancy change
  // A walk is the only op that can remove more than one line. Every other op removes at most the
  // way of its decision, whose owner is that of the victim or of the probed line.
  logic                    leave_one;
  owner_t                  leave_owner;
  way_mask_t [DOMAINS-1:0] walk_owned;

  assign o_inc_valid = fill && alloc;
  assign o_inc_owner = i_op.req.domain;
  assign leave_one = (fill && o_pre.victim_valid) ||
      (i_valid && (i_op.op == OP_PROBE_OLD) && hit_any);
  assign leave_owner = (i_op.op == OP_FILL) ? o_pre.victim.owner : o_pre.line_owner;

  always_comb begin
    for (int d = 0; d < DOMAINS; d++) begin
      for (int w = 0; w < WAYS; w++) begin
        walk_owned[d][w] = walk_inval[w] && (walk_meta[w].owner == owner_t'(d));
      end
      if (walk) begin
        o_dec_count[d] = '0;
        for (int w = 0; w < WAYS; w++) begin
          o_dec_count[d] = o_dec_count[d] + (WAY_BITS + 1)'(walk_owned[d][w]);
        end
      end else begin
        o_dec_count[d] = (WAY_BITS + 1)'(leave_one && (leave_owner == owner_t'(d)));
      end
    end
  end

`ifndef SYNTHESIS
  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot0(hit));
  a_fill_not_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill |-> !hit_any);
  a_victim_matches_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fill && o_pre.victim_valid) |->
      (states[alloc_bank].valid[alloc_way] &&
       (meta[alloc_bank][alloc_way].owner == o_pre.victim.owner) &&
       (meta[alloc_bank][alloc_way].epoch == o_pre.victim.epoch)));
  // the rows the allocator reads are those of every write ahead
  a_alloc_rows_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fill && !retry) |-> ((states == i_states) && (meta == i_meta)));
  a_retry_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retry |-> (i_ahead_valid && (o_pre.kind == DEC_FILL_RETRY) && !o_inc_valid &&
               (o_dec_count == '0)));
  a_walk_victim_old :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk |-> ((walk_inval & ~walk_old) == '0));
`endif

endmodule
