module cht_salt_walker
  import cht_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_start,
    output logic   o_done,
    output logic   o_walk_valid,
    output bank_t  o_walk_bank,
    output index_t o_walk_set,
    input  logic   i_walk_issue,
    input  logic   i_walk_dec,
    input  logic   i_walk_clean,
    input  bank_t  i_dec_bank,
    input  index_t i_dec_set
);

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_OFFER,
    WALK_WAIT
  } walk_state_e;

  localparam bank_t LAST_BANK = bank_t'(R - 1);
  localparam index_t LAST_SET = index_t'(SETS - 1);

  walk_state_e state_r;
  walk_state_e state_nxt;
  bank_t       bank_r;
  bank_t       bank_nxt;
  index_t      set_r;
  index_t      set_nxt;
  logic        done_nxt;

  always_comb begin
    state_nxt = state_r;
    bank_nxt  = bank_r;
    set_nxt   = set_r;
    done_nxt  = 1'b0;
    unique case (state_r)
      WALK_IDLE: begin
        if (i_start) begin
          state_nxt = WALK_OFFER;
          bank_nxt  = '0;
          set_nxt   = '0;
        end
      end
      WALK_OFFER: begin
        if (i_walk_issue) begin
          state_nxt = WALK_WAIT;
        end
      end
      WALK_WAIT: begin
        if (i_walk_dec) begin
          state_nxt = WALK_OFFER;
          if (i_walk_clean) begin
            if (set_r != LAST_SET) begin
              set_nxt = set_r + index_t'(1);
            end else if (bank_r != LAST_BANK) begin
              set_nxt  = '0;
              bank_nxt = bank_r + bank_t'(1);
            end else begin
              state_nxt = WALK_IDLE;
              done_nxt  = 1'b1;
            end
          end
        end
      end
      default: state_nxt = WALK_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= WALK_IDLE;
      bank_r  <= '0;
      set_r   <= '0;
      o_done  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      bank_r  <= bank_nxt;
      set_r   <= set_nxt;
      o_done  <= done_nxt;
    end
  end

  assign o_walk_valid = state_r == WALK_OFFER;
  assign o_walk_bank  = bank_r;
  assign o_walk_set   = set_r;

`ifndef SYNTHESIS
  a_issue_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_issue |-> o_walk_valid);
  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_walk_dec |-> state_r == WALK_WAIT);
  a_walk_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_dec |-> i_dec_bank == bank_r && i_dec_set == set_r);
  a_set_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_dec && i_walk_clean && !done_nxt |=>
      (set_r == $past(
      set_r
  ) + index_t'(1) && bank_r == $past(
      bank_r
  )) || (set_r == '0 && bank_r == $past(
      bank_r
  ) + bank_t'(1)));
  a_set_repeat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_dec && !i_walk_clean |=> o_walk_valid && $stable(
      set_r
  ) && $stable(
      bank_r
  ));
  a_offer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_valid && !i_walk_issue |=> o_walk_valid && $stable(
      set_r
  ) && $stable(
      bank_r
  ));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == WALK_IDLE);
`endif

endmodule
