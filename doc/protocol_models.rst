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
checks can fail. ``make -C model cht_pipe_hold`` and ``make -C model cht_pipe_hold_data`` run the pipeline model with a
FILL held in place instead of retried, and both are expected to fail. None of these targets is part of CI.

Message model
-------------

The message model holds two lines that map to one set of one way in both epochs, so every fill evicts and an old-epoch line
shares the way with the new epoch. Upstream requests are reads, partial-line writes and full-line writes from two domains.
Domain 0 may allocate and domain 1 has an empty way mask, so its FILLs do not allocate. All reads share one order ID and all
writes share another. The model was written when responses were ordered by buckets of ``ID[3:0]``, and its one bucket
per direction now stands for one ID. Each domain has an ingress queue, and the upstream port refuses a request while its
ID has a request queued for the other domain.

The MSHR file has entries in the states PROBE, MISS, READY, FILLQ, FILLING, WAIT, HELD and DRAIN with target lists, the
per-ID issue and done counters, WAIT chains with predecessor and line tail, the global entry count, and the fill buffer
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

The pipeline model has one bank with one set of one way and the same two lines, so the row of every op is a candidate
row of every FILL. Each ``clock`` step is one cycle. The arbiter issues at most one op (FILL, then REPLAY, then NEW) when
its reservations are free, and no op in the cycle three after a FILL, because that op would read the tag row in the cycle
the FILL writes it. A FILL may issue in the cycle right after a NEW. Ops pass the hash stage and read the 1RW tag row and
the 1R1W state row in stage 3.

Stage 4 compares on the row read in stage 3 with the stage-6 bypass (tag and state) and the stage-7 bypass (state). For a
NEW or REPLAY op it also takes the row written by the decision that stage 5 makes in the same cycle. A FILL allocates from
the row without that decision. Stage 4 looks up the line CAM (the line entry of the op's line and whether it accepts
targets) and the line's WAIT tail, and registers the row and this view. The decision of the same cycle is forwarded into
the view, so ops at stages 4 and 5 are both ahead of an op at stage 3. Stage 5 decides on the registered row and view.
It updates the MSHR file, the order counters and the line CAM, and takes the op's ticket. Every hit writes the state row
at its decision, because it updates the replacement bits, which the model does not keep. Stage 6 writes the tag and
state rows and queues the data command, and the pipeline command enters the queue before the MSHR command of the same
cycle. The data path executes one command at a time with one array access a cycle, and a read-merge-write or a
FILL with a dirty victim holds the queue for a second cycle while its write lands.

The view does not follow what the MSHR file does on its own between the lookup and the decision: a FILL pick, a target's
service and a memory response. A FILL reads its entry's dirty bit when it is picked and carries it to its decision, where
it sets the installed row's dirty bit or decides the writeback of a bypassed line. The MSHR file therefore picks no FILL of
an entry, and serves no entry's last target, in a cycle in which stages 3 to 5 hold a NEW or REPLAY op to the entry's line.
A memory error that arrives between the lookup and the decision is not in the view either, and the request then merges
into the failed entry and completes with it.

A FILL reserves a writeback entry when it issues. A FILL with a dirty victim, or a FILL_BYPASS of a dirty line, allocates
that entry and announces the victim's line (``wb_set``) in its stage 6, and a clean one releases the reservation at its
decision. The entry takes the victim's data when the data path executes the command and sends its AW only after that.
Every line entry keeps one hazard bit per writeback entry. The bit is set when the entry allocates and a writeback of its
line is announced, at an earlier edge or at the same one, and when a later announcement matches its line. The B response
of the writeback clears it.

A FILL whose row was written by the decision one ahead of it, which is in stage 6 at the FILL's own decision, is
retried. Such a decision is a hit or a FILL that installs a line. The retried pass writes no row and queues no command. It
returns its writeback entry and its command slot, and its entry goes back to FILLQ with a retry flag. The entry keeps its
targets and fill buffer and wakes no WAIT entry, and it may take targets again until its FILL is picked anew, which reads
the dirty bit again. The arbiter issues a flagged FILL only into a slot that follows an empty one, and when the slot
before was taken it leaves the present slot empty, so the flagged FILL issues in the next one and meets no op at the
decide stage.

While a flagged entry is in FILLQ or FILLING, the arbiter may issue a stream op in any cycle in which it has no FILL,
REPLAY or NEW to issue. A stream op stands for a hit of another request to another way of the row. It writes the state row
at its decision and has no request, data or reservation. The stream may continue for any number of cycles, so it can
take every slot that the arbiter leaves to it.

The MSHR file picks the lowest ready entry for its one command a cycle and issues memory reads as soon as their hazards
clear. The arbiter sees no FILL request of an entry with a hazard. Domain 1 has an empty way mask as in the message model.
Requests arrive into one ingress queue, memory answers reads and writes after any delay, one read in a run may fail, and
the upstream queues drain at any time.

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
error responses, no quotas and no replacement state. Responses are ordered per direction, which is the case of one ID,
not through the per-ID order table. The arbiter reads the queue and response space of the current cycle, not the
registered credits of the RTL, and the MSHR file's picker has no cycle of latency. The model checks no latency or
throughput figure and not the depth of the R queue. With a single row it cannot show that ops to other rows are never
retried, and with a single bank it has no choice LFSR, so it does not check that a retried pass leaves the LFSR alone.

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
order                   Within an ID, responses leave in AXI request order and in ticket order.
downstream              No memory read of a line is issued while a writeback of that line is in flight, and
                        no writeback of a line starts while a read of it is outstanding.
pipeline                The compare and decide stages see every tag and state write of every op ahead of them,
                        and the tag bank is never read in the cycle of a FILL's tag write. A partial write
                        never merges into an entry after the entry's FILL has read its dirty bit, at the pick
                        or at the same edge. A FILL that allocates without the decision one ahead of it is
                        retried, so its decision also sees every write ahead of it (pipeline model only).
retry                   A retried FILL allocates on its second pass. A FILL request that is ready (entry in
                        FILLQ without hazard or withholding, a writeback entry and a command slot free) issues
                        after waiting at most ``FILL_WAIT`` (1) cycles, counted for every entry in every cycle
                        (pipeline model only).
messages                Memory data for an entry that issued no read, a FILL decision for an entry that is not
                        FILLING or has an unserved target, a fill buffer release for an entry that is not in
                        DRAIN, and writeback data for an entry whose line is not announced are errors.
deadlock                No reachable state lacks an enabled rule except the one where every request has
                        answered (rumur ``stuck`` detection). From every reachable state a state with every
                        accepted request answered can be reached (rumur ``liveness``).
======================= ====================================================================================

A run of the pipeline model also fails unless each of its cover properties is reached: a FILL directly behind a NEW op,
a retried FILL, a retried FILL waiting for its slot, a stream op issued while a retried FILL waits, and the decision of a
retried FILL.

``FILL_WAIT`` is the longest wait the checker finds. The check passes with a bound of 1 and fails with a bound of 0.

Results
-------

Measured with ``make model`` on a shared eight-core host under a load average of about 20, four verifier threads. The
time is the one the verifier reports, without translation and compilation.

============== ============ ============== ==========
Model          States       Rules fired    Time (s)
============== ============ ============== ==========
``cht_msg``    3,879,417    14,313,217     218
``cht_pipe``   1,823,581    4,037,535      115
============== ============ ============== ==========

Both report no error, and the pipeline model reaches each of its cover properties. Before the retry was added, the
pipeline model had 1,642,769 states. With the stream allowed while any FILL is pending, rather than only while a flagged
one is, it passed 5.8 million states in 200 s with its queue still growing, so the stream was limited to flagged
entries.

``make -C model as-written`` flips one constant in a copy of a model and runs the verifier with one thread. Each copy
stops at its first error, within twenty seconds after compilation.

=========================== ========== ========================= ============== ===========================================
Constant set to false       Model      Rule removed              States         Fault reported
=========================== ========== ========================= ============== ===========================================
``ANNOUNCE_AT_DECISION``    message    1                         109,688        memory read during a writeback
``ANNOUNCE_STAGE6``         pipeline   1                         403,137        memory read during a writeback
``FILL_WITHHOLD``           pipeline   2                         279,639        partial write merges after the FILL read
                                                                                its dirty bit
=========================== ========== ========================= ============== ===========================================

With ``ANNOUNCE_AT_DECISION`` false, a victim's line is announced by a separate step at any later time. With
``ANNOUNCE_STAGE6`` false, it is announced when the data path writes the victim's data. With ``FILL_WITHHOLD`` false,
the first counterexample is a partial write that looks up its entry in FILLQ at stage 4 while the FILL is picked, and
merges at stage 5. The checker reports it at the merge, a step before the FILL's decision would report the unserved
target, so the variant passes on either message.

``make -C model cht_pipe_hold`` sets ``FILL_RETRY`` to false in a copy of the pipeline model. A FILL at the compare
stage then stays there for a cycle whenever an op is at the decide stage, the ops behind it stay where they are, and the
op at the read stage keeps the row it has read. ``make -C model cht_pipe_hold_data`` makes the same change and also takes
out the compare and decide stage checks and the two ownership invariants, so that only the data checks are left. Both
targets run like ``make model`` and fail. With four verifier threads the state counts vary from run to run.

======================== ============ ============== ===================================================
Target                   States       Rules fired    Fault reported
======================== ============ ============== ===================================================
``cht_pipe_hold``        421,478      785,683        compare stage misses a tag or state write
``cht_pipe_hold_data``   228,328      386,316        read returns a value other than the last write
======================== ============ ============== ===================================================

Both counterexamples are the case the retry was made for. A FILL from domain 0 installs line 1, a FILL from domain 1
bypasses line 0 and writes no row, and a read of line 0 issues right behind them. The second FILL is held behind the
first, and the read reads the banks in the cycle before the first FILL's tag write. It reaches the compare stage when
that write is in stage 7, where only the state row is bypassed, and compares against the old tag with the new valid bit.
The stage check reports this at once. Without it, the read hits on the old tag and returns the data of line 1.

``make -C model broken`` breaks one rule in a copy of a model and passes only if the checker reports the expected fault
for each of the following. With four verifier threads the first error found can differ between runs, so a row that
names two faults accepts either.

===================================================== ========== ===========================================
Rule broken                                           Model      Fault reported
===================================================== ========== ===========================================
a NEW request ignores the line's WAIT tail            both       deadlock or liveness
a FILLING entry accepts targets                       message    data or message
a PROBE_OLD hit moves the line in clean               message    last write lost at rest, or a partial write
                                                                 merges into a stale line
the MSHR file ignores known writebacks                message    memory read during a writeback
the cross-domain guard of the upstream port is off    message    order
PROBE_OLD never hits                                  message    ownership or data
no FILL bubble                                        pipeline   tag bank read in a tag write cycle
no stage-6 tag bypass                                 pipeline   compare stage misses a write
no stage-7 state bypass                               pipeline   compare stage misses a write
no forward of the stage-5 decision into stage 4       pipeline   compare stage misses a write
an announcement misses an entry allocated at its edge pipeline   memory read during a writeback
the FILL withholding looks at NEW ops only            pipeline   partial write merges after the FILL read
                                                                 its dirty bit, or FILL with an unserved
                                                                 target
the FILL withholding looks at stage 4 only            pipeline   partial write merges after the FILL read
                                                                 its dirty bit, or FILL with an unserved
                                                                 target
last-target service is not withheld                   pipeline   deadlock or liveness
a FILL is never retried                               pipeline   decide stage misses a write
the retry looks at tag writes only                    pipeline   compare or decide stage misses a write
a flagged FILL issues into any slot                   pipeline   retried FILL retried on its second pass
the slot a flagged FILL waits for goes to another op  pipeline   ready FILL waits past ``FILL_WAIT``
===================================================== ========== ===========================================

Rules settled by the models
---------------------------

The first two rules fix counterexamples of the design as written, and ``make -C model as-written`` reproduces both. The
others settle what the Microarchitecture document leaves open.

#. The data path allocates the writeback entry of a dirty victim and announces its line in the stage after the decision
   (stage 6) of the FILL, FILL_BYPASS or WALK that evicts it. The MSHR file compares the announced line with every live entry, including one
   allocated at the same edge. A request to the line that decides before the evicting op finds the line in the cache, and
   one that decides after it finds the writeback. When the line is announced only as the data path executes the command,
   a non-allocating write's writeback or an evicted dirty line is still in the data command queue when a later miss to
   the same line decides, and the miss reads stale memory.
#. An entry in FILLQ accepts a target and returns to READY to serve it. The MSHR file withholds the entry's FILL request
   in every cycle in which stages 3 to 5 hold a NEW or REPLAY op to the entry's line, so a FILL is never picked between
   the lookup of a merge and its decision. Without the withholding, a request that looked the entry up before the pick
   joins it after the FILL has read its dirty bit, and the FILL installs the line without serving it.
#. The line CAM does not match an entry in DRAIN. A miss to that line allocates a new entry.
#. An entry whose memory read failed accepts no targets at the lookup in the models. A request to its line waits on it
   and replays when it is freed. The RTL accepts such a target. The service of any entry's last target is held back
   while stages 3 to 5 hold an op to its line, because a request that found the line entry at stage 4 would otherwise
   wait on an entry freed before its decision. The pipeline model checks this withholding, and the message model
   does not.
#. When the last target's service and a merge meet at one edge, the entry stays READY, because the last-target test uses
   the target count that includes the merge.
#. A line entry keeps its allocating request's domain token and entry count until it is FREE, after DRAIN. A HELD or WAIT
   entry keeps its own request's.
#. A WAIT entry that replays and allocates becomes the line entry or the HELD entry itself.
#. The FILL of an entry uses the domain of its target 0.
#. A REPLAY in flight leaves its entry in WAIT without a predecessor, so a WAIT entry behind it keeps waiting until the
   replay decides.
#. A due pipeline push commits its ID's done counter at the end of the decide cycle, and an MSHR push at the end of
   the cycle its command is queued. A same-ID hit one cycle behind a due hit is therefore due as well.
#. A FILL is retried when the decision one ahead of it writes a tag or state row, and a read hit counts because it
   writes the replacement bits. A retried entry wakes no WAIT entry, so a request that found it FILLING waits for the
   allocating pass and then replays.
#. A FILL whose victim is clean, or that bypasses a clean line, releases its writeback reservation at its decision.
   The RTL releases it in the stage after the decision and its free count follows a cycle later, so the models free entries up to two cycles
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
Partial write merges after its entry's FILL is picked         pipeline      merge check at the decision, data check
Primed-set count biased by replacement history                none          a test procedure, not modelled
Replayed request joins a target list behind a younger one     both          liveness fails without the WAIT tail rule
FILL reserving response space for all targets deadlocks       both          targets served singly, liveness
Dirty old-epoch line dropped by a non-allocating FILL         message       data at rest fails if moved in clean
WALK victims invalid before their addresses are known         both          downstream check with rule 1
Write-miss traffic keeps the walker from writeback entries    none          no arbiter priority in the message model and
                                                                            no walker in the pipeline model
FILL held at compare behind a same-row FILL                   pipeline      ``cht_pipe_hold`` and ``cht_pipe_hold_data``
                                                                            fail, the retry passes the bypass and data
                                                                            checks
Retried FILL starved by a hit stream to its row               pipeline      second-pass and ``FILL_WAIT`` checks against
                                                                            an unbounded stream
============================================================= ============= ===============================================
