module cht_mshr_pick_sva #(
    parameter int unsigned COUNT = 4,
    localparam int unsigned INDEX_BITS = (COUNT > 1) ? $clog2(COUNT) : 1
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [     COUNT-1:0] i_request,
    input logic                  i_advance,
    input logic                  i_valid,
    input logic [INDEX_BITS-1:0] i_index
);

  localparam int unsigned PASS_BITS = $clog2(COUNT + 1);

  // offers taken by others while a requester keeps asking
  logic [COUNT-1:0][PASS_BITS-1:0] passed_r;

  for (genvar k = 0; k < COUNT; k++) begin : g_requester
    logic granted;

    assign granted = i_advance && i_valid && (i_index == INDEX_BITS'(k));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_request[k] || granted) begin
        passed_r[k] <= '0;
      end else if (i_advance && i_valid && (passed_r[k] != PASS_BITS'(COUNT))) begin
        passed_r[k] <= passed_r[k] + 1'b1;
      end
    end

    // a requester is granted within COUNT taken offers
    a_grant_within_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_r[k] < PASS_BITS'(COUNT));
  end

  a_offer_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid || i_request[i_index]);

endmodule

bind cht_mshr_pick cht_mshr_pick_sva #(
    .COUNT(COUNT)
) u_pick_sva (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_request(i_request),
    .i_advance(i_advance),
    .i_valid  (o_valid),
    .i_index  (o_index)
);
