Protocol models
===============

Two Murphi models check the ordering and replay rules of the MSHR file, the tag pipeline and the writeback buffer before
their RTL is written. The message model, ``model/cht_msg.m``, treats every pipeline op and every memory response as one
atomic step and explores all their interleavings. The pipeline model, ``model/cht_pipe.m``, runs the tag pipeline, the
MSHR file and the data path cycle by cycle with the tables and timing of the Microarchitecture document. Both describe the
design with the first two rules of the section on rules settled by the models.

``make model`` runs both through ``make -C model``. The Makefile translates each model with rumur (four threads, deadlock
detection in the ``stuck`` mode), compiles the verifier with ``gcc -O2 -mcx16``, and runs it under a 300-second limit. A
model that reports an error, does not finish, or ends without ``No error found`` fails the target. Generated code and logs go
to ``build/model``. ``make -C model as-written`` rebuilds each model with one rule as first written and passes only if the
checker reproduces the counterexample of that rule. ``make -C model broken`` shows that the checks can fail. None of these
targets is part of CI.

Message model
-------------

The message model holds two lines that map to one set of one way in both epochs, so every fill evicts and an old-epoch line
shares the way with the new epoch. Upstream requests are reads, partial-line writes and full-line writes from two domains.
Domain 0 may allocate and domain 1 has an empty way mask, so its FILLs do not allocate. All reads share one order bucket and
all writes share another, which is the case of one ID or of two IDs with equal low bits. Each domain has an ingress queue,
and the upstream port refuses a request while its bucket has a request queued for the other domain.

The MSHR file has entries in the states PROBE, MISS, READY, FILLQ, FILLING, WAIT, HELD and DRAIN with target lists, the
per-bucket issue and done counters, WAIT chains with predecessor and line tail, the global entry count, and the fill buffer
with its dirty and error bits. The writeback buffer takes victims first without a known address, announces each line in
any order (``wb_set``), sends AW only behind older writebacks of the same line, and takes B responses in any order. Memory
answers reads in any order, and one read in a run may fail with SLVERR. One re-key flips the epoch once the pipeline is idle,
the walker writes back or invalidates the old-epoch line, and misses during the walk allocate PROBE entries that take one
PROBE_OLD pass. A FILL issues in one step and decides in a later one, and other decisions may fall between the two.

=================== ===== ==============================================
Size                Value Meaning
=================== ===== ==============================================
``NREQ``            3     upstream requests in one run
``MSHRS``           3     MSHR entries and global entry count
``TARGETS``         2     targets per line entry
``WBS``             2     writeback entries
``QDEPTH``          1     ingress queue per domain
``RQDEPTH``         1     R queue and B queue lines
``ERRORS``          1     failed memory reads in one run
=================== ===== ==============================================

The message model leaves out cycle timing, the arbiter's priority and the data command queue, so it cannot show starvation
or a bypass fault. It has no erroneous upstream requests, no B error responses, no quotas or domain tokens beyond the global
entry count, no PLRU or occupancy caps, one bank, and a single re-key. Address restoration is one step that may come at any
time before the walk ends. Response space is one line a direction, and the MSHR file needs one free line to serve. The
model first ran with ingress queues of two, response queues of two lines and B error responses. It then took 6.4 million
states and ran past five minutes on a loaded host, and was cut to the sizes above.

Pipeline model
--------------

The pipeline model has one bank with one set of one way and the same two lines. Each ``clock`` step is one cycle. The
arbiter issues at most one op (FILL, then REPLAY, then NEW) when its reservations are free, and no op in the cycle two after
a FILL. Ops pass the hash stage, read the 1RW tag row and the 1R1W state row in stage 3, and decide in stage 4 on the row
with the stage-5 bypass (tag and state) and the stage-6 bypass (state). The decision updates the MSHR file, the order
counters and the line CAM at the end of stage 4. Stage 5 writes the tag and state rows and queues the data command, and the
pipeline command enters the queue before the MSHR command of the same cycle. The data path executes one command at a time
with one array access a cycle, and a read-merge-write or a FILL with a dirty victim holds the queue for a second cycle while
its write lands. A victim's line becomes known to the MSHR file when the data path writes its writeback entry.

The MSHR file picks the lowest ready entry for its one command a cycle and issues memory reads as soon as their hazards
clear. Domain 1 has an empty way mask as in the message model. Requests arrive into one ingress queue, memory answers reads
and writes after any delay, one read in a run may fail, and the upstream queues drain at any time.

=================== ===== ==============================================
Size                Value Meaning
=================== ===== ==============================================
``NREQ``            3     upstream requests in one run
``MSHRS``           3     MSHR entries and global entry count
``TARGETS``         2     targets per line entry
``WBS``             2     writeback entries
``INQ``             2     ingress queue
``RQDEPTH``         2     R queue and B queue lines
``DQ``              3     data command queue entries
``ERRORS``          1     failed memory reads in one run
=================== ===== ==============================================

The pipeline model leaves out the re-key, so it has no PROBE, PROBE_OLD or WALK op and no second epoch. It has one
ingress queue instead of admission over domains, deterministic arbitration by entry index, no erroneous requests, no B
error responses, no quotas and no replacement state. It checks no latency or throughput figure.

Properties
----------

======================= ====================================================================================
Property                Check
======================= ====================================================================================
ownership               A line is valid in the way (either epoch) or held with data by a line entry, never
                        both. At most one line entry per line. A MISS entry's line is not cached. An op never
                        finds the MSHR file full. A FILL never finds its own line installed.
data                    The value of a line is a counter of the writes ordered before it, and the order is
                        the decision order. Every read response carries that value, every partial write merges
                        into it, and once everything is idle the cache or memory holds the last write.
order                   Within a bucket, responses leave in AXI request order and in ticket order.
downstream              No memory read of a line is issued while a writeback of that line is in flight, and
                        no writeback of a line starts while a read of it is outstanding.
pipeline                The compare stage sees every tag and state write of every op ahead of it, and the tag
                        bank is never read in the cycle of a FILL's tag write (pipeline model only).
messages                Memory data for an entry that issued no read, a FILL decision for an entry that is not
                        FILLING or has an unserved target, and a fill buffer release for an entry that is not
                        in DRAIN are errors.
deadlock                No reachable state lacks an enabled rule except the one where every request has
                        answered (rumur ``stuck`` detection). From every reachable state a state with every
                        accepted request answered can be reached (rumur ``liveness``).
======================= ====================================================================================

Results
-------

Measured with ``make -C model`` on a shared eight-core host, four verifier threads.

============== ============ ============== ==========
Model          States       Rules fired    Time (s)
============== ============ ============== ==========
``cht_msg``    4,669,243    17,350,811     210
``cht_pipe``   1,237,181    2,706,323      44
============== ============ ============== ==========

Earlier runs on the same host took 188 s and 41 s. Both report no error. ``make -C model broken`` breaks one rule in a copy of a model and passes only if the checker reports
the expected fault for each of the following.

===================================================== ========== ===========================================
Rule broken                                           Model      Fault reported
===================================================== ========== ===========================================
a NEW request ignores the line's WAIT tail            both       deadlock or liveness
a FILLING entry accepts targets                       message    data or message
a PROBE_OLD hit moves the line in clean               message    last write lost at rest
the MSHR file ignores known writebacks                message    memory read during a writeback
the walk ends with restorations pending               message    memory read during a writeback
the cross-domain guard of the upstream port is off    message    order
PROBE_OLD never hits                                  message    ownership or data
no FILL bubble                                        pipeline   tag bank read in a tag write cycle
no stage-5 tag bypass                                 pipeline   compare stage misses a write
no stage-6 state bypass                               pipeline   compare stage misses a write
===================================================== ========== ===========================================

Rules settled by the models
---------------------------

The first two rules fix counterexamples of the design as written, and ``make -C model as-written`` reproduces both. The
others settle what the Microarchitecture document leaves open.

#. A line entry records the writeback entries that are reserved but have not announced their line when it allocates and
   again when its PROBE_OLD misses. It issues neither its memory read nor its FILL until each of them has announced its line
   or been released. Without it, a non-allocating write's writeback or an evicted dirty line is still in the data command
   queue when a later miss to the same line decides, and the miss reads stale memory. The check again at PROBE_OLD covers a
   WALK that writes the line back between the PROBE entry's allocation and its probe.
#. An entry in FILLQ accepts no targets. A request that misses on it waits on it and replays when its FILL decides.
   Without it, a request that decides in the cycle the FILL issues joins the entry on the registered MSHR state, and the
   FILL installs the line without serving it.
#. The line CAM does not match an entry in DRAIN. A miss to that line allocates a new entry.
#. An entry whose memory read failed accepts no targets. A request to its line waits on it and replays when it is freed.
#. When the last target's service and a merge meet at one edge, the entry stays READY, because the last-target test uses
   the target count that includes the merge.
#. A line entry keeps its allocating request's domain token and entry count until it is FREE, after DRAIN. A HELD or WAIT
   entry keeps its own request's.
#. A WAIT entry that replays and allocates becomes the line entry or the HELD entry itself.
#. The FILL of an entry uses the domain of its target 0.
#. A REPLAY in flight leaves its entry in WAIT without a predecessor, so a WAIT entry behind it keeps waiting until the
   replay decides.
#. A due pipeline push commits its bucket's done counter at the end of the compare cycle, and an MSHR push at the end of
   the cycle its command is queued. A same-bucket hit one cycle behind a due hit is therefore due as well.
#. A FILL whose victim is clean, or that bypasses a clean line, releases its writeback reservation at its decision.

Review coverage
---------------

============================================================= ============= ===============================================
Failing case                                                  Model         How
============================================================= ============= ===============================================
FILL's tag write seen late by the op behind it                pipeline      bypass and tag port checks, ownership
Partial-write merge overtaken by a later read or write        pipeline      data check through the data command queue
Second writeback of a line overtakes the first                message       B in any order, downstream and data checks
Same-ID requests of two domains answered out of order         message       order check with the cross-domain guard
Same-ID chain of waiting requests hangs                       both          deadlock and liveness, order check
Same-ID hit stream loses read-hit rate                        none          a measurement, not modelled
Two requests to one old-epoch line fill it twice              message       ownership and data checks during the walk
Miss in flight across the epoch flip lands in the wrong set   message       partly, fills use the epoch of their decision
Quota rewrite oversubscribes the MSHR file                    both          partly, global entry count only
Response space held while memory is read                      both          small response queues, liveness
FILL bubble missing from the miss slot count                  pipeline      tag port check with the bubble
Primed-set count biased by replacement history                none          a test procedure, not modelled
Replayed request joins a target list behind a younger one     both          liveness fails without the WAIT tail rule
FILL reserving response space for all targets deadlocks       both          targets served singly, liveness
Dirty old-epoch line dropped by a non-allocating FILL         message       data at rest fails if moved in clean
WALK victims invalid before their addresses are known         both          downstream check, led to rule 1
Write-miss traffic keeps the walker from writeback entries    none          no arbiter priority in the message model and
                                                                            no walker in the pipeline model
============================================================= ============= ===============================================
