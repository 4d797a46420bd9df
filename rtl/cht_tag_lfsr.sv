module cht_tag_lfsr
  import cht_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_load,
    input  logic  [31:0] i_seed,
    input  logic         i_advance,
    output bank_t        o_draw
);

  logic [31:0] state_r;
  logic [31:0] state_nxt;

  // eight galois steps
  always_comb begin
    state_nxt = state_r;
    for (int step = 0; step < CHOICE_STEPS; step++) begin
      state_nxt = state_nxt[0] ? ((state_nxt >> 1) ^ CHOICE_LFSR_TAPS) : (state_nxt >> 1);
    end
  end

  if (R > 1) begin : g_draw
    assign o_draw = state_nxt[BANK_BITS-1:0];
  end else begin : g_single
    assign o_draw = '0;
  end

  // the reset value only keeps the state off zero until the first seed is loaded
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= 32'd1;
    end else if (i_load) begin
      state_r <= i_seed;
    end else if (i_advance) begin
      state_r <= state_nxt;
    end
  end

`ifndef SYNTHESIS
  a_seed_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> (i_seed != '0));
  a_state_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != '0);
`endif

endmodule
