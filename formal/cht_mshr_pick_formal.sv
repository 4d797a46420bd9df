module cht_mshr_pick_formal
  import cht_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [MSHRS-1:0] i_request,
    input logic             i_advance
);

  logic                 started_r = 1'b0;
  logic                 valid;
  logic [MSHR_BITS-1:0] index;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // every trace starts in reset
  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  cht_mshr_pick #(
      .COUNT(MSHRS)
  ) u_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(i_request),
      .i_advance(i_advance),
      .o_valid  (valid),
      .o_index  (index)
  );

endmodule
