module cht_mshr_pick #(
    parameter int unsigned COUNT = 4,
    localparam int unsigned INDEX_BITS = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [     COUNT-1:0] i_request,
    input  logic                  i_advance,
    output logic                  o_valid,
    output logic [INDEX_BITS-1:0] o_index
);

  logic [INDEX_BITS-1:0] pointer_r;
  logic                  held_r;
  logic [INDEX_BITS-1:0] held_index_r;
  logic [     COUNT-1:0] upper;
  logic                  upper_valid;
  logic [INDEX_BITS-1:0] upper_index;
  logic                  any_valid;
  logic [INDEX_BITS-1:0] any_index;

  // lowest request at or above the pointer, else lowest overall
  always_comb begin
    upper       = '0;
    upper_valid = 1'b0;
    upper_index = '0;
    any_valid   = 1'b0;
    any_index   = '0;
    for (int i = 0; i < COUNT; i++) begin
      upper[i] = i_request[i] && (INDEX_BITS'(i) >= pointer_r);
    end
    for (int i = COUNT - 1; i >= 0; i--) begin
      if (upper[i]) begin
        upper_valid = 1'b1;
        upper_index = INDEX_BITS'(i);
      end
      if (i_request[i]) begin
        any_valid = 1'b1;
        any_index = INDEX_BITS'(i);
      end
    end
  end

  // an offer not taken stays on the same requester while it still asks
  always_comb begin
    o_valid = any_valid;
    if (held_r && i_request[held_index_r]) begin
      o_index = held_index_r;
    end else if (upper_valid) begin
      o_index = upper_index;
    end else begin
      o_index = any_index;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pointer_r    <= '0;
      held_r       <= 1'b0;
      held_index_r <= '0;
    end else begin
      held_r       <= o_valid && !i_advance;
      held_index_r <= o_index;
      if (o_valid && i_advance) begin
        pointer_r <= (o_index == INDEX_BITS'(COUNT - 1)) ? '0 : o_index + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_advance_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> o_valid);
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> i_request[o_index]);
`endif

endmodule
