module cht_tag_compare
  import cht_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the op class and the tag of the line are compared
    input  op_t                          i_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_epoch,
    input  tag_entry_t [R-1:0][WAYS-1:0] i_tags,
    input  logic       [R-1:0][WAYS-1:0] i_patch,
    input  tag_t                         i_patch_tag,
    input  logic                         i_patch_epoch,
    input  state_row_t [R-1:0]           i_states,
    output logic       [R-1:0][WAYS-1:0] o_hit
);

  tag_t tag;
  logic epoch_searched;
  logic patch_match;

  assign tag = i_op.req.line[LINE_ADDR_BITS-1:INDEX_BITS];
  assign epoch_searched = (i_op.op == OP_PROBE_OLD) ? ~i_epoch : i_epoch;

  // A patched way holds the entry written after the bank read, so it is compared once against
  // that entry rather than muxed into every way of every bank ahead of the comparators.
  assign patch_match = (i_patch_tag == tag) && (i_patch_epoch == epoch_searched);

  // a way hits when it is valid and its tag and epoch match
  always_comb begin
    for (int i = 0; i < R; i++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (i_patch[i][w]) begin
          o_hit[i][w] = i_states[i].valid[w] && patch_match;
        end else begin
          o_hit[i][w] = i_states[i].valid[w] && (i_tags[i][w].tag == tag) &&
              (i_tags[i][w].epoch == epoch_searched);
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot0(o_hit));
  a_one_patch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_patch));
`endif

endmodule
