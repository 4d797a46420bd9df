# dom_wrr_weights

Run with `Vtb --seed 1 dom_wrr_weights` on the default and small builds.

## Stimulus

1. Reset. `MSHR_QUOTA` is 0 for every domain except 0 and 1, which get `MSHRS / 2` each, so tokens never limit them.
2. Domain 0 reads 64 lines `0x800000 + 0x13 * i` and domain 1 writes 64 whole lines `0x900000 + 0x17 * i`, so every
   later request of either domain hits.
3. Domain 0 issues single-beat reads (INCR, AxLEN 0, AxSIZE 5) of its lines on the AR channel, IDs 0 to 15 in turn.
   Domain 1 issues single-beat writes of its lines (WSTRB all ones) on the AW channel, IDs 16 to 31 in turn. Each master
   has up to 48 requests outstanding and always keeps at least 8 more waiting behind its channel. R and B are always
   ready. The two domains use different channels, so the port's head-of-line stall of one channel does not couple
   them.
4. Each domain alone for 4000 cycles, then weights (`WEIGHT[0]:WEIGHT[1]`) 1:1, 3:1 and 1:3, each with 500 cycles to
   settle and a 4000-cycle window in which the completions (last R beat, B) of each domain are counted.

## Expected

Both domains always have a request ready: their ingress queues never run dry (the masters never run out of requests,
and the AR and AW handshakes keep pace with admission), both have tokens, and each domain alone completes more than
the share it gets in the shared phases (domain 0 alone 3422, domain 1 alone 1996 per 4000 cycles). Admission is
weighted round-robin and a domain keeps the grant for up to `WEIGHT` consecutive admissions, so the admission pattern
is 3 of domain 0 and 1 of domain 1 at 3:1, and the completion counts over the window are in the ratio of the weights,
within 10%.

## Seen

Both builds give the same counts.

| Weights | Domain 0 | Domain 1 | Ratio |
|---------|----------|----------|-------|
| 1:1     | 1334     | 1333     | 1.001 |
| 3:1     | 1715     | 1143     | 1.500 |
| 1:3     | 572      | 1714     | 0.334 |

The 3:1 window reaches only 3:2. The same 3:2 split (1714:1143) appears for weights 2:1, 4:1, 8:1, 4:2 and 6:2, while
3:2, 2:3 and 1:3 are exact. In a traced 3:1 window the pattern repeats every 14 cycles. Domain 0's first R beats fall
on offsets 0, 1, 2, 5, 8 and 11 and domain 1's B responses on offsets 3, 6, 9 and 12, which is one run of three
admissions of domain 0 followed by single admissions alternating with domain 1 (A A A B A B A B A B), while the AR
channel presented a domain 0 request in every cycle. After the first run domain 0 no longer keeps the grant for three
admissions, although nothing visible at the ports makes it not ready.
