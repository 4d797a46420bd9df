module cht_up_admit_formal
  import cht_pkg::*;
#(
    localparam int unsigned PARTS = DOMAINS + 1,
    localparam int unsigned PART_BITS = $clog2(PARTS)
) (
    input logic                                             i_clk,
    input logic                                             i_rst_n,
    input logic   [             PARTS-1:0]                  i_rd_head,
    input logic   [             PARTS-1:0]                  i_wr_head,
    input logic   [$clog2(RQ_LINES+1)-1:0]                  i_r_free,
    input logic   [$clog2(BQ_DEPTH+1)-1:0]                  i_b_free,
    input logic   [           DOMAINS-1:0][ QUOTA_BITS-1:0] i_quota,
    input logic   [           DOMAINS-1:0][WEIGHT_BITS-1:0] i_weight,
    input logic                                             i_issue,
    input dec_t                                             i_dec,
    input logic                                             i_release_valid,
    input logic                                             i_release_error,
    input owner_t                                           i_release_domain
);

  logic                                 started_r = 1'b0;
  logic [  DOMAINS-1:0][QUOTA_BITS-1:0] in_use;
  logic                                 valid;
  logic [PART_BITS-1:0]                 part;
  logic                                 is_write;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // every trace starts in reset
  m_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // Quotas, weights, heads and returns are free inputs. The checker bound to the unit states what
  // the tag pipeline and the MSHR file guarantee about returns.
  cht_up_admit u_admit (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_head       (i_rd_head),
      .i_wr_head       (i_wr_head),
      .i_r_free        (i_r_free),
      .i_b_free        (i_b_free),
      .i_quota         (i_quota),
      .i_weight        (i_weight),
      .o_in_use        (in_use),
      .o_valid         (valid),
      .o_part          (part),
      .o_is_write      (is_write),
      .i_issue         (i_issue),
      .i_dec           (i_dec),
      .i_release_valid (i_release_valid),
      .i_release_error (i_release_error),
      .i_release_domain(i_release_domain)
  );

endmodule
