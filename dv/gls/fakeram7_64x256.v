module fakeram7_64x256 (
    output reg [255:0] rd_out,
    input      [  5:0] addr_in,
    input              we_in,
    input      [255:0] wd_in,
    input              clk,
    input              ce_in
);

  reg [255:0] mem[64];
  integer row;

  // random power-up contents in the smoke run
`ifdef CHT_GLS_RANDOM_INIT
  initial begin
    for (row = 0; row < 64; row = row + 1) begin
      mem[row] = {8{$urandom}};
    end
    rd_out = {8{$urandom}};
  end
`endif

  // an unknown enable or address may have touched any row
  always @(posedge clk) begin
    if (^ce_in === 1'bx || ce_in && ^{we_in, addr_in} === 1'bx) begin
      for (row = 0; row < 64; row = row + 1) mem[row] <= 'x;
      rd_out <= 'x;
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
