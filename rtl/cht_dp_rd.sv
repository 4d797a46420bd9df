module cht_dp_rd
  import cht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // fill buffer write port taken by a command
    input logic i_busy,

    // downstream read data
    input  logic                 i_m_rvalid,
    output logic                 o_m_rready,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the low bits of rid name an entry, rlast is checked against the beat count
    input  logic [  ID_BITS-1:0] i_m_rid,
    input  logic [DATA_BITS-1:0] i_m_rdata,
    input  logic [          1:0] i_m_rresp,
    input  logic                 i_m_rlast,
    /* verilator lint_on UNUSEDSIGNAL */

    // fill buffer half write
    output logic                      o_beat_we,
    output mshr_idx_t                 o_beat_entry,
    output logic                      o_beat_half,
    output logic      [DATA_BITS-1:0] o_beat_data,

    // both beats in
    output logic      o_fill_done_valid,
    output mshr_idx_t o_fill_done_entry,
    output logic      o_fill_done_err
);

  logic                  ready_r;
  logic                  r_fire;
  mshr_idx_t             entry;
  logic                  beat_err;
  logic      [MSHRS-1:0] beat_r;
  logic      [MSHRS-1:0] err_r;
  logic                  done_valid_r;
  mshr_idx_t             done_entry_r;
  logic                  done_err_r;

  assign o_m_rready   = ready_r && !i_busy;
  assign r_fire       = i_m_rvalid && o_m_rready;
  assign entry        = i_m_rid[MSHR_BITS-1:0];
  assign beat_err     = i_m_rresp[1];

  // beat into its half
  assign o_beat_we    = r_fire;
  assign o_beat_entry = entry;
  assign o_beat_half  = beat_r[entry];
  assign o_beat_data  = i_m_rdata;

  // beat count and error per entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r      <= 1'b0;
      beat_r       <= '0;
      err_r        <= '0;
      done_valid_r <= 1'b0;
    end else begin
      ready_r      <= 1'b1;
      done_valid_r <= r_fire && beat_r[entry];
      if (r_fire) begin
        beat_r[entry] <= !beat_r[entry];
        err_r[entry]  <= !beat_r[entry] && beat_err;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_fire) begin
      done_entry_r <= entry;
      done_err_r   <= err_r[entry] || beat_err;
    end
  end

  assign o_fill_done_valid = done_valid_r;
  assign o_fill_done_entry = done_entry_r;
  assign o_fill_done_err   = done_err_r;

`ifndef SYNTHESIS
  a_rid_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |-> (i_m_rid < ID_BITS'(MSHRS)));
  a_rlast_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_fire |-> (i_m_rlast == beat_r[entry]));
  a_rready_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_m_rready);
`endif

endmodule
