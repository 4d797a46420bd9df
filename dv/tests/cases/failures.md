# Top-level test failures

Each case gives the test, its stimulus, what the reference model expects and what the design did.
Commands run from the repository root.

## random_rekey: arbiter assertion a_starved_walk_first

Status: passes in every build since the change of `cht_tag_arb.sv`; kept as a record.

- Command: `dv/run_tests.sh default random_rekey` (seed 1; seeds 2 and 3 fail the same way).
- Stimulus: four requesters with random traffic (4,000-line pool, 2% erroneous requests, R/B and
  memory backpressure, domain 1 on two ways, domain 2 capped at 48 lines, domain 3 without ways),
  TRNG valid half of the cycles. About 3,000 cycles after INIT_DONE the test writes `CMD.REKEY`
  and keeps the traffic running.
- Expected: the re-key runs under traffic and every request completes with the model's data.
- Seen: `cht_tag_arb.sv: Assertion failed in TOP.cht_llc.u_tag.u_arb.a_starved_walk_first` at
  cycle 3726 (seed 1), 4194 (seed 2), 14323 (seed 3), during the first re-key walk.
- Also at R=1: `dv/run_tests.sh r1 random_rekey` stops at cycle 7507 with the same assertion.
- With assertions off (`build/tb_default/Vtb --no-assert --seed N random_rekey`, N = 1, 2, 3) the
  two re-keys of the run complete, REKEY_DONE is set, and every read, writeback, array scan and
  data-array check agrees with the model. So either the walk is starved for longer than the
  arbiter's rule allows without a functional effect in these runs, or the assertion is stricter than
  the rule in the microarchitecture (WALK first once it has waited `WALK_STARVE_SLOTS` issue slots).

## reset_short and reset_first_cycle: assertion a_epoch_at_commit after a one-cycle reset

Status: open in every build.

- Command: `dv/run_tests.sh default reset_short` (also `SEED=3 dv/run_tests.sh <config> reset_first_cycle`
  and seed 4, in every one of the five builds).
- Stimulus: power-up with every register and RAM bit random (Verilator `--x-initial unique`, random
  seed from the test seed), `i_rst_n` low for exactly one clock edge, then high, with a read and a
  full-line write valid from the first cycle after reset. reset_short repeats this for 8 seeds each
  with resets of 1, 2 and 3 cycles.
- Expected: the interface gives no minimum reset length; the block initializes (INIT_DONE) and
  serves the requests.
- Seen: `cht_salt_mgr.sv: Assertion failed in TOP.cht_llc.u_salt.a_epoch_at_commit` at the first
  edge after reset is released, for 5 of 8 seeds with a one-cycle reset (test seeds 1001, 1002,
  1003, 1006, 1007). Resets of two and three cycles pass for every seed. With assertions off
  (`Vtb --no-assert reset_short reset_first_cycle`) both tests pass every model check, so the
  assertion either looks at state from before the reset or something in the salt manager needs a
  second reset cycle.
