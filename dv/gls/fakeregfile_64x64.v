module fakeregfile_64x64 (
    output reg [63:0] rdata_out,
    input      [ 5:0] raddr_in,
    input             ren_in,
    input      [63:0] wdata_in,
    input      [ 5:0] waddr_in,
    input             wen_in,
    input      [63:0] wmask_in,
    input             rclk,
    input             wclk
);

  reg [63:0] mem[64];
  integer row;

  // random power-up contents in the smoke run
`ifdef CHT_GLS_RANDOM_INIT
  initial begin
    for (row = 0; row < 64; row = row + 1) begin
      mem[row] = {2{$urandom}};
    end
    rdata_out = {2{$urandom}};
  end
`endif

  // an unknown enable or address may have touched any row
  always @(posedge wclk) begin
    if (^wen_in === 1'bx || wen_in && ^waddr_in === 1'bx) begin
      for (row = 0; row < 64; row = row + 1) mem[row] <= 'x;
    end else if (wen_in) begin
      mem[waddr_in] <= wdata_in & wmask_in | mem[waddr_in] & ~wmask_in;
    end
  end

  // read data holds between reads, and a read of the row being written returns the old row
  always @(posedge rclk) begin
    if (^ren_in === 1'bx || ren_in && ^raddr_in === 1'bx) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
