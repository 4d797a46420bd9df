module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  // used in place of the library model in the smoke run, which starts every flop at a random value
`ifdef CHT_GLS_RANDOM_INIT
  initial Q = $urandom % 2;
`endif

  always @(posedge CLK) Q <= D;

endmodule
