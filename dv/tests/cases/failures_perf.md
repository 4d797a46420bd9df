# Performance test failures

## perf_isolation_shared_ids: victim hits slowed by the thrashing domain's misses

- Test: `Vtb perf_isolation_shared_ids` (default build, seed 1).
- Stimulus: domain 0 reads at random over 2,048 lines with `OCC_CAP` 512 (four times its cap), way mask
  0x00FF, MSHR quota 8, at most 8 outstanding, IDs 0 to 63. Domain 1 warms 1,024 lines with way mask 0xFF00,
  then reads 8,000 times at random over them with at most 4 outstanding, IDs 64 to 127. Both domains use
  every value of `ID[3:0]`. Memory answers reads in 100 to 160 cycles. `RREADY` is driven with probability 0.5
  for 400 of every 2,000 cycles. The standalone run is the same without domain 0's traffic.
- Expected: domain 1 keeps at least 99% of its standalone hit rate, measured both from `HIT_COUNT` and
  `MISS_COUNT` and from observed latencies (a read whose first beat comes sooner than memory can answer is a
  hit).
- Seen: the registers give 8,000 hits and 0 misses in both runs (kept 100%). From latencies, 6,633 of 8,000
  reads (82.9%) are hits, against 100% standalone, so 82.9% is kept. The victim's ARVALID to first beat is
  p50 9 and p99 162 cycles, against p99 17 standalone. Admission wait, from the victim's ARVALID to the request's
  issue into the tag pipeline, is p99 4 cycles.
- `perf_isolation` runs the same stimulus with disjoint buckets (domain 0 on `ID[3:0]` 0 to 7, domain 1 on 8 to 15),
  and every figure passes: latency hit rate 100%, ARVALID to first beat p99 24 cycles.
- Reading: the interface orders responses by `ID[3:0]` across domains, so a victim hit that shares a bucket
  with an older miss of the thrashing domain waits for that miss's memory read. This follows the
  specification (same-ID order section) but lets one domain delay another's hits by a memory latency, which
  both breaks the latency-based hit rate and gives the thrashing domain a timing channel into the victim's
  requests. A fix needs a specification change, for example order tickets per domain and bucket, with the
  port holding a request whose `ID[3:0]` matches a request of another domain that is still outstanding.
