Design review
=============

The plan was reviewed before design work, and again before its revision, each time by reviewers who had no part in it and worked concrete cases
through it. The protocol models then checked the ordering and replay rules. Each fault found is listed below with its
fix and the tests that cover it. Test names are those of ``make test`` (``Vtb --list``), unit benches are named by
their folder under ``dv/unit``, and the protocol models are described in :doc:`protocol_models`.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 10 28 28 20

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - data corruption
     - An op issued one cycle after a FILL reads the tag row before the FILL writes it, so it misses the new line, hits the victim's stale tag, or erases the first of two FILLs to one set.
     - Every op sees the tag and state writes of every op ahead of it: stage-5 row bypass, stage-6 state bypass, and no issue in the cycle the FILL writes its tag row. An entry takes no targets once its FILL has issued.
     - ``fill_same_set_back_to_back``, ``unit/tag`` (back-to-back FILLs, hit and miss one cycle behind), pipeline model
   * - DR-2
     - data corruption
     - A read-merge-write lands after a later op to the same line has read it, so the second write, a read or a victim read misses its bytes.
     - Array commands execute in decision order, and a read-merge-write holds every later command until its write has landed.
     - ``partial_write_halves``, ``rekey_walk_queued_write``, ``unit/dp``, pipeline model
   * - DR-3
     - data corruption
     - Two writebacks of one line race in memory, or a non-allocating write bypasses the writeback check of a later read.
     - Every downstream write leaves through the writeback buffer. Entries wait for a same-line writeback's B before reading or installing, and a writeback waits for an older one's B.
     - ``evict_fullwrite_evict_ooo``, ``evict_full_write``, ``nonalloc_write_read``, ``nonalloc_write_then_read``, message model
   * - DR-4
     - protocol violation
     - Same ID from two domains, or an erroneous request behind a same-ID miss, answers out of order.
     - The port holds a request whose direction and ID match a request queued for another domain. Errors take an order ticket like any request.
     - ``same_id_domains``, ``same_id_miss_then_hit_domains``, ``error_behind_same_id_miss``, ``illegal``
   * - DR-5
     - hang
     - Requests of one ID waiting on each other never wake, or wake in the wrong order.
     - Order tickets per direction and ID, so a request waits only for older ones.
     - ``one_id_miss_hits_misses``, ``id_order``, ``unit/mshr``, message model
   * - DR-6
     - requirement missed (latency)
     - A same-ID hit that waits for the one ahead replays and misses the 9-cycle read-hit latency.
     - A hit that is due responds at once. A hit behind an older held request is performed at its decision and only its response waits.
     - ``perf_latency``, ``perf_rbusy``
   * - DR-7
     - data corruption
     - During a walk, two misses to one old-epoch line probe separately and fill the line twice.
     - A new-epoch miss during a walk allocates a PROBE line entry that later misses merge into.
     - ``rekey_two_domain_miss``, message model
   * - DR-8
     - data corruption
     - A miss hashed before the epoch flip installs under stale indices.
     - Every op hashes at issue, and the flip waits for an empty pipeline.
     - ``rekey_miss_inflight``, ``rekey_random``
   * - DR-9
     - hang or lost request
     - Quotas summing above MSHRS let an op issue with no free entry.
     - Admission also takes a global entry. A quota write that would exceed MSHRS is refused. Tokens saturate at zero.
     - ``quota_rewrite_full_misses``, ``dom_rewrite_under_load``
   * - DR-10
     - requirement missed (isolation)
     - R space held while memory is read lets a thrashing domain block another's hits.
     - Read space is reserved at issue and released at a miss. Targets reserve space only when served.
     - ``perf_isolation``
   * - DR-11
     - minor
     - The throughput figure of two slots a miss ignored the FILL's tag-write bubble.
     - A miss costs three slots, four during a walk.
     - ``perf_rbusy``, pipeline model
   * - DR-12
     - minor
     - Trials from a partly filled cache bias the priming count low.
     - Every trial starts from a reset cache with a large quota for the attacker.
     - ``prprime_48``, ``prprime_64``, ``prprime_96``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 10 28 28 20

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SR-1
     - hang
     - A waiting hit replays after its line was evicted and joins the target list behind a younger request that waits for it.
     - A waiting hit no longer replays (held hits). A request to a line with a WAIT entry waits behind it, so WAIT entries of one line replay in decision order.
     - ``held_hit_line_evicted_remiss``, ``unit/mshr``, message model
   * - SR-2
     - hang
     - A FILL reserving response space for all its targets deadlocks with same-ID order across two entries.
     - Targets are served one at a time before the FILL, each reserving one response slot when it is due. The FILL reserves none.
     - ``crossed_targets_response_space``
   * - SR-3
     - data corruption
     - A dirty old-epoch line moved into a non-allocating entry is dropped.
     - The entry's dirty bit includes the moved dirty bit, and a dirty FILL_BYPASS writes the whole line back.
     - ``walk_nonalloc_reads_dirty_old``, message model
   * - SR-4
     - data corruption
     - One WALK invalidates several dirty lines before their addresses reach the writeback check, and the walk can end with restorations pending.
     - A WALK writes back at most one dirty way. Its line is announced in stage 5, and the walk ends only when no restoration is pending.
     - ``rekey_random``, ``rekey_walk_queued_write``, message and pipeline models
   * - SR-5
     - hang
     - Write-miss traffic takes every free writeback entry, so the walk never ends.
     - A WALK that has waited 16 slots issues ahead of FILL and takes the next free writeback entry.
     - ``walk_progress_under_write_misses``

Review of the revised pipeline
------------------------------

The split of the compare stage, the per-ID order table and the register and RAM changes that came with them were
reviewed before design in the same way.

.. list-table::
   :header-rows: 1
   :widths: 6 10 28 28 20

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - RR-1
     - requirement missed (latency, R busy)
     - A fan-out register and a collection register added behind the split decision put the first read beat at cycle 10, and an R line reserved at issue comes back about 12 cycles later, so six lines cap the R channel near 83%.
     - The data path loads its array command registers from the decision at the same edge as the decision register, and the collection register drives R when the queue is empty, so the first beat comes at cycle 8. The R queue holds eight lines.
     - ``perf_latency`` and ``perf_rbusy`` at every build, ``unit/dp``
   * - RR-2
     - hang
     - With tickets only in a target RAM, the service picker keeps choosing a held hit that is not due and never serves the due miss of the same ID in another entry.
     - The head target's order slot and ticket stay in flops and give the picker a due vector.
     - ``same_id_hit_held_behind_miss``, ``unit/mshr`` (held hit in a lower entry than its miss)
   * - RR-3
     - data corruption or hang
     - A partial write sees its line's entry accepting targets at stage 4 while the entry's FILL is picked, and merges at stage 5 after the FILL read the dirty bit.
     - No FILL is picked and no last failed-fill target is served while the op at stage 5 has the line. Ops at stages 3 and 4 re-check the entry at stage 5 and take a WAIT.
     - ``partial_write_around_fill``, ``unit/mshr`` (writes one to five cycles around the FILL pick), pipeline model
   * - RR-4
     - protocol violation or hang
     - A request admitted because its ID was present finds the ID's entry freed before its decision, and another ID has taken the partition's last slot.
     - The order table entry is taken at admission and counts admitted requests whose responses have not been queued, so it is freed only when that count is zero.
     - ``id_reuse_at_last_response``, ``order_partition_full_reuse``
   * - RR-5
     - protocol violation
     - A same-ID hit reaches the R queue four cycles after its decision while an error decided two cycles later is pushed at once and overtakes it.
     - Already handled by construction: hits, errors, fill-buffer serves and held pushes are all commands of the one in-order data path queue, and each pushes its response at the same stage, so responses take their queue places in decision order.
     - ``push_order``, ``hit_error_fill_serve_order``

Review of the timing revision
-----------------------------

The changes for timing closure and miss throughput (FILL retry, registered admission grant, registered MSHR tickets,
shared command-slot and response-space rules) were reviewed before design in the same way. TR-6 and TR-7 were found afterwards,
TR-6 in a probe of the built revision under ``perf_miss`` and TR-7 in ``dom_wrr_weights`` on the registered grant.

.. list-table::
   :header-rows: 1
   :widths: 6 10 28 28 20

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - TR-1
     - hang
     - With one command-queue slot free, the arbiter issues a NEW hit, which has never counted MSHR commands, and target service picks a due target in the same cycle. Two reservations stand against one slot, one command finds no queue entry, its ticket never commits and its ID hangs.
     - Both reservers count every reservation in flight on either side from registers (the arbiter's issue register, the service pick register and the MSHR command register). The arbiter issues only while two slots remain and service may take the last. The command queue asserts that its free count never leaves 0 to 8.
     - ``tr1_slot_reservation``, ``tr1_last_slot``, the free-count assertions of the command queue in every test, cover point ``c_tr1_new_hit_and_target_take_last_slots``, ``unit/mshr`` (queue model)
   * - TR-2
     - data corruption or hang
     - A FILL held in place at compare behind a same-row FILL leaves the op behind it reading the banks before the first FILL's write lands, with no bypass at that distance, so a read misses the just-filled line. Retrying instead, with no bound, can starve a FILL behind a hit stream to one of its candidate rows.
     - A FILL is never held. One whose candidate rows the op at the decide stage may write is decided FILL_RETRY, returns its writeback entry and command slot, keeps the choice LFSR, and is offered again with a flag. A flagged FILL issues only into a slot behind an empty one, so its second pass allocates.
     - ``tr2_fill_behind_each_candidate``, ``tr2_fill_behind_walk``, ``tr2_fill_behind_probe``, ``tr2_fill_behind_fill``, ``tr2_fill_row_read_behind``, ``tr2_fill_hit_stream``, ``fill_same_set_back_to_back``, ``unit/tag`` (back-to-back FILLs to one row, FILL behind a hit stream), pipeline model (retry properties and the held-in-place variants)
   * - TR-3
     - requirement missed (read-hit latency)
     - With admission a cycle longer, a lone hit that starts in the upper half of its line (ARLEN 0 with ARADDR[5] set, or a WRAP from the upper half) misses the direct path from the collection register, which took only lower-half starts, and leaves at cycle 10.
     - The direct path takes either half, selected by a register loaded from the decision's address bit 5.
     - ``perf_latency`` (upper-half single beats and WRAP bursts) at every build
   * - TR-4
     - requirement missed (miss throughput)
     - A miss takes three issue slots, so the pipeline completes at most a line every three cycles, and a target of 90% of the downstream R channel cannot be met. With random memory latency and default quotas the target cannot be measured as written.
     - The target is 90% of the lower of MSHRS lines per unloaded miss latency and one line every three cycles, measured with a fixed memory latency and quotas that let four requesters use every entry.
     - ``perf_miss`` at every build
   * - TR-5
     - requirement missed (480 MHz)
     - The decision's commit runs from the MSHR view registers through the decide stage, out on the decision port and back into a compare in every MSHR entry, crossing two unit boundaries.
     - The MSHR file and the data path form the decision themselves from the tag pipeline's registered early decision and outcome class and the view (``cht_pkg::dec_final``). The MSHR file registers the served ticket with its pick and keeps each entry's next ticket and its successor.
     - ``make synth`` (flat timing of the whole slice), ``make unit-check`` of ``cht_tag_pipe`` and ``cht_mshr``
   * - TR-6
     - requirement missed (miss throughput)
     - Four requesters stream read misses to distinct lines. The misses return in runs, and a run of FILLs with their bubbles takes every open slot because FILL goes first, so the entries and tokens it frees stay unused until it ends. The NEW ops then issue back to back, every entry waits on memory at once and the pipeline idles, which holds the rate to 86% of one line every three cycles. Tokens were not the cause: they are held exactly while their entries are in use, plus the lookups in flight.
     - A FILL that follows a FILL in the next open slot gives way to a REPLAY or NEW op that could issue in the cycle before, so misses returning in a run alternate with admissions. A retried FILL never gives way. The arbiter checker allows the give-way only in that slot and keeps every op's progress bound of one ready cycle.
     - ``perf_miss`` at every build, ``a_fill_gives_way`` and ``a_new_progress`` in every test and in the arbiter proof, cover ``c_fill_gave_way``
   * - TR-7
     - requirement missed (admission weights)
     - With admission's winner registered ahead of the tag arbiter, a domain reading with distinct IDs holds each of its four order entries from admission to its decision, a cycle longer than when admission and issue share a cycle. Alone it completes four reads in seven cycles instead of two in three, and at weights 3:1 against a writing domain the split is 2.17:1. A spare register behind the offer, which let admission go on while the offer waited for a full command queue, made the entries wait there as well (1.99:1).
     - The offer register has no spare and is refilled only when it is empty or when the arbiter takes its request, so a waiting offer holds back admission as a waiting head did before. An order entry that the decision's push empties is offered to the admission of the same cycle.
     - ``dom_wrr_weights`` at the default, small and r1 builds, ``cht_up_order`` proof (partition offers, cover ``c_reuse_at_push``), ``unit/up``

The ``tr2_fill_behind_*`` tests see a retry from outside the tag pipeline. In an idle block each test measures the
cycles from a write hit's issue, which the issue probe reports, to the change of its state row in the backdoor, and from
a line's fill data to the write of its tag row. This gives the slot in which a FILL's first pass issues. A FILL that
allocates in that slot was not retried, and a retried one allocates several cycles later. A row write of a WALK or a
PROBE_OLD hit is seen as old-epoch ways of the row becoming invalid. Each test fails when a FILL allocates in the slot
right behind an op that wrote one of its candidate rows, when a FILL is retried with no such op one slot ahead of its
first pass, and when no FILL of the run was retried. During a walk and with two fills in flight the first pass can come
a cycle or two after the idle timing, so the walk, probe and FILL tests accept the op ahead from one slot before to two
slots after the predicted pass.

=================================== ==================================================================================
Test                                Stimulus
=================================== ==================================================================================
``tr2_fill_behind_each_candidate``  a read or write hit aimed at the slots around a FILL's first pass, on a row of
                                    each bank that is a candidate row of the FILL's line, and on another row of the
                                    same bank
``tr2_fill_behind_walk``            24 rows of dirty old-epoch lines, and a miss sent as the walk reaches each row,
                                    to a line that has the row as a candidate row, with its memory latency swept
                                    over twelve cycles
``tr2_fill_behind_probe``           during a walk, a miss and a read of an old-epoch line cached in one of the missed
                                    line's candidate rows, with the read aimed at the slots around the FILL's first
                                    pass, so that its PROBE_OLD hit clears a way in that row
``tr2_fill_behind_fill``            two misses to lines that share their candidate rows in as many banks as the
                                    salts allow, or in none, with memory latencies zero to three cycles apart
=================================== ==================================================================================

Each test reads back the filled lines and the lines the op ahead wrote, and the reference model checks every
response. The hit and FILL tests also check that every other cached line stayed in its way, and the walk test reads
back every line that the walk wrote back.

Protocol models
---------------

.. list-table::
   :header-rows: 1
   :widths: 6 10 28 28 20

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - PM-1
     - data corruption
     - A miss decides while the writeback of its line is still unannounced, and its memory read returns stale data.
     - The writeback entry is allocated and its restored line announced in stage 5 of the evicting op, matched against entries allocated at the same edge.
     - ``murphi_restore_pending_nonalloc``, ``murphi_restore_pending_walk``, ``make model`` (as-written variant)
   * - PM-2
     - hang
     - A request merges into an entry in the cycle its FILL issues and is never answered.
     - The FILL request is withheld while the compare stage holds an op to the entry's line.
     - ``murphi_fillq_merge_full``, ``murphi_fillq_merge_partial``, ``make model`` (as-written variant)

Test expectations
-----------------

A test whose expectation the specification contradicts is changed to follow the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 10 28 28 20

   * - Case
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - TE-1
     - test expectation
     - ``order_wrr_three_domains`` expected three reading domains at weights 4:2:1 to complete 4:2:1. Their masters share one AR channel and keep more reads outstanding than an ingress queue holds, so a full queue stalls the channel for every domain, the reads are accepted 1:1:1 and they complete 1:1:1.
     - The interface (Flow control) states that such domains follow the channel's order rather than their weights. The test keeps its traffic and expects completions within 10% of 1:1:1, no domain waiting more than 100 cycles for an admission while its queue holds a request, and AR stalls only while the head request's queue is full. The weighted split is measured with masters that keep every queue ready.
     - ``order_wrr_three_domains``, ``wrr_three_domains``, ``dom_wrr_weights``
   * - TE-2
     - test expectation
     - ``perf_latency`` expected the second hit of a back-to-back pair to return its first beat within 9 cycles. With admission registered ahead of the arbiter, a second hit of another ID finds the first hit's second beat on R in cycle 9, and a second hit of the same ID follows a read whose last beat leaves in cycle 9, so both leave in cycle 10.
     - The interface (Timing) gives cycle 10 behind another ID's beat on R in cycle 9, and the cycle after the last beat of an earlier read of the same ID. The second hits are measured in ``perf_latency_behind``, each held to the figure of its case found from the R beats seen at the port, and the test fails when a second hit cannot be timed. ``perf_latency`` holds the lone and first hits to 9 cycles.
     - ``perf_latency``, ``perf_latency_behind``
   * - TE-3
     - test expectation
     - ``id_partition_full_holds_domain`` expected every read hit of domain 1 within 9 cycles while domain 0's read partition was full. A hit accepted a cycle after another read of domain 1 finds that read's second beat on R in cycle 9 and leaves in cycle 10.
     - Each hit of domain 1 is held to the Timing figure of its case. A hit that the Flow control rules let admission hold back (a write of domain 0 ready for the same admission slot, or four IDs of domain 1 that may still hold order entries) is counted and not timed, and at least a third of the hits must be timed (72 of 96 in the default build).
     - ``id_partition_full_holds_domain``
   * - TE-4
     - test expectation
     - ``error_allowance_other_ids`` expected every read hit of domain 1 within 9 cycles while two erroneous requests waited behind a miss. In the rounds with writes, a write of domain 1 completes its data in the cycle of the next read's AR handshake and takes the admission slot, so that read leaves in cycle 10 with R idle.
     - The interface (Timing) gives 9 cycles only when admission does not hold the request back. Read hits are held to the figure of their case, and those that the Flow control rules let admission hold (a write ready for the same slot, no token, or four IDs of domain 1 that may still hold order entries) are counted and not timed. At least a third must be timed (40 of 96 in the default build).
     - ``error_allowance_other_ids``
   * - TE-5
     - test expectation
     - ``interleave_hit_latency`` took a read whose issue into the tag pipeline came later than one cycle after its handshake as held by admission, and allowed 9 cycles for every other hit. Every read now issues two cycles after its handshake, so the test timed none of its hits.
     - Admission is judged from the ports by the Flow control rules. A read is timed when, at its handshake, its domain has fewer requests without a response than its ``MSHR_QUOTA`` and fewer than four other IDs without a response, fewer than ``MSHRS`` requests have no response, fewer than eight reads have beats still to send, and no other request can be ready for its admission slot. A read miss waiting for memory is taken to hold no R queue line. Each timed hit is held to the Timing figure of its case, and the test fails when fewer than half of the hits are timed (520 of 535 in the default build).
     - ``interleave_hit_latency``
   * - TE-6
     - test expectation
     - ``harness_probes`` expected a read to an idle block to issue into the tag pipeline in the cycle after its AR handshake. Admission now registers the request into the offer register in that cycle, and the arbiter issues it in the next.
     - The harness reports the admission apart from the issue. A request is admitted in a cycle when ``new_valid`` is high in the next cycle and the offer register was empty or issuing in that cycle. The probe expects an idle block to admit the read in the cycle after its handshake and to issue it in the cycle after that, and checks that both events name the right transaction, direction, ID, domain and line.
     - ``harness_probes``
   * - TE-7
     - test expectation
     - The ready model of ``ready_conditions`` and ``random_ready`` took a request's issue into the tag pipeline as the moment it leaves its queue, so it saw a queue entry freed a cycle or more after admission had freed it. ``mshr_in_use_timing`` measured the read's access phase from the same issue.
     - The ready model and ``mshr_in_use_timing`` use the admission reported by the harness (see TE-6). ``mshr_in_use_timing`` expects the count in a read whose access phase is two or more cycles after the admission and not in one whose access phase is one cycle after it, as the interface states (Flow control), and fails when its reads do not cover both cases.
     - ``ready_conditions``, ``random_ready``, ``mshr_in_use_timing``
