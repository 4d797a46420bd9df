Microarchitecture
=================

Chartreuse-LLC is one slice of a memory-side last-level cache. Requests arrive on an AXI4 slave port tagged with a requester
domain, pass weighted round-robin admission into a single tag pipeline, and either hit in one of R salted candidate sets or
wait in the MSHR file for memory. Every change to the tag and state arrays is an op in the tag pipeline, every op reads before
it writes, and the data path executes the array commands that the pipeline decides in decision order.

Build parameters
----------------

The RTL is one source tree. A build is selected with the macros ``CHT_CAPACITY_KIB``, ``CHT_R``, ``CHT_WAYS``, ``CHT_MSHRS``
and ``CHT_DOMAINS``, and every size that follows from them is derived in ``cht_pkg``.

============ ======= ============================================
Macro        Default Other builds
============ ======= ============================================
CAPACITY_KIB 2048    256 (layout build)
R            4       1, 2, 8
WAYS         16      8
MSHRS        32      16
DOMAINS      8       4
============ ======= ============================================

``SETS = CAPACITY / (64 * WAYS * R)`` per bank, ``INDEX_BITS = log2(SETS)``, ``TAG_BITS = 42 - INDEX_BITS``. A line address is
``{tag, index}``, the upper 42 bits of the 48-bit physical address.

Units
-----

================= ============================================================================================
Module            Contents
================= ============================================================================================
cht_up_port       AXI4 slave, burst checks, ingress queues per domain, order tables per direction, write data
                  buffer, admission, R and B queues with space reservation, same-ID guard across domains
cht_tag_pipe      op arbiter, hash stage, R tag banks and R state banks, bypass, decision register, init sweep;
                  contains cht_tag_arb, cht_tag_compare, cht_tag_prep (early decision, contains cht_dom_alloc),
                  cht_tag_decide, cht_tag_lfsr and R instances of cht_hash
cht_dom_alloc     victim choice at FILL (way masks, occupancy caps, own-line eviction, masked tree-PLRU) and the
                  occupancy counters
cht_hash          one Toeplitz hasher, one AND level and a XOR tree
cht_mshr          MSHR entries, line CAM, target lists, order tickets, WAIT chains, writeback hazards, downstream
                  AR, target service, FILL, REPLAY and PROBE_OLD requests
                  contains MSHRS instances of cht_mshr_entry, cht_order_tickets, cht_mshr_offer (AR, FILL and
                  REPLAY offers) and cht_mshr_serve (target service)
cht_data_path     data array, fill buffer, writeback buffer, in-order command queue, address restoration,
                  downstream AW, W, B and R
cht_salt_mgr      TRNG intake, salts and key streams for both epochs, candidate LFSR seed, epoch flip, re-key
                  walker
cht_apb_regs      APB3 register file, counters, error capture, interrupt
cht_ram_1rw       single-port RAM wrapper (behavioral model, ASAP7 fakeram mapping)
cht_ram_1r1w      one-read one-write RAM wrapper (behavioral model, ASAP7 fakeregfile mapping)
================= ============================================================================================

Salted placement
----------------

For candidate ``i`` and epoch value ``e`` the set in bank ``i`` is ``H(tag, salt_left[i][e]) ^ salt_right[i][e] ^ index``.

``H`` is an LFSR-based Toeplitz hash. ``salt_left`` seeds a 64-bit Fibonacci LFSR with polynomial
``x^64 + x^63 + x^61 + x^60 + 1``. It shifts left, and the feedback bit ``s[63] ^ s[62] ^ s[60] ^ s[59]`` enters at bit 0.
Column ``j`` of the hash matrix (``j = 0 .. TAG_BITS-1``) is the low ``INDEX_BITS`` bits of the state after ``j`` steps, and
``H`` is the XOR of the columns whose tag bit is 1.

The matrix is Toeplitz, so it is fixed by ``KS_BITS = INDEX_BITS + TAG_BITS - 1`` diagonal bits, the key stream ``ks``. With
``s_k`` the LFSR state after ``k`` steps,

* ``ks[INDEX_BITS-1-m] = salt_left[m]`` for ``m = 0 .. INDEX_BITS-1``,
* ``ks[INDEX_BITS-1+k] = s_k[0]`` for ``k = 1 .. TAG_BITS-1``,

and ``H[b] = XOR over j of tag[j] & ks[j - b + INDEX_BITS - 1]`` (``cht_pkg::toeplitz``). The salt manager computes ``ks``
when a salt is loaded, one LFSR step a cycle, and holds it in flops. A hasher is then one AND level and a XOR tree of
depth ``ceil(log2(TAG_BITS))``.

Salts are drawn from the TRNG port in this order, for each bank ``i = 0 .. R-1``: ``salt_left[i][31:0]``,
``salt_left[i][63:32]``, ``salt_right[i]`` (low ``INDEX_BITS`` bits of the word). A ``salt_left`` of zero is discarded and
both of its words are drawn again. The candidate-choice LFSR seed follows as one word, and a zero seed is drawn again.

The candidate-choice LFSR is a 32-bit Galois LFSR with polynomial ``x^32 + x^22 + x^2 + x + 1``. One step is
``s = s[0] ? (s >> 1) ^ 32'h80200003 : s >> 1``. Every FILL that is not retried advances it by 8 steps, including one
that installs nothing (FILL_BYPASS). A failed fill has no FILL and leaves it unchanged. The chosen bank is the low
``log2(R)`` bits of the new state (bank 0 when R is 1).

Upstream port
-------------

Requests wait in ingress queues, one per domain and direction with ``INGRESS_DEPTH`` (4) entries and one per direction
for erroneous requests with 2 entries (``cht_up_queue``). A write enters its queue at the AW handshake and becomes ready
when its last data beat has arrived.

A queue keeps in flops only the fields that the guard, the order table updates and admission read every cycle. The rest
of the request is written at the handshake into a ``cht_ram_1r1w`` per direction, one row per queue entry.

=================================== =======================================================================
Field                               Held in
=================================== =======================================================================
valid, ID                           flops per entry (same-ID guard, slot hand-over at admission)
order slot, join flag               flops per entry (slot hand-over, entries freed)
write data slot, data complete      flops per entry of the write queues (data complete at the head)
line, first half, AxLEN, domain     a RAM row per entry
=================================== =======================================================================

Admission reads the winner's row in the cycle it loads the offer register (see Admission), and the RAM output holds
it while the offer waits. A row is written at least a cycle before its entry can win, and only one queue pops a cycle,
so each RAM has one read and one write a cycle, and the read never addresses the row written in the same cycle.

Order table
~~~~~~~~~~~

Each direction has an order table (``cht_up_order``) of ``ORDER_SLOTS = DOMAINS * ORDER_IDS + ERR_IDS`` entries, laid
out as one partition of ``ORDER_IDS`` (4) per domain followed by the ``ERR_IDS`` (2) entries of erroneous requests. An
entry holds an ID and the number of admitted requests of that ID whose responses have not been pushed. It is in use while
that number is not zero.

=========================== ==================================================================================
Event                       Effect
=========================== ==================================================================================
AR or AW handshake          the ID is looked up, and a request whose ID is in use is queued with that slot
admission                   registered, and a cycle later the slot's count advances (a new ID also writes the
                            entry) and the queued requests of that ID in the same queue take the slot
response pushed             the slot's count goes down, from the registered decision for a pipeline push and a
                            cycle after the command for an MSHR push
count reaches zero          the entry is free, and queued requests that held its slot lose it
=========================== ==================================================================================

A queue head is ready for ordering when it holds a slot, when the admission in flight came from its queue with the same
ID, or when its partition has a free entry, in which case it takes the lowest one. An entry that an admission in flight
names is not free, so an entry that empties in the cycle a request of its ID is admitted is taken up again. A lookup
also takes the slot of the admission in flight when the IDs match. Each head thus decides from registered state and one
ID compare, and the ``ORDER_SLOTS`` ID compares of a lookup happen once per channel at the handshake.

An entry that the decision's push empties in the present cycle is offered to its partition as well, behind the
registered free entries. Whether each entry empties on a push is known from registers, so the decision only decodes its
partition and selects one of four flags. Admission works a cycle ahead of the tag arbiter (see Admission), and without
this offer a read hit's entry would reach the next request of its domain a cycle later than in a port that admits at
issue. A domain that reads with four IDs in use would then be admitted four times in seven cycles instead of twice in
three.

The order inputs of each head are kept shallow. Each queue keeps a flop per pair of its entries that is set when the two
have the same ID, written when the later one is pushed from the same-ID guard's compares with the queued entries. The
slot hand-over and the head's match with the admission in flight read the pairs of the entry popped in the previous
cycle and compare no IDs. A write entry marks its data complete when the write data
buffer reports the last beat of its slot. The port registers which queue the admission in flight popped as a one-hot
mask, so a head's match with that admission decodes no participant. The decision's
push arrives late in the cycle, so the order table prepares for every entry whether it empties with and without that
push, and the push only selects.

The same-ID guard (``cht_up_guard``) compares the channel's ID with every queued ID of its direction and refuses the
request while another queue holds that ID.

Admission
~~~~~~~~~

Admission (``cht_up_admit``) picks one queue head a cycle from registered state. The admission itself is registered, and
the domain's in-use count, the global entry count and the error allowance take it a cycle later. Each check adds the
admission in flight to the registered count, so it is conservative by exactly that event. Returns come from the
registered decision and from the MSHR file's release register. The only path from the decision into admission's choice
in one cycle is the order table's offer of an entry that the decision's push empties.

A head is *own-ready* when it is ready by its domain's conditions (token or error allowance, order slot, write data) and
*eligible* when the shared conditions hold as well (a global entry and response space for its direction). The turn
register names a participant and counts its admissions in the turn. The turn is kept while its holder is own-ready and
below its weight. The grant goes to the turn holder when it is eligible and otherwise to the next eligible participant
after it. Such a borrowed slot is counted for that participant in a register of its own (saturating at 15), and that
count starts the participant's next turn. A participant whose count has reached its weight is *spent*. When the turn is
not kept, it passes to the next own-ready participant that is not spent (to a spent one only when every own-ready
participant is spent), and each spent own-ready participant passed over on the way pays one weight from its count. The
new holder's count starts at its borrowed count, plus one when it is also the one granted, and its borrowed count is
cleared. The grant at a turn change prefers eligible participants that are not spent. A participant with both a read
and a write eligible alternates between them.

The winner goes into an offer register and the output of its ingress RAM, which drive ``o_new_valid`` and
``o_new_req``, so the tag arbiter sees the request from flops and RAM outputs. Admission fills the register when it is empty and when the arbiter takes the request it holds, and
otherwise leaves its own state unchanged. The arbiter's grant thus only enables registers (the offer, the queue pop,
the order tables and admission's counts and turn), and no path runs from it into admission's choice. An offer that
waits for the arbiter holds back every admission behind it, as the request at the head of a port that admits at issue
would. The counts, the queue pop and the order tables see the admission into the offer register, a cycle before the
request can issue.

=============================== ===================================================================================
Register                        Contents
=============================== ===================================================================================
``offer_valid_r``               a request waits for the arbiter
``offer_req_r``                 the request, with ``full_line`` looked up for the winner from the write data buffer
ingress RAM output              line, first half, AxLEN and domain, read from the winner's row and selected by the
                                offer's direction
=============================== ===================================================================================

The offer register is loaded from a request selected by a one-hot grant. To keep that path short, admission registers
``MSHR_QUOTA`` and ``WEIGHT`` (they apply from the second cycle after their APB write), and it registers the token and
global entry checks computed from the next cycle's counts, with the admission of the present cycle selecting between
the two outcomes at the end. The spent and below-weight compares are made at the start of the cycle from the borrowed
and used counts, and meet the heads' readiness only at the end of the choice. Each participant's next borrowed count is
formed from registers for each case (kept, paying a weight, starting a turn) with and without a grant, and the choice
only selects one. The decision's push reaches the choice through the order table late in the cycle, so no arithmetic
follows the choice. The grant is searched in four masks at once (not spent and after
the turn, not spent, after the turn, any), and the first non-empty one supplies it.

The borrowed count keeps the split by weight when a domain is often held back by response space only. Without it, every
slot that a writing domain cannot take while the B queue is used up would go to the domains after it at no cost to their
weights.

Tag pipeline
------------

Stages
~~~~~~

======= ========= ==============================================================================================
Cycle   Stage     Work
======= ========= ==============================================================================================
0       --        AR or AW and W handshakes, request written into its ingress queue, and in the next cycle
                  admission moves the queue head into the offer register
1       issue     the arbiter grants one op, grants and offered requests registered
2       hash      op formed from the granted request, R Toeplitz hashers compute the candidate sets under the
                  salts of the epoch searched (the previous one for PROBE_OLD), registered into ``read_set_r``;
                  reservations and issue of cycle 1 reach the credit counts
3       read      tag and state banks read at ``read_set_r``
4       compare   RAM outputs with bypass, R x WAYS compare, MSHR line and WAIT CAM; rows and hit vector
                  corrected for the decision one ahead, hit position, allocation, walk and probe results; the
                  early decision, the row to write, the occupancy change and the CAM results registered; the
                  choice LFSR advances for a FILL that is not retried
5       decide    early decision combined with the MSHR view into ``decision_nxt``; MSHR entries, order
                  tickets and the occupancy change update at the end of this cycle, and the decision is
                  registered in ``decision_r``
6       act       ``decision_r`` (port ``o_dec``) drives the tag and state writes, token and space returns; occupancy
                  counters updated; the data macros are addressed from the array command registers, which were
                  loaded at the same edge as ``decision_r``
7       data      data array output into the collection register ``collect_r``
8       --        first R beat valid, driven from ``collect_r`` when the R queue is empty
======= ========= ==============================================================================================

The cycles are counted from the issue stage, and every request spends one cycle in admission between its handshake and
its issue, so an op in cycle k of the table is k + 1 cycles past its handshake. A lone read hit therefore returns its
first beat 9 cycles after AR acceptance, which is the requirement itself.
The data path loads its array command registers from ``decision_nxt`` at the same edge as ``decision_r``, one copy
per macro group, so they are the decision register's fan-out copies and no register lies between the decision and
the array.

Arbiter
~~~~~~~

At most one op issues a cycle. The priority is WALK when it has waited ``WALK_STARVE_SLOTS`` (16) issue slots, then FILL,
then REPLAY and PROBE_OLD, then NEW, then WALK. A starved WALK also takes the next free writeback entry ahead of FILL, so
write-miss traffic cannot stall a re-key. A FILL whose ``retried`` flag is clear gives way when a FILL took the last
open slot and a REPLAY, PROBE_OLD or NEW op could issue in the cycle before. The slot then goes to those ops in their
usual order, and stays empty if none of them can issue any longer. A slot is open when the arbiter's own conditions
(enable, no bubble, command slots) let an op issue, and the next open slot goes to the FILL again.

An op issues only when everything it can need further on is reserved:

====================== ======================================================================================
Op                     Reserved at issue
====================== ======================================================================================
NEW read, REPLAY read  one R queue line, one data command slot
NEW write, REPLAY      one B queue entry, one data command slot
write
NEW error              as its direction
FILL                   one writeback entry, one data command slot
WALK                   one writeback entry, one data command slot
PROBE_OLD              one data command slot
====================== ======================================================================================

The arbiter checks only registered counts (``r_free``, ``b_free``, ``wb_free``, ``dq_free``), and its reservations
and the issue leave it through registers (``o_rsv_r``, ``o_rsv_b``, ``o_rsv_wb``, ``o_issue``). The counts therefore
show a reservation two cycles after its grant, and no path runs from a grant into a count. Each check counts the
reservations that the counts do not show yet, the arbiter's of the previous cycle and those of target service:

============= ==================================================================================
Resource      Condition to reserve
============= ==================================================================================
R queue       ``r_free >= o_rsv_r + i_mshr_r_booked + i_mshr_r_call + 1``
B queue       ``b_free >= o_rsv_b + i_mshr_b_booked + i_mshr_b_call + 1``
writeback     ``wb_free > o_rsv_wb``
data command  ``dq_free >= o_issue + i_mshr_dq_rsv + 2``
============= ==================================================================================

Response space is shared by the arbiter and target service in the same way as command slots, and both sides count it
from registers. The free counts miss two reservations at most, the arbiter's reservation register (``o_rsv_r``,
``o_rsv_b``) and the MSHR file's service pick register (``i_mshr_r_booked``, ``i_mshr_b_booked``), which reserves
in the service cycle. A due target raises a registered call for its direction (``i_mshr_r_call``, ``i_mshr_b_call``).
While the call is raised the arbiter issues an op that needs response space only while two entries remain after both
registers, and the service pick takes an entry when one remains. Without a call the arbiter may take the last entry,
and the pick then needs two. The arbiter and the pick can therefore reserve in one cycle without booking an entry
twice, and a stream of hits cannot hold a due target back. The call is not needed for safety when the pick asks for
two, so it costs a newly due target a cycle only when one entry is left. Assertions check in every simulation that
neither free count falls below the reservations on their way.

Command slots are shared by the arbiter and target service, and both count them from registers. The free count
``dq_free`` shows a slot only from the edge after the last register that carries it, so three reservations can be on
their way at any time:

===================== ===================================== ===============================================
Register              Unit                                  Slot taken
===================== ===================================== ===============================================
issue (``o_issue``)   tag arbiter                           at the next edge
service pick          MSHR file, counted in ``o_dq_rsv``    two edges later, as its command
command               MSHR file, counted in ``o_dq_rsv``    at the next edge
===================== ===================================== ===============================================

The arbiter issues only while at least two slots remain after these reservations, and the service picker picks only
while at least one remains (``dq_free > o_issue + o_dq_rsv``). When both take a slot in the same cycle, two were free,
so no slot is booked twice and service may take the last one. The file asserts in every cycle that ``dq_free`` covers
the three registers (``a_dq_booked``), and the formal proof of the file models the queue and checks that it is never
booked past ``DQ_DEPTH``. The decision of stage 5 reaches the arbiter only through registers (MSHR entry state, credit
counts and the admission counters).

No op issues while ``i_hold`` is set. No op issues in the cycle three after a FILL, because the FILL writes its tag row
in that op's read cycle and the tag banks have one port. The bubble is also taken after a retried pass, whose retry is
known only in its compare stage. A miss costs three issue slots (its lookup, its FILL and that bubble), four during a
re-key walk (one more for PROBE_OLD), and three more when its FILL is retried (the first pass, its bubble and an empty
slot).

Misses to distinct lines return from memory in runs, because admission issues NEW ops back to back while tokens are
free. If every FILL went first, a run of FILLs and their bubbles would take every open slot, the entries and tokens it
frees would stay unused until the run ended, and the NEW ops issued after it would then wait on memory together while
the pipeline idles. A FILL behind a FILL therefore gives way to one NEW or REPLAY op, so admission keeps a share of the
slots while misses return and a stream of misses settles at one line every three cycles. Each FILL waits at most one
open slot for this, and a retried FILL never gives way, because it already waits for an empty slot. Whether another op
could issue is taken from a register of the cycle before, to keep the new request's payload off the FILL grant.

A FILL may issue in any slot, also right after a NEW. A FILL whose ``retried`` flag is set issues only into a slot that
follows an empty one (``o_issue`` low). Behind a grant its slot is left empty, and only a starved WALK may take it, so
the FILL goes in the next open slot. A slot left empty for it does not count toward a WALK's starvation, so a WALK cannot
become starved just as that slot comes up. A retried FILL that has its writeback entry and open slots is therefore
passed over at most twice: once by a starved WALK and once by the empty slot it needs.

A grant is given in the cycle of the request and takes it in that cycle, because a NEW must not lose a cycle on the
read hit path. Each requester may assume the following:

=================== ================================================================================================
Port                Rule
=================== ================================================================================================
``o_new_issue``     asserted only with ``i_new_valid``
``o_fill_issue``    asserted only with ``i_fill_valid``, and with ``i_fill_op.retried`` only while ``o_issue`` is low
``o_replay_issue``  asserted only with ``i_replay_valid``
``o_walk_issue``    asserted only with ``i_walk_valid``, at the latest after ``WALK_STARVE_SLOTS`` other grants
=================== ================================================================================================

The offered requests are registered every cycle and the op is formed behind the grant registers, so a grant drives
its port and a few registers and no payload mux. A grant still depends on the four valids, the request directions,
the probe flag and the credit counts of the same cycle. The layout budgets these ports as one chain through the
requesting unit, the arbiter and the receiving unit, with a third of the period each (Layout).

Bypass
~~~~~~

Tag and state writes happen in stage 6 from ``decision_r``. An op sees the writes of the ops ahead of it as follows,
so no op waits for a tag, valid, dirty or PLRU change of another, and a stream of hits to one line runs at full rate.

============= ================================= ===================================================================
Op ahead by   Its write                         Seen by
============= ================================= ===================================================================
1 cycle       decided in this op's compare      compare stage, for the hit, probe and walk results: the row written
              cycle, written in its decide      by the op ahead replaces the bank's state row when bank and set
              cycle                             match, the way a FILL installs is patched, hit bits are masked with
                                                the corrected valid bits, and the way a FILL installs hits when the
                                                FILL's line equals this op's line; not for the allocation, which
                                                retries instead (see FILL retry); decide stage, for this op's own
                                                write: the registered state row is replaced by the written row
2 cycles      written in this op's compare      compare stage: the ``decision_r`` state row replaces the RAM
              cycle                             output, and the way a FILL installs is patched
3 cycles      written in this op's read cycle   state rows: compare stage takes the row written one cycle earlier,
                                                because a 1R1W bank returns the old row; tag rows: the FILL bubble
                                                keeps such an op from issuing
4 or more     landed before the read            bank read
============= ================================= ===================================================================

A FILL changes one entry of a tag row, so tag rows are never bypassed whole. A patched way takes the epoch and owner
of the installed entry (``tag_entry_r``), and in the compare stage its hit comes from one extra comparison with that
entry instead of the RAM output. Full tags are needed for one row only, that of the bank a FILL allocates in or a WALK
cleans. That row is selected after the allocation, the patches of the ops one and two ahead are applied to it, and it
supplies the tag row a FILL writes and the victim of a FILL or WALK.

The op one ahead is decided in the same cycle as this op's early decision. Its written rows do not depend on the MSHR
view, only the write enable of a NEW hit does (a NEW that waits writes nothing), so the compare stage folds in every
write of the op ahead except that of a NEW. That write changes only the PLRU bits and the dirty bit of the way the NEW
hits, which is a way of the current epoch. No hit, probe or walk result of the op behind depends on them, and the
allocation does not read the op ahead at all. The decide stage's own row for the state write still takes the exact
write of the op ahead, through a match registered from ``decision_nxt``.

The epoch, the way masks and the occupancy caps are used a cycle after their source registers. The epoch changes only
while the pipeline is empty, and an op granted in that cycle hashes a cycle later with the new value. A new mask
applies from the second cycle after its APB write and a new cap from the third, because the allocator registers the
headroom under each cap (cap minus count) with its counters. The occupancy counters lag the allocation by two ops, and
the cap check adds the changes of both ops back from registers, that of the op two ahead from the allocator's own and
that of the op one ahead from the early-decision registers. The victim tag leaves in the registered early decision
(``o_decide_pre``), from which the data path takes the victim's salt and tag to restore the address.

Decisions
~~~~~~~~~

The compare stage forms an early decision from the corrected hit vector and the op, with every field that does not
depend on the MSHR view (hit position, set, allocation, victim, walk and probe results). The decide stage takes it
from a register and chooses only the kind, entry, ticket, target and wait fields of a NEW or REPLAY from the MSHR view
(``mshr_view_t``), so ``decision_nxt`` is a shallow mux behind registers and the view. The early decision and its
outcome class also leave the tag pipeline from their registers (``o_decide_pre``, ``o_decide_class``). The MSHR file and
the data path form the same decision from them and their own view with ``cht_pkg::dec_final``, so the view never passes
through the tag pipeline into another unit. A way hits when it is valid, its tag matches and its epoch bit equals the
epoch searched. At most one way hits.

=============== ====================================================== =============================================
Op              Condition                                              Decision
=============== ====================================================== =============================================
NEW             request is erroneous                                   ERR if due, else ERR_HOLD
NEW             line has a WAIT entry                                  WAIT behind the line's WAIT tail
NEW, REPLAY     hit                                                    HIT if due, else HIT_HOLD
NEW, REPLAY     miss, line entry accepts targets                       MISS_MERGE
NEW, REPLAY     miss, line entry full or its FILL issued               WAIT on the line entry
NEW, REPLAY     miss, no line entry                                    MISS_ALLOC
FILL            the op at the decide stage may write a candidate row   FILL_RETRY (see FILL retry)
FILL            allocator finds a way                                  FILL (victim written back if dirty)
FILL            no eligible way                                        FILL_BYPASS (line written back if dirty,
                                                                       carried in ``line_dirty``)
PROBE_OLD       hit in the previous epoch                              PROBE_HIT (line moves into the entry)
PROBE_OLD       miss                                                   PROBE_MISS
WALK            --                                                     WALK (see Re-key)
=============== ====================================================== =============================================

``due`` means the request's order ticket is the next to respond for its ID. A REPLAY of a WAIT entry does not check for
WAIT entries of its own line, because it is the oldest of them when it replays.

FILL retry
~~~~~~~~~~

The allocator reads the candidate rows as the compare stage has them, with the writes of the ops two and three ahead,
which come from registers. It does not read the write of the op one ahead. That write is formed in the decide stage in
the same cycle, and passing it into the allocation would close a loop from the early-decision register back into itself.
A FILL whose candidate rows include the row that the op at the decide stage may write is therefore retried, never held
in place, so every bypass keeps its stage distance.

The op ahead may write its row when it is a NEW or REPLAY that hits, a FILL that allocates, a PROBE_OLD that hits or a
WALK that invalidates a way. A NEW hit counts even when the MSHR view then makes it wait, because the view arrives too
late for the check. Only FILLs are retried, and only behind a write to one of their own rows, so random hit streams keep
their rate, and a hit stream to one line keeps its full rate because hits do not allocate.

=========================== ==========================================================================================
Item                        Retried pass
=========================== ==========================================================================================
decision                    FILL_RETRY, ``entry`` and ``src_entry`` the FILL's MSHR entry, ``victim_valid`` and
                            ``victim_dirty`` clear
tag and state banks         not written
choice LFSR                 not advanced, so the second pass draws the same bank
occupancy                   unchanged
writeback entry             reserved at issue, returned by the data path, which decodes FILL_RETRY as no command
data command slot           reserved at issue, returned as for every decision without a command
MSHR entry                  offers its FILL again with ``retried`` set, keeping its targets, tickets and fill data
=========================== ==========================================================================================

The arbiter issues a FILL with ``retried`` set only into a slot that follows an empty one (see Arbiter). The op at that
pass's decide stage is then empty, so the second pass always allocates or bypasses and never retries.

A WALK or PROBE_OLD at the decide stage that clears a way in one of a FILL's candidate rows retries the FILL like any
other write, because the allocation has to see the cleared way. Neither op is retried itself, since a WALK or
PROBE_OLD behind any op takes that op's write through the compare-stage bypass. A starved WALK still goes ahead of a
retried FILL. The slot behind the WALK is then left empty for the FILL, and because a slot left empty does not count
toward starvation, no second WALK can become starved before the FILL issues.

Same-ID order
-------------

Responses enter one R queue and one B queue in the order they are pushed, and the R queue lets a fresh response of an
ID with nothing queued go ahead of the waiting beats (see Response queues). Requests are ordered by tickets instead of
pointers. The upstream port gives every admitted request the slot of its ID in the order table of its direction
(``order_slot`` in ``req_t``), and the MSHR file keeps an issue counter and a done counter per direction and slot
(``cht_order_tickets``). A NEW request takes ``ticket = {slot, issue[slot]}`` at its first decision and the issue counter
advances. A request is *due* when ``done[slot]`` equals its ticket. It may push its response only when due, and the push
commits (the done counter advances) in the cycle its command is queued. Commands are executed in order, so pushes leave
in ticket order within an ID. Requests of different IDs complete in any order. The counters are never cleared, so a slot
that passes to another ID continues from equal issue and done counts.

A hit that is not due is still performed at its decision, so that it keeps its place in the line's order. A read copies the
line into the entry's fill buffer slot, and a write merges into the array. The entry (HELD) then pushes the response when
it is due. This replaces the replay of waiting hits, so a same-ID hit stream runs at full rate and a waiting hit never
replays.

Tickets of one ID must follow AXI arrival order, and admission keeps order only within a queue. The port therefore does
not accept a request while a request of the same direction and ID waits in another queue (erroneous requests have a
queue of their own), so the requests of one ID are admitted in arrival order.

MSHR file
---------

Entries
~~~~~~~

Each admitted request holds one domain token and one global entry count from admission until its decision, and keeps it
while it holds an MSHR entry. A hit that is due, an error that is due and a merge return both at the decision. An
erroneous request holds the error allowance instead of a domain token. When it is held, its entry's release returns the
allowance and the global count (``o_release_error``), and no domain's count changes. A line entry is released at its
FILL or FILL_BYPASS decision. The entry is FREE from the next cycle, and its release leaves from the release registers
in that cycle. Other entries reach RELEASE, and the release picker chooses one of them a cycle. Its release leaves from
the same registers in the next cycle, and the entry is FREE from the cycle after. A FILL decision takes the registers
ahead of the picker, which then keeps its choice for the next cycle. The FILL kind and source entry are taken from the
registered early decision, which the view never changes for a FILL.

The data path frees the entry's fill buffer slot some cycles after the FILL decision, once the FILL command has read it.
The entry therefore sets a busy flag at the decision, and its next occupant neither offers its memory read nor its FILL
until the first ``fb_release`` of the entry clears the flag. Every other write to the slot is a command, and commands
reach the data path in order behind the FILL. Memory data is the only write that bypasses the command queue, and it
needs the read. The data path frees one entry's slot in command order, so an entry owes at most two releases, the
FILL's and one of its next occupant.

=========== ============================================================================================
State       Meaning
=========== ============================================================================================
FREE        unused
PROBE       line entry during a walk, waiting for its PROBE_OLD pass
MISS        line entry, memory read to issue (after same-line writebacks have their B) or outstanding
READY       line entry, data in the fill buffer, targets being served
FILLQ       line entry, every target served, FILL requested
FILLING     line entry, FILL issued
WAIT        one request waiting for an event, then REPLAY
HELD        one request performed and waiting for its ticket
DRAIN       held read served or failed fill's last target served, waiting for its fill buffer slot release
RELEASE     waiting for the release picker
=========== ============================================================================================

A line entry holds up to ``TARGETS`` (4) requests in arrival order. Target 0 is the request that allocated it. An entry
whose target 0 is a full-line write does not read memory. From the FILL's issue on, the entry accepts no targets. An
entry in FILLQ still accepts one and returns to READY to serve it. Its FILL offer is withheld in every cycle in which
the NEW or REPLAY op at the decide stage found the entry in its line CAM, so a FILL never issues in the cycle a merge
lands on its entry. An entry whose memory read failed still accepts targets. Its last service is dropped in the same
cycles and picked again later, so a request cannot join after the entry has answered its last target. Ops at the read and compare stages are
not protected by these holds. They read the entry's state again at the decide stage (see below), so one whose line's
FILL issued in the meantime takes a WAIT, and one whose entry was closed allocates a new entry. An entry freed by its
FILL decision is invisible to the line CAM, and so is a DRAIN entry.

The file qualifies the payloads of the ops at the compare and decide stages and of the data path events with their
valid bits, because the registers behind them are not reset. The decision, the writeback lines and the line of the op at
the decide stage are used unqualified, since every use of them is gated by a valid bit. The line, the next ticket and the
WAIT chain pointer of an entry are not reset either. They are written before the entry asks for anything, and the CAMs
and the request logic gate them with the entry's state, so every valid and reservation the file drives is known once
reset ends, whatever values the RAMs and the unreset flops start with (``make -C dv/unit/mshr xcheck``).

Target rows
~~~~~~~~~~~

The request fields of the targets (``mshr_target_t``) are kept in 1R1W RAMs behind ``cht_ram_1r1w``, with one copy for
each reader that reads in the same cycle. The decision that allocates, holds, waits or merges writes every copy, so
there is one write a cycle.

=========== ====================== ================================== ===========================================
RAM         Rows                   Contents                           Read
=========== ====================== ================================== ===========================================
target      MSHRS x TARGETS        request fields and ticket          served target, at the service
pick ticket MSHRS x TARGETS        ticket                             picked target, at the service pick
ticket      MSHRS x TARGETS        direction and ticket               target behind the served one, at the service
head        MSHRS                  target 0 and the line              at the REPLAY or PROBE_OLD pick
AR line     MSHRS                  line                               at the AR pick
FILL line   MSHRS                  line                               at the FILL pick
=========== ====================== ================================== ===========================================

The head and line RAMs are written only for target 0. In the 256 KiB build the RAMs are three fakeregfile_128x64 and
four fakeregfile_32x46 macros. Each entry keeps in flops what its request and due vectors need every cycle: the state, the line for the CAMs, the WAIT chain pointer, the writeback hazard bits and stale flag, the target and served counts, the
direction and ticket of its next target, and the error bit and domain of target 0 for a held push and for the release.

The next target of an entry is due when its ticket equals the done counter of its slot. The entry keeps this as a flag
rather than reading the done counters every cycle. A commit advances the done counter of one slot, so it makes due only
the ticket one above the committed one. The pipeline's commit and the file's commit of a cycle are broadcast with that
ticket, and an entry whose next target holds it sets its flag. The pipeline's successor is formed at the compare stage
and held in the view registers. The service's successor is formed once, in the service cycle, from the ticket read at
the pick, so no entry keeps an incrementer of its own. The order table loads the same successors into its
counters. A target that becomes the next one is looked up once,
with the commits of the same cycle taken into account. A target written by the decision uses the decide stage's
lookup of the op's slot. The ticket behind a served target arrives from the ticket RAM a cycle after the pick and is
looked up then, so the entry is not due in that cycle. With the pick a cycle ahead of the service, one entry serves at
most one target every third cycle. In simulation an
assertion (``a_due_flag``) compares every flag with a lookup of the done counters.

View at the decide stage
~~~~~~~~~~~~~~~~~~~~~~~~

The line CAM, the WAIT CAM and the two lowest free entries are evaluated for the op at the compare stage and registered.
The decision made in that same cycle updates the entries only at its end, so the decide stage corrects the registered
results before it uses them:

* The decision one ahead allocated a line entry (MISS_ALLOC) for the same line. The view takes that entry.
* It made a NEW request WAIT on the same line. The view takes that entry as the WAIT tail.
* It took the lowest free entry. The view takes the second lowest.
* The line entry that the CAM found must still be live (a FILL decision or the last service of a failed fill closes
  it), and its accepts flag and next target index are read from the entry at the decide stage.
* The WAIT tail that the CAM found must still be in WAIT.

The issue and done counters of the op's order slot are also read at the compare stage. The ticket taken and the commits
made at the end of that cycle (by the decision one ahead and by the target service) are added, and the due flag is
compared for each way the two counts can move, so the ticket, its successor (the issue count plus the ticket taken plus
one), the due flag and the done count of the view are registers. The file forms the decision itself from these
registers and the tag pipeline's registered early decision and op class (``dec_final``), and the commit, the take and
the due broadcast of a decision use the view registers directly. No path runs from an input of the file
combinationally to an output (checked with OpenSTA on the unit netlist).
The view has no path from an input of the file. The corrected view equals a CAM of the live entries and a lookup of the
counters in the decide cycle, which assertions (``a_view_line``, ``a_view_wait``, ``a_view_ticket``) check in every
simulation.

Targets are served from the fill buffer before the FILL, one at a time, each when it is due and its response space and a
command slot are reserved: a read target returns the fill buffer line, a write target merges its bytes into it.
Service takes three cycles. In the pick cycle the service picker chooses a due target whose response space and command
slot are available (see the credit rules above), registers the entry with the target's row index and direction, and
reads the target's ticket from the pick ticket RAM. A picked entry's row is not written in its pick cycle, so the row
read equals the entry's next ticket (``a_serve_registers``).
The entry in service is left out. In the service cycle the file reserves the R or B space, commits the
ticket, advances the entry and reads the target's row, all from the pick register. The last target of a failed fill is
dropped in the service cycle when the op at the decide stage has the entry's line (the claim register), because a merge
could otherwise join an entry that has answered its last target. The check is made there rather than at the pick, so
the compare stage's line CAM stays off the picker. The command (``o_mcmd``) leaves in the next cycle with the fields of
the row, and without the line address, because the data path finds the fill buffer slot by entry. The data path queues it ahead of the decision of its cycle, so a request of the same ID that the commit made due
still responds after it. A held entry that is not due is not offered to the picker, so it never blocks a due target of
its ID in another entry.

The replay and FILL pickers read the head row or the line in the pick cycle and offer the entry to the arbiter a cycle
later. The offers are registers. An offer is loaded, or kept on its entry, only when the entry will still ask in the
next cycle, and the picker chooses the next offer among the other requesters. A FILL offer is withheld in the cycles in
which the decide stage may merge into its entry (the claim register), and an offer of a stale entry is first checked
against the writeback lines (see Writeback hazards). A probe offer is loaded while the walk
runs and can outlast it by one cycle. An entry whose PROBE_OLD issues in the cycle the walk ends stays in PROBE, and the
probe then misses. The AR pick reads the line from the AR line RAM, whose read data holds ``ARADDR`` while AR waits. A fill
answered with an error serves every target with SLVERR and frees the entry without a FILL. After the last target the entry
requests a FILL carrying its dirty bit (a write merged or a dirty line moved in by PROBE_OLD). The FILL reserves no
response space.

Every offer port that the tag arbiter reads is driven by a flip-flop or a RAM, so no path into the arbiter's grants
starts in the logic of the file. The FILL valid is formed a cycle ahead, once for the picked entry and once for the
offered one, and the grant only selects between the two. Each is formed from the entry's stale flag, the writeback
allocation and announcement of the cycle, the line check of the cycle (taken last, as its grant arrives late) and the
claim register's next value, which are the terms of the entry's own next stale and claim flags. The FILL op's domain,
dirty bit and ``retried`` flag are registered at the pick, because an entry that asks for its FILL and is not claimed
keeps them. A replay offer registers the probe flag at the pick, and the direction from the entry's next ticket, which
for a WAIT entry is its target 0. The head RAM holds the rest of the op, so the row of an entry allocated during a walk
is written with its domain alone, as a probe is offered. The service pick's bookings (``o_r_booked``, ``o_b_booked``,
``o_dq_rsv``) are registers of their own as well. Assertions compare the registered valids and fields with those formed
from the offered entry in every simulation and proof (``a_fill_valid_formed``, ``a_fill_fields``, ``a_replay_row``,
``a_replay_probe``, ``a_booked_formed``).

WAIT chains
~~~~~~~~~~~

A WAIT entry waits on one predecessor entry. If the predecessor is a line entry it wakes when that entry's FILL or
FILL_BYPASS is decided, or when the last target of a failed fill is served. If the predecessor is a WAIT entry it wakes
when that entry's REPLAY is decided as anything but another WAIT. A new WAIT for a line takes the line's youngest WAIT
entry as predecessor, or the line entry when none exists, and becomes the line's WAIT tail. A WAIT entry that replays
and must wait again keeps its place in the chain and only changes its predecessor. WAIT entries of one line therefore
replay in decision order, every request to the line decides in that order, and a target list stays in age order.

The wake-up is kept in a flag of the waiting entry, set in the cycle the predecessor's event is decided, and the REPLAY
request is formed from that flag and the entry's state alone. The event has to be caught when it happens, because the
predecessor's index can be allocated to another line before the waiting entry replays. A FILL_RETRY is not a line end
and wakes nothing.

Writeback hazards
~~~~~~~~~~~~~~~~~

An entry neither issues its memory read nor requests its FILL while a writeback of its line is waiting for its B
response. Each entry holds one hazard bit for each writeback entry, and a hazard clears with ``wb_clr`` of that
writeback entry. The file has one compare of a line against the known writeback lines and the one announced in the same
cycle (``wb_set``). It compares the line of the op at the decide stage, and an entry allocated at the edge takes the
result as its hazard bits.

The entries do not compare an announced line themselves. A decision that allocates a writeback entry makes every live
entry stale instead, and the line of a stale entry is compared when its memory read or FILL is offered:

* A read picked for a stale entry is held in the AR register for one cycle, with ``ARVALID`` low, while its line (read
  from the AR line RAM) is compared. It is sent in the next cycle, or dropped when a writeback of the line is found. The
  entry then takes the hazard bits found and asks again once they clear.
* A stale entry in the FILL offer register is not offered for one cycle, while its line (read from the FILL line RAM)
  is compared. The offer is withdrawn when a writeback of the line is found.

A check clears the stale flag. The compare serves one check a cycle, the read first, and only in cycles whose decision
does not allocate an entry. An entry that saw no writeback allocation since its own keeps exact hazard bits, so its read
leaves in the cycle after the pick. A stale entry's read leaves a cycle later, and its FILL is offered a cycle later.

The decision that allocates a writeback entry (a FILL or WALK that evicts a dirty victim, or a dirty FILL_BYPASS) makes
the live entries stale at its own edge, a cycle before ``wb_set`` announces the line. A read picked or a FILL offered in
the announcement's cycle is then checked in a cycle that sees the new line, so reads and FILL offers are not held back
around an allocation. The flag is taken from the early decision, because only FILL and WALK ops write lines back and
their kinds do not depend on the view. A check made in the decision's cycle cannot see the new line, so the flag is
set after that check clears it. An announcement also makes the live entries stale. The scheme relies on ``wb_set``
arriving exactly one cycle after the decision, which the bound checker assumes (``m_wb_set_announced``) and the file
asserts.

FILL retry
~~~~~~~~~~

The tag pipeline decides FILL_RETRY (``src_entry`` is the entry) for a FILL whose candidate rows include the row that
the op ahead writes. The entry returns from FILLING to FILLQ and keeps its targets, tickets and fill buffer slot, and
its next FILL offer carries ``retried`` in ``mshr_op_t``. The arbiter issues a retried FILL only into a slot that follows
an empty one, so the second pass allocates. The flag stays set until a FILL or FILL_BYPASS of the entry is decided, and
an allocation clears it. Between the passes the entry is an ordinary FILLQ entry. It accepts a merge and serves it
before its FILL is offered again, and a request that arrived while the first FILL was issued keeps waiting for the
entry's FILL decision, since a retry is not a line end.

Downstream reads
~~~~~~~~~~~~~~~~

One AR per memory miss: ``ARID`` is the entry index, ``ARADDR`` the line address, ``ARLEN`` 1, ``ARSIZE`` 5,
``ARBURST`` INCR.

Data path
---------

Commands
~~~~~~~~

The command queue (``DQ_DEPTH`` entries) takes at most one pipeline command and one MSHR command a cycle. Commands are
ordered by decision: the command of the decision register ``dec`` comes first, then the MSHR command of the same cycle,
then the command of the decision being made (``dec_nxt``). They execute strictly in this order, one a cycle, and each
pushes its response at the same stage. A hit, an error, a fill buffer serve and a held push therefore take their R or B
queue places in decision order, whichever unit produced the command. The data array is one 512-bit line an access, so a
read-merge-write takes two array cycles.

================ ===================================================================================
Decision         Command
================ ===================================================================================
HIT read         array read, R push
HIT write        array read, merge write buffer line, array write, B push, write buffer slot freed
HIT_HOLD read    array read into the entry's fill buffer slot
HIT_HOLD write   as HIT write without the B push
ERR              R or B push with SLVERR (``len + 1`` read beats)
FILL             if the victim is dirty, array read into a writeback entry at the restored address;
                 fill buffer slot written to the array; entry released
FILL_BYPASS      if dirty, fill buffer slot into a writeback entry at the line address; entry released
PROBE_HIT        array read into the entry's fill buffer slot
WALK             if a dirty way was chosen, array read into a writeback entry at the restored address
FILL_RETRY       none, and the writeback entry reserved at issue is returned unused
================ ===================================================================================

Every other decision needs no command, and its command slot is returned. A FILL_RETRY also reads no fill buffer slot,
releases none and starts no address restoration, so the entry's line stays in the fill buffer for the FILL's next pass.

============== ===================================================================================
MSHR command   Command
============== ===================================================================================
SERVE_READ     fill buffer read, R push (SLVERR when the entry's fill failed)
SERVE_WRITE    fill buffer read, merge write buffer line, fill buffer write, B push, slot freed
PUSH_B         B push of a held write
PUSH_ERR       R or B push with SLVERR of a held error
============== ===================================================================================

A fill buffer slot is reused only after the data path reports ``fb_release`` for the command that last reads it.

Decision input
~~~~~~~~~~~~~~

The data path forms ``dec_nxt`` itself from the tag pipeline's registered early decision (``i_decide_pre``), its outcome
class (``i_decide_class``) and the MSHR view, as ``cht_pkg::dec_final`` defines it. Only the command of a NEW or REPLAY
depends on the view, and only in four fields, so the command is decoded from the early decision with a lookup hit taken
as a due HIT and a new error as a due ERR, and the view then sets these fields.

================ ================================== ================================================================
Command field    Set from                           Rule
================ ================================== ================================================================
valid            ``due``, ``wait_hit``              a lookup hit has a command unless a new op waits behind a WAIT
                                                    entry, a new error only when due, a miss never
``rsp``          ``due``                            a lookup hit responds when due (HIT), else it is held (HIT_HOLD)
``fb_write``     ``due``                            a held read hit writes the entry's fill buffer slot
entry            ``free_entry``                     a new op's entry
every other      early decision                     slot, request fields, victim, writeback use and every FILL,
                                                    FILL_BYPASS, FILL_RETRY, PROBE and WALK command
================ ================================== ================================================================

The array command, the hazard checks against the stages and the queue choice use the early decision only. A lookup hit
therefore reads the array in its decision cycle before the view is known, and when the view turns a new hit into a WAIT
the read is not used and the slot is returned. The address restoration and the writeback use (consume, allocate,
restore) also come from the early decision, since only FILL, FILL_BYPASS, FILL_RETRY and WALK take a writeback entry and
their kind is already final there.

The paths that start at ``i_mshr_view`` in the data path end at ``dec_cmd_r`` (valid, response, fill buffer write,
entry), at ``ex_r`` and ``ex_from_nxt_r`` through the choice of the decision being made, and at the release count
``release_r``. None reaches the array command registers, the parked write or the queue. Assertions in ``cht_dp_cmdq``
compare the command and the writeback use with those of ``dec_final`` every cycle, and with those of ``dec`` a cycle
later.

Execution
~~~~~~~~~

A command is chosen one cycle before it executes. Commands that arrive are registered first: the MSHR command in
``mcmd_r`` and the command of ``dec_nxt`` in ``dec_cmd_r``, which is loaded at the same edge as ``dec`` and is the data
path's own copy of it. The choice takes the oldest of the queue head, ``mcmd_r`` and ``dec_cmd_r``, in that order, and
what is not chosen enters the queue at the same edge, the MSHR command first. The choice and the queue therefore see
only registers of the data path. When all three are empty and no MSHR command arrives, the command of ``dec_nxt`` is
chosen in its own decision cycle. The array command registers are then loaded at the same edge and from the same value
as ``dec``, so no stage lies between the decision and the array. An MSHR command executes one cycle after it arrives at
the earliest. Nothing stalls after the choice.

===== ========= =================================================================================================
Stage Register  Work
===== ========= =================================================================================================
I     --        command chosen and checked against the commands in flight, array command registers loaded
X     ``ex_r``  macros addressed from the array command registers, fill buffer read
F     ``fi_r``  array or fill buffer line into the collection register ``collect_r``, writeback buffer written,
                write data buffer read
C     ``co_r``  response pushed from ``collect_r``, write data merged, fill buffer written, array write loaded,
                write data buffer slot and fill buffer slot released
W     --        array write
===== ========= =================================================================================================

A read hit decided in cycle 5 (``dec_nxt``) is in X in cycle 6 and in F in cycle 7, and ``collect_r`` drives its first
R beat in cycle 8 when the R queue is empty.

A command that reads the array is not chosen while a command in X, F or C writes the same slot. A command that reads a
fill buffer slot is not chosen while a command in X or F writes that slot. A read-merge-write therefore holds a later
read of its slot for three cycles, and victim reads and FILL installs keep their order with every command around them.
The command of ``dec_nxt`` is checked in the same way, with its slot compared against the slots held in ``ex_r``,
``fi_r``, ``co_r`` and the parked write register, so the compare starts from registers on one side. Fill buffer reads
from ``dec_nxt`` (FILL and FILL_BYPASS) are still checked against stage flags only (any fill buffer write in X or F). A
decision chosen from ``dec_nxt`` gets its writeback entry a cycle later, at ``dec``, and
carries it from X into F. A command chosen from ``dec_cmd_r`` or queued from it takes the entry at that edge.

Parked write
~~~~~~~~~~~~

A read that is chosen in the cycle in which the command in C loads its array write takes the array port, and the write
is parked with its merged line and slot. The parked write is loaded into the array command registers in the next cycle
in which no read is chosen and no command in C writes. A read of another slot is therefore not delayed by an array
write, and a read hit decided in the C cycle of a write hit keeps its first beat in cycle 8 on an idle R queue.

================ ===================================================================================
Register         Contents
================ ===================================================================================
``pend_valid_r`` a write is parked (reset to zero)
``pend_slot_r``  array slot of the parked write
``pend_data_r``  merged line of the parked write
================ ===================================================================================

At most one write is parked. While one is held, the command in C writes the array in its own cycle and reads wait
for that cycle. A command that reads the parked slot is not chosen until the parked write has been loaded, so it reads
the new line from the array. A command in C that writes the parked slot writes the array directly and the parked write
is dropped, because the newer line replaces it and every read of that slot in between was held. Assertions in
``cht_dp_cmdq`` check one array access a cycle, that a write is parked only into an empty register, that a C-stage
write is either loaded or parked, and that a parked write is kept until it is loaded or replaced.

The free count ``dq_free`` is registered. An op's issue and an arriving MSHR command take a slot at the next edge. A
slot is returned at the end of the cycle after its command is chosen, or after a decision that needs no command, so the
inputs pass a single select before the count register. The late return only lowers the count for a cycle. The tag
arbiter issues only while two slots remain after every reservation the count does not show yet, and target service may
take the last one, so the count never goes below zero. Assertions in ``cht_dp_cmdq`` check that the next count stays
between zero and ``DQ_DEPTH``, and that the slots taken equal the reservations still to be decided, the queued and
arriving commands and the returns in flight.

Data array
~~~~~~~~~~

The data array wrapper (``cht_ram_1rw_staged``) holds the array command registers: enable, write enable, address and
write data are registered at the end of stage I, and the read data is valid in stage F, two cycles after the command.
In the ASAP7 mapping (``cht_ram_1rw_staged_asap7``) the registers are replicated per group of eight tile rows
(``cht_ram_1rw_group_asap7``), which is 16 fakeram7_256x256 macros for a 512-bit line. A copy has one enable register
and a tile row select, decoded into the chip enables after the register, and each of its address and write enable bits
drives 16 macro pins and each write data bit 8. The 2 MiB array has 16 groups and the 256 KiB array 2. A copy loads its
address and write enable only for a command to its group and its write data only for a write to it. The copies
therefore stay distinct through synthesis, and the enable, which is decoded from the early decision in its decision
cycle, drives a few registers per group.

Read data is collected in stage F. Each group registers a one-hot read select per tile row in the macro cycle and
returns the AND-OR of its tiles' outputs, which is zero when another group was read. The groups' outputs are ORed into
``collect_r``. At 2 MiB this is one AND level and an OR tree of 128 inputs behind the macro's 218 ps clock-to-output.
A registered multiplexer per group was not used because it adds a cycle, which would put the first beat 10 cycles after
the AR handshake, past the limit.

The tag and state rows change at the decision, and the array write of a FILL or a write hit lands in stage W, at least
three cycles later, or later still when it is parked. A testbench that compares the data array with the tag rows through
the RAM models must therefore let the block settle for a few cycles after the last response (``Harness::drain`` waits
50).

Response queues
~~~~~~~~~~~~~~~

The R queue (``cht_up_rsp``) holds ``RQ_LINES`` (8) lines. A line (data and response fields) waits in a 1R1W RAM row,
and R is driven from an output register that holds one beat. There is no head register. The head line is the RAM
output, and its row is read again every cycle while it has beats to send, with the next row read in the cycle of the
head's last beat so that lines leave back to back. A row written in a cycle is read from the next cycle on. A spare
register holding one beat sits ahead of the RAM. The B queue holds ``BQ_DEPTH`` (8) responses in flops.

The output register is loaded whenever it is empty or its beat is taken, from one of three sources in this order.

======================= ========================================================================================
Source                  Taken when
======================= ========================================================================================
arriving response       no beat of its ID waits in the spare register or the RAM, and it has at most two beats
spare register          it holds a beat
head line               it has a beat left, and the next beat of the line is taken
======================= ========================================================================================

The spare register takes the second beat of a response that goes ahead, or the first beat of a response of at most two
beats that finds the RAM empty. A beat that is left over goes to the RAM tail as a one-beat line, as does the second
beat of a response that goes ahead while the spare register is held. The IDs of the RAM rows are kept in flops for the
comparison. A response of a waiting ID, a response that finds the output register held, and an erroneous response
longer than two beats otherwise go to the RAM tail whole. The spare register's beat never has an earlier beat of its ID
in the RAM, so the beats of one ID leave in push order while different IDs interleave beat by beat.

When R, the spare register and the RAM are all empty, an arriving OKAY response drives R in its own cycle from either
half of its line, and the output register takes the beat that follows. The half is selected by a register of the port,
loaded from ``first_half`` of the decision and delayed to the cycle in which the data path pushes that decision's
response when no command waits ahead of it. The select therefore comes from a local flop rather than across the unit
boundary. A response whose half differs from that register, which happens only when the data path held its command
back, goes through the output register a cycle later. In every other case R is driven from the output register. A lone
read hit therefore leaves 9 cycles after its AR handshake from either half, and a hit that finds R busy leaves through
the output register a cycle later (Interface, Timing).

R space is reserved when an op issues (see Arbiter) and is held until the line's last beat leaves. A read hit therefore
holds its line from cycle 1 to cycle 8 at the least, and the free count is registered, so an issue sees a freed line one
cycle after the last beat. A stream of line-read hits needs about seven lines to keep the R channel busy, and
``RQ_LINES`` is 8.

The head line and the spare register wait only in cycles in which an arriving response takes the output register. A
two-beat response that goes ahead keeps its line until its second beat has left, so only single-beat responses can pass
the head again and again. Each converts a reservation, and a line is pushed again no sooner than seven cycles after its
previous push. With the head holding one line, arrivals in every cycle would need the other seven lines each reserved in
the cycle its free count returns, which leaves one line free at a time. Target service reserves only while three lines
are free and errors hold at most ``ERR_ALLOWANCE`` (2) lines, so the rest of such a stream would be read hits, whose
loop is nine cycles. Arrivals therefore leave gaps, and the head line moves on in them. No assertion checks this bound.

Address restoration
~~~~~~~~~~~~~~~~~~~

A victim's line address is ``{tag, set ^ salt_right[bank][e] ^ H(tag, salt_left[bank][e])}`` with ``e`` the victim's own
epoch bit. No index is stored. The data path loads its own copy of the early decision's bank, set, victim and line at
the same edge as ``dec``, and the restoration hasher works from that copy in stage 6 of the evicting op, so the restored
line leaves the unit from its own registers. The victim registers load only for a FILL or WALK that writes a dirty
victim back, and hold otherwise (a FILL_RETRY loads nothing).

Writeback buffer
~~~~~~~~~~~~~~~~

Every downstream write leaves through the ``WB_ENTRIES`` (8) writeback entries. An entry is reserved when a FILL or WALK
issues and is allocated, or released, in stage 6 of that op. A FILL_RETRY releases it. The restored line is computed in
the same cycle and announced combinationally as ``wb_set``, and the MSHR file compares it with every live entry,
including one allocated at that edge. A request to the victim's line that decides before the evicting op still finds the
line in the cache, so no miss on the line can decide while its writeback is unannounced. ``AWID`` is the entry index,
the burst is two beats, INCR, every strobe set. A writeback waits for the B response of an older writeback of the same
line before its AW is sent. An error response loses the line, and its address is captured for the registers.

Downstream reads return into the fill buffer by ``RID``. Beats of different IDs may interleave.

Domain allocator
----------------

A FILL from domain ``d`` chooses among the ways in ``way_mask[d]``. Below its occupancy cap the line goes to the bank
drawn from the choice LFSR: the lowest invalid eligible way, otherwise tree-PLRU restricted to the eligible ways. At its cap
``d`` evicts one of its own lines: the drawn bank if its set holds an own eligible line, otherwise the next bank in rotation
that does, with PLRU restricted to those lines. With an empty mask, or at the cap with no own line among the candidates,
the FILL does not allocate. Occupancy counters count valid lines by owner and change on every install, eviction and
invalidation. The change of an op is registered at its decision and applied a cycle later, and the cap check of the op
behind it adds that pending change, so every FILL sees the exact occupancy. OCCUPANCY in the registers lags by one
cycle.

Re-key
------

A re-key starts on an APB command. The salt manager draws R new salt pairs and a new LFSR seed, computes their key
streams while traffic runs, then raises ``hold`` until the tag pipeline is idle, moves the old salts to the previous slot,
flips the epoch bit and loads the choice LFSR. Salts are stored by epoch value, so a victim's restoration always uses the
salts of its own epoch bit. The walker then issues one WALK op at a time for each set of each bank. A WALK invalidates the
clean old-epoch ways of its set and writes back at most one dirty old-epoch way. It repeats the set until the set holds no
old-epoch line. When the last set is clean, the walker waits for an idle pipeline and for every pending restoration, clears
the previous salts and ends the walk.

During the walk a NEW or REPLAY miss allocates a PROBE entry, and the entry requests one PROBE_OLD pass at the previous
epoch's candidates. A hit moves the old line (data, dirty bit and owner) into the entry and invalidates it, and the entry
proceeds as if memory had answered. A miss turns the entry into a MISS. Entries still in PROBE when the walk ends become
MISS entries without probing.

Reset and initialization
------------------------

One clock and one synchronous active-low reset. Reset clears every control register, loses every line and all dirty data
and ends every outstanding transaction. After reset the tag pipeline clears every state row (``SETS`` cycles, all banks
in parallel) and the salt manager seeds the salts and the LFSR. AWREADY, WREADY and ARREADY stay low until both are done.

RAMs
----

========================= ======== ============ ==========================================
Array                     Wrapper  Rows x bits  ASAP7 mapping
========================= ======== ============ ==========================================
tag bank (R)              1RW      SETS x 592   fakeram
state bank (R)            1R1W     SETS x 47    fakeregfile
data array                1RW      32768 x 512  fakeram7_256x256, 16 per register copy
fill buffer (2 halves)    1R1W     MSHRS x 256  fakeregfile
write data buffer (2)     1R1W     WDB x 288    fakeregfile
writeback buffer          1R1W     8 x 512      fakeregfile
R queue                   1R1W     8 x 532      fakeregfile_32x46 tiles
========================= ======== ============ ==========================================

Row widths are for the default build. The 1RW wrapper tiles fakeram7_256x256, or fakeram7_64x256 for 64 rows or
fewer. The 1R1W wrapper tiles fakeregfile_32x46, fakeregfile_64x64 or fakeregfile_128x64, the shallowest that holds
the depth, and keeps arrays of 1,024 bits or less in flops. Both select a tile row by the upper address bits and
multiplex the read data by the registered select.

Testbench access
----------------

The testbench reads the arrays only through the behavioral RAM models, whose array is named ``mem``. Tag bank ``i`` is
``u_tag.g_bank[i].u_tag_ram``, state bank ``i`` is ``u_tag.g_bank[i].u_state_ram``. A tag row is WAYS ``tag_entry_t`` packed
with way 0 lowest, each ``{tag, epoch, owner}`` from the most significant bit down. A state row is ``state_row_t``,
``{valid, dirty, plru}`` from the most significant bit down, with way 0 the lowest bit of each field. The data array is ``u_dp.u_data_ram``, row ``(bank * SETS + set) * WAYS +
way``, and the fill buffer halves are ``u_dp.u_fill_buf.g_half[h].u_ram``.

Layout
------

The 256 KiB build (``CHT_CAPACITY_KIB=256``) has more than 40,000 standard cells, so ``make pnr`` lays out each of its
units separately with the OpenROAD flow on ASAP7. Every unit is synthesized flat from the same file list with the unit
as the top module, the RAM wrappers mapped to the fakeram and fakeregfile macros, and every unit uses the same flow
settings (``syn/pnr/config.mk``) and constraints (``syn/pnr/unit.sdc``). The clock is 480 MHz (2,083 ps), and timing is
signed off after extraction at the slow (WC) and the fast (BC) corner.

A unit's ports either are ports of the slice or face another unit. The ports of the slice carry the same delays as in
synthesis. The other ports carry a budget, because the unit on the far side is not in the layout. A path between two
units is given one period, split at the boundary by what drives and what receives the port. A register or RAM that
launches a port straight, or captures it straight, needs only its clock-to-output or setup time and the wire, and is
given a fifth of the period. The logic on the other side then has the rest. Logic on both sides splits the period in
half. A path that runs on through a third unit's logic, such as a grant of the op arbiter in ``cht_tag_pipe`` formed from
requests of other units in the same cycle, is given one period for the whole path, split evenly between the units it
crosses after the fifth of any register at its ends. The budgets of the two sides of a boundary therefore add up to
exactly one period, and ``make synth`` still times every such path whole.

``syn/pnr/unit_ports.py`` sorts the ports into these classes. It reads the 256 KiB slice with the units kept as modules,
maps it to single-bit cells, and follows every port bit between units to its driver and its sinks. An output bit is
launched by a register when a flip-flop output or a macro drives it, and an input bit is captured by a register when
it reaches only flip-flop data, enable and reset pins and macro inputs. The tool writes ``syn/pnr/unit_ports.tcl``,
which ``syn/pnr/unit.sdc`` reads, and ``make pnr`` and ``make unit-check`` run it again on the sources they use.

========= ========================================== ========== ========== ========== ==========
Class     Ports                                      Input,     Output,    Input,     Output,
                                                     maximum    maximum    minimum    minimum
========= ========================================== ========== ========== ========== ==========
slice     AXI4, APB3, TRNG, IRQ and ``i_rst_n``      625 ps     625 ps     104 ps     104 ps
register  launched or captured straight by a         417 ps     417 ps     50 ps      -50 ps
          register or RAM of the neighbouring unit
rest      launched or captured straight by a         1,666 ps   1,666 ps   50 ps      -50 ps
          register or RAM of this unit, with logic
          in the neighbouring unit
shared    logic on both sides                        1,042 ps   1,042 ps   50 ps      -50 ps
chain     op arbiter grants and the requests they    694 or     694 or     50 ps      -50 ps
          are formed from                            1,389 ps   1,389 ps
========= ========================================== ========== ========== ========== ==========

A chain port of ``cht_tag_pipe`` sits at a third of the period on its inputs (1,389 ps left to the arbiter and the
receiving unit) and at two thirds on its grants (694 ps output delay). The other units see the mirror image. For hold,
every unit must keep its outputs stable for 50 ps after the clock edge and may rely on its inputs for as long.

Every unit of the slice hangs on one balanced clock tree, so the neighbouring units launch and capture when the unit's
own registers are clocked, not at the clock pin. Every port delay is therefore given from the clock arrival at one
register of the unit (``-reference_pin``), the flip-flop with the lowest instance name. Before clock tree synthesis every
clock is ideal at zero latency. Afterwards the reference follows the unit's own tree at each corner, so the port budgets
keep their meaning at both corners. A virtual clock with a set latency cannot serve, because clock tree synthesis
propagates every clock, and a propagated virtual clock has no latency. Each layout records the latency of its tree in
``6_clock_latency.rpt``.

The macros of ``cht_data_path`` are placed by hand (``syn/pnr/data_path_macros.tcl``) on a 245 by 844 um die, so that
no wide bus crosses a macro, where M6 is the only horizontal routing layer. Each column tile of the data array stands in
two columns of eight macros facing one 50 um channel, group 0 on the left and group 1 on the right, because synthesis
pairs the and-or terms of the two groups in no fixed order. A logic band 160 um high, which holds the 24 buffer macros
and the ports, runs across the middle of the die with four rows of each column below it and four above, and the rows
are split so that the fewest read tree gates take inputs from both halves. The unit's cells fill about 5 % of the space
between the macros and are placed at a target density of 0.30, without the placer's routability mode, whose estimate
halfway through placement was far above what the global router later found. Every other unit is placed by the macro
placer on a die sized for 40 % utilization, except ``cht_up_port``, whose die is sized for 25 % so that its 28
register-file macros and their halos leave room for the cells.

A unit passes when every net is routed, the detailed router leaves no DRC violation, neither corner has negative setup
or hold slack, and every port and endpoint is timed. ``syn/pnr/check_layout.py`` reads these figures from the flow's
reports and fails on a violation, on a missing report or section, and on a line it cannot parse. ``syn/run_pnr.sh`` runs
at most two units at once (``CHT_PNR_PARALLEL``, ``NUM_CORES`` each) and takes the units to lay out as arguments or from
``CHT_PNR_UNITS``, and otherwise lays out all six.

Each run lays out a copy of ``rtl/`` and ``syn/`` under ``build/pnr/UNIT`` and records the commit it started from.
The cell counts, slacks and layout results of each unit are given with the measured results in the README.

Formal
------

The properties that simulation misses most easily are proved with SymbiYosys at a small build (R 2, 2 ways, 4 MSHRs, 2
domains, ``CHT_CAPACITY_KIB`` 1, so 4 sets a bank). The deep MSHR runs use 2 MSHRs. Each unit has one checker module in
``dv/sva`` that is bound to the unit. Its assert properties are the unit's guarantees, and its assume properties state
what the neighbouring units guarantee to it. The same checkers are compiled into the top-level testbench, where
Verilator checks the assumptions as assertions too, so every assumption made for a proof is also checked at full size in
every top-level test. A wrapper in ``formal`` drives the unit from free inputs for the proof. ``make formal`` runs
``formal/run.sh``, which runs the proofs in parallel (``JOBS``, by default the number of processors) and fails when any
proof fails, times out or ends undecided. Logs are written to ``build/formal``.

Yosys reads properties with ``read_slang``, which takes a clocked ``assert property`` of one expression only, so every
property is written as one boolean expression with ``disable iff (!i_rst_n)``. A check that spans cycles keeps its
history in checker registers.

============= ======================== ============================================================================
Checker       Property                 Meaning
============= ======================== ============================================================================
cht_mshr      a_unique_line            no two live entries hold one line
cht_mshr      a_alloc_empty            an entry is allocated only when every request it accepted has pushed or left
cht_mshr      a_merge_room             a merge joins an entry that holds a line and has a free target slot
cht_mshr      a_replay_waiting         a REPLAY carries the request that its entry holds
cht_mshr      a_push_waiting           a push from the file is the oldest request of its entry still waiting
cht_mshr      a_free_served            a free entry holds no waiting request
cht_mshr      a_pipe_push_order,       every push, from the pipeline or the file, carries its own order slot and is
              a_mshr_push_order        the next in decision order of its direction and slot
cht_mshr      a_read_after_writeback   no AR is sent for a line whose writeback is waiting for its B
cht_mshr      a_fill_after_writeback   no FILL issues for such a line
cht_mshr      a_owed_bound             an entry owes at most two fill buffer slot releases
cht_mshr      a_no_read_while_owed,    no AR and no FILL leaves for an entry that is owed a slot release
              a_no_fill_while_owed
cht_dp_wb_buf a_set_at_alloc           every writeback is announced with its line and a free index when allocated
cht_dp_wb_buf a_clear_at_b             a writeback is cleared only by its B response
cht_dp_wb_buf a_line_table             the line table holds exactly the writebacks without B
cht_dp_wb_buf a_aw_line                AW carries an allocated writeback's line, once
cht_dp_wb_buf a_aw_line_order          AW is sent only after every older writeback of the line has its B
cht_up_admit  a_tokens_conserved       a domain's in-use count equals its admissions minus its returns
cht_up_admit  a_entries_conserved      the global count equals all admissions minus all returns
cht_up_admit  a_quota                  a domain is admitted only below its quota
cht_up_admit  a_entries_bound          a request is admitted only while fewer than MSHRS entries are held
cht_mshr_pick a_grant_within_count     a requester that keeps asking is granted within COUNT taken offers
cht_mshr_pick a_offer_requested        an offer goes to a requester
cht_up_order  a_entries_conserved      an entry's count equals its admissions minus its pushes
cht_up_order  a_entry_id               a held entry keeps the ID it was allocated for
cht_up_order  a_free_drained           an entry is freed only by the push that leaves it empty
cht_up_order  a_alloc_empty            admission allocates only an entry that holds no request
cht_up_order  a_join_owner             admission joins only an entry of its ID that is held or was just emptied
cht_up_order  a_lookup                 the lookup joins exactly when an entry keeps the ID, and names that entry
cht_up_order  a_one_entry_per_id       no two held entries share an ID
cht_up_order  a_partition              a partition offers its own entry exactly when one is free or the push empties one
cht_tag_arb   a_fill_progress,         a FILL, REPLAY or NEW op that is ready issues within two consecutive ready
              a_replay_progress,       cycles
              a_new_progress
cht_tag_arb   a_retried_fill_progress  a retried FILL that is ready issues within three consecutive ready cycles
cht_tag_arb   a_walk_progress          a WALK that is ready issues within WALK_STARVE_SLOTS + 1 consecutive ready
                                       cycles
cht_tag_arb   a_fill_gives_way         an op other than a WALK goes ahead of a FILL that has its resources only in the
                                       open slot after one a FILL took, and never ahead of a retried FILL
MSHR wrapper  a_dq_depth               the arbiter and target service never book the command queue past its depth
MSHR wrapper  a_r_depth, a_b_depth     the arbiter and target service never book the R or B queue past its depth
============= ======================== ============================================================================

The MSHR checker follows requests by their decisions and pushes alone. It keeps a copy of every entry's requests in
arrival order, with a sequence number taken at the first decision from its own count per direction and order slot
(the slot that admission writes into the request), so the order properties do not rely on the issue and done counters
of ``cht_order_tickets``. Together the first seven properties say that every accepted request is pushed exactly once,
in arrival order within its entry and in decision order within its ID.

The order table checker counts the requests admitted to each entry and not yet pushed, from the admission and push
ports alone. An entry is freed only when that count reaches zero, so no admitted request is still undecided and every
ticket taken for the slot is done. The MSHR push reaches the table a cycle late, and the checker adds it back when it
compares counts.

The arbiter checker defines an op as ready in a cycle when the pipeline is enabled without a bubble, every credit it
needs has room for two reservations (one may still be in flight), and no op of higher priority asks: FILL before REPLAY
and PROBE_OLD, those before NEW. The checker keeps its own register of whether a FILL took the last open slot, with the
arbiter's slot conditions. In the open slot after it, a FILL that is not retried is not ready, and a REPLAY or NEW op is
ready before it when it was ready in the cycle before, which ``a_fill_gives_way`` allows only in that slot. A WALK is
ready when it has a writeback credit. Only a starved WALK can go ahead of a ready op, and the starvation counter then
restarts, so a FILL, REPLAY or NEW op waits at most one ready cycle. Together with the picker bound, this gives the
progress of every op once its resources are free, because the MSHR file raises a bounded number of FILL and REPLAY
requests per entry.

The writeback hazard is split at the interface between the two units. The writeback buffer's checker proves that the
set and clear events and the line table describe the outstanding writebacks exactly. The MSHR checker assumes this and
proves that no read or FILL of such a line leaves the file.

Environment
~~~~~~~~~~~

The MSHR proof uses the real arbiter, the pipeline registers up to the decide stage, the decision logic and the
order counters. The tag and state arrays, the hashes, the compare stage's hits and the allocator are free inputs, so
any hit, way or victim can occur at any decision. The following are assumed, each for the reason given:

* Admission issues no request while MSHRS requests are held, because its global count holds one entry per request
  until a returning decision or the release of its entry.
* Requests and writebacks use four lines, and requests two order slots, each with its own ID. Lines and slots are only
  compared for equality, so this shows every way that four entries can share a line or an ID.
* At most one way hits, as the compare stage's own assertion checks.
* The data path reports a fill only for a read that memory received, and releases a fill buffer slot only after the
  decision or the last service that reads it. The checker counts the releases owed to each entry, which may be two
  after a FILL decision. One entry's releases are alike, so their order needs no further assumption.
* The writeback buffer behaves as its own checker proves.
* A writeback entry is allocated exactly one cycle after the decision that evicts a dirty line, as the command queue
  allocates it (``m_wb_set_announced``).
* The command queue drains at most one command a cycle and only when it holds one. The wrapper keeps its count from
  the arbiter's issue register and the file's commands, gives both the same free count, and asserts that the queue is
  never booked past ``DQ_DEPTH`` (``a_dq_depth``).
* The R and B queues of the upstream port hold any number of entries at reset, left by earlier responses. Each
  queue frees at most two entries a cycle (a response that leaves and a reservation that returns) and only entries
  that are held or booked. The wrapper books them from the arbiter's reservation register and the file's service
  reservation, gives both units the same free count, and asserts that neither queue is booked past ``RQ_LINES`` or
  ``BQ_DEPTH`` (``a_r_depth``, ``a_b_depth``).
* Any FILL may be decided FILL_RETRY. The real arbiter then issues the retried FILL only behind an empty slot.

The MSHR properties are checked in two builds of the file. The deep runs (``lines``, ``targets``, ``hazards`` and
``covers``) use 2 MSHRs and depth 18, which reaches every cover below up to the reuse of an entry at cycle 17. The wide
runs use 4 MSHRs and depth 13, which reaches an entry whose targets are all taken, the release of an entry and a request
that waits behind another waiting request. Such a chain needs an entry for the line's old request and one for each
waiting request. The deep cover run does not reach it within depth 18 and leaves ``c_wait_on_wait`` out. No assumption
differs between the two builds. The memory may already answer a read in the cycle after its AR, so the cycle of the
reuse is set by the pipeline and the file, not by the environment.

The writeback buffer proof assumes four lines for the same reason, a free entry at every allocation (the reservation
protocol), line data written once and in allocation order (the command queue executes in decision order), and a B
response only after a write's data. The order table proof drives admission as the port does, a cycle after the
lookup, joining the entry that the lookup names or taking the entry that the partition offers, with eight IDs so that
a partition can fill. It assumes that the pipeline and the MSHR file push only admitted requests, and that an entry
holds fewer than MSHRS times (TARGETS + 1) requests, which admission guarantees. The admission proof assumes that the tag pipeline decides only admitted requests
with a legal decision, that the MSHR file releases only held entries, and that the arbiter issues only an offered
request.

Runs
~~~~

A bounded run (BMC) checks every cycle from reset up to the depth given. The admission, picker and arbiter proofs are
unbounded. The results of ``make formal`` are given with the measured results in the README.

===================== ===================================== ============== ===========
Run                   Properties                            Engine         Depth
===================== ===================================== ============== ===========
cht_mshr.lines        a_unique_line, 2 MSHRs                abc bmc3       BMC, 18
cht_mshr.targets      a_alloc_empty to a_mshr_push_order,   abc bmc3 -g    BMC, 18
                      a_dq_depth and the file's
                      assertions, 2 MSHRs
cht_mshr.hazards      a_read_after_writeback,               abc bmc3 -g    BMC, 18
                      a_fill_after_writeback, 2 MSHRs
cht_mshr.covers       eleven covers, 2 MSHRs                smtbmc yices   cover, 18
cht_mshr.wide_lines   as ``lines``, 4 MSHRs                 abc bmc3       BMC, 13
cht_mshr.wide_targets as ``targets``, 4 MSHRs               abc bmc3       BMC, 13
cht_mshr.wide_hazards as ``hazards``, 4 MSHRs               abc bmc3 -g    BMC, 13
cht_mshr.wide_covers  eight covers, 4 MSHRs                 smtbmc yices   cover, 13
cht_dp_wb_buf         all five                              abc bmc3       BMC, 13
cht_up_admit          all four                              abc pdr        unbounded
cht_mshr_pick         both, COUNT 4                         abc pdr        unbounded
cht_tag_arb.prove     the five progress properties and      abc pdr        unbounded
                      a_fill_gives_way
cht_tag_arb.covers    all five                              smtbmc yices   cover, 24
cht_up_order.checks   all eight                             abc bmc3       BMC, 12
cht_up_order.covers   c_join, c_partition_full, c_reuse,    smtbmc yices   cover, 12
                      c_reuse_at_push
m20                   equivalence of ``cht_dp_cmdq``        eqy            --
===================== ===================================== ============== ===========

Glucose (``abc bmc3 -g``) decides the hazard runs and the two-entry target run faster than the default solver of
``bmc3``. Every MSHR run has a timeout of 3,000 s, and a run that reaches it fails. The MSHR proof sees the compare
stage's hits as free inputs rather than computing them from free tag rows.

The MSHR cover runs give the cycle from reset at which each sequence is first reached, so a bounded run of depth N
checks every sequence whose cycle is below N. Both builds reach each cover at the same cycle except
``c_merge_last``, and the wide run leaves out the covers beyond its depth. Admission holds at most MSHRS requests
between issue and decision, so with 2 MSHRs the merges that fill an entry come later:

=========================== ===== ==============================================================
Cover                       Cycle Sequence
=========================== ===== ==============================================================
c_merge                     7     a request merges into a line entry
c_merge_last                9, 17 a merge takes the last target of its entry (4 and 2 MSHRs)
c_read                      8     an AR is accepted
c_fill_during_writeback     11    a FILL issues while a writeback is outstanding
c_serve_read                11    a read target is served from the file
c_wait                      11    a request waits for an entry of its line
c_release                   12    an entry's token is released
c_wait_on_wait              12    a request waits behind another waiting request (wide run only)
c_fill                      14    a FILL is decided
c_fill_retry                16    a retried FILL issues again
c_reuse_same_line           17    a released entry is allocated again for its first line
c_reuse_other_line          17    a released entry is allocated again for another line
=========================== ===== ==============================================================

Every deep run (depth 18) therefore checks its properties through the release of an entry, a retried FILL and the reuse
of an entry for either line. The wide runs (depth 13) reach the release of an entry and the wait chain, but not a FILL
decision. With abc bmc3 each cycle beyond 12 takes about twice as long as the one before, and with 2 MSHRs cycle 12
costs about a tenth of what it costs with 4, which is what brings depth 18 within reach. An unbounded proof was not
found. abc pdr had not converged when it was stopped. With 4 MSHRs it was at frame 10 for the unique lines after two
minutes and at frame 6 for the hazards after four. With 2 MSHRs it was at frame 7 for the unique lines after four
minutes and at frame 8 for the hazards when its 21-minute timeout ended it. K-induction would need invariants that tie
the checker's copy of every entry to the file's own state, and was not tried. The same properties are checked over
longer sequences at full size in every top-level test. For the
writeback buffer, abc pdr did not converge within two minutes and k-induction to depth 12 did not close without further
invariants, so it is bounded too. The order table is bounded as well. Its abc pdr run did not converge within 300
seconds. K-induction to depth 8 closed in about 3 minutes before a_join_owner allowed a join into an entry emptied at
the edge before it, and did not finish within 480 seconds after that. The order table covers reach a join by cycle 4,
and a full partition and the reuse of a freed entry by cycle 6. The picker bound is exact: a requester can see COUNT - 1
other grants before its own. The serve and release pickers take an offer every cycle, so an entry that keeps requesting
service or release is granted within MSHRS cycles.

These properties were seen to fail on a fault planted in a copy of the RTL: a_read_after_writeback (hazard bits
cleared at allocation), a_fill_after_writeback (a FILL request that ignores them), a_push_waiting (a merge written
into target 0), a_mshr_push_order (service before the entry is due), a_unique_line (the view without line hits),
a_aw_line_order (the buffer's same-line hold removed), a_tokens_conserved, a_quota and a_entries_bound. On the split
pipeline, a_pipe_push_order fails when the view reports every op due, a_lookup when the lookup joins an entry freed at
the same edge, and a_partition when the error partition offers ORDER_IDS entries. The earlier faults were not planted
again on this pipeline. The picker bound fails when it is tightened by one. The arbiter's covers reach each progress bound, so none of those bounds
holds when tightened by one.

Signals
~~~~~~~

The checkers read module ports, except for these internal signals, which a rename must follow:

============== ============ ===================================================================
Module         Signal       Use
============== ============ ===================================================================
cht_mshr       ``free``     entry is FREE (``o_free`` of each ``cht_mshr_entry``)
cht_mshr       ``live``     entry is a line entry (``o_live``)
cht_mshr       ``line``     entry's line (``o_line``)
cht_up_admit   ``total_r``  global entry count
cht_up_order   ``count_r``  requests admitted to an entry and not yet pushed
cht_up_order   ``id_r``     ID of an entry
============== ============ ===================================================================

Mutant M20
~~~~~~~~~~

M20 lets the merge loop of ``cht_dp_cmdq`` run one pass past the last byte. ``formal/m20.eqy`` compares
``cht_dp_cmdq`` with a copy that has the mutant's line applied, and eqy proves the two equivalent, because the extra
pass writes bits beyond the end of ``merged_line``. ``formal/run.sh m20`` runs it alone.
