.. ============================================================================
.. architecture.rst
.. Block structure, RAMs and flows of csh_nvme
.. ============================================================================

=====================================
Cashel-NVMe Architecture
=====================================

1 Block structure
=================

Cashel-NVMe (``csh_nvme``) is the hardware command and data path of an NVMe
controller for a DRAM-less PCIe Gen4 x4 client SSD. It fetches submission
entries from host memory, parses Read, Write and Flush, walks their PRPs,
moves data between host memory and the on-chip buffer SRAM, and posts
completion entries and MSI-X messages. Every other command is handed to
firmware verbatim, and firmware moves its data through the same PRP walker
and DMA engine and completes it through the same completion engine.

The block runs on one 320 MHz clock with one active-low asynchronous reset
and contains no clock crossing. The top level instantiates ten units,
connected by name. Each RAM has exactly one owner unit, which is its only
writer, and dynamic pointers live in the unit that advances them, so no two
units read-modify-write the same word.

The units are listed in the following table.

=========  ==============================  ==============================================
Module     Owns                            Job
=========  ==============================  ==============================================
csh_regs   BAR0 registers, SQ tail RAM     CAP, VS, CC, CSTS, AQA, ASQ and ACQ with the
                                           enable, disable and shutdown sequences, and
                                           doorbell checks
csh_qctx   Queue attribute RAM, valid      Queue primitives, admin pair creation, shared
           and deleting bits               row read port
csh_fetch  SQ row RAMs (fetch pointer,     RR and WRR arbitration, SQ reads of up to eight
           class, issued and retired       entries, context credits, per-SQ in-flight
           counts), staging ring, credits  counts, fetch sequence numbers
csh_cmd    Context table RAM, free list    Field checks, context allocation, dispatch,
                                           command tracker
csh_prp    PRP pointer, chained pointer    PRP row write before release, chunk resolution,
           and list window RAMs            list windows and chained lists
csh_dma    Read tags, residue store,       Host read and write movers, buffer master,
           chunk tables, host write queue  realignment, MSI-X lookup
csh_be     Descriptor and abort queues     Back-end ports
csh_cpl    CQ and SQ row RAMs, attribute   CQ head checks, pending lists, scheduler,
           copy, record RAM with pending   CQ entries, SQ head reporting, frees
           lists
csh_irq    MSI-X table RAM, mask and PBA   Aggregation, masking, message tokens
           flops, aggregation row RAMs
csh_fw     Mailbox RAM, DMA return FIFO,   APB map, queue primitives for firmware,
           abort slots, error capture      firmware completions and DMA, events
=========  ==============================  ==============================================

``csh_fetch`` keeps its row pipeline in the module ``csh_fetch_row``.
``csh_dma`` consists of the read mover ``csh_dma_rd``, the write mover
``csh_dma_wr`` and ``csh_dma_ret``, which steers chunks to the movers and
merges their returns and error captures, and it is laid out as these three
modules. The two smaller modules are described in the following table, with
the paths to their parent unit.

.. list-table::
   :header-rows: 1
   :widths: 14 38 48

   * - Module
     - Holds
     - Paths to the parent unit
   * - ``csh_fetch_row`` in ``csh_fetch``
     - Pick row, retire row and issued count copy RAMs and their clear after
       reset, the FIFO that keeps the SQ tail, fetch pointer and issued count
       of each pick until its queue row returns, stage C1, the C2 count and
       row write, stage R1 of the retire pipeline with its forward
       registers, and the SQ read FIFO that drives ``fetch_hrd_*``
     - A pick (``fetch_pick``, ``fetch_arb_qid``) or class lookup addresses
       the pick row RAM in its own cycle, with no register in between. The
       C2 results (``fetch_c2_issue``, ``fetch_c2_n``, ``fetch_c2_empty``)
       are formed from the C1 flops and the credit counts of ``csh_fetch``,
       with the pick of the same cycle only selecting between two results,
       and ``fetch_r1_zero`` from the retire RAM outputs and forward
       registers. ``csh_fetch`` uses them in the same cycle for the arbiter
       charge, the ring reservation and the busy and owed bits.
       A free or drop addresses the retire RAMs in the cycle ``csh_fetch``
       takes it. The C1 fields and ``fetch_r1_qid_q`` leave from flops, and
       the row-ready vector is decoded from the flops of the row clear.
   * - ``csh_dma_ret`` in ``csh_dma``
     - Chunk steering by direction, a two-way round-robin return arbiter
       with a two-entry skid buffer, a two-way round-robin error arbiter with
       a capture register, and the idle term of ``csh_dma``
     - ``prp_chunk_valid`` reaches the mover that ``prp_chunk_dir`` selects,
       and ``prp_chunk_ready`` comes back from it, with no register, so a
       chunk enters the intake register of a mover in the cycle of its
       handshake. The ready of a mover return is its arbiter grant, formed
       from the two return valids, and the free flop of the skid buffer, and
       ``dma_ret_*`` leaves the skid buffer from flops. A mover error stays
       offered until the error arbiter grants it, one per cycle, and
       ``dma_err_*`` leaves the capture register in the cycle after the
       grant. Two errors offered in one cycle are captured in two
       consecutive cycles, so none is lost.

2 Sizes
=======

Sizes are module parameters where formal runs need smaller values, and
localparams in ``rtl/include/csh_params.vh`` otherwise. The main sizes are
given in the following table.

==================  =======  =================================================
Name                Value    Meaning
==================  =======  =================================================
NUM_QUEUES          33       Queue pairs, QID 0 (admin) to 32
NUM_CTX             256      Command contexts in flight
CSH_ADMIN_RESERVE   8        Contexts that I/O commands can never take
CSH_AER_LIMIT       4        Asynchronous Event Requests firmware may hold
CSH_NUM_TAGS        32       Host read tags (ARID = tag)
CSH_DATA_TAGS       28       Tags that data reads may hold at once
CSH_SQE_SLOTS       32       Staging ring entries
CSH_QPTR_W          12       Queue pointer width, so CAP.MQES = 4095
CSH_SEQ_W           16       Fetch sequence number width
CSH_ABORT_SLOTS     4        Firmware abort slots
CSH_CHUNK_BYTES     4096     Buffer slot and data chunk size
CSH_MDTS_BYTES      262144   Largest transfer, 64 chunks
==================  =======  =================================================

The admin reserve is the advertised AER limit plus four. I/O commands in
flight never exceed NUM_CTX - CSH_ADMIN_RESERVE, so four Asynchronous Event
Requests held by firmware still leave four contexts for Abort, Delete I/O SQ
and the other commands a host needs to recover from a CQ it left full.

3 RAMs
======

Arrays above 4,096 bits are placed in ASAP7 fakeram and fakeregfile macros
behind ``csh_ram_sp`` and ``csh_ram_1r1w``. Read data appears one cycle after
the address. The fakeram macros have no write mask, so a partial update of a
row is a read-modify-write inside the owner unit. The project's own
simulation models of the macros power up with random contents.

A RAM wider than its macro is tiled from macros placed side by side, and the
top bits of the last one are left unused. The wrappers would stack macros
for a RAM deeper than its macro, but none is at the sizes of section 2.
Smaller RAMs that hold per-queue or per-command rows are placed in macros
as well. Shapes are given as elaborated at the sizes of section 2.

The RAMs are listed in the following table. Where the owner unit places a RAM
in a submodule, the module is named as well.

======================  ==========  ================  ==============  ======================
RAM                     Owner       Module            Shape           Macro
======================  ==========  ================  ==============  ======================
SQ tail                 csh_regs    csh_regs_db       33 x 12         1 x fakeregfile_64x64
Queue attributes        csh_qctx                      64 x 256        1 x fakeram7_64x256
SQ pick rows            csh_fetch   csh_fetch_row     33 x 23         1 x fakeregfile_64x64
SQ retire rows          csh_fetch   csh_fetch_row     33 x 9          1 x fakeregfile_64x64
SQ issued count copy    csh_fetch   csh_fetch_row     33 x 9          1 x fakeregfile_64x64
SQE staging ring        csh_fetch   csh_fetch_ring    64 x 256        1 x fakeram7_64x256
SQ slot table           csh_fetch   csh_fetch_ring    32 x 12         1 x fakeregfile_32x46
Context table           csh_cmd     csh_cmd_track     256 x 204       1 x fakeram7_256x256
Free list               csh_cmd     csh_cmd_freelist  256 x 8         1 x fakeram_512x8
Newest SQ slot          csh_cmd     csh_cmd_stamp     33 x 12         1 x fakeregfile_64x64
PRP pointers            csh_prp                       256 x 128       1 x fakeram_256x128
Chained pointers        csh_prp                       256 x 55        1 x fakeram_256x64
List window bank 0      csh_prp                       256 x 222       1 x fakeram7_256x256
List window bank 1      csh_prp                       256 x 222       1 x fakeram7_256x256
Read tag rows           csh_dma     csh_dma_rd        32 x 87         2 x fakeregfile_32x46
Per-tag residue         csh_dma     csh_dma_rd_land   32 x 224        5 x fakeregfile_32x46
Descriptor queue        csh_be                        8 x 174         4 x fakeregfile_32x46
SQ rows (completion)    csh_cpl                       33 x 46         1 x fakeregfile_64x64
CQ rows                 csh_cpl                       33 x 25         1 x fakeregfile_64x64
CQ attribute copy       csh_cpl     csh_cpl_attr      33 x 64         1 x fakeregfile_64x64
Completion records      csh_cpl                       256 x 95        1 x fakeram_256x128
Pending-list links      csh_cpl                       256 x 8         1 x fakeram_512x8
MSI-X table             csh_irq                       33 x 96         2 x fakeregfile_64x64
Aggregation counts      csh_irq     csh_irq_agg       33 x 8          1 x fakeregfile_64x64
Aggregation deadlines   csh_irq     csh_irq_agg       33 x 10         1 x fakeregfile_64x64
Mailbox                 csh_fw      csh_fw_mbox       64 x 256        1 x fakeram7_64x256
DMA return FIFO         csh_fw      csh_fw_xfer       16 x 29         1 x fakeregfile_32x46
======================  ==========  ================  ==============  ======================

3.1 Per-queue state
-------------------

Every multi-bit per-queue field sits in a row of a 1R1W RAM owned by the
unit that advances it. Per-queue flops are kept only for single-bit flags
that an arbiter or scheduler must see for all queues at once (valid,
deleting, pending, busy, recheck, parked, due, armed, idle) and for the 33
MSI-X mask bits. Only such one-bit flag vectors cross unit boundaries. A
multi-bit value owned by another unit arrives in the message that changes
it, or from a copy that the reader keeps from such messages.

A read in the same cycle as a write to the same row returns the old value,
in the macro model and in the wrapper. Each owner updates its rows through
one pipeline, and every kind of operation on a row (picks, issues, frees,
drops, links, posts, doorbells, sweeps) is either forwarded from the write
stage or stalled by the busy and recheck bits of section 7. A post holds
both rows it touches, its SQ row and its CQ row.

The rows and the channels that feed them are listed in the following table.

==========  ==================================  ==========================================
Owner       Row fields                          Written from
==========  ==================================  ==========================================
csh_regs    SQ tail                             SQ tail doorbell, cleared on Create SQ
csh_cmd     Slot of the newest accepted entry   Entries accepted on ``fetch_cmd_*``
csh_fetch   Pick row: fetch pointer, class,     Issues, Create SQ event. Retire row:
            issued count. Retire row: retired   frees from ``cpl_free_*``, drops
            count
csh_cpl     CQ: tail, phase, head doorbell      CQ head doorbell from ``regs_cq_db_*``,
            value. SQ: CQ ID, SQ size, head     posts, links of ``cmd_cpl_*`` records,
            copy, pending-list head and tail    Create SQ and Create CQ events
csh_irq     Unsignalled count, deadline         CQ entries from ``cpl_irq_*``
==========  ==================================  ==========================================

SQ tail doorbells are checked by ``csh_regs`` against the queue's valid bit
and size and written into the SQ tail RAM. Its read port belongs to the
``csh_fetch`` pick pipeline (``fetch_sqt_rd_*`` and ``regs_sqt_rd_data``).
The event on ``regs_sq_db_*`` leaves at least one cycle after the write, so
a pick that reads the row after the event sees the new tail, and a pick
already past its read is caught by the recheck bit.

CQ head doorbells that pass the valid and size checks go to ``csh_cpl`` on
``regs_cq_db_*`` with their value. ``csh_cpl`` checks the value against the
entries it has posted, writes it into the CQ row, wakes a parked CQ and
answers on ``cpl_cq_db_done_*``. ``csh_regs`` waits for that answer before
it completes the BAR0 write, and reports a refused value through the same
firmware event as its own checks. A CQ can be deleted, or every queue
invalidated, between the valid check and the answer. ``csh_cpl`` leaves the
row of a CQ that is not valid when the doorbell enters its pipeline and
answers ok, and ``csh_regs``, which watches ``qctx_evt_*`` from the check to
the answer, fails the doorbell with ABSENT. The doorbell is sent within a few
cycles of the check, because a waiting doorbell stops new posts, while a
Create CQ of the same QID takes several APB writes, so a doorbell cannot
reach a CQ created again after its check.

Each entry carries its SQ slot index from ``csh_fetch`` (``fetch_cmd_slot``)
through the context row to the completion record (``cmd_cpl_slot``), beside
its fetch sequence number (``cmd_cpl_seq``). The SQ head that CQ entries
report comes from a separate stamp. ``csh_cmd`` keeps the slot of the newest
entry accepted on each SQ in a 1R1W RAM, and writes the row with
``fetch_cmd_slot`` whenever an entry is accepted and given a context. Every
completion record, whether from a parser failure, the back end or firmware,
passes one output stage behind the tracker. That stage reads the row of the
record's SQ and drives it on ``cmd_cpl_head_slot``. A write to the row in the
cycle of the read is forwarded into the stamp, so the stamp equals the row as
it stood at the end of the load cycle, and it stays with the record until
``cmd_cpl_ready``. When ``csh_cpl`` links a record, it sets the head copy
of the SQ to (``cmd_cpl_head_slot`` + 1) modulo the SQ size without any
comparison, and a CQ entry reports the head copy at posting time.

Entries of one SQ are accepted in SQ order and records leave ``csh_cmd`` in
one order, so the stamps of one SQ never move backwards. A record's own entry
was accepted before the record was formed, so its stamp covers that entry,
and no stamp passes an entry that has not left the staging ring. The head is
not derived from sequence numbers, because a command that firmware holds
while 2\ :sup:`15` further entries are fetched would look newer than it is.
The RAM is not cleared at reset or on Create SQ, since no record of an SQ can
exist before the first entry of that SQ writes its row. No head message
passes from ``csh_fetch`` to ``csh_cpl``, because such a message could arrive
after the record it must cover.

``csh_fetch`` keeps a pick row and a retire row per SQ, in RAMs of its row
pipeline ``csh_fetch_row``. The pick row holds
the fetch pointer, the class and the issued count. It is read in the pick
cycle, together with the SQ tail, and written at issue, and the busy bit
keeps a second pick of the SQ out until then. Create SQ sets the pointer to 0
and the class from the queue row, and holds the busy bit until that write.
The retire row holds the count of frees and drops. A retirement reads it and
a copy of the issued count, which is written with the pick row, in one cycle
and writes the retired count in the next. It forwards its own previous write
and an issue written in its read cycle, so one free is applied every cycle
whatever the pick pipeline does. A drop uses the retire pipeline only in a
cycle without a free. The in-flight count is the issued count less the
retired count, modulo 512. A per-SQ owed bit is set at issue and cleared by
the retirement that makes both counts equal, unless an issue of the same SQ
sets it in that cycle, and ``fetch_sq_idle`` is 1 while both owed and busy
are clear. After reset, the rows are written to 0 in SQ order, one in each
cycle in which no operation writes, and an SQ is picked, looked up or
created only once its rows are clear.

The WRR arbiter needs the class of every pending SQ at once. When an I/O SQ
turns pending, its class is read from the pick row in a cycle without a pick,
and one of four per-class pending bits is set. These bits are cleared with
the pending bit, and the arbiter sees an I/O SQ only once its class bit is
set. The SQ slot of each entry is kept per read in a 32-row table of the
staging ring, at the ring slot of the read's last entry, and each ring slot
keeps its distance to that entry.

An operation enters a row pipeline only when the message it will send has a
reserved place downstream, so nothing waits inside a pipeline. ``csh_fetch``
takes one free per cycle on ``cpl_free_*`` without backpressure and applies
it without waiting on any other unit. The loop from ``csh_fetch`` through
the staging ring, the parser and ``csh_cpl`` back to ``csh_fetch`` therefore
has one link that never waits, and cannot close into a wait cycle.

The aggregation count and the deadline of a CQ are kept in two RAMs of
``csh_irq``, so the entry pipeline reads counts and the deadline sweep reads
deadlines, each on its own read port. A per-CQ armed bit in flops marks the
CQs whose rows are live, so a clear of a CQ touches flops only. The entry that
arms a CQ writes its deadline as the tick count plus TIME. A sweep pointer
steps over the 33 CQs, one per cycle, and reads the deadline of each armed CQ
it passes, so every armed CQ is checked at least once in 33 cycles. A count
read in the cycle of its own write returns the old value, so the entry
pipeline takes the new count from a forward register. A deadline is never
read in the cycle it is written, because its CQ is armed only from the next
cycle.

A timed message also signals the entries of its CQ that enter the host write
queue before its token. The answer of the due request sets a cover bit of the
CQ, and an entry answered while the bit is set is neither counted nor sent a
message. The token leaves the answer stage through the token FIFO and the
host write queue arbiter, and entries queued ahead of it may still be waiting
for their answers when it is taken. ``csh_irq`` therefore counts the entries
taken on ``cpl_cqe_*`` and the notifications it answers, both modulo 32,
which is more than the notifications that can wait between the two. A timed
token taken by the host write queue records the entry count, and the cover
bit falls when the answers reach it. Create CQ, Delete CQ and the end of a
disable clear the cover bit with the armed bit.

3.1.1 Completion engine rows
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``csh_cpl`` runs every operation on its rows through one pipeline that
issues at most one operation per cycle. The operations are a link of a
record from ``cmd_cpl_*``, a post picked by the scheduler, a CQ head
doorbell from ``regs_cq_db_*`` and the set-up of an SQ row after Create SQ.
The SQ row is read at issue, the CQ row and the attribute copy in S1, and
both rows are written in S2, so no two operations meet on a RAM port. The
SQ row layout is given in the following table.

=========  =====  ==========================================================
Field      Bits   Meaning
=========  =====  ==========================================================
LHEAD      7:0    Context at the head of the pending list
LTAIL      15:8   Context at the tail of the pending list
HEAD       27:16  SQ head copy, reported as SQHD
CQID       33:28  CQ of the SQ, from the queue attribute row
SIZE       45:34  SQ size minus one, from the queue attribute row
=========  =====  ==========================================================

The CQ row holds the tail (bits 11:0), the phase (bit 12) and the last
accepted head doorbell value (bits 24:13). A per-CQ fresh bit, set by
Create CQ, makes the row read as tail 0, phase 1 and head 0 until its first
write, so creation writes no row. The record row holds DW0, DW1, the CID and
the status. The list link of each context sits in its own 256 x 8 RAM,
because a link is written to the tail record while the new record is
written, and the record macro has no write mask.

The attribute row that ``csh_qctx`` returns after Create CQ lands in cycle
L and is registered in ``csh_cpl_attr``, so the copy is written in cycle
L + 1 with its write enable, address and data from flops. A read of the copy
in cycle L + 1 still returns the old row. A per-CQ known flop is set by the
copy write and is seen from cycle L + 2. Create CQ, Delete CQ and an
invalidate clear it, and a landing that meets one of these for its QID, or
whose CQ was created again while its row was being read, leaves it clear
for the next read to set. A post passes S1, where it reads the copy, only
while the known flop of its CQ is set, and a doorbell of a valid CQ is taken
only while it is set, so no operation reads the old row.

The per-queue flops are the list valid, busy, wait and set-up done bits of
each SQ and the busy, parked and fresh bits of each CQ. A busy bit is set at
issue (SQ) or in S1 (CQ) and cleared when S2 writes the row, so a second
operation on the same row is stalled, never bypassed. A post whose CQ is
busy, parked or not yet known leaves the pipeline in S1 and sets the wait
bit of its SQ. Every CQ release (a posted entry, a doorbell, an attribute
row landing or its write to the copy, a queue event) clears all wait bits,
and a clear wins over a set in the same cycle, so no wake-up is lost. A
doorbell is not taken while its CQ is busy, while its CQ is valid but not
yet known, while a post is in S1 or while an SQ row set-up waits, and no
post issues while a doorbell waits. A doorbell is therefore never applied
beside a post that has read the old head, and no recheck bit is needed.

A link sets the head copy to the slot after the record's head stamp
(``cmd_cpl_head_slot``), modulo the SQ size. The stamps of one SQ arrive in
the order ``csh_cmd`` made them and never go backwards, so the copy needs no
compare. Create SQ sets the copy to 0, and a record for an SQ whose row is
still being set up waits on ``cmd_cpl_ready``.

A CQ head doorbell is accepted when its value lies on the ring from the
current head to the tail, tail included, counting the entries that the unit
has claimed. It is then written into the CQ row and unparks the CQ.
Otherwise the row is left alone and the verdict on ``cpl_cq_db_done_*`` is
a refusal. The verdict leaves three cycles after the handshake, exactly one
per doorbell and in order. A doorbell for a CQ that was deleted after the
register file checked it is answered as accepted and changes nothing.

A post is admitted only when the two-entry output queue and the
notification FIFO both have a place for it, counting the posts already in
S1 and S2. A post that passes the full check in S2 writes its CQ entry into
the output queue, so the rows never wait on ``cpl_cqe_ready``. The entry is
written to ``csh_dma`` from that queue, and the context is freed on
``cpl_free_*`` in the cycle after ``csh_dma`` accepts it. Records of a
deleting SQ, or of any SQ while the controller stops, also pass through the
queue and are freed without an entry.

4 Command flow
==============

A host write to an SQ tail doorbell is checked by ``csh_regs`` against the
queue's valid bit and size and written to the SQ tail RAM. The accepted write
sets the queue's pending bit in ``csh_fetch``. The arbiter picks a pending SQ
that is not busy, and the fetch pipeline reads the tail, its own fetch
pointer and the queue's attributes, reserves staging slots and context
credits, and issues one host read of up to eight entries. The fetch pointer
and the SQ's in-flight count change at issue, in the cycle in which the
deleting bit is sampled.

Each pick holds one context credit and one I/O credit from the arbiter until
its read is issued, and the issue stage takes only what the other picks in
flight leave. Each pick also holds staging slots for a whole read at the
arbitration burst in force when it was picked (1, 2, 4 or 8 entries). The
burst travels with the pick, so the slots it releases at issue are the slots
it took. A pick is made only while the free slots cover the slots already
held plus one more burst. A pick of an SQ with entries therefore never spends
a round-robin turn without fetching, whether contexts or the ring run short,
and the ring never cuts a read. Holding a single slot per pick would also
give every pick an entry, but a nearly full ring would then be refilled one
entry per read.
In weighted round robin the high, medium and low classes each keep a credit in
entries, charged at issue. A class is picked only while its credit is
positive, and each class gets its weight again once no backlogged class has
credit left. Picks already in flight can overdraw a class, and the deficit is
carried into the next round. An SQ whose pick is in flight still counts as
backlogged, so the admin SQ and the urgent class hold off the classes below
them until they are empty. A pending SQ whose class is still being looked up
holds off the weighted classes, because it may be urgent.

Read data lands in the reserved staging slots by cookie and beat. The ring
is consumed in reservation order, so entries of one SQ reach the parser in
SQ order, and each entry is numbered with the next fetch sequence number as
it leaves, with the index of its SQ slot.

``csh_cmd`` allocates a context for every entry, which never waits because
the credit was taken at fetch, checks it, and writes the context row. Good
entries go to ``csh_prp``, which writes the PRP row and only then releases
the descriptor to ``csh_be`` (Read, Write, Flush) or the entry to the
firmware mailbox. Entries that fail a check go to the completion engine with
their status.

The back end hands over one buffer slot per 4 KiB chunk, in any order.
Each slot passes the tracker in ``csh_cmd``, which counts it and reads the
abort and error state, then ``csh_prp``, which resolves the chunk to at most
two host page segments, then ``csh_dma``, which moves the data in requests of
at most 512 bytes crossing no 4 KiB page. A finished chunk comes back to the
tracker, which counts it and returns it to the back end. The tracker
completes a command when the back end's done has arrived and the number of
slots in that done have all been received and returned. ``csh_cpl`` links
the record on its SQ's pending list, writes the CQ entry when the CQ has
space, frees the context after ``csh_dma`` accepts the write, and notifies
``csh_irq``.

4.1 PRP lookup pipeline
-----------------------

``csh_prp`` keeps each chunk it receives in one of four pending entries
until the chunk leaves on ``prp_chunk_*``. The entry index is the low part
of the list read cookie, which fixes the number of entries. Entries that are
ready for a lookup are offered round robin, and one is taken into the lookup
pipeline in every cycle in which the pipeline is open, no dispatch waits for
its row write and no list beat arrives from ``csh_dma``. Each stage holds
its own chunk with a valid bit and the fields that later stages need, so one
chunk can enter per cycle. The stages are listed in the following table.

=====  ====================================  ==========================================
Stage  Reads                                 Forms
=====  ====================================  ==========================================
S0     Pending entry (round robin)           Pointer row read at the context
S1     Pointer row (macro output)            PRP1 offset and page, PRP2 list position,
                                             page and offset checks
S2     S2 registers                          Page count, chunk split, list positions
S3     S3 registers                          Needed entries, lines and tags, window and
                                             chained-pointer read at the context
S4     Window banks and chained pointer      Tag hits, entry pages, offset bits, fill
       (macro output)                        page
S5     S5 registers, pending entry           Output, list read or wait
=====  ====================================  ==========================================

The decision in S5 has three outcomes. A chunk whose entries hit, or that
needs no list entry, or that has failed, is written to the output register
and its entry is freed. A chunk that misses issues one list read of one or
two beats through the request register and waits for it in its entry. A hit
waits only for the output register and a miss only for the request register.
A miss reads two beats from the line of its first missing entry. It reads
one beat when that line is the last of a list page, and when only the
second of its two entries misses. When another entry of the same context
already has a list read outstanding or owns a window it has just filled, the
chunk waits instead and is woken when a chunk of that context leaves. A
landed read makes its entry ready again and marks it as the owner of the
window until it passes S5 once more.

The PRP state of a context is kept in four RAMs, one row each, listed in the
following table. Every write covers a whole row, so the macros need no write
mask, and a landing beat never touches the pointer row that S0 reads.

==================  ==============================================  ===========================
RAM                 Row                                             Writers
==================  ==============================================  ===========================
PRP pointers        PRP1, PRP2                                      Dispatch
Chained pointers    Chain pointer page, offset bad, valid, error    Dispatch, landing beat of
                                                                    line 127 of a first list
                                                                    page
Window bank 0       Four entries (page, offset bad), tag, valid,    Dispatch, landing beat of
                    error                                           an even line
Window bank 1       As bank 0                                       Dispatch, landing beat of
                                                                    an odd line
==================  ==============================================  ===========================

A list line (32 bytes, four entries) is placed in the bank given by its
address bit 5. Its tag is the line number and whether it lies on the first or
the second list page. A read of two beats covers two consecutive lines, so
it writes each bank once, and a read of one beat writes only its own bank.
The dispatch clears all three list rows.

The pointer row and the window row are valid in the macro outputs only in
the cycle after their read, so S1 and S4 never hold. A chunk in S1 or S4 that
cannot move is sent back to its entry, which is offered again. The other
stages hold their chunk while the stage ahead of them holds. The pipeline
stalls on the cases in the following table.

======================================  =========================================================
Hazard                                  Handling
======================================  =========================================================
Output register or request register     S5 holds. S3 does not read the window while S5 holds, so
full (``prp_chunk_ready``,              S3 and S2 hold, and no chunk is taken while S2 holds. The
``prp_hrd_ready``)                      chunk in S4 when the stall starts, and a chunk in S1
                                        behind a holding S2, are sent back.
Landing list beat                       The beat writes the window in its cycle and S3 does not
                                        read. S2 holds behind S3. The beat is registered once
                                        inside ``csh_prp``, so no chunk is taken in the cycle
                                        before it and S1 is empty when it lands.
Dispatch writing a PRP row              The dispatch takes the pointer RAM in a cycle without a
                                        take, and the window RAMs in a cycle without a landing
                                        beat or an S3 read. A dispatch whose rows are not yet
                                        written stops new takes, so S3 empties within three
                                        cycles, and the dispatch never waits on the chunk
                                        output. The context of a dispatch has no chunk in the
                                        walker, because a context is reused only after all of
                                        its chunks have returned.
Dispatch held by the mailbox or         Once the rows are written the dispatch holds no RAM
``be_cmd``                              port and stops no take. Only the parser waits on its
                                        handshake, so chunks of earlier commands keep leaving.
Fill while a later chunk of the same    The later chunk keeps the window it read in S3. A hit is
context is past its window read         correct, because a tag names exactly the line that is in
                                        the bank. A miss finds the fill outstanding in S5 and
                                        waits for it.
Chunk waiting on another fill           Its entry waits and is woken when a chunk of the context
(``prp_eng_wait``,                      leaves. At most one entry of a context has a read
``prp_eng_blocked``)                    outstanding or owns the window, so a waiting entry always
                                        has one to wake it.
======================================  =========================================================

A chunk whose two entries lie on both list pages needs line 127 of the first
page, which holds the chain pointer, and line 0 of the second. They sit in
banks 1 and 0. The chain read is one beat, and the read of line 0 is one beat
because the first entry hits, so neither read evicts the other line. The
chunk owns the window from each landing to its next pass through S5, so no
other chunk of the context evicts it either, and it leaves after at most two
list reads of its own.

Chunks of one command may leave in any order, including chunks sent back or
woken. A chunk that issued a list read leaves only after the read has
landed, and a chunk with a host error on its list read leaves with Data
Transfer Error. A beat with an error response still writes its line, with
the error bit set, and a chain pointer line also sets the error bit of the
chained pointer row. The entries of such a line are never used. A chunk that
needs an entry of that line, or the chain pointer, fails with Data Transfer
Error without a further read, so a chunk that waited on the read fails as
well. Lines that were read without an error are still used.

The tracker marks a chunk as skipped when the command already has an error
or abort recorded. A chunk that has passed the tracker is stopped by the
recorded-error flag of section 4.2.

With every ready high, a chunk entry stays in the table for seven cycles from
its handshake on ``cmd_chunk_*`` to its output, so four entries give at most
four chunks in seven cycles. ``prp_stream`` in ``make test-unit`` measures
0.56 chunks per cycle, with four takes on consecutive cycles.

A list miss holds its chunk for about 330 cycles at a host latency of 320
cycles, and the reads of one context follow each other. A 128 KiB Write with
PRP1 at offset 0 and its slots in order misses at chunks 1, 9, 17 and 25, and
with shuffled slots most chunks can miss. The budget relies on ``csh_dma``
holding up to eight chunks in each direction (32 KiB of work) while the
walker waits, and on several commands being in flight, because the four
entries can then wait on four list reads of different commands at once.
``perf_seq_write`` and ``perf_seq_write_shuffle`` in ``make test`` run eight
queues of such Writes with the slots in order and shuffled.

4.2 Recorded-error flags
------------------------

``csh_cmd`` keeps one flag per context in flops and drives them on
``cmd_ctx_err`` (NUM_CTX bits). The flag follows the error field of the
context row, which holds the first recorded error of the command. The kinds
that are recorded are listed in the following table.

======  ==================================  ==============================================
Status  Recorded error                      Written by
======  ==================================  ==============================================
Check   Check failure                       Allocation of an entry that failed a check
0004h   Data Transfer Error                 Chunk return with that status
0006h   Internal Error                      Chunk return with that status
4013h   PRP Offset Invalid                  Chunk return with that status
0281h   Unrecovered Read Error              Slot with ``be_slot_err``
0007h   Command Abort Requested             Checkpoint that matches an armed abort slot
0008h   Command Aborted due to SQ Deletion  Checkpoint of a command of a deleting SQ, or any
                                            checkpoint during a stop
======  ==================================  ==============================================

The checks are those of section 5.3 of the interface specification. A chunk
that fails in ``csh_prp`` carries its status through ``csh_dma`` to the
tracker, and the checkpoints include the allocation. The status of
``be_done`` or FWCPL_STATUS is kept in a field of its own and never sets the
flag, so the chunks of a command still move after a done or a firmware
completion with an error status. Every row write of tracker
stage S2 also writes the flag of its context with whether the new error field
is nonzero. The flag therefore rises at the end of cycle r, the cycle in which
the first error of the command is written, and stays set while the row keeps
it. An allocation writes a fresh row whose error field is the status that the
parser gave the entry, so the flag falls for an entry that passed its checks
and was not marked, and stays set for one that failed or was marked. Such an
entry reaches its completion point at once and never gets a chunk. A context
is allocated again only after all of its chunks have returned, so no chunk
ever sees the flag of an earlier command.

A disable or an abrupt shutdown marks every command in flight at once.
``regs_ctrl_stop`` is a flop of ``csh_regs_ctrl`` that is high from the cycle
after the controller enters its drain or abrupt shutdown state until the drain
has ended, and its first high cycle is cycle r of the stop. In every cycle in
which it is high, every flag flop is written with 1, and this write takes
priority over the row write of that cycle. An allocation during the stop
therefore leaves its flag set, and ``cmd_ctx_err`` is all ones from r + 1
until the first allocation after the stop. While the stop lasts, the tracker
marks every operation other than an allocation, including the one that
reaches the completion point. A chunk may have been dropped before its command
reached any checkpoint, and the last chunk must still come back with
``be_chunk_err``.

The parser samples ``regs_ctrl_stop`` when it takes an entry from the staging
ring. An entry taken from cycle r on is marked there, with 0008h unless it
failed a check or matches a slot, so it goes neither to ``be_cmd`` nor to the
mailbox, and it is freed without a CQ entry
once its allocation has completed it. An entry taken before r is dispatched
normally. Its fetch sequence number lies below ``be_abort_seq`` of the abort of
kind 2, because ``csh_fw`` takes that number from the staging ring when the
DISABLE or SHN_ABRUPT event leaves ``csh_regs``, in cycle r or later, and an
entry is numbered at least two cycles before the parser takes it. The back end
therefore applies the abort to every command that reaches it after the stop
has begun.

The abort requests are held in ``csh_fw_abort``, one of kind 2, one of kind 1,
one per slot and one fence, and enter the output register that feeds the
four-place FIFO of ``csh_be``. ``csh_fw_abort`` also keeps the fence window of
section 6.3 of the interface specification: an open flag and a 16-bit
reference taken from the next sequence number of ``csh_fetch``, and the fence
request, set once the next number is 8192 or more past the reference. The
request stays high on ``fw_befence_pend`` until the fence has entered the
``csh_be`` FIFO, and ``csh_be`` counts the fences in that FIFO. While either
is set, ``csh_be`` raises ``be_cmd_valid`` for no new descriptor, so every
descriptor taken after a fence was numbered after its request.

The vector leaves ``csh_cmd`` straight from the flops. Each reader selects the
bit of a context it holds with a 256-to-1 multiplexer and registers the result
in the same cycle, so every unit boundary is crossed from flop to flop and no
copy of the vector is kept. A reader samples the flag of a new chunk from the
incoming context when it takes the chunk, and the flag of a held chunk in
every later cycle. The places where the flag is read are listed in the
following table.

===========  ==============================  ================================================
Module       Registered flag of              Action when set
===========  ==============================  ================================================
csh_prp      The chunk in S5, from S4 on a   The chunk leaves as skipped, without a list
             move                            read, a wait or a list entry
csh_prp      The list read in the request    A read not yet taken is withdrawn, and its
             register (cookie context)       entry goes back to lookup as owner of its
                                             context, so it wakes its waiters when it
                                             leaves through S5
csh_dma_rd   Each of the eight read chunk    The head request of the entry in the request
             entries                         FIFO is removed without a tag or AR
csh_dma_wr   Each of the eight write chunk   A chunk with no segment queued yet is dropped
             entries                         whole. A buffer burst of the entry is taken
                                             from the burst splitter without an AR, and
                                             so is every later buffer burst of the chunk
===========  ==============================  ================================================

Every queue between the tracker and an AR port is checked at its output, where
the AR register is loaded, so a request that waits in a queue is checked when
it leaves, however long it waited. The count from cycle r is given in the
following table.

=========  ==============================================================
Cycle      Event
=========  ==============================================================
r          Tracker S2 writes the row with the error and sets the flag flop,
           or ``regs_ctrl_stop`` is first high and sets every flag flop
r + 1      ``cmd_ctx_err`` bit set, sampled by every reader
r + 2      Registered flags set, so no AR register load, no list fill in
           S5, and the list request register withdraws
r + 2      Latest first assertion of an AR loaded in cycle r + 1
=========  ==============================================================

No AR of a new burst of the command is thus first asserted at r + 3 or later,
five cycles inside the bound that section 5.6 of the interface specification
sets. An AR already asserted stays asserted until its handshake, and a started
burst completes normally.

A Write chunk stopped in ``csh_dma`` completes once its issued host reads have
landed and their buffer writes have their B responses.

A dropped chunk is returned once through the normal return path, with its own
status (Success unless one of its started bursts failed). The tracker has the
error recorded, so it returns the chunk to the back end with
``be_chunk_err`` set, or to firmware with the recorded error, and counts it
like any other return. The command therefore completes exactly once, after its
last chunk is back. ``be_chunk_err`` is formed only in tracker S2 of a return,
from the row after that write, and reaches ``be_chunk`` through the output
buffer and the ``csh_be`` skid, so cycle r always lies before the first
``be_chunk_valid`` with ``be_chunk_err`` of the command.

A return formed in S2 before r keeps its payload while it waits, because a
presented transfer is never changed. The output buffer holds two returns and
the skid two more, so at most four returns formed before r reach ``be_chunk``
after r without ``be_chunk_err``, whatever ``be_chunk_ready`` does. Each of
them had moved its chunk completely, because a chunk is returned only after
its last burst has ended. Every return formed from r on carries
``be_chunk_err``.

The flags add 256 flops in ``csh_cmd`` and 18 in the readers (2 in
``csh_prp`` and one per chunk entry in each mover), and the host burst gate
adds about 450 to ``csh_dma_wr``. The readers have 22 selectors of 256 to 1:
two per flag in ``csh_prp``, one per chunk entry in each mover and one for the
chunk taken by each mover. Each selector is 255 two-input multiplexers, so
they come to about 5,600 multiplexer cells, and each bit of ``cmd_ctx_err``
drives 22 selector inputs in ``csh_prp`` and ``csh_dma``.

4.3 List read requests
----------------------

A chunk that misses in S5 of ``csh_prp`` loads the list request register,
which drives ``prp_hrd_*``, and waits in its pending entry. Beside the
request the register keeps a flag flop, which samples the bit of
``cmd_ctx_err`` for the context in the cookie in the load cycle and in every
later cycle. ``prp_hrd_valid`` is the valid flop of the register with that
flag clear, so a request is offered from the cycle after its load, and a
request whose context was flagged at the load is never offered.

``prp_hrd_*`` is the one channel between units on which valid may fall
without a transfer. Its rules are listed in the following table, with the
bound checker assertions that check them.

.. list-table::
   :header-rows: 1
   :widths: 64 36

   * - Rule
     - Assertions
   * - The payload is stable while the request is offered and not taken.
     - ``a_hrd_stable`` (csh_prp_chk), ``a_prp_stable`` (csh_dma_rd_chk)
   * - An offered request that is not taken stays offered in the next cycle
       unless the bit of ``cmd_ctx_err`` for its context is set, and it is
       withdrawn in the next cycle if that bit is set. The register then
       clears, and the entry goes back to lookup as the owner of its context,
       so S5 drops the chunk and wakes the chunks that wait on the context.
     - ``a_hrd_held_unless_flagged``, ``a_hrd_withdrawn_when_flagged``
       (csh_prp_chk), ``a_prp_held_unless_flagged`` (csh_dma_rd_chk)
   * - ``prp_hrd_ready`` is high only while ``prp_hrd_valid`` is high, the
       host AR register of ``csh_dma_rd`` is empty and a tag is free. The
       request is written into the tag row and the AR register in the cycle
       of the transfer, and its AR is first asserted in the next cycle.
     - ``a_prp_ready_on_request``, ``a_prp_take_free``,
       ``a_prp_take_loads_ar`` (csh_dma_rd_chk)

The AR register of ``csh_dma_rd`` is loaded by a three-way round-robin
arbiter between the SQ reads of ``csh_fetch``, the list reads and the data
requests of the read chunks, and the data requests take part only while
fewer than 28 tags hold data reads. No stage of ``csh_dma`` holds a list read
before the AR register, so a list read that waits for a tag, for example
while data and SQ reads hold all 32 tags, waits in the request register of
``csh_prp``, where the flag still withdraws it. With the flag flop of
``csh_cmd`` set at the end of cycle r, a list read taken in cycle r + 1 has
its AR first asserted in cycle r + 2, and from cycle r + 2 on no list read of
the context is offered.

4.4 Host burst gate
-------------------

``csh_dma_wr`` reads a Read chunk from its slot in buffer bursts, which the
buffer burst splitter starts at each segment start and at each 512-byte
block of the slot, and writes it to the host in host bursts, which the host
burst splitter starts at each segment start and at each 512-byte block of
host memory. Every chunk starts at the offset of PRP1 in its host page, so
the two sets of boundaries agree only when PRP1 bits 8:0 are 0, and otherwise
a host burst holds bytes of two buffer bursts. Offsets below are chunk
bytes, which are also the low 12 bits of the buffer address because a slot
is 4 KiB aligned.

The buffer bursts of a chunk are taken from the buffer burst splitter in
chunk order. A burst is taken with an AR when the AR register loads it, and
without an AR when the registered flag of its chunk entry (section 4.2) or
the stop flop of the gate is set, so once one burst of a chunk is taken
without an AR, every later burst of the chunk is too. Such a skipped burst
enters the buffer read tracker as an empty burst of its length.

The gate keeps the registers in the following table for each of the eight
chunk entries. ``prog_seen_q`` and ``prog_stop_q`` are reset by ``rst_n`` and
cleared when the entry takes a new chunk. The two offsets are written with
them and are used only while they are set, so they have no reset.

===================  ====  =================================================
Register             Bits  Content
===================  ====  =================================================
``prog_seen_q``      1     A buffer burst of the chunk has been taken, with
                           or without an AR
``prog_ofs_q``       12    Start of the latest buffer burst taken
``prog_stop_q``      1     A buffer burst of the chunk was taken without an
                           AR
``prog_stop_ofs_q``  12    Start of the first buffer burst taken without an
                           AR
===================  ====  =================================================

Each host burst waits in a gate register between the host burst splitter and
the host write queue. Its start S is the start of the buffer burst that holds
its first byte, which is the segment start if that byte lies in the 512-byte
block of the segment start, and the start of the block of that byte
otherwise. The burst is dropped, with no AW and no W beat, when
``prog_stop_q`` is set and ``prog_stop_ofs_q`` is at most S. It goes to the
host write queue when ``prog_seen_q`` is set, ``prog_ofs_q`` is at least S and
it is not dropped. Otherwise it waits. A host burst of a Read chunk is thus
issued if the buffer burst of its first byte was read and dropped if that
burst was skipped, and since the skipped bursts of a chunk are its last ones,
the dropped host bursts are the tail of the chunk. A host burst whose later
bytes lie in a skipped buffer burst is issued, and the realigner clears the
strobes of those bytes, because an empty beat carries no data.

Each host burst that leaves the gate, issued or dropped, puts one bit into a
16-entry FIFO that the realigner reads in the same order, and it leaves only
when that FIFO has a place. For a dropped burst the realigner still consumes
the beats of its segment, which are the empty beats of skipped buffer
bursts, but presents no W beat, so the W beats on the port always match an
issued AW. W data waits for the buffer read in any case, so holding the AW
until the buffer burst has been taken costs no throughput (``perf_seq_read``
of ``make test`` moves 31.7 bytes per cycle on host W).

A buffer read error (SLVERR or DECERR) skips no buffer burst. The realigner
clears the strobes of every host write beat of the chunk from the first one
that holds data of the failed buffer beat, so with no flag set every host
burst of the chunk is still issued. When the flag of the chunk is set as
well, the host bursts whose first byte lies in a skipped buffer burst are
dropped as for any flagged chunk. The chunk is returned with Internal Error
(0006h) in both cases.

A chunk entry of ``csh_dma_wr`` is done when its last host burst has left the
gate, the realigner has walked its last segment and no issued host burst of
the entry is still waiting for its B response. The entry counts its host
bursts that the host write queue has taken and whose B response has not yet
arrived.

5 Unit interfaces
=================

Every channel between units is a set of named ports. A channel with
``_valid`` and ``_ready`` is a standard handshake, except ``prp_hrd_*``,
whose request is withdrawn when its context is flagged (section 4.3), and
one with ``_valid`` alone is an event that the receiver takes in that cycle. Statuses are the
15-bit NVMe status field of CQ entry dword 3. The channels are listed in the
following table, with the source named first in each signal name.

==========================  ===============  ==================================================
Channel                     From, to         Content
==========================  ===============  ==================================================
``regs_qctx_*``             regs, qctx       Queue primitive (admin pair, invalidate)
``fw_qctx_*``               fw, qctx         Queue primitive (create, delete, aggregation)
``<unit>_qrd_*``            unit, qctx       Row read request by queue ID
``qctx_<unit>_rd_valid``    qctx, unit       Row on ``qctx_rd_row``
``qctx_evt_*``              qctx, all        Create, delete start, delete, invalidate
``regs_sq_db_*``            regs, fetch      Accepted SQ tail doorbell, after the RAM write
``fetch_sqt_rd_*``          fetch, regs      SQ tail RAM read (QID), data next cycle on
                                             ``regs_sqt_rd_data``
``regs_cq_db_*``            regs, cpl        CQ head doorbell (QID, value), handshake
``cpl_cq_db_done_*``        cpl, regs        Head doorbell accepted or refused
``fetch_hrd_*``             fetch, dma       SQ read (address, beats, first slot), from
                                             the SQ read FIFO of ``csh_fetch_row``
``prp_hrd_*``               prp, dma         PRP list read (address, beats, cookie of
                                             context and miss entry), withdrawn when
                                             its context is flagged
``dma_*_rsp_valid``         dma, fetch/prp   Read beat on ``dma_rsp_*`` with cookie and beat
``fetch_cmd_*``             fetch, cmd       Entry with SQID, SQ slot and sequence number
``cmd_disp_*``              cmd, prp         Checked entry, context, length, chunk count
``prp_bedesc_*``            prp, be          Command descriptor
``prp_mbox_*``              prp, fw          Entry for firmware
``be_tslot_*``              be, cmd          Buffer slot
``be_tdone_*``              be, cmd          Back-end done with slot count
``fw_dma_*``                fw, cmd          Firmware DMA request
``fw_cpl_*``                fw, cmd          Firmware completion
``cmd_chunk_*``             cmd, prp         Chunk to resolve
``cmd_ctx_err``             cmd, prp/dma     Recorded-error flag per context
``prp_chunk_*``             prp, dma         Chunk with two host segments, steered to a
                                             mover by ``csh_dma_ret`` without a
                                             register
``dma_ret_*``               dma, cmd         Finished chunk with status, from the skid
                                             buffer of ``csh_dma_ret``
``cmd_bechunk_*``           cmd, be          Chunk return to the back end
``be_tchunk_taken``         be, cmd          Chunk return taken on ``be_chunk``
``cmd_dmaret_*``            cmd, fw          Firmware DMA return
``cmd_cpl_*``               cmd, cpl         Completion record, SQ slot, sequence, head stamp
``cpl_cqe_*``               cpl, dma         CQ entry write, whose handshake ``csh_irq``
                                             also counts
``cpl_free_*``              cpl, cmd/fetch   Context freed, applied to the retire row
                                             by ``csh_fetch_row``
``cpl_irq_*``               cpl, irq         CQ entry accepted for a CQ
``irq_token_*``             irq, dma         MSI-X token behind the CQ entry
``dma_lookup_*``            dma, irq         Token at queue head
``irq_lookup_*``            irq, dma         Send or drop, with address and data
``fw_beabort_*``            fw, be           Abort request, kinds 0 to 3
``fw_befence_pend``         fw, be           Fence requested and not yet in the
                                             ``csh_be`` FIFO
``cmd_fw_abort_*``          cmd, fw          Mask of the slots a check, mark or
                                             completion moves, with the result
``regs_fw_shn_normal``      regs, fw         Normal shutdown in progress, as
                                             ``csh_regs`` takes acknowledges
``dma_err_*``               dma, fw          Error capture, from the capture register
                                             of ``csh_dma_ret``
``regs_fw_evt_*``           regs, fw         Controller events
==========================  ===============  ==================================================

6 Ordering
==========

Ordering is enforced inside the block and relies on nothing beyond the AXI
same-ID rule. Every host write uses one AXI write ID. The CQ entry of a
command is requested only after every data write of the command has its B
response, because a Read chunk is returned only after its B responses and
the tracker completes only after every chunk has returned. A completion
record leaves ``csh_cmd`` only after the back end has taken every chunk return
queued before it, counted on ``be_tchunk_taken``, because a return can wait in
the ``csh_be`` skid after the tracker has counted it. The MSI-X token
enters the same write FIFO as CQ entries only after the CQ entry was
accepted, and the table entry and mask are read when the token reaches the
head of that FIFO. A BAR0 read response is held until every message issued
before the read arrived has its B response, so a host that masks a vector
and reads the mask back knows that no message for the old address is still
on its way.

A context is reused only after all of its traffic has ended. Slots are
counted against the count in the back end's done, a PRP list read belongs to
a chunk that is not returned until the read has landed, and the PRP row is
written before the descriptor or mailbox entry is released.

7 Flow control
==============

Every destination of a host read is reserved before the read is issued:
staging slots and context credits for SQ fetches, a miss entry and the
window for PRP list reads, and the buffer slot for data. The buffer write
path always drains, so the host R channel never waits on anything that
itself waits for a host read. Data reads hold at most 28 tags, and the rest
are kept for SQ fetches and PRP list reads.

The loop from ``csh_fetch`` through the staging ring, ``csh_cmd`` and
``csh_cpl`` back to ``csh_fetch`` cannot close into a wait cycle.
``csh_fetch`` takes a free on ``cpl_free_*`` in every cycle without
backpressure and applies it without waiting on any other unit, so the last
link of the loop never waits. ``csh_cpl`` sends a free only from its output
queue, whose place was reserved before the post entered the row pipeline,
and that queue drains into ``csh_dma``, whose CQ entry port waits only on
the host write channel. A link waits only for the busy bit of its own SQ,
which an operation holds for at most three cycles while waiting on nothing.
No head advance passes from ``csh_fetch`` to ``csh_cpl``, because the head
copy is moved by the record at link time, so ``csh_fetch`` has no message
that ``csh_cpl`` must take. A wait that enters ``csh_cpl`` therefore ends at
the host write channel or at a CQ that the host leaves full, and a full CQ
parks only the lists of its own SQs.

A full CQ never blocks posting to other CQs. Completion records wait on
per-SQ lists, and the scheduler only picks lists whose CQ has space. When a
pipeline reads a queue's state and writes it later, a second operation on
the same queue is stalled rather than bypassed: a per-queue busy bit keeps
the arbiter from picking a queue already in the pipeline. In ``csh_fetch`` a
doorbell that arrives for a busy queue sets a recheck bit, so a queue found
empty with its recheck bit set is retried instead of parked. ``csh_cpl``
holds a CQ head doorbell back while the CQ is busy instead (section 3.1.1).

8 Budgets
=========

The throughput targets give the per-resource loads in the following table.

================================================  =========================================
Target                                            Load
================================================  =========================================
Random 4 KiB reads, one completion per 160        Host W: 128 data beats, 1 CQ entry and
cycles                                            1 MSI-X per command, 81% of the channel
Sequential 128 KiB reads at 22 bytes per cycle    One chunk per 186 cycles, a list window
                                                  miss every 8 chunks overlapped
Sequential 128 KiB writes at 22 bytes per cycle   7.5 KiB in flight at a 320-cycle latency,
with a 320-cycle host read latency                within 28 tags x 512 bytes
Per-command control                               About 40 cycles of any shared RAM port
================================================  =========================================

The flip-flop budget is 24,000 and the standard-cell area budget is
0.03 mm\ :sup:`2` without macros. Each pipeline stage holds at most one
32-bit add or compare and a few levels of muxing, 64-bit compares are split
over two stages, and host page arithmetic only adds to the 12-bit page
offset.
