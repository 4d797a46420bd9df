Protocol models
===============

Two Murphi models check the ordering and replay rules of the MSHR file, the tag pipeline and the writeback buffer. The
message model, ``model/cht_msg.m``, treats every pipeline op and every memory response as one atomic step and explores all
their interleavings. The pipeline model, ``model/cht_pipe.m``, runs the tag pipeline, the MSHR file and the data path cycle
by cycle with the tables and timing of the Microarchitecture document. Both describe the design as the RTL implements it,
with the rules listed under rules settled by the models.

``make model`` runs both through ``make -C model``. The Makefile translates each model with rumur (four threads, deadlock
detection in the ``stuck`` mode), compiles the verifier with ``gcc -O2 -mcx16``, and runs it under a 300-second limit. A
model that reports an error, does not finish, or ends without ``No error found`` fails the target. Generated code and logs go
to ``build/model``. ``make -C model as-written`` rebuilds a model with one of the first two settled rules as first
written and passes only if the checker reproduces the counterexample of that rule. ``make -C model broken`` shows that the
checks can fail. None of these targets is part of CI.

Message model
-------------

The message model holds two lines that map to one set of one way in both epochs, so every fill evicts and an old-epoch line
shares the way with the new epoch. Upstream requests are reads, partial-line writes and full-line writes from two domains.
Domain 0 may allocate and domain 1 has an empty way mask, so its FILLs do not allocate. All reads share one order bucket and
all writes share another, which is the case of one ID or of two IDs with equal low bits. Each domain has an ingress queue,
and the upstream port refuses a request while its bucket has a request queued for the other domain.

The MSHR file has entries in the states PROBE, MISS, READY, FILLQ, FILLING, WAIT, HELD and DRAIN with target lists, the
per-bucket issue and done counters, WAIT chains with predecessor and line tail, the global entry count, and the fill buffer
with its dirty and error bits. The decision that evicts a dirty line (FILL, FILL_BYPASS or WALK) puts it into a writeback
entry and announces its line (``wb_set``) in the same step, so every later decision sees the writeback. The writeback
buffer sends AW only behind older writebacks of the same line and takes B responses in any order. Memory answers reads in
any order, and one read in a run may fail with SLVERR. One re-key flips the epoch once the pipeline is idle, the walker
writes back or invalidates the old-epoch line, and misses during the walk allocate PROBE entries that take one PROBE_OLD
pass. A FILL issues in one step and decides in a later one, and other decisions may fall between the two. A request may
merge into an entry in FILLQ, which returns it to READY. Merge and FILL issue are separate steps here, so the cycle in
which both meet is left to the pipeline model.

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
entry count, no PLRU or occupancy caps, one bank, and a single re-key. Response space is one line a direction, and the MSHR
file needs one free line to serve. The sizes above keep a run under five minutes on a loaded host.

Pipeline model
--------------

The pipeline model has one bank with one set of one way and the same two lines. Each ``clock`` step is one cycle. The
arbiter issues at most one op (FILL, then REPLAY, then NEW) when its reservations are free, and no op in the cycle two after
a FILL. Ops pass the hash stage, read the 1RW tag row and the 1R1W state row in stage 3, and decide in stage 4 on the row
with the stage-5 bypass (tag and state) and the stage-6 bypass (state). The decision updates the MSHR file, the order
counters and the line CAM at the end of stage 4. Stage 5 writes the tag and state rows and queues the data command, and the
pipeline command enters the queue before the MSHR command of the same cycle. The data path executes one command at a time
with one array access a cycle, and a read-merge-write or a FILL with a dirty victim holds the queue for a second cycle while
its write lands.

A FILL reserves a writeback entry when it issues. A FILL with a dirty victim, or a FILL_BYPASS of a dirty line, allocates
that entry and announces the victim's line (``wb_set``) in its stage 5, and a clean one releases the reservation at its
decision. The entry takes the victim's data when the data path executes the command and sends its AW only after that.
Every line entry keeps one hazard bit per writeback entry. The bit is set when the entry allocates and a writeback of its
line is announced, at an earlier edge or at the same one, and when a later announcement matches its line. The B response
of the writeback clears it.

The MSHR file picks the lowest ready entry for its one command a cycle and issues memory reads as soon as their hazards
clear. The arbiter sees no FILL request of an entry with a hazard, nor of one whose line matches a NEW or REPLAY op in the
compare stage. Domain 1 has an empty way mask as in the message model. Requests arrive into one ingress queue, memory
answers reads and writes after any delay, one read in a run may fail, and the upstream queues drain at any time.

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
                        FILLING or has an unserved target, a fill buffer release for an entry that is not in
                        DRAIN, and writeback data for an entry whose line is not announced are errors.
deadlock                No reachable state lacks an enabled rule except the one where every request has
                        answered (rumur ``stuck`` detection). From every reachable state a state with every
                        accepted request answered can be reached (rumur ``liveness``).
======================= ====================================================================================

Results
-------

Measured with ``make -C model`` on a shared eight-core host under a load average of about 15, four verifier threads.

============== ============ ============== ==========
Model          States       Rules fired    Time (s)
============== ============ ============== ==========
``cht_msg``    3,879,417    14,313,217     126
``cht_pipe``   1,226,013    2,696,787      24
============== ============ ============== ==========

Both report no error. With both models running at once on the same host, the runs took 193 s and 65 s.

``make -C model as-written`` flips one constant in a copy of a model and runs the verifier with one thread. Each copy
stops at its first error, within ten seconds after compilation.

=========================== ========== ========================= ============== ===========================================
Constant set to false       Model      Rule removed              States         Fault reported
=========================== ========== ========================= ============== ===========================================
``ANNOUNCE_AT_DECISION``    message    1                         109,688        memory read during a writeback
``ANNOUNCE_STAGE5``         pipeline   1                         269,974        memory read during a writeback
``FILL_WITHHOLD``           pipeline   2                         210,075        FILL decides with a target not served
=========================== ========== ========================= ============== ===========================================

With ``ANNOUNCE_AT_DECISION`` false, a victim's line is announced by a separate step at any later time. With
``ANNOUNCE_STAGE5`` false, it is announced when the data path writes the victim's data.

``make -C model broken`` breaks one rule in a copy of a model and passes only if the checker reports the expected fault
for each of the following.

===================================================== ========== ===========================================
Rule broken                                           Model      Fault reported
===================================================== ========== ===========================================
a NEW request ignores the line's WAIT tail            both       deadlock or liveness
a FILLING entry accepts targets                       message    data or message
a PROBE_OLD hit moves the line in clean               message    last write lost at rest
the MSHR file ignores known writebacks                message    memory read during a writeback
the cross-domain guard of the upstream port is off    message    order
PROBE_OLD never hits                                  message    ownership or data
no FILL bubble                                        pipeline   tag bank read in a tag write cycle
no stage-5 tag bypass                                 pipeline   compare stage misses a write
no stage-6 state bypass                               pipeline   compare stage misses a write
an announcement misses an entry allocated at its edge pipeline   memory read during a writeback
the FILL withholding looks at NEW ops only            pipeline   FILL with an unserved target
===================================================== ========== ===========================================

Rules settled by the models
---------------------------

The first two rules fix counterexamples of the design as written, and ``make -C model as-written`` reproduces both. The
others settle what the Microarchitecture document leaves open.

#. The data path allocates the writeback entry of a dirty victim and announces its line in stage 5 of the FILL,
   FILL_BYPASS or WALK that evicts it. The MSHR file compares the announced line with every live entry, including one
   allocated at the same edge. A request to the line that decides before the evicting op finds the line in the cache, and
   one that decides after it finds the writeback. When the line is announced only as the data path executes the command,
   a non-allocating write's writeback or an evicted dirty line is still in the data command queue when a later miss to
   the same line decides, and the miss reads stale memory.
#. An entry in FILLQ accepts a target and returns to READY to serve it. The MSHR file withholds the entry's FILL request
   in every cycle in which the compare stage holds a NEW or REPLAY op to the entry's line, so a FILL never issues in the
   cycle a merge lands on its entry. Without the withholding, a request that decides in the cycle the FILL issues joins
   the entry on the registered MSHR state, and the FILL installs the line without serving it.
#. The line CAM does not match an entry in DRAIN. A miss to that line allocates a new entry.
#. An entry whose memory read failed accepts no targets in the models. A request to its line waits on it and replays
   when it is freed. The RTL accepts such a target and instead holds back the entry's last service while the compare
   stage holds an op to its line. The models do not check that mechanism.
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
   The RTL releases it in stage 5 and its free count follows a cycle later, so the models free entries up to two cycles
   early. This affects only progress and throughput.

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
WALK victims invalid before their addresses are known         both          downstream check with rule 1
Write-miss traffic keeps the walker from writeback entries    none          no arbiter priority in the message model and
                                                                            no walker in the pipeline model
============================================================= ============= ===============================================
