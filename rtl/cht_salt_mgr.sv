module cht_salt_mgr
  import cht_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_trng_valid,
    output logic                          o_trng_ready,
    input  logic   [TRNG_BITS-1:0]        i_trng_data,
    output salt_t  [          1:0][R-1:0] o_salt,
    output logic                          o_salts_valid,
    output logic                          o_epoch,
    output logic                          o_walking,
    output logic   [         31:0]        o_lfsr_seed,
    output logic                          o_lfsr_load,
    input  logic                          i_rekey_start,
    output logic                          o_rekey_busy,
    output logic                          o_rekey_done,
    output logic                          o_hold,
    input  logic                          i_tag_idle,
    input  logic                          i_restore_idle,
    output logic                          o_walk_valid,
    output bank_t                         o_walk_bank,
    output index_t                        o_walk_set,
    input  logic                          i_walk_issue,
    // only the walk decision fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  dec_t                          i_dec
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [2:0] {
    SALT_DRAW,
    SALT_STEP,
    SALT_INSTALL,
    SALT_IDLE,
    SALT_HOLD,
    SALT_WALK,
    SALT_DRAIN
  } salt_state_e;

  typedef enum logic [1:0] {
    WORD_LEFT_LOW,
    WORD_LEFT_HIGH,
    WORD_RIGHT,
    WORD_SEED
  } word_e;

  localparam int unsigned STEPS = TAG_BITS - 1;
  localparam int unsigned STEP_BITS = $clog2(STEPS);
  localparam int unsigned WORD_BITS = 32;
  localparam logic [STEP_BITS-1:0] LAST_STEP = STEP_BITS'(STEPS - 1);
  localparam bank_t LAST_BANK = bank_t'(R - 1);

  salt_state_e                                     state_r;
  salt_state_e                                     state_nxt;
  word_e                                           word_r;
  word_e                                           word_nxt;
  bank_t                                           draw_bank_r;
  bank_t                                           draw_bank_nxt;
  logic        [STEP_BITS-1:0]                     step_r;
  logic        [STEP_BITS-1:0]                     step_nxt;
  logic        [        R-1:0][SALT_LEFT_BITS-1:0] lfsr_r;
  logic        [        R-1:0][SALT_LEFT_BITS-1:0] lfsr_nxt;
  index_t      [        R-1:0]                     right_r;
  index_t      [        R-1:0]                     right_nxt;
  logic        [WORD_BITS-1:0]                     seed_r;
  logic        [WORD_BITS-1:0]                     seed_nxt;
  salt_t       [          1:0][             R-1:0] salt_r;
  salt_t       [          1:0][             R-1:0] salt_nxt;
  logic                                            salts_valid_r;
  logic                                            epoch_r;
  logic                                            epoch_nxt;
  logic                                            rekeying_r;
  logic                                            rekeying_nxt;
  logic                                            load_r;
  logic                                            load_nxt;
  logic                                            done_r;
  logic                                            done_nxt;

  logic                                            take;
  logic                                            install;
  logic                                            commit;
  logic                                            clear;
  logic                                            walk_start;
  logic                                            walk_done;
  salt_t       [        R-1:0]                     staged;

  assign take = i_trng_valid && o_trng_ready;

  // key streams
  // After STEPS left shifts the low KS_BITS state bits hold s_k[0] for k = STEPS down to 1 and then
  // salt_left[0 .. INDEX_BITS-1], which is the key stream in reverse bit order.
  for (genvar i = 0; i < R; i++) begin : g_staged
    for (genvar k = 0; k < KS_BITS; k++) begin : g_bit
      assign staged[i].ks[k] = lfsr_r[i][KS_BITS-1-k];
    end
    assign staged[i].salt_right = right_r[i];
  end

  // sequence
  always_comb begin
    state_nxt    = state_r;
    rekeying_nxt = rekeying_r;
    step_nxt     = step_r;
    install      = 1'b0;
    commit       = 1'b0;
    clear        = 1'b0;
    unique case (state_r)
      SALT_DRAW: begin
        if (take && word_r == WORD_SEED && i_trng_data != '0) begin
          state_nxt = SALT_STEP;
          step_nxt  = '0;
        end
      end
      SALT_STEP: begin
        step_nxt = step_r + STEP_BITS'(1);
        if (step_r == LAST_STEP) begin
          state_nxt = rekeying_r ? SALT_HOLD : SALT_INSTALL;
        end
      end
      SALT_INSTALL: begin
        install   = 1'b1;
        state_nxt = SALT_IDLE;
      end
      SALT_IDLE: begin
        if (i_rekey_start && salts_valid_r) begin
          state_nxt    = SALT_DRAW;
          rekeying_nxt = 1'b1;
        end
      end
      SALT_HOLD: begin
        if (i_tag_idle) begin
          commit    = 1'b1;
          state_nxt = SALT_WALK;
        end
      end
      SALT_WALK: begin
        if (walk_done) begin
          state_nxt = SALT_DRAIN;
        end
      end
      SALT_DRAIN: begin
        if (i_tag_idle && i_restore_idle) begin
          clear        = 1'b1;
          rekeying_nxt = 1'b0;
          state_nxt    = SALT_IDLE;
        end
      end
      default: state_nxt = SALT_IDLE;
    endcase
  end

  // trng intake
  always_comb begin
    word_nxt      = word_r;
    draw_bank_nxt = draw_bank_r;
    lfsr_nxt      = lfsr_r;
    right_nxt     = right_r;
    seed_nxt      = seed_r;
    if (take) begin
      unique case (word_r)
        WORD_LEFT_LOW: begin
          lfsr_nxt[draw_bank_r][WORD_BITS-1:0] = i_trng_data;
          word_nxt = WORD_LEFT_HIGH;
        end
        WORD_LEFT_HIGH: begin
          lfsr_nxt[draw_bank_r][SALT_LEFT_BITS-1:WORD_BITS] = i_trng_data;
          if (lfsr_r[draw_bank_r][WORD_BITS-1:0] == '0 && i_trng_data == '0) begin
            word_nxt = WORD_LEFT_LOW;
          end else begin
            word_nxt = WORD_RIGHT;
          end
        end
        WORD_RIGHT: begin
          right_nxt[draw_bank_r] = i_trng_data[INDEX_BITS-1:0];
          if (draw_bank_r == LAST_BANK) begin
            word_nxt = WORD_SEED;
          end else begin
            word_nxt      = WORD_LEFT_LOW;
            draw_bank_nxt = draw_bank_r + bank_t'(1);
          end
        end
        WORD_SEED: begin
          seed_nxt = i_trng_data;
          if (i_trng_data != '0) begin
            word_nxt      = WORD_LEFT_LOW;
            draw_bank_nxt = '0;
          end
        end
        default: word_nxt = WORD_LEFT_LOW;
      endcase
    end

    // one lfsr step a cycle in every bank
    if (state_r == SALT_STEP) begin
      for (int i = 0; i < R; i++) begin
        lfsr_nxt[i] = {lfsr_r[i][SALT_LEFT_BITS-2:0], ^(lfsr_r[i] & SALT_LFSR_TAPS)};
      end
    end
  end

  // salt slots by epoch value
  always_comb begin
    salt_nxt  = salt_r;
    epoch_nxt = epoch_r;
    if (install) begin
      salt_nxt[0] = staged;
    end
    if (commit) begin
      salt_nxt[~epoch_r] = staged;
      epoch_nxt          = ~epoch_r;
    end
    if (clear) begin
      salt_nxt[~epoch_r] = '0;
    end
    load_nxt = install || commit;
    done_nxt = clear;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= SALT_DRAW;
      word_r        <= WORD_LEFT_LOW;
      draw_bank_r   <= '0;
      step_r        <= '0;
      lfsr_r        <= '0;
      right_r       <= '0;
      seed_r        <= '0;
      salt_r        <= '0;
      salts_valid_r <= 1'b0;
      epoch_r       <= 1'b0;
      rekeying_r    <= 1'b0;
      load_r        <= 1'b0;
      done_r        <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      word_r        <= word_nxt;
      draw_bank_r   <= draw_bank_nxt;
      step_r        <= step_nxt;
      lfsr_r        <= lfsr_nxt;
      right_r       <= right_nxt;
      seed_r        <= seed_nxt;
      salt_r        <= salt_nxt;
      salts_valid_r <= salts_valid_r || load_r;
      epoch_r       <= epoch_nxt;
      rekeying_r    <= rekeying_nxt;
      load_r        <= load_nxt;
      done_r        <= done_nxt;
    end
  end

  // walker
  assign walk_start = commit;

  cht_salt_walker u_walker (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (walk_start),
      .o_done      (walk_done),
      .o_walk_valid(o_walk_valid),
      .o_walk_bank (o_walk_bank),
      .o_walk_set  (o_walk_set),
      .i_walk_issue(i_walk_issue),
      .i_walk_dec  (i_dec.valid && i_dec.kind == DEC_WALK),
      .i_walk_clean(i_dec.walk_clean),
      .i_dec_bank  (i_dec.bank),
      .i_dec_set   (i_dec.set)
  );

  // outputs
  assign o_trng_ready  = i_rst_n && state_r == SALT_DRAW;
  assign o_salt        = salt_r;
  assign o_salts_valid = salts_valid_r;
  assign o_epoch       = epoch_r;
  assign o_walking     = state_r == SALT_WALK || state_r == SALT_DRAIN;
  assign o_lfsr_seed   = seed_r;
  assign o_lfsr_load   = load_r;
  assign o_rekey_busy  = rekeying_r;
  assign o_rekey_done  = done_r;
  assign o_hold        = state_r == SALT_HOLD || state_r == SALT_DRAIN;

`ifndef SYNTHESIS
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_trng_ready);

  for (genvar i = 0; i < R; i++) begin : g_check
    a_salt_left_nonzero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SALT_STEP || install || commit |-> lfsr_r[i] != '0);
  end

  a_seed_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lfsr_load |-> o_lfsr_seed != '0);
  a_load_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lfsr_load |=> !o_lfsr_load);
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rekey_done |=> !o_rekey_done);
  a_salts_stay_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_salts_valid |=> o_salts_valid);
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rekey_start |-> state_r == SALT_IDLE && o_salts_valid && !o_rekey_busy);
  a_previous_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == SALT_IDLE |-> o_salt[~o_epoch] == '0);
  a_hold_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hold && i_tag_idle && (state_r == SALT_HOLD || i_restore_idle) |=> !o_hold);
  a_epoch_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      i_rst_n
  ) && (o_epoch != $past(
      o_epoch
  ))) |-> $past(
      commit
  ));
  a_walk_while_walking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_walk_valid |-> o_walking && !o_hold);
`endif

endmodule
