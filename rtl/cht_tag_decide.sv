module cht_tag_decide
  import cht_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // fill_error never reaches the tag pipeline
    input  op_t                                  i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 i_epoch,
    input  index_t     [      R-1:0]             i_set,
    input  tag_meta_t  [      R-1:0][  WAYS-1:0] i_meta,
    input  tag_entry_t [   WAYS-1:0]             i_row,
    input  state_row_t [      R-1:0]             i_states,
    input  logic       [      R-1:0][  WAYS-1:0] i_hit,
    input  mshr_view_t                           i_view,
    input  logic                                 i_alloc,
    input  bank_t                                i_alloc_bank,
    input  way_t                                 i_alloc_way,
    input  logic                                 i_victim_valid,
    input  logic                                 i_victim_dirty,
    output dec_t                                 o_dec,
    output logic                                 o_tag_we,
    output tag_entry_t [   WAYS-1:0]             o_tag_row,
    output tag_entry_t                           o_tag_entry,
    output logic                                 o_state_we,
    output state_row_t                           o_state_row,
    output logic                                 o_inc_valid,
    output owner_t                               o_inc_owner,
    output logic       [DOMAINS-1:0][WAY_BITS:0] o_dec_count
);

  tag_t                  tag;
  logic                  hit_any;
  bank_t                 hit_bank;
  way_t                  hit_way;
  logic                  error_new;
  logic                  response_due;
  dec_e                  miss_kind;

  tag_meta_t  [WAYS-1:0] walk_meta;
  way_mask_t             walk_valid;
  way_mask_t             walk_written;
  way_mask_t             walk_old;
  way_mask_t             walk_dirty;
  way_mask_t             walk_victim;
  way_mask_t             walk_inval;
  way_t                  victim_way;

  tag_meta_t  [WAYS-1:0] row_meta;
  state_row_t            row_state;
  way_mask_t             leaving;
  way_mask_t             way_bit;

  assign tag = i_op.req.line[LINE_ADDR_BITS-1:INDEX_BITS];

  // hit position, at most one way hits
  always_comb begin
    hit_bank = '0;
    hit_way  = '0;
    for (int i = 0; i < R; i++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (i_hit[i][w]) begin
          hit_bank = hit_bank | bank_t'(i);
          hit_way  = hit_way | way_t'(w);
        end
      end
    end
  end

  assign hit_any = |i_hit;

  // walk row
  assign walk_meta = i_meta[i_op.walk_bank];
  assign walk_valid = i_states[i_op.walk_bank].valid;
  assign walk_written = i_states[i_op.walk_bank].dirty;
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      walk_old[w] = walk_valid[w] && (walk_meta[w].epoch != i_epoch);
    end
  end
  assign walk_dirty = walk_old & walk_written;
  assign walk_victim = walk_dirty & (~walk_dirty + 1'b1);
  assign walk_inval = (walk_old & ~walk_dirty) | walk_victim;

  // the row holds the fill's bank or the walk's bank
  assign victim_way = (i_op.op == OP_WALK) ? first_way(walk_dirty) : i_alloc_way;

  // lookup outcome shared by new and replay
  assign error_new = i_op.req.is_error;
  assign response_due = i_view.due;
  always_comb begin
    if (i_view.line_hit && i_view.line_accepts) begin
      miss_kind = DEC_MISS_MERGE;
    end else if (i_view.line_hit) begin
      miss_kind = DEC_WAIT;
    end else begin
      miss_kind = DEC_MISS_ALLOC;
    end
  end

  // decision
  always_comb begin
    o_dec           = '0;
    o_dec.valid     = i_valid;
    o_dec.op        = i_op.op;
    o_dec.req       = i_op.req;
    o_dec.entry     = i_op.entry;
    o_dec.src_entry = i_op.entry;
    o_dec.target    = i_view.line_next_target;
    o_dec.wait_pred = i_view.line_entry;
    o_dec.ticket    = i_op.ticket;
    o_dec.bank      = hit_bank;
    o_dec.set       = i_set[hit_bank];
    o_dec.way       = hit_way;
    unique case (i_op.op)
      OP_NEW: begin
        o_dec.src_entry = '0;
        o_dec.entry     = i_view.free_entry;
        o_dec.ticket    = i_view.next_ticket;
        o_dec.first     = 1'b1;
        if (error_new) begin
          o_dec.kind = response_due ? DEC_ERR : DEC_ERR_HOLD;
        end else if (i_view.wait_hit) begin
          o_dec.kind         = DEC_WAIT;
          o_dec.wait_pred    = i_view.wait_tail;
          o_dec.wait_on_wait = 1'b1;
          o_dec.hit          = hit_any;
        end else if (hit_any) begin
          o_dec.kind = response_due ? DEC_HIT : DEC_HIT_HOLD;
          o_dec.hit  = 1'b1;
        end else begin
          o_dec.kind = miss_kind;
          if (miss_kind == DEC_MISS_MERGE) begin
            o_dec.entry = i_view.line_entry;
          end
        end
      end
      OP_REPLAY: begin
        o_dec.hit = hit_any;
        if (hit_any) begin
          o_dec.kind = response_due ? DEC_HIT : DEC_HIT_HOLD;
        end else begin
          o_dec.kind = miss_kind;
          if (miss_kind == DEC_MISS_MERGE) begin
            o_dec.entry = i_view.line_entry;
          end
        end
      end
      OP_FILL: begin
        o_dec.kind         = i_alloc ? DEC_FILL : DEC_FILL_BYPASS;
        o_dec.bank         = i_alloc_bank;
        o_dec.set          = i_set[i_alloc_bank];
        o_dec.way          = i_alloc_way;
        o_dec.line_dirty   = i_op.fill_dirty;
        o_dec.line_owner   = i_op.req.domain;
        o_dec.victim_valid = i_alloc && i_victim_valid;
        o_dec.victim_dirty = i_alloc && i_victim_valid && i_victim_dirty;
      end
      OP_PROBE_OLD: begin
        o_dec.hit        = hit_any;
        o_dec.kind       = hit_any ? DEC_PROBE_HIT : DEC_PROBE_MISS;
        o_dec.line_dirty = hit_any && i_states[hit_bank].dirty[hit_way];
        o_dec.line_owner = hit_any ? i_meta[hit_bank][hit_way].owner : '0;
      end
      OP_WALK: begin
        o_dec.kind         = DEC_WALK;
        o_dec.bank         = i_op.walk_bank;
        o_dec.set          = i_op.walk_set;
        o_dec.way          = first_way(walk_dirty);
        o_dec.victim_valid = (walk_dirty != '0);
        o_dec.victim_dirty = (walk_dirty != '0);
        o_dec.walk_clean   = ((walk_dirty & (walk_dirty - 1'b1)) == '0);
      end
      default: begin
        o_dec.kind = DEC_NONE;
      end
    endcase

    o_dec.victim = i_row[victim_way];
  end

  // row updates
  assign row_meta    = i_meta[o_dec.bank];
  assign row_state   = i_states[o_dec.bank];
  assign way_bit     = way_mask_t'(1) << o_dec.way;
  assign o_tag_entry = '{tag: tag, epoch: i_epoch, owner: i_op.req.domain};

  always_comb begin
    o_tag_we    = 1'b0;
    o_tag_row   = i_row;
    o_state_we  = 1'b0;
    o_state_row = row_state;
    leaving     = '0;
    if (i_valid) begin
      unique case (o_dec.kind)
        DEC_HIT, DEC_HIT_HOLD: begin
          o_state_we = 1'b1;
          o_state_row.plru = plru_touch(row_state.plru, o_dec.way);
          if (i_op.req.is_write) begin
            o_state_row.dirty = row_state.dirty | way_bit;
          end
        end
        DEC_FILL: begin
          o_tag_we                     = 1'b1;
          o_tag_row[i_alloc_way]       = o_tag_entry;
          o_state_we                   = 1'b1;
          o_state_row.valid            = row_state.valid | way_bit;
          o_state_row.dirty[o_dec.way] = i_op.fill_dirty;
          o_state_row.plru             = plru_touch(row_state.plru, o_dec.way);
          leaving                      = o_dec.victim_valid ? way_bit : '0;
        end
        DEC_PROBE_HIT: begin
          o_state_we        = 1'b1;
          o_state_row.valid = row_state.valid & ~way_bit;
          o_state_row.dirty = row_state.dirty & ~way_bit;
          leaving           = way_bit;
        end
        DEC_WALK: begin
          o_state_we        = (walk_inval != '0);
          o_state_row.valid = row_state.valid & ~walk_inval;
          o_state_row.dirty = row_state.dirty & ~walk_inval;
          leaving           = walk_inval;
        end
        default: begin
        end
      endcase
    end
  end

  // occupancy changes
  assign o_inc_valid = i_valid && (o_dec.kind == DEC_FILL);
  assign o_inc_owner = i_op.req.domain;
  // A walk is the only op that can remove more than one line. Its count comes from the walk row
  // alone, off the hit and allocation path, and every other op removes at most one way.
  way_mask_t [DOMAINS-1:0] leave_owned;
  way_mask_t [DOMAINS-1:0] walk_owned;

  always_comb begin
    for (int d = 0; d < DOMAINS; d++) begin
      for (int w = 0; w < WAYS; w++) begin
        leave_owned[d][w] = leaving[w] && (row_meta[w].owner == owner_t'(d));
        walk_owned[d][w]  = walk_inval[w] && (walk_meta[w].owner == owner_t'(d));
      end
      if (i_valid && (i_op.op == OP_WALK)) begin
        o_dec_count[d] = '0;
        for (int w = 0; w < WAYS; w++) begin
          o_dec_count[d] = o_dec_count[d] + (WAY_BITS + 1)'(walk_owned[d][w]);
        end
      end else begin
        o_dec_count[d] = (WAY_BITS + 1)'(|leave_owned[d]);
      end
    end
  end

`ifndef SYNTHESIS
  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot0(i_hit));
  a_fill_not_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && (i_op.op == OP_FILL)) |-> !hit_any);
  a_victim_matches_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && (o_dec.kind == DEC_FILL) && i_victim_valid) |->
      (row_state.valid[o_dec.way] && (row_meta[o_dec.way].owner == o_dec.victim.owner) &&
       (row_meta[o_dec.way].epoch == o_dec.victim.epoch)));
  a_single_leave :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && (i_op.op != OP_WALK)) |-> $onehot0(
      leaving
  ));
  for (genvar d = 0; d < DOMAINS; d++) begin : g_count_check
    a_walk_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> int'(o_dec_count[d]) == $countones(
        leave_owned[d]
    ));
  end
  a_walk_victim_old :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && (i_op.op == OP_WALK)) |-> ((walk_inval & ~walk_old) == '0));
`endif

endmodule
