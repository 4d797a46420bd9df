# walk_nonalloc_reads_dirty_old

Run with `Vtb --seed 1 walk_nonalloc_reads_dirty_old` on every build (default, r1, r2, r8, small).

## Stimulus

1. Reset, then `WAY_MASK[1] = 0` and `OCC_CAP[2] = 0`, so domains 1 and 2 cannot allocate.
2. Domain 0 (IDs 0x01) writes 300 lines `0x160000 + 0x1F * i` with random partial strobes on both beats, so 300
   lines are dirty in epoch 0. The traffic drains.
3. Memory write latency is set to 1500 to 2000 cycles (B of every writeback), reads stay at 20 to 60 cycles.
4. `CMD.REKEY` is written. Once `STATUS.WALKING` reads 1, domains 1 and 2 read every one of the 300 lines (domain
   `1 + i % 2`, IDs `id_lo + 1 + i % 4`), all issued at once. When each read completes, domain 3 reads the same line.
5. The test polls `STATUS` until `REKEY_BUSY` clears, then checks `REKEY_DONE`, `STATUS.EPOCH`, scans the arrays and
   reads every line again from domain 1.

## Expected

Every read returns the line's written data (reference model). After the walk no line of the old epoch remains, and no
line sits twice. The arbiter assertion `a_starved_walk_first` holds, which the tag pipeline's arbitration rule implies
(a WALK that has waited 16 issue slots goes first).

## Seen

The RTL assertion `cht_llc.u_tag.u_arb.a_starved_walk_first` (cht_tag_arb.sv line 144) fails during the walk on every
build, and the test stops there.

| Build   | Cycle of the failure |
|---------|----------------------|
| default | 8691                 |
| r1      | 10737                |
| r2      | 7450                 |
| r8      | 6830                 |
| small   | 8057                 |

Downstream writes just before the failure on the default build (the writeback buffer is full of walker writebacks
waiting for a slow B; entry 1 is freed at cycle 8601 and the assertion fires 90 cycles later):

```
[8313] dn B id 6 line 000001622c1 resp 0
[8481] dn B id 7 line 00000161bda resp 0
[8481] dn AW id 6 line 000001623b9
[8509] dn AW id 7 line 00000161f00
[8601] dn B id 1 line 00000161857 resp 0
[8691] assertion a_starved_walk_first fails
```

The trace is printed with `--verbose`. With RTL assertions off (`CHT_RTL_ASSERT_OFF=1`, a diagnostic run only) every
other check of the test passes on every build: all 600 reads match the model, the walk ends, no old-epoch line is left.
