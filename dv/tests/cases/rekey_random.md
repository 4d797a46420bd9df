# rekey_random

Run with `Vtb --seed 1 rekey_random` on every build.

## Stimulus

Four requesters (domains 0 to 3, 12 outstanding each, R ready 0.7, B ready 0.8) run 12000 random requests over 3000
lines: 40% writes, narrow, wrap and partial beats, 2% erroneous requests, 2% exclusive. Domain 1 has two ways, domain 2
an occupancy cap of 40, domain 3 no ways. Memory reads take 10 to 150 cycles, writes 5 to 150, read beats interleave.
The TRNG offers a word with probability 0.3. After every 1500 cycles of traffic a re-key is started and the traffic
runs on until `REKEY_BUSY` clears. The arrays are scanned once every 1000 cycles while the walk runs, and after each
re-key the salts derived from the TRNG log, `REKEY_DONE`, `STATUS.EPOCH` and the absence of old-epoch lines are
checked.

## Expected

Every check holds and every RTL assertion holds.

## Seen

The RTL assertion `cht_llc.u_tag.u_arb.a_starved_walk_first` fails during the first walk on every build (default at
cycle 8385, r1 at 21309, r2 at 19862, r8 at 20588, small at 18735).

With RTL assertions off (diagnostic run only) the test runs to its end on every build with no other error: three
re-keys (two on small), the longest 17977 cycles on default, about 7000 reads and 1500 to 2000 writebacks checked
against the model.
