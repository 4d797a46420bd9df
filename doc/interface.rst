Interface
=========

Chartreuse-LLC is a write-back, write-allocate cache slice between an upstream AXI4 interconnect and a downstream AXI4
memory port. This document specifies everything seen at its ports and registers. Build parameters are given in
:doc:`microarchitecture`. Widths below are for every build unless a parameter is named.

Clock and reset
---------------

=========== ====== ==============================================================================================
Port        Dir    Description
=========== ====== ==============================================================================================
i_clk       in     the only clock, 480 MHz
i_rst_n     in     synchronous active-low reset for the whole block and all four interfaces
=========== ====== ==============================================================================================

A reset lasts at least one cycle. From the first rising edge at which ``i_rst_n`` is low until it rises again, every
ready and valid output is low and no port accepts a transfer. PREADY follows ``i_rst_n`` directly. Reset loses every line and
all dirty data and ends every outstanding transaction, so the upstream master, the memory and the TRNG must be reset with
the block. After reset the block clears its state arrays (``SETS`` cycles) and draws its salts from the TRNG. AWREADY,
WREADY and ARREADY stay low until both are done and ``STATUS.INIT_DONE`` is 1. The APB port works from the first cycle
after reset.

Upstream port
-------------

An AXI4 slave with 256-bit data, 8-bit IDs and 48-bit addresses. ``AxUSER[3:0]`` carries the requester domain.

============================================ ======= ======================================================
Port                                         Dir     Notes
============================================ ======= ======================================================
i_s_aw{valid,id,addr,len,size,burst,lock}    in      AW channel, ``o_s_awready`` out
i_s_awcache, i_s_awprot, i_s_awqos           in      ignored
i_s_awuser[3:0]                              in      domain
i_s_w{valid,data,strb,last}                  in      W channel, ``o_s_wready`` out
o_s_b{valid,id,resp}                         out     B channel, ``i_s_bready`` in
i_s_ar{valid,id,addr,len,size,burst,lock}    in      AR channel, ``o_s_arready`` out
i_s_arcache, i_s_arprot, i_s_arqos           in      ignored
i_s_aruser[3:0]                              in      domain
o_s_r{valid,id,data,resp,last}               out     R channel, ``i_s_rready`` in
============================================ ======= ======================================================

Accepted transactions
~~~~~~~~~~~~~~~~~~~~~

A legal transaction is one or two 256-bit beats inside one 64-byte line.

========= ====== ======= ========================================= ============================================
AxBURST   AxLEN  AxSIZE  Address                                   Beats (line half of beat 0, beat 1)
========= ====== ======= ========================================= ============================================
INCR      0      0 .. 5  any                                       half ``addr[5]``
INCR      1      5       ``addr[5] == 0`` (low bits free)          half 0, half 1
WRAP      1      5       32-byte aligned                           half ``addr[5]``, the other half
========= ====== ======= ========================================= ============================================

A read beat carries its whole 32-byte half of the line on all 256 bits, whatever AxSIZE is. A write beat writes the bytes
of its half whose WSTRB bits are set. WSTRB is used as given, so a master issuing a narrow write must set only the
strobes of its bytes. A write hit makes its line dirty even when no strobe is set.

Every other request is erroneous: a FIXED burst, WRAP with AxLEN 0, AxLEN above 1, AxLEN 1 with AxSIZE below 5, INCR of
two beats starting in the upper half, and a domain at or above ``DOMAINS``. An erroneous request touches neither the
cache nor memory. An erroneous write accepts all ``AxLEN + 1`` W beats and drops them.

AxLOCK is ignored: an exclusive request is served as a normal access and answered OKAY, which tells the master that
exclusive access is not supported.

Responses
~~~~~~~~~

A read returns ``AxLEN + 1`` beats with RLAST on the last, and every beat of one read carries the same RRESP. A write
returns its B response after its last W beat has been accepted. The block returns only OKAY and SLVERR.

============================================ ========= ==========================================
Request                                      Response  RDATA of each beat
============================================ ========= ==========================================
legal, served from the cache or from memory  OKAY      the half of the line that the beat carries
legal, one of the requests of a failed fill  SLVERR    zero
erroneous                                    SLVERR    zero
============================================ ========= ==========================================

Requests to a line that look it up while a miss of that line is open can merge with the miss, and are then served from
the line it fetches. A memory read answered with SLVERR or DECERR on either beat is a failed fill. Its requests are the
request whose miss issued the read and the requests merged with that miss, at most four in all, of any IDs, domains and
directions. Every one of them completes with SLVERR, in the order of its ID, and none of these responses leaves before
the last beat of the failed read has arrived. A write among them is dropped and counts as never performed. The failed
fill installs nothing.

Which requests merge is not visible at the ports, because a request merges only when its lookup finds the miss holding
fewer than four requests and not yet done answering them. A request to the line accepted before the last SLVERR response
of a failed fill has been taken may therefore be one of its requests or not. A request accepted after that response is
never one of them. Every other request to the line is served as if the failed read had not been made, and a lookup after
the failed fill misses.

The BRESP of a legal write depends only on the line fill it may need, never on a memory write. A write served without
installing the line (see Domains) and the writes merged with it are answered before the line is written to memory, so
their BRESP is OKAY whatever memory answers to that write. A writeback answered with SLVERR or DECERR loses the data it
carried, because the block keeps no copy, and the next fill of the line returns what memory holds. The loss is reported
only through ``IRQ_STATUS.WB_ERROR`` and ``WB_ERR_ADDR`` (see Downstream port).

Ordering
~~~~~~~~

=========================================================== ================================================
Requests                                                    Outcome
=========================================================== ================================================
same direction, same ID, any domains                        responses in request order
same direction, different IDs                               any order
read and write, any IDs                                     any order
two requests to one line, any IDs, domains or directions    performed in one order, the order in which the
                                                            block decides them; a read returns every write
                                                            performed before it and none after
=========================================================== ================================================

Read data of different IDs can interleave on R beat by beat, as AXI4 allows, and masters must accept it. The beats of
one read leave in order, and a read's first beat never leaves before the last beat of an earlier read of the same ID. A
read response whose ID has no earlier response waiting in the R queue or partly sent goes ahead of the beats that wait
there, so other IDs' responses do not hold back its first beat. Once RVALID or BVALID is high, it and the fields of its
channel stay unchanged until the beat is taken.

Request order is the order of the AR or AW handshakes, and the ID is the full 8-bit AxID. A read that follows the B
response of a write to the same line returns that write's data, unless a writeback of the line has failed in between
(see Responses). Two requests to one line from the same direction and ID are performed in arrival order. A read and a
write to one line that are both outstanding may be performed in either order. Two writes to one line that are both
outstanding may be performed in either order, and the bytes that both set come from the one performed last.

The block tracks outstanding IDs in a table per direction. An ID is outstanding from the admission of its first request
until its last response has left. Each domain has its own partition of ``ORDER_IDS`` entries per direction, and
erroneous requests have a partition of ``ERR_IDS`` entries.

================ ======= ==========================================================
Parameter        Value   Meaning
================ ======= ==========================================================
``ORDER_IDS``    4       outstanding IDs per domain and direction
``ERR_IDS``      2       outstanding IDs of erroneous requests per direction
================ ======= ==========================================================

A request whose ID is already outstanding, in any partition, joins that ID and needs no new entry. A request whose ID is
not outstanding needs a free entry in its own partition. While that partition is full the request is not ready and
waits at the head of its queue, and the other domains are admitted as usual. An entry counts the requests of its ID that
have been admitted and whose responses have not yet entered the R or B queue, so it is never freed between a request's
admission and its lookup. It is freed when that count reaches zero, and a request of the same ID admitted in that cycle
keeps it.

Flow control
~~~~~~~~~~~~

Requests wait in a queue per domain and direction (four entries each). A request is ready when its domain has an MSHR
token, its ID has an entry in the order table or a free one in its domain's partition and, for a write, its data has all
arrived. A domain has ``MSHR_QUOTA - MSHR_IN_USE`` tokens, or none when that is negative. A request that hits or joins
another request's miss returns its token when its lookup completes. A request that takes an MSHR entry holds its token
until the entry is released. A miss releases its entry when its FILL is decided in the tag pipeline, which follows the
responses of every request that joined it, so its token comes back some cycles after its response and before the line is
written to the data array. A failed fill has no FILL. Its entry is released after its last response. Admission also
needs resources that all domains share: a free MSHR entry overall and space in the R queue (reads) or B queue (writes).

Admission is round-robin over the domains in index order, with the queues of erroneous requests last, and each domain
has a turn of up to ``WEIGHT`` admissions (a weight of 0 counts as 1). A domain keeps its turn while it has a ready
request and has used less than its weight. When it has no ready request the turn passes to the next domain that has
one. When a domain has a ready request but a shared resource holds it back, it keeps its turn, and the slot goes to the
next domain whose request can be admitted without ending that turn. An admission taken in another domain's turn counts
in the admitting domain's own next turn, and a turn that such admissions already fill is skipped while another domain
can start one. A slot is never left idle while any request can be admitted. Among domains that always have a ready
request, admissions over any 16 rounds or more split in proportion to their weights within 10%. ``MSHR_IN_USE`` counts
an admission one cycle after it, and a read returns the count of the cycle before its access phase.

Erroneous requests use no MSHR token and never change any domain's ``MSHR_IN_USE``, ``OCCUPANCY``, ``HIT_COUNT`` or
``MISS_COUNT``. At most ``ERR_ALLOWANCE`` (2) of them are admitted with their responses not yet in the R or B queue,
and the rest wait in their queue (two entries per direction). Their queues take part in the round-robin with weight 1.
An erroneous request keeps its place behind earlier requests of its ID, of any domain, and its SLVERR response follows
theirs.

Outside reset and initialization (see Clock and reset), ARREADY, AWREADY and WREADY are high exactly under the
conditions below. AWREADY and ARREADY are formed for the request on the channel, from its ID, its domain and whether it
is erroneous, so they have no meaning while VALID is low.

========= ==============================================================================================================
Output    High when
========= ==============================================================================================================
ARREADY   the request's queue has a free entry, and no read of the same ID waits for admission in another read queue
AWREADY   the request's queue has a free entry, no write of the same ID waits for admission in another write queue,
          fewer than four accepted writes expect W beats, and the write is erroneous or a write data slot is free
WREADY    an accepted write expects W beats
========= ==============================================================================================================

The request's queue is that of its domain and direction, or that of the erroneous requests of its direction. A request
leaves its queue when it is admitted. A write expects W beats from the cycle after its AW handshake until its WLAST beat
has been taken, and the writes take their beats in AW order. The write data buffer has ``MSHRS`` slots (32 in the
default build). A legal write takes one at its AW handshake and frees it once its data has been merged, at the latest in
the cycle in which its B response is queued. Every condition is taken from the state at the start of the cycle, so a
queue entry, W order place or slot freed in a cycle can be taken from the next. MSHR tokens, MSHR entries, order-table
entries and response space act on the channels only by keeping requests in their queues.

AXI4 has no flow control per domain, so a request whose queue is full holds its channel for every domain until the queue
drains. Requesters are expected to bound their outstanding requests, as cores do. The isolation figures hold while every
domain keeps at most ``MSHR_QUOTA`` + 4 requests outstanding, reads and writes together, under at most ``ORDER_IDS`` IDs
in each direction. For the same reason, domains that share the AR channel and keep more requests outstanding than their
queues hold are not always ready, and their admissions follow the channel's order rather than their weights.

Timing
~~~~~~

Outside a re-key, a read hit returns its first beat 9 cycles after the AR handshake (cycle 0) when RREADY is high from
cycle 0 until that beat, R and the R queue hold no other beat in cycle 9, no older read of the same ID is waiting, and
admission does not hold the request back (see Flow control). This holds for either half of the line and for INCR and
WRAP bursts alike.

When R is not free in cycle 9, the R channel bounds the latency:

============================================== ===================================================================
Read hit                                       First beat
============================================== ===================================================================
R busy with a beat of another ID in cycle 9    cycle 10, ahead of every beat of other IDs still waiting
behind an earlier read of the same ID          the cycle after the last beat of that read
============================================== ===================================================================

The R channel can be 100% busy with read hits.

Downstream port
---------------

An AXI4 master with 256-bit data, 8-bit IDs and 48-bit addresses.

=============================================== ======= ================================================
Port                                            Dir     Notes
=============================================== ======= ================================================
o_m_aw{valid,id,addr,len,size,burst}            out     ``i_m_awready`` in
o_m_w{valid,data,strb,last}                     out     ``i_m_wready`` in
i_m_b{valid,id,resp}                            in      ``o_m_bready`` out
o_m_ar{valid,id,addr,len,size,burst}            out     ``i_m_arready`` in
i_m_r{valid,id,data,resp,last}                  in      ``o_m_rready`` out
=============================================== ======= ================================================

Every downstream transaction is one whole line: AxLEN 1, AxSIZE 5, INCR, line-aligned address, beat 0 the lower half.
Writes set every strobe. ``ARID`` is below ``MSHRS`` and ``AWID`` below 8. An ARID or AWID is not reused until its
transaction has completed, so the memory may answer different IDs in any order and may interleave read beats of
different IDs.

The block reads a line once per miss. It writes a line back when a dirty line leaves the cache: by eviction, by the
re-key walker, or when a miss of a domain that cannot allocate wrote the line. A write that covers the whole line with
every strobe set allocates without reading memory. The block never has a read and a write of the same line outstanding
downstream at once, and never two writes of one line, so memory may order reads and writes freely.

A line fill answered with SLVERR or DECERR on either beat fails (see Responses). When a writeback is answered with
SLVERR or DECERR, ``IRQ_STATUS.WB_ERROR`` is set at the edge of the failing B handshake, and the writeback's address is
captured in ``WB_ERR_ADDR`` when ``WB_ERROR`` is clear or is cleared in that cycle.

TRNG port
---------

=============== ====== ==============================================================
Port            Dir    Description
=============== ====== ==============================================================
i_trng_valid    in     a random word is offered
o_trng_ready    out    the block takes the word when both are high
i_trng_data     in     32-bit word
=============== ====== ==============================================================

The block draws words after reset and on each re-key, in this order and nowhere else. For each bank ``i = 0 .. R-1``:
``salt_left[i][31:0]``, ``salt_left[i][63:32]``, then ``salt_right[i]`` (its low ``INDEX_BITS`` bits are used). A
``salt_left`` of zero is discarded and both its words are drawn again. Then the candidate-choice LFSR seed, drawn again
while zero. A stalled TRNG delays initialization or the re-key and never stalls traffic during a re-key.

Placement
---------

A line address ``A`` (bits 47:6 of the byte address) is ``{tag, index}`` with ``index`` its low ``INDEX_BITS`` bits.
Line ``A`` can sit in bank ``i`` only at set ``H(tag, ks[i]) ^ salt_right[i] ^ index``, with the salts of the epoch it
was installed in. ``H`` and the key stream ``ks`` are defined in :doc:`microarchitecture` (section Salted placement). A
miss installs the line in one of the R candidates, chosen by the candidate-choice LFSR, within the ways its domain may
use. Inside a set the lowest-numbered invalid way is used first, otherwise tree-PLRU chooses. Under a way mask or at a
cap, tree-PLRU walks from the root and at each node takes the half it points to, or the other half when that one holds
no eligible way.

Domains
-------

Each domain has a way mask, an occupancy cap, an MSHR quota and an admission weight. A line is owned by the domain whose
miss installed it, and a hit from any domain is served from it. A line that a miss finds under the old salts during a
walk keeps its owner, and is installed under the new salts within that owner's way mask and cap.

A miss of domain ``d`` installs only in ways of ``WAY_MASK[d]``. Its own lines are the valid lines in those ways that
``d`` owns, including lines of the old salts that the walk has not yet reached. The domain is at its cap when the lines
it owns, counting every line installed or removed ahead of this install, number ``OCC_CAP[d]`` or more. The candidates
are searched from the chosen bank ``b`` upward, wrapping after bank ``R - 1`` (``b``, ``b + 1``, ... ``R - 1``, ``0``,
... ``b - 1``).

============= ======================================================== =================================================
Domain ``d``  Set                                                      Way
============= ======================================================== =================================================
below its cap the chosen candidate                                     as in Placement, within ``WAY_MASK[d]``
at its cap    the first candidate in search order whose set holds an   tree-PLRU among the own lines of that set
              own line
============= ======================================================== =================================================

A domain at its cap never takes an invalid way. When ``WAY_MASK[d]`` is zero, or ``d`` is at its cap and none of the
``R`` candidate sets holds an own line, the request is served without installing the line: a read returns the data, and
written data goes to memory. With disjoint way masks no domain evicts another's lines.

Re-key
------

Writing ``CMD.REKEY`` starts a re-key. The block draws new salts from the TRNG while traffic runs. It then waits for its
lookup pipeline to drain (a few cycles), switches to the new salts and starts a walk over every set, during which
``STATUS.WALKING`` is 1. Lines installed under the old salts stay readable during the walk: a miss under the new salts
looks up the old candidates before reading memory and moves a line it finds. The walk writes back dirty old lines and
invalidates clean ones. When it ends, ``IRQ_STATUS.REKEY_DONE`` is set and ``STATUS.REKEY_BUSY`` clears. A read hit may
take longer than 9 cycles during a re-key. Every request completes with the same data as without a re-key.

The re-key takes ``3R + 1`` TRNG words, more when a zero ``salt_left`` or seed is drawn again, and about ``TAG_BITS``
cycles to compute the key streams. The pipeline then stops admitting for the few cycles it takes to drain, and again
before the walk ends. The walk visits the ``R * SETS`` sets one at a time, at least five cycles each. A pass writes back
at most one dirty old line and needs a free writeback entry, so a set with ``k`` dirty old lines takes ``k`` passes. A
walk that has waited 16 issue slots takes the next slot and the next free writeback entry ahead of line fills, so
traffic delays a walk and never stops it. In the default build a walk therefore takes at least 10,240 cycles. A second ``CMD.REKEY`` is refused while
``STATUS.REKEY_BUSY`` is 1, and a reset ends a re-key and returns to epoch 0 with salts drawn anew.

Registers
---------

APB3 with a 12-bit address, 32-bit data and no wait states (PREADY is high whenever ``i_rst_n`` is). A transfer to an
unmapped or misaligned offset, a write to a read-only register and a refused write complete with PSLVERR and change
nothing. A read of an unmapped offset returns zero. A write is cut to the field's width, and a refused quota write is
judged on the cut value. When an event sets an IRQ_STATUS bit in the cycle software clears it, the bit stays set. The
salts cannot be read.

.. list-table::
   :header-rows: 1
   :widths: 16 18 8 58

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - ``32'h4348_4C01``
   * - 0x004
     - CONFIG
     - RO
     - [3:0] log2(R), [8:4] WAYS, [15:9] MSHRS, [19:16] DOMAINS, [23:20] INDEX_BITS - 6, [31:24] capacity in 64 KiB units
   * - 0x008
     - STATUS
     - RO
     - [0] INIT_DONE, [1] REKEY_BUSY, [2] WALKING, [3] EPOCH
   * - 0x00C
     - CMD
     - WO
     - [0] REKEY. Refused while REKEY_BUSY or before INIT_DONE. Reads return zero.
   * - 0x010
     - IRQ_STATUS
     - RW1C
     - [0] REKEY_DONE, [1] WB_ERROR
   * - 0x014
     - IRQ_ENABLE
     - RW
     - [1:0]
   * - 0x018
     - WB_ERR_ADDR_LO
     - RO
     - byte address [31:0] of the captured failed writeback
   * - 0x01C
     - WB_ERR_ADDR_HI
     - RO
     - [15:0] byte address [47:32]
   * - 0x100 + 0x20 d
     - WAY_MASK
     - RW
     - [WAYS-1:0], reset all ones
   * - 0x104 + 0x20 d
     - OCC_CAP
     - RW
     - lines, reset ``R * SETS * WAYS``
   * - 0x108 + 0x20 d
     - MSHR_QUOTA
     - RW
     - [log2(MSHRS):0] entries, reset ``MSHRS / DOMAINS``; refused if the quotas would sum above ``MSHRS``
   * - 0x10C + 0x20 d
     - WEIGHT
     - RW
     - [3:0], reset 1, 0 acts as 1
   * - 0x110 + 0x20 d
     - OCCUPANCY
     - RO
     - lines owned by domain d
   * - 0x114 + 0x20 d
     - HIT_COUNT
     - RO
     - requests of domain d that hit, wrapping
   * - 0x118 + 0x20 d
     - MISS_COUNT
     - RO
     - requests of domain d that missed, wrapping
   * - 0x11C + 0x20 d
     - MSHR_IN_USE
     - RO
     - [log2(MSHRS):0] entries held by domain d

Per-domain registers exist for ``d < DOMAINS``. ``o_irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero.
Configuration written under traffic applies to requests decided from the second cycle after the write's access phase.
This holds for MSHR_QUOTA and WEIGHT as well, which admission takes from registered copies. A new OCC_CAP applies to
installs decided from the third cycle.
Lowering a quota below the entries in use blocks that domain's admission until enough complete. A request counts once
in HIT_COUNT or MISS_COUNT, at its first lookup. Erroneous requests count in neither. OCCUPANCY and MSHR_IN_USE read
the value of the cycle before the access phase. The C header ``sw/cht_llc_regs.h`` gives these offsets and fields.
