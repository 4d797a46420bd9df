module cht_cov_salt
  import cht_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rekey_busy,
    /* verilator lint_off UNUSEDSIGNAL */
    input dec_t i_dec,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_draw,
    input logic i_step,
    input logic i_install,
    input logic i_idle,
    input logic i_hold,
    input logic i_walk,
    input logic i_drain
);

  logic draw;
  logic step;
  logic new_op;
  logic replay_op;
  logic fill_op;
  logic probe_op;
  logic walk_op;
  logic reset_edge;

  // the reset of the previous cycle marks the first reset cycle, and starts low because the
  // testbench starts in reset
  /* verilator lint_off PROCASSINIT */
  logic rst_n_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  assign reset_edge = rst_n_r && !i_rst_n;

  // re-key phases, drawing and stepping also run once after reset
  assign draw = i_draw && i_rekey_busy;
  assign step = i_step && i_rekey_busy;

  // op kinds at the decision
  assign new_op = i_dec.valid && i_dec.op == OP_NEW;
  assign replay_op = i_dec.valid && i_dec.op == OP_REPLAY;
  assign fill_op = i_dec.valid && i_dec.op == OP_FILL;
  assign probe_op = i_dec.valid && i_dec.op == OP_PROBE_OLD;
  assign walk_op = i_dec.valid && i_dec.op == OP_WALK;

  // phase and op kind
  c_draw_new :
  cover property (@(posedge i_clk) i_rst_n && draw && new_op);
  c_draw_replay :
  cover property (@(posedge i_clk) i_rst_n && draw && replay_op);
  c_draw_fill :
  cover property (@(posedge i_clk) i_rst_n && draw && fill_op);
  c_draw_probe_old :
  cover property (@(posedge i_clk) i_rst_n && draw && probe_op);
  c_draw_walk :
  cover property (@(posedge i_clk) i_rst_n && draw && walk_op);
  c_step_new :
  cover property (@(posedge i_clk) i_rst_n && step && new_op);
  c_step_replay :
  cover property (@(posedge i_clk) i_rst_n && step && replay_op);
  c_step_fill :
  cover property (@(posedge i_clk) i_rst_n && step && fill_op);
  c_step_probe_old :
  cover property (@(posedge i_clk) i_rst_n && step && probe_op);
  c_step_walk :
  cover property (@(posedge i_clk) i_rst_n && step && walk_op);
  c_hold_new :
  cover property (@(posedge i_clk) i_rst_n && i_hold && new_op);
  c_hold_replay :
  cover property (@(posedge i_clk) i_rst_n && i_hold && replay_op);
  c_hold_fill :
  cover property (@(posedge i_clk) i_rst_n && i_hold && fill_op);
  c_hold_probe_old :
  cover property (@(posedge i_clk) i_rst_n && i_hold && probe_op);
  c_hold_walk :
  cover property (@(posedge i_clk) i_rst_n && i_hold && walk_op);
  c_walk_new :
  cover property (@(posedge i_clk) i_rst_n && i_walk && new_op);
  c_walk_replay :
  cover property (@(posedge i_clk) i_rst_n && i_walk && replay_op);
  c_walk_fill :
  cover property (@(posedge i_clk) i_rst_n && i_walk && fill_op);
  c_walk_probe_old :
  cover property (@(posedge i_clk) i_rst_n && i_walk && probe_op);
  c_walk_walk :
  cover property (@(posedge i_clk) i_rst_n && i_walk && walk_op);
  c_drain_new :
  cover property (@(posedge i_clk) i_rst_n && i_drain && new_op);
  c_drain_replay :
  cover property (@(posedge i_clk) i_rst_n && i_drain && replay_op);
  c_drain_fill :
  cover property (@(posedge i_clk) i_rst_n && i_drain && fill_op);
  c_drain_probe_old :
  cover property (@(posedge i_clk) i_rst_n && i_drain && probe_op);
  c_drain_walk :
  cover property (@(posedge i_clk) i_rst_n && i_drain && walk_op);

  // reset in each state
  c_reset_in_draw :
  cover property (@(posedge i_clk) reset_edge && i_draw);
  c_reset_in_step :
  cover property (@(posedge i_clk) reset_edge && i_step);
  c_reset_in_install :
  cover property (@(posedge i_clk) reset_edge && i_install);
  c_reset_in_idle :
  cover property (@(posedge i_clk) reset_edge && i_idle);
  c_reset_in_hold :
  cover property (@(posedge i_clk) reset_edge && i_hold);
  c_reset_in_walk :
  cover property (@(posedge i_clk) reset_edge && i_walk);
  c_reset_in_drain :
  cover property (@(posedge i_clk) reset_edge && i_drain);

endmodule
