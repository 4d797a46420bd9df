module cht_up_check
  import cht_pkg::*;
(
    input  logic   [OFFSET_BITS-1:0] i_offset,
    input  logic   [            7:0] i_len,
    input  logic   [            2:0] i_size,
    input  logic   [            1:0] i_burst,
    input  logic   [  USER_BITS-1:0] i_user,
    output logic                     o_error,
    output logic                     o_first_half,
    output owner_t                   o_domain
);

  localparam logic [2:0] HALF_SIZE = 3'd5;
  localparam int unsigned HALF_BIT = OFFSET_BITS - 1;

  logic incr;
  logic wrap;
  logic single_beat;
  logic incr_pair;
  logic wrap_pair;
  logic domain_ok;

  // burst shape
  assign incr = (i_burst == BURST_INCR);
  assign wrap = (i_burst == BURST_WRAP);
  assign single_beat = incr && (i_len == 8'd0) && (i_size <= HALF_SIZE);
  assign incr_pair = incr && (i_len == 8'd1) && (i_size == HALF_SIZE) && !i_offset[HALF_BIT];
  assign wrap_pair   = wrap && (i_len == 8'd1) && (i_size == HALF_SIZE) && (i_offset[HALF_BIT-1:0] == '0);

  // domain range
  assign domain_ok = (32'(i_user) < DOMAINS);

  assign o_error = !(single_beat || incr_pair || wrap_pair) || !domain_ok;
  assign o_first_half = i_offset[HALF_BIT];
  // the domain of an erroneous request is carried but never counted
  assign o_domain = owner_t'(i_user[DOMAIN_BITS-1:0]);

endmodule
