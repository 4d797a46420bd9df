# walk_progress_under_write_misses

Run with `Vtb --seed 1 walk_progress_under_write_misses` on every build.

## Stimulus

1. Reset. Every domain `d` gets its own ways, `WAY_MASK[d]` = `WAYS / DOMAINS` bits starting at bit
   `d * WAYS / DOMAINS`. Every domain except the last gets `OCC_CAP = 48`, so each of its misses evicts one of its own
   lines once it holds 48.
2. The last domain writes 600 lines `0x200000 + 0x35 * i` (odd `i` whole lines, even `i` random partial strobes), which
   stay dirty in its own ways. The traffic drains.
3. Memory read and write latency are both 40 to 60 cycles.
4. Every other domain streams writes to fresh lines (70% whole-line, 30% partial), at most 8 outstanding per domain,
   for 4000 cycles, then `CMD.REKEY` is written while the streams go on.

## Expected

The re-key ends within a bound derived from the microarchitecture's arbitration rule. The walk needs one WALK per set
and one more per dirty line, `R * SETS + 600` ops. Each WALK waits at most 16 issue slots (at most two cycles each
with FILL bubbles) plus five cycles to its decision, and each dirty line adds one writeback latency (60 + 20 cycles).
With 2000 cycles for the salt draw, the bound is 147976 cycles on the default build and 223752 on the small build.
The assertion `a_starved_walk_first` holds.

## Seen

The RTL assertion `cht_llc.u_tag.u_arb.a_starved_walk_first` fails during the walk on every build (default at cycle
13394, r1 at 15041, r2 at 14025, r8 at 13331, small at 13898), and the test stops there.

With RTL assertions off (diagnostic run only) the re-key ends under the traffic on every build: 115142 cycles on
default, 117322 on r1, 115972 on r2, 113412 on r8, 215242 on small, each below its bound, and every read and
writeback matches the model.
