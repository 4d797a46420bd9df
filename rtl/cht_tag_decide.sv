module cht_tag_decide
  import cht_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  logic                  i_epoch,
    input  dec_t                  i_pre,
    input  logic                  i_new,
    input  logic                  i_new_error,
    input  logic                  i_new_fresh,
    input  logic                  i_lookup_hit,
    input  logic                  i_lookup_miss,
    input  tag_entry_t [WAYS-1:0] i_row,
    input  state_row_t            i_state_row,
    input  way_mask_t             i_inval,
    input  mshr_view_t            i_view,
    output dec_t                  o_dec,
    output logic                  o_tag_we,
    output tag_entry_t [WAYS-1:0] o_tag_row,
    output tag_entry_t            o_tag_entry,
    output logic                  o_state_we,
    output logic                  o_state_we_early,
    output state_row_t            o_state_row
);

  tag_t       tag;
  logic       wait_new;
  dec_class_t cls;
  way_mask_t  way_bit;
  logic       touch;
  logic       fill_write;
  logic       probe_clear;
  logic       walk_clear;

  assign tag = i_pre.req.line[LINE_ADDR_BITS-1:INDEX_BITS];

  assign wait_new = i_new_fresh && i_view.wait_hit;
  assign cls = '{
          is_new: i_new,
          new_error: i_new_error,
          new_fresh: i_new_fresh,
          lookup_hit: i_lookup_hit,
          lookup_miss: i_lookup_miss
      };
  assign o_dec = dec_final(i_valid, i_pre, cls, i_view);

  // row updates
  // The written rows do not depend on the view, only the enable of a new op's hit does, so the
  // compare stage can take the rows of the op one ahead before the view arrives.
  assign way_bit = way_mask_t'(1) << i_pre.way;
  assign o_tag_entry = '{tag: tag, epoch: i_epoch, owner: i_pre.req.domain};
  assign touch = i_valid && i_lookup_hit;
  assign fill_write = i_valid && (i_pre.kind == DEC_FILL);
  assign probe_clear = i_valid && (i_pre.kind == DEC_PROBE_HIT);
  assign walk_clear = i_valid && (i_pre.kind == DEC_WALK) && (i_inval != '0);

  always_comb begin
    o_tag_row   = i_row;
    o_state_row = i_state_row;
    if (fill_write) begin
      o_tag_row[i_pre.way]         = o_tag_entry;
      o_state_row.valid            = i_state_row.valid | way_bit;
      o_state_row.dirty[i_pre.way] = i_pre.line_dirty;
      o_state_row.plru             = plru_touch(i_state_row.plru, i_pre.way);
    end else if (probe_clear) begin
      o_state_row.valid = i_state_row.valid & ~way_bit;
      o_state_row.dirty = i_state_row.dirty & ~way_bit;
    end else if (walk_clear) begin
      o_state_row.valid = i_state_row.valid & ~i_inval;
      o_state_row.dirty = i_state_row.dirty & ~i_inval;
    end else begin
      o_state_row.plru = plru_touch(i_state_row.plru, i_pre.way);
      if (i_pre.req.is_write) begin
        o_state_row.dirty = i_state_row.dirty | way_bit;
      end
    end
  end

  assign o_tag_we = fill_write;
  assign o_state_we_early = (touch && (i_pre.op == OP_REPLAY)) || fill_write || probe_clear ||
      walk_clear;
  assign o_state_we = o_state_we_early || (touch && i_new && !wait_new);

`ifndef SYNTHESIS
  a_outcome_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_new == (i_pre.op == OP_NEW)) &&
      (i_new_error == (i_new && i_pre.req.is_error)) &&
      (i_new_fresh == (i_new && !i_pre.req.is_error)) &&
      (i_lookup_hit == ((i_pre.op inside {OP_NEW, OP_REPLAY}) && i_pre.hit)) &&
      (i_lookup_miss == ((i_pre.op inside {OP_NEW, OP_REPLAY}) && !i_pre.hit && !i_new_error)));
  a_state_we_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_state_we == (i_valid && ((o_dec.kind inside {DEC_HIT, DEC_HIT_HOLD, DEC_FILL,
                                                   DEC_PROBE_HIT}) ||
                               ((o_dec.kind == DEC_WALK) && (i_inval != '0)))));
  a_early_write_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_state_we_early |-> o_state_we);
  a_new_write_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_state_we && !o_state_we_early) |-> (i_pre.op == OP_NEW));
`endif

endmodule
