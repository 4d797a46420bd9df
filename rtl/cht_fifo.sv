module cht_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    localparam int unsigned PTR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_BITS = $clog2(DEPTH + 1)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_push,
    input  logic [     WIDTH-1:0] i_data,
    output logic                  o_full,
    input  logic                  i_pop,
    output logic [     WIDTH-1:0] o_data,
    output logic                  o_empty,
    output logic [COUNT_BITS-1:0] o_count
);

  logic [     WIDTH-1:0] mem_r   [DEPTH];
  logic [  PTR_BITS-1:0] head_r;
  logic [  PTR_BITS-1:0] tail_r;
  logic [COUNT_BITS-1:0] count_r;

  function automatic logic [PTR_BITS-1:0] next_ptr(input logic [PTR_BITS-1:0] ptr);
    return (ptr == PTR_BITS'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_push) begin
        tail_r <= next_ptr(tail_r);
      end
      if (i_pop) begin
        head_r <= next_ptr(head_r);
      end
      count_r <= count_r + COUNT_BITS'(i_push) - COUNT_BITS'(i_pop);
    end
  end

  // storage
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[tail_r] <= i_data;
    end
  end

  assign o_data  = mem_r[head_r];
  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == COUNT_BITS'(DEPTH));
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (!o_full || i_pop));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);
`endif

endmodule
