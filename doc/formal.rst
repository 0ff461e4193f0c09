.. ============================================================================
.. formal.rst
.. SymbiYosys proofs at small sizes
.. ============================================================================

===========================
Cashel-NVMe formal proofs
===========================

1 Design
========

The proofs run SymbiYosys on units and unit groups at four queues and eight
contexts (``NUM_QUEUES`` = 4, ``NUM_CTX`` = 8). Each proof has a wrapper in
``formal/`` that instantiates the design under proof, drives its inputs as
free values, and restricts them only by the handshake rules of the interface
specification (section Handshakes) and by the channel rules of section 3.

The properties sit in property modules (``formal/csh_<unit>_props.sv`` and
``formal/csh_dma_rd_split_props.sv``). For ``csh_cmd``,
``csh_cmd_freelist``, ``csh_cmd_stamp``, ``csh_prp_lookup``,
``csh_dma_rd_tag``, ``csh_dma_rd_chunk`` and ``csh_cpl`` they are bound by
the bind files
``dv/chk/csh_<unit>_formal_binds.sv``, which the proofs and the simulations
both read, so a proof and a test check the same text. Every property is a
clocked ``assert property``, ``assume property`` or ``cover property`` of one
expression, which Yosys and Verilator both accept. Assertions are named
``a_*``, rules on the inputs of a unit ``m_*`` and cover points ``c_*``. An
``m_*`` rule is an assumption in a proof, except in a proof that contains
the unit driving the signal (prp_map turns the rules of ``csh_prp_props``
into assertions). Verilator checks ``assume property`` like
``assert property``, so every ``m_*`` rule is checked in every test that
binds it.

The wrappers of ``csh_prp``, ``csh_prp_lookup`` and ``csh_dma_rd_chunk``
hold the recorded-error flags (``cmd_ctx_err``) clear, so these proofs cover
chunks of commands without a recorded error, and dropped chunks are checked
in simulation only.

Yosys reads the sources through ``read_slang``. Reset is low in the first
cycle and high after it. A symbolic constant is a flop without reset that
keeps its initial value, because ``read_slang`` does not turn an
``anyconst`` attribute into a constant.

Three replacement models of ``csh_ram_sp``, listed in the following table,
are used in place of the wrapper from ``rtl/common``. All of them return a
free value on the read port in a write cycle.

=============================  ==========================================  ========================
Model                          Contents                                    Used by
=============================  ==========================================  ========================
``csh_formal_ram_sp.v``        None, every read returns a free value       fetch (staging RAM),
                                                                           cpl_cq, cpl_cover
``csh_formal_ram_sp_exact.v``  Every row in flops                          cmd_owner, cmd_freelist,
                                                                           cpl_records,
                                                                           cpl_records_cover
``csh_formal_ram_sp_watch.v``  One row at a symbolic address in flops,     prp_map
                               every other row reads a free value
=============================  ==========================================  ========================

fetch_ptr replaces ``csh_fetch_ring`` by the reference ring of section 2.2.
The fetch proofs and cmd_stamp replace ``csh_ram_1r1w`` by
``csh_formal_ram_1r1w.v``, which keeps every row in flops as one flat
vector, so that lemmas can name any row, and the cpl proofs by the model of
section 2.1. The other proofs use ``csh_ram_1r1w`` unchanged.

2 Proofs
========

The proofs run by ``make formal`` are listed in the following table with the
requirement each one covers.

.. list-table::
   :header-rows: 1
   :widths: 14 14 50 12 10

   * - Proof
     - Design
     - Property
     - Engine
     - Depth
   * - fetch_bmc
     - csh_fetch
     - Consumed head and fetch pointer of every SQ stay inside the queue,
       and the fetch pointer lies between the consumed head and the tail.
       Every entry leaves with the SQ slot at the consumed head of its SQ,
       and is offered or dropped only from a slot the host has submitted and
       that has not been taken since. ``fetch_sq_idle`` is 0 while an entry
       of the SQ is in flight. The count rows agree with what was written
       (section 2.2)
     - smtbmc bmc
     - 9
   * - fetch_ptr
     - csh_fetch, reference ring
     - Property 3: the consumed head and the fetch pointer of every SQ stay
       inside the queue, and the fetch pointer lies between the consumed
       head and the tail. Each read of an SQ starts after the entries of
       that SQ in the ring, does not wrap the queue, ends before the tail
       and keeps the reservation rule of the ring. Every other property of
       fetch_bmc but ``a_slot_head`` and ``a_offer_submitted`` (section
       2.2)
     - smtbmc k-induction, bitwuzla
     - unbounded
   * - fetch_ring
     - csh_fetch_ring
     - An entry leaves the staging ring or is dropped only from the
       reserved head slot, in reservation order, and is offered with the SQ
       ID and SQ slot of its own reservation and the next sequence number.
       ``fetch_cmd`` holds until taken (section 2.2)
     - smtbmc k-induction, bitwuzla
     - unbounded
   * - dma_rd_tags
     - csh_dma_rd_tag
     - No AR is issued on an ARID whose read is still outstanding, so at
       most 32 reads are outstanding, and at most 28 tags hold data reads
       (``a_ar_id_free``, ``a_ar_busy``, ``a_open_busy``, ``a_data_bound``,
       ``a_data_busy``, ``a_count_exact``)
     - smtbmc k-induction
     - unbounded
   * - dma_rd_split
     - csh_dma_rd_chunk
     - The reads of a chunk start at byte 0, each starts where the previous
       one ended at the host address of that byte, none is empty, longer
       than 512 bytes or crosses a page or the segment boundary, and the
       last ends at the chunk length (``a_step_*``, ``a_load_idle``)
     - smtbmc k-induction
     - unbounded
   * - cmd_owner
     - csh_cmd
     - Every accepted entry takes one context in the cycle it is accepted,
       a context leaves the free list only while free, gets one completion
       record per allocation, and a firmware completion passes the owner
       check only for a context allocated to firmware and not yet completed
       (``a_accept_pop``, ``a_pop_head``, ``a_pop_free``,
       ``a_record_once``, ``a_fwcpl_owner``, ``a_fwcpl_after_disp``,
       ``a_disp_owner``). The count of allocated contexts equals the number
       of contexts held (``a_alloc_count``). The record carries the SQID, CID and slot of the
       accepted entry, and a record loads into the stamp only for an SQ
       with an accepted entry (``a_record_sqid``, ``a_record_cid``,
       ``a_record_slot``, ``a_stamp_row_valid``). A context
       table row read after its allocation was written holds the IDs of
       that allocation and an owner that agrees with the reference, and it
       is marked done once the record has left (``a_row_ids``,
       ``a_row_owner``, ``a_row_recorded``). Chunk k
       of a dispatched hardware command carries the dispatched length L and
       covers bytes 4096k to min(4096(k + 1), L), and dispatches and chunks
       hold until taken (``a_chunk_*``, ``a_disp_len``, ``a_disp_hold``).
       The count of contexts held by the hardware path equals the hardware
       contexts, the firmware contexts before their mailbox handshake or
       after their firmware completion, and a handshake of the previous
       cycle, ``cmd_hw_idle`` is high exactly when it is 0, and
       ``cmd_mbox_taken`` is the handshake one cycle late (``a_hw_count``,
       ``a_hw_idle``, ``a_mbox_taken``)
     - smtbmc bmc
     - 26
   * - cmd_freelist
     - csh_cmd_freelist
     - A context is popped only while it is in the pool, so no context is
       handed to two commands (``a_pop_pool``). Every pool context sits
       exactly once in the list RAM ring, the landing read or the prefetch,
       and reads return what was written (``a_lemma_*``, ``a_land_row``,
       ``a_head_slot``, ``a_pool_count``)
     - smtbmc k-induction
     - unbounded
   * - cmd_stamp
     - csh_cmd_stamp
     - The SQ head stamp of a record is the newest slot accepted on its SQ
       when the record loads, the slot accepted in the same cycle included,
       and record, SQ and stamp hold until taken (``a_stamp_head``,
       ``a_stamp_record``, ``a_stamp_valid``)
     - smtbmc k-induction
     - unbounded
   * - cpl_cq
     - csh_cpl
     - A CQ entry is written only when (tail + 1) mod size differs from the
       head of the last accepted doorbell, at the slot of the reference
       tail, with the reference phase, which starts at 1 and inverts at each
       wrap. The SQ head in the entry is one past the newest stamp, and the
       rows agree with the reference (``a_cq_*``, ``a_sq_*``, section 2.1)
     - smtbmc k-induction
     - unbounded
   * - cpl_records
     - csh_cpl
     - Each record is freed once, with its own SQ, leaves as at most one CQ
       entry carrying its own SQID, CID, status and dwords, in the order of
       its SQ, and is dropped only for a deleting SQ or a stopping
       controller (``a_rec_*``, section 2.1)
     - abc bmc3
     - 20
   * - cpl_cq_ctx4, cpl_lists_ctx4, cpl_data_ctx4
     - csh_cpl at four contexts
     - The properties of cpl_cq and cpl_records, in three layers
       (section 2.1)
     - smtbmc k-induction (Yices for cpl_cq_ctx4, Bitwuzla for the others)
     - unbounded
   * - prp_segments
     - csh_prp_lookup
     - Segment 0 of a resolved chunk is not longer than the chunk, is not
       empty and ends inside its page. When a second segment exists,
       segment 0 ends exactly at the page boundary and segment 1 starts a
       page and fits in it (``a_seg_*``, ``a_nbytes_max``)
     - smtbmc k-induction
     - unbounded
   * - prp_map
     - csh_prp
     - For every chunk of a watched context, segment 0 starts at the host
       address of the chunk's first byte and runs to the end of that page
       or of the chunk, and segment 1 starts the next host page, with host
       pages taken from PRP1, PRP2, the list or the chained list page as
       the specification (section PRP handling) gives them. A PRP2 with a
       bad offset never reaches a resolved chunk (``a_map_*``)
     - smtbmc bmc, bitwuzla
     - 16
   * - cmd_cover, cmd_freelist_cover, cmd_stamp_cover, prp_map_cover,
       prp_chain_cover, dma_rd_cover, cpl_cover, cpl_records_cover,
       cpl_cover_ctx4, fetch_cover, fetch_ring_cover, fetch_ptr_cover
     - as above
     - Every cover point of the wrapper is reached within the depth (section
       5)
     - smtbmc cover (the cpl covers with yices)
     - 34, 30, 12, 18, 32, 70, 40, 20, 20, 15, 16, 15

A bounded proof shows that no counterexample exists within the stated
number of cycles after reset and is not a proof for longer runs. The
k-induction proofs close with the lemmas ``a_lemma_*`` and
``a_count_exact``, which are asserted and proved with the property, never
assumed. cmd_freelist closes at induction depth 4 with lemmas on the list
ring, the prefetch FIFO, the fill after reset, the copies of the RAM rows
and prefetch slots, and the pool occupancy. cmd_stamp closes at depth 4
with lemmas that the write register holds the newest slot of its SQ, that
every other stamp row of an SQ with an accepted entry holds its newest slot,
and that the read data register holds the stamp of the waiting record. prp_segments closes with a lemma per lookup stage that ties
the chunk split formed there to the length and offset that the stage
carries. The abc pdr engine did not finish on the remaining proofs: on
``csh_cmd`` it ran for 20 minutes without a result, and earlier runs gave
15 minutes to ``csh_fetch`` and ``csh_cpl``. Induction on the whole of
``csh_fetch`` did not finish either, and fetch_ptr and fetch_ring close it
in two parts (section 2.2).
The abc bmc3 engine was slower than smtbmc with bitwuzla past step 28 on
``csh_cmd`` and past step 16 on ``csh_prp``, and the cost of each further
step roughly doubles on both, which sets the depths of cmd_owner and
prp_map. On ``csh_cpl`` it is the faster engine (section 2.1), so
cpl_records uses it.

2.1 Completion engine proofs
----------------------------

The cpl proofs check ``csh_cpl`` at four queues and eight contexts (four in
the ``_ctx4`` proofs) against a reference kept in ``csh_cpl_props``. For every CQ the reference holds the
size and base from the accepted attribute row, a tail and phase that count
the entries written since creation, and the head of the last doorbell that
was accepted. For every SQ it holds the size and CQ ID of the row that was
set up and a head copy that is one past the stamp of the newest record
taken. For every record it holds the SQ ID, CID, status and both dwords,
and every SQ has a reference list of its records in the order they were
taken. The wrapper gives CQs and SQs 2 to 4 entries, so wraps and full
queues occur within a few entries. All cpl tasks replace ``csh_ram_1r1w``
by ``csh_formal_ram_1r1w_cpl.v``, which holds the rows in flops with the
timing of the wrapper.

The properties are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 64 12

   * - Assertion
     - Property
     - Proof
   * - ``a_cq_not_full``, ``a_cq_known``
     - An entry is written only to a CQ with an accepted attribute row and
       only when (tail + 1) mod size differs from the head, so never to a
       slot that the host has not released
     - cpl_cq
   * - ``a_cq_slot``, ``a_cq_phase``
     - The entry goes to base + 16 x tail, and its phase tag is the
       reference phase, which starts at 1 and inverts at each wrap. The
       tail moves by one per entry
     - cpl_cq
   * - ``a_cq_db_done``, ``a_cq_db_verdict``
     - Each head doorbell gets one answer. It is accepted exactly when the
       value lies on the ring from the head to the tail, tail included, or
       the CQ was invalid when the doorbell was taken
     - cpl_cq
   * - ``a_cq_row``, ``a_cq_fresh``, ``a_cq_attr``, ``a_cq_parked``
     - The CQ row and attribute copy read for a post or doorbell equal the
       reference, a CQ without a row is empty in the reference, and a
       parked CQ is full in the reference
     - cpl_cq
   * - ``a_cq_owner``, ``a_sq_owner``
     - Between its read and its write a CQ or SQ row belongs to one
       operation, and the busy bits name exactly the rows in flight
     - cpl_cq
   * - ``a_sq_row``, ``a_sq_head``, ``a_sq_cq``
     - The SQ row read for a post equals the reference. An entry goes to the
       CQ of its SQ and reports as SQ head (stamp + 1) mod size of the
       newest record taken for that SQ
     - cpl_cq
   * - ``a_rec_free_once``, ``a_rec_free_sqid``
     - Each record is freed once, while held, with its own SQ ID
     - cpl_records
   * - ``a_rec_entry_once``, ``a_rec_entry_ids``, ``a_rec_entry_status``
     - A record leaves as at most one CQ entry, which carries its own SQ
       ID, CID, status and dwords
     - cpl_records
   * - ``a_rec_free_entry``
     - A record freed without a CQ entry belongs to an SQ that was deleting,
       or to a controller that was stopping, while the unit held it. A full
       CQ never drops a record
     - cpl_records
   * - ``a_rec_order``, ``a_rec_list_row``, ``a_rec_link``,
       ``a_rec_list_valid``
     - Records of one SQ are posted in the order taken. The list head and
       tail in the SQ row, the link RAM and the list valid bit agree with
       the reference list
     - cpl_records

cpl_cq is k-induction at depth 4 (smtbmc with Yices) and is unbounded.
Induction closes with lemmas that are asserted and proved with the
properties. The ``a_lemma_*`` lemmas in ``csh_cpl_formal.sv`` tie the rows
of the CQ, SQ
and attribute RAM models to the reference whenever no operation holds them,
keep the pending attribute read away from a valid copy, tie the registered
attribute write to the reference row, and give the
contents of each pipeline stage. The ``a_rec_lemma_*`` lemmas, read only by
the record induction tasks described below, number the records of each SQ
list in a shadow of the wrapper and tie the record RAM, the link RAM, the list
fields of the SQ rows, the output queue and the free register to the
reference. cpl_cq uses the free model of ``csh_ram_sp`` for the record and
link RAMs and drops the ``a_rec_*`` assertions. cpl_records and
cpl_records_cover use the model that holds every row. cpl_records drops the
assertions that cpl_cq proves (``a_cq_*``, ``a_sq_*``, ``a_lemma_*``),
which is sound because the free model allows every behaviour of the exact
one, and it does not read the record lemmas, which a bounded proof does not
need.

cpl_records is a bounded proof of depth 20 (steps 0 to 19) with abc bmc3.
The cover task cpl_records_cover reads the same wrapper with the same RAM
models and the cover guide, and shows that this depth reaches the events
that the record properties are about. The covers and the first step of
each are listed in the following table.

=====================  =================================================  ======
Cover                  Case                                               Step
=====================  =================================================  ======
``c_rec_entry``        CQ entry taken by ``csh_dma_wr``                   15
``c_rec_dropped``      Record freed without an entry                      16
``c_rec_freed``        Record freed after its CQ entry                    16
``c_rec_list_next``    Entry posted while a later record of its SQ waits  17
=====================  =================================================  ======

Within depth 20 the assertions on entries, frees and list order
(``a_rec_free_*``, ``a_rec_entry_*``, ``a_rec_order``, ``a_rec_link``) are
therefore exercised. The proof says nothing about states first reached
after step 19, such as the second wrap of a CQ (step 30 in cpl_cover) or a
list longer than the records taken by then.

The depth is set by the engine. With the record lemmas asserted, smtbmc
with Yices took 4.5 minutes for step 11 alone. Without them it reached
step 17 in 3 minutes 20 seconds, and abc bmc3 reached step 19 in 194
seconds, on a host with a load average of about 15. From step 16 on, each
further step about doubles the time of abc bmc3, so depth 21 would need
about 6 minutes more.

The record link is proved for all depths at four contexts and bounded at
eight. The induction reads the record lemmas and is split in three layers,
each assuming only what the layers before it prove. The record contents
are data that never steers the unit, so their lemmas
(``a_rec_lemma_data_*``: the record RAM rows of held contexts, the data in
the output queue and the record read for a post) are kept apart from the
list lemmas. The layers are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Layer
     - Asserted
     - Assumed
   * - CQ and SQ rows
     - ``a_cq_*``, ``a_sq_*``, ``a_lemma_*``
     - none
   * - Record lists
     - Every ``a_rec_*`` assertion and record lemma except those of the
       data layer
     - CQ and SQ rows
   * - Record data
     - ``a_rec_entry_ids``, ``a_rec_entry_status``,
       ``a_rec_lemma_data_*``
     - CQ and SQ rows, record lists

The tasks ``cq_ctx4``, ``lists_ctx4`` and ``data_ctx4`` set the wrapper
parameter ``NCTX`` to 4, so ``csh_cpl`` has four record rows and four link
rows at four queues and records name contexts below 4. ``make formal``
runs them as cpl_cq_ctx4, cpl_lists_ctx4 and cpl_data_ctx4. The CQ layer
uses Yices at depth 4, and the two record layers use Bitwuzla at depth 2.
Their cover task cpl_cover_ctx4 reaches the four record covers at the same
steps as cpl_records_cover. At four contexts every record therefore leaves as at
most one CQ entry with its own SQ ID, CID, status and dwords, in the order
of its SQ, is freed once with its own SQ, and is dropped only for a
deleting SQ or a stopping controller, for all depths. Four records make
lists of up to four on one SQ, so the list lemmas cover a post that leaves
a list of two or more behind.

At eight contexts the CQ layer is cpl_cq and the two record layers are the
tasks ``records_lists`` and ``records_data``. Their runs on this revision
(depth 2, a load average of about 16 on eight cores) are listed in the
following table together with the runs at fewer contexts.

=============  ========  =========  ===================================
Task           Contexts  Solver     Result
=============  ========  =========  ===================================
records_data   8         Bitwuzla   PASS in 48 s
records_data   8         Yices      PASS in 4.5 minutes
records_lists  8         Bitwuzla   TIMEOUT at 900 s
records_lists  8         Yices      TIMEOUT at 900 s
records_lists  8         Boolector  TIMEOUT at 900 s
records_lists  4         Bitwuzla   PASS in 55 s (the task lists_ctx4)
records_lists  4         Yices      TIMEOUT at 900 s
records_lists  2         Yices      PASS in 12 s
=============  ========  =========  ===================================

The list layer at eight contexts stayed in the solver without a
counterexample or a proof, so ``make formal`` does not run
``records_lists`` and ``records_data``, and the step from four to eight
contexts is not proved. Earlier runs of the list and data lemmas in one
task at eight contexts gave the same result with Yices (twice), Bitwuzla
and Boolector, within 840 seconds each. At depth 1 the induction step
fails at once, with a trace in which the failing lemma is already false in
its first step, so depth 2 is the smallest depth at which the lemmas
restrict the state the step starts from. abc pdr on cpl_records without
lemmas was still at frame 19 with open obligations after about 6 minutes
and was stopped.

The rules assumed by the cpl proofs are listed in section 3. Two of them are
written in ``csh_cpl_props`` and so also run in simulation:
``m_rec_free`` (a record names a context that the unit does not hold) and
``m_rec_stamp`` (the SQ of a record has been set up, and its head stamp is
not above the SQ size). The links of the requirement that every fetched
entry yields exactly one completion with its own IDs are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 26 12 26 20 16

   * - Link
     - Unit
     - Assertion proved
     - Assumption it discharges
     - Proof
   * - A record is handed over only for a context that ``csh_cpl`` does
       not hold
     - csh_cmd
     - ``a_record_once`` with ``a_pop_free``
     - ``m_rec_free`` of cpl_cq and cpl_records
     - cmd_owner, bounded at 26. The step from the two assertions to the
       rule is argued, not proved
   * - A context is freed only after its record was taken and before it
       was freed
     - csh_cpl
     - ``a_rec_free_once``
     - ``m_free_recorded`` of cmd_owner
     - cpl_lists_ctx4 at four contexts. cpl_records, bounded at 20 (first
       frees at step 16), at eight
   * - A free names the SQ of its record
     - csh_cpl
     - ``a_rec_free_sqid``
     - the ``cpl_free`` rule of fetch_bmc, for the SQ ID only
     - as above
   * - One CQ entry per record with its own SQ ID and CID, never dropped
       while the CQ is full
     - csh_cpl
     - ``a_rec_entry_once``, ``a_rec_entry_ids``, ``a_rec_free_entry``
     - requirement
     - cpl_lists_ctx4 and cpl_data_ctx4 at four contexts. cpl_records,
       bounded at 20 (first entry at step 15), at eight
   * - Head stamps lie inside the SQ and do not pass its tail
     - csh_cmd
     - none
     - ``m_rec_stamp``
     - unproved
   * - Records carry the SQ ID and CID of the fetched entry
     - csh_cmd
     - none
     - requirement
     - unproved

``csh_dma_wr`` has no proof, so no rule of it is discharged here. The rules
on the queue events, attribute rows and doorbells (driven by ``csh_qctx``
and ``csh_regs``) are assumptions of these proofs and are not proved on
those units.

The cover task cpl_cover reads the same wrapper with the cover guide, which
keeps the traces to SQs 0 and 1 and CQ 0 with 2-entry queues and fixed
record contents, and drops the assertions. A cover reached under the guide
is reachable without it. The covers and the step at which each was reached
are listed in the following table.

==========================  =============================================  ======
Cover                       Case                                           Step
==========================  =============================================  ======
``c_cq_refused``            CQ head doorbell refused                       10
``c_sq_head_wrap``          Entry after a head stamp at the last SQ slot   14
``c_rec_dropped``           Record freed without an entry                  16
``c_cq_full``               CQ found full and the entry held back          18
``c_cq_released``           Entry written to that CQ after a doorbell      23
``c_cq_second_wrap``        Entry that wraps the CQ tail a second time     30
==========================  =============================================  ======

The first entry is written at step 15, because the CQ and SQ must first be
created and their rows read and set up. The second wrap of a 2-entry CQ
needs four entries and three accepted doorbells, so it is reached at step
30, and the first entry of the third lap, with phase 1 again, would need
about five steps more. The phase of that entry is covered by the
unbounded proof, not by a cover.

cpl_cover also reaches the four record covers of the cpl_records_cover
table, at the same steps.

The run times of the eight cpl proofs are given with the other results of
``make formal`` in section 7.

Before the induction lemmas were written, abc pdr ran on cpl_cq with these
queue sizes for about 6 minutes without a result, and smtbmc bmc needed
34 seconds for step 14 alone, with the time doubling at each step, so a
bounded proof could not have reached the second wrap at step 30.

2.2 Fetch proofs
----------------

The fetch proofs run at four queues and eight contexts. fetch_bmc and
fetch_cover run the whole of ``csh_fetch`` in
``formal/csh_fetch_formal.sv``. fetch_ptr runs it with a reference model of
the staging ring in ``formal/csh_fetch_ptr_formal.sv``, and fetch_ring runs
the staging ring ``csh_fetch_ring`` alone in
``formal/csh_fetch_ring_formal.sv``. All of them replace ``csh_ram_1r1w``
by ``csh_formal_ram_1r1w.v``, which keeps every row in flops. The pick row,
the retired count row, the issued count copy and the SQ slot table of the
staging ring therefore hold what was written, and the lemmas can name their
rows. The staging RAM, which carries entry data only, returns free values.
Property 3 and the order of the staging ring are proved for all depths, and
the other fetch properties on the whole unit to depth 9.

The properties are listed in the following table. Those of
``csh_fetch_props`` are bound into ``csh_fetch`` by
``dv/chk/csh_fetch_formal_binds.sv`` and run in simulation as well. Those of
the wrapper need the host tail and the rules of the environment and run in
the proof only.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Assertion
     - Module
     - Property
   * - ``a_ptr_range``, ``a_head_ptr_tail``
     - props
     - The consumed head and the fetch pointer lie inside the queue, and
       the fetch pointer lies between the consumed head and the last tail
       read for the SQ
   * - ``a_ptr_tail``, ``a_ptr_order``
     - wrapper
     - The same order against the tail the host has written, and the last
       tail read lies between the consumed head and that tail
   * - ``a_slot_head``
     - props
     - An entry leaves the staging ring with the SQ slot at the consumed
       head of its SQ
   * - ``a_offer_submitted``, ``a_pop_submitted``
     - wrapper
     - An entry is offered on ``fetch_cmd`` or dropped only from a slot
       that the host has submitted and that has not been taken since
   * - ``a_cmd_hold``, ``a_cmd_sqid``
     - props
     - ``fetch_cmd`` holds its SQ ID, slot, sequence number and entry until
       taken, and its SQ ID names a queue
   * - ``a_idle_ring``, ``a_idle_cmd``
     - props
     - ``fetch_sq_idle`` is 0 while an entry of the SQ is in the staging
       ring or on ``fetch_cmd``
   * - ``a_row_read``, ``a_retired_read``, ``a_issued_read``
     - props
     - A row read returns the row as last written before the read cycle
   * - ``a_c2_row_fresh``, ``a_r1_retired_fresh``, ``a_r1_issued_fresh``
     - props
     - The pointer and issued count used at C2, and the counts used at R1
       after the bypass, equal the rows as they are in that cycle, so no
       write between the read and the write-back is lost
   * - ``a_issued_copy``, ``a_owed_exact``, ``a_inflight_max``,
       ``a_ready_written``
     - props
     - The issued count copy equals the issued count of the pick row, the
       owed bit is 1 exactly while the issued and retired counts differ,
       at most ``NUM_CTX`` entries of an SQ are in flight, and a row serves
       operations only once the clear after reset has written it
   * - ``a_credit_sum``, ``a_credit_pend``
     - props
     - Free credits and in-flight entries of all rows add up to
       ``NUM_CTX``, and the credits cover every pick before C2

In the wrapper a slot counts as submitted when the host tail moves over it
and as taken when the consumed head does.

The staging ring has its own properties in ``csh_fetch_ring_props``, which
the same bind file binds into ``csh_fetch_ring``. For every ring slot the
module keeps the SQ ID and the SQ slot that the reservation at C2 gave the
entry (the reservation pointer plus the position of the entry in its read),
and it checks every entry that leaves against them. The properties are
listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Statement
   * - ``m_rsv_count``
     - A reservation holds 1 to 8 entries and no more than the free slots
   * - ``a_pop_reserved``, ``a_pop_one``
     - An entry leaves or is dropped only from the reserved head slot, and
       at most one per cycle
   * - ``a_leave_empty``, ``a_drop_ready``
     - An entry leaves only while ``fetch_cmd`` is empty, and is dropped
       only while the count pipeline takes the drop
   * - ``a_offer_ids``, ``a_drop_sqid``, ``a_seq_next``
     - The offered entry carries the SQ ID and SQ slot of its own
       reservation and the next sequence number, and a drop names the SQ
       of its reservation
   * - ``a_out_hold``
     - ``fetch_cmd`` holds its fields and entry until taken
   * - ``a_used_max``, ``a_free_used``
     - At most 32 slots are in use, and the free count is the rest

``m_rsv_count`` is driven by ``csh_fetch`` itself, so fetch_bmc turns it
into an assertion.

The RAM-row properties of the per-queue state (architecture, section 3.1)
are ``a_row_read``, ``a_retired_read`` and ``a_issued_read`` for the rows
against the reference of what was written, ``a_c2_row_fresh`` and
``a_r1_*_fresh`` for the read-modify-write hazards of the pick row and the
count rows, ``a_issued_copy`` for the copy of the issued count, and
``a_owed_exact`` and ``a_ready_written`` for the owed and ready bits against
their rows.

Together with ``a_slot_head`` these make the first link of the completion
chain: every submitted entry is offered on ``fetch_cmd`` once, in slot
order, with its own SQ ID and slot, or dropped after a read error, and a
slot is offered again only after the host has submitted it again. That an
entry is offered at all is a liveness property and is not proved. The link
is listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 10 26 24 16

   * - Link
     - Unit
     - Assertion proved
     - Assumption it discharges
     - Proof
   * - An offered entry carries its own SQ ID and slot, once per
       submission, and holds until taken
     - csh_fetch
     - ``a_slot_head``, ``a_offer_submitted``, ``a_cmd_hold``,
       ``a_cmd_sqid``
     - ``fetch_cmd_sqid < NQ`` in ``csh_cmd_formal.sv`` (the only rule
       cmd_owner makes on ``fetch_cmd``)
     - fetch_bmc, to depth 9. For all depths argued from fetch_ptr and
       fetch_ring. fetch_cover reaches the first offer and the first free
   * - Entries leave the staging ring once each, in reservation order,
       with the SQ ID and SQ slot of their reservation
     - csh_fetch_ring
     - ``a_offer_ids``, ``a_drop_sqid``, ``a_pop_reserved``,
       ``a_leave_empty``, ``a_seq_next``, ``a_out_hold``
     - none yet. Its own rule ``m_rsv_count`` is proved by fetch_ptr
     - fetch_ring (unbounded)

The cmd_owner proof leaves the slot, the entry and the handshake of
``fetch_cmd`` free, so the stronger guarantee is not yet relied on by any
proof.

A Create SQ given in the cycle in which the row read of an earlier Create
SQ of the same SQ leaves is not restricted by the wrapper. A bounded run
that lacked the unit's hold on that second row read found two row reads of
one SQ in the pipeline at step 5, and a pick could then read the pointer
before the second Create SQ set it to 0. ``fetch_create_rd_req`` now waits
while the SQ is busy, and fetch_bmc checks the case with ``a_busy_ops``.

A k-induction proof needs the lemmas of ``formal/csh_fetch_formal.sv``.
They tie the request, pick and issue FIFOs, the C2 registers, the retire
bypass, the staging ring slots, the SQ slot table and the landing state to
the reference rows, the consumed heads and the tail of the host. They are
asserted in every fetch task, never assumed, and none failed in the runs
below. The sby tasks that were run on them are listed in the following
table. Each had the 840-second limit of the file.

==========  ======================================  ==================  ============================
Task        Lemmas asserted                         Engine              Result
==========  ======================================  ==================  ============================
layer_a     FIFOs, picks, C1 and C2, per-SQ flags   smtbmc yices, k=2   PASS in 2 minutes
layer_b     layer_a, staging ring, host reads       smtbmc yices, k=2   TIMEOUT
ind         all, with the properties                smtbmc yices, k=2   TIMEOUT (three runs)
ind_bw      all, with the properties                smtbmc bitwuzla     TIMEOUT
bmc_deep    all, with the properties                smtbmc yices        step 9 passed, step 10
                                                                        open after 7 minutes
bmc_props   none, properties only                   smtbmc yices        step 10 in 95 s, step 11
                                                                        open after 3 minutes
==========  ======================================  ==================  ============================

Every induction run that included the staging ring and host read lemmas
stayed in the solver without a counterexample or a proof, so the fetch
properties stay bounded. The lemma set as it stands is therefore neither
shown inductive nor shown to miss an invariant. The three ``ind`` runs were made on successive
versions of the lemma set, the last on the version in this revision. The
``prove`` (depth 4) and ``pdr`` tasks of the file were not run on this
version.

The bounded proof fetch_bmc checks the properties and the lemmas to depth
9. A run without the lemmas (``bmc_props``) passed step 10 in 95 seconds and
was still checking step 11 after 3 minutes. The first entry cannot be
offered before step 13, because the rows of the SQs are cleared after
reset, and the pick, row read, host read, two landing beats and the two
staging reads each take a cycle or more.

The cover task fetch_cover (task ``cover_offer`` of ``formal/fetch.sby``,
depth 15) reads the same wrapper without the assertions and is run by
``make formal``. It reaches ``c_offer`` at step 13 and ``c_free`` at step
14, so the first offer and the first freed context are reachable under the
rules of fetch_bmc, but fetch_bmc itself ends four steps earlier. The wrap
covers ``c_head_wrap`` and ``c_head_wrap_twice`` are left out of that task.
A run with ``c_head_wrap`` and depth 26 was still checking step 16 after 7
minutes, so no run on the whole unit reaches a wrap of the consumed head,
and fetch_bmc still misses the reachability rule for bounded proofs. The
unbounded fetch_ptr covers wraps, and its cover task reaches one at step 14
(section 5). The fetch unit tests, among them ``fetch_wrap`` and
``fetch_free_burst``, drive wraps in simulation with both property modules
bound.

The third attempt cut the unit at the staging ring, and both halves are
proved for all depths: the ring by fetch_ring and the rest of ``csh_fetch``
by fetch_ptr.

fetch_ring runs ``csh_fetch_ring`` alone in
``formal/csh_fetch_ring_formal.sv``. Reservations are free under
``m_rsv_count``, and landing beats, read errors, entry data and the ready
inputs are free, so beats may land on any slot at any time. The staging RAM
returns free values and the slot table is the flop model. One ring slot,
chosen freely, is watched, and the wrapper proves ``a_offer_ids`` and
``a_drop_sqid`` of ``csh_fetch_ring_props`` for it as ``a_watch_offer``
and ``a_watch_drop``. Because the slot is free, this holds for every slot.
The other properties of the module are proved as they stand. Induction
closes at depth 2 with three lemmas: the reserved slots are exactly those
from the head to the tail (``a_lemma_reserved``), the watched entry keeps
its SQ ID and the slot table row of the last entry of its read, less the
distance, is its SQ slot, with that row inside the reserved run
(``a_lemma_watch``), and an entry being read out stays reserved while
``fetch_cmd`` is empty and the read register holds its row
(``a_lemma_busy``). Yices and Boolector did not finish the same task in 5
minutes, and Bitwuzla finished it in 182 s.

The watched slot is a free input held equal to its own register. A flop
that only reloads itself is removed by the ``techmap`` and ``opt -fast``
steps of the abc pdr flow, so the slot would change every cycle there. The
first pdr run of the ring found a counterexample for that reason only. The
smtbmc flow keeps such a flop.

fetch_ptr runs ``csh_fetch`` in ``formal/csh_fetch_ptr_formal.sv`` with
``formal/csh_formal_fetch_ring.v`` in place of ``csh_fetch_ring``. The
reference ring keeps a count of entries per SQ and lets an entry of any SQ
with entries leave or be dropped in any cycle, with a free SQ slot and no
data. It allows every order and timing of the real ring, so the landing
rule of fetch_bmc is not needed. fetch_ptr asserts every property of
``csh_fetch_props`` but ``a_slot_head``, which needs the slot from the
ring, the lemmas of the fetch wrapper that do not name the real ring, and
the following assertions of its own.

=======================  ================================================================
Assertion                Property
=======================  ================================================================
``a_rsv_count``          ``m_rsv_count`` of the ring: a read reserves 1 to 8 entries and
                         no more than the free slots
``a_rsv_next``           A read starts at the slot after the entries of its SQ already in
                         the ring
``a_rsv_inside``         The last entry of a read lies inside the queue, after its first
                         entry, and before the tail the host has written
``a_pop_submitted``      An entry leaves or is dropped only while its SQ holds a submitted
                         entry that has not been taken
``a_ring_total``         The per-SQ counts of the ring add up to the slots in use
=======================  ================================================================

Induction closes at depth 2 with Bitwuzla, with every lemma asserted.

The halves meet at the ports of the ring. fetch_ring shows that the real
ring pops only the reserved head slot, of the SQ of its reservation, that
an entry leaves only while ``fetch_cmd`` is empty and is dropped only while
the count pipeline takes it, and one at a time. Its free count and empty
flag come from the same head and tail counts as in the reference ring.
Every run of ``csh_fetch`` is therefore a run of the design of fetch_ptr,
and the properties of fetch_ptr, property 3 among them (``a_ptr_range``,
``a_head_ptr_tail``, ``a_ptr_order``, ``a_ptr_tail``), hold for the unit at
all depths. fetch_ptr discharges ``m_rsv_count`` of fetch_ring. With the
ring order of fetch_ring and ``a_rsv_next`` and ``a_rsv_inside``, the
entries of one SQ leave with consecutive slots from the consumed head, each
submitted slot once, which is ``a_slot_head`` and ``a_offer_submitted`` for
all depths. This last step is argued, not proved by a tool. Both are still
checked by fetch_bmc to depth 9.

The runs of both halves are listed in the following table. Each ran under
the 840-second limit, at four queues and eight contexts, on a host with a
load average of about 15 on eight cores. Yices stayed in the solver on both
induction steps that Bitwuzla closed, and Boolector on the ring.

==============  =============================================  ==================  ==================================
Run             Design and lemmas                              Engine              Result
==============  =============================================  ==================  ==================================
pointer, all    ``csh_fetch`` with the reference ring, every   smtbmc yices, k=2   TIMEOUT (two runs, the first with
                lemma of the pick pipeline, rows, counts and                       a reference ring that kept the SQ
                pointers                                                           ID and slot of every slot)
pipeline        the pick pipeline and FIFO lemmas only         smtbmc yices, k=2   PASS in about 20 s
counts          row and count lemmas, pipeline lemmas          smtbmc yices, k=2   counterexample to induction at
                assumed                                                            once, closed only by the pick
                                                                                   lemmas of the pointer layer
pointers        pointer lemmas only, pipeline lemmas assumed   smtbmc yices, k=2   counterexample to induction: a
                                                                                   Create SQ needs the count lemmas
                                                                                   behind ``fetch_sq_idle``
rest            every lemma but the pipeline, which is         smtbmc yices, k=2   no result, stopped after 10
                assumed                                                            minutes
rest            as above                                       smtbmc bitwuzla     PASS in 305 s
pointer, all    as the first row                               smtbmc bitwuzla     PASS in 303 s (fetch_ptr)
pointer bmc     ``csh_fetch`` with the reference ring          smtbmc yices        step 10 in 50 s, stopped
ring            ``csh_fetch_ring``, lemmas for every slot      smtbmc yices, k=2   no result, stopped after 5
                                                                                   minutes (three versions)
ring            as above                                       smtbmc boolector    no result, stopped after 4 minutes
ring            ``csh_fetch_ring``, one watched slot           smtbmc yices, k=2   no result, stopped after 5 minutes
ring            as above                                       smtbmc bitwuzla     PASS in 182 s (fetch_ring)
ring            ``csh_fetch_ring``, properties only            abc pdr             TIMEOUT, 5 outputs proved
ring bmc        ``csh_fetch_ring``, one watched slot           smtbmc yices        step 5 in 40 s (Bitwuzla: step 7
                                                                                   in 23 s), stopped
==============  =============================================  ==================  ==================================

The pointer half does not split into smaller layers than the pipeline and
the rest, which was tried before Bitwuzla closed the whole. Row and count
lemmas need the freshness of the pointer and issued count at C2,
which rests on the pick lemmas, and the pointer lemmas need the count
lemmas, because a Create SQ is allowed only while ``fetch_sq_idle`` is 1.
None of the runs found a counterexample to a property.

The run times of the six fetch proofs are given with the other results of
``make formal`` in section 7.

3 Assumptions
=============

Every proof assumes the following:

* reset is low in the first cycle only,
* queue and context numbers on inputs are below 4 and 8,
* the valid inputs modelled by the wrapper are low while reset is low.

The further rules of each proof are listed in the following table. Section
4 shows which ``m_*`` rules another proof asserts.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Proof
     - Rules assumed
   * - fetch_bmc
     - An SQ has 1 to 16 entries and is created only while it is invalid
       and ``fetch_sq_idle`` is 1. Its tail is 0 after reset and creation, and otherwise moves
       forward from the old tail without reaching the consumed head, inside
       the queue, in any cycle. The SQ tail read returns, one cycle after
       the pick, the tail of that cycle. Queue rows come back in request
       order, one per accepted request, with the size of the queue they were
       read for. A read beat lands only on a half slot of an accepted SQ
       read that has not landed yet. ``cpl_free`` names an SQ only while an
       entry of that SQ has left on ``fetch_cmd`` and is not yet freed.
       Doorbell events, valid and deleting bits, arbitration settings, the
       enable, ``fetch_hrd_ready`` and ``fetch_cmd_ready`` are free.
   * - fetch_ptr, fetch_ptr_cover
     - As fetch_bmc, without the rule on landing beats, which the reference
       ring ignores.
   * - fetch_ring, fetch_ring_cover
     - ``m_rsv_count``: a reservation holds 1 to 8 entries and no more than
       the free slots. Its SQ ID and pointer, the landing beats with their
       slot, half, error and data, ``fetch_cmd_ready`` and the drop ready
       are free. The watched slot is a free constant.
   * - dma_rd_tags
     - ``m_free_open``: a tag is released by the landing logic only while
       its read is outstanding on AR. Request inputs from fetch, PRP and the
       chunk mover are free.
   * - dma_rd_cover
     - As dma_rd_tags, narrowed further for the cover only: data requests
       are always valid, fetch and PRP reads are valid exactly while 28 data
       reads are open, AR is always ready, no tag is released and request
       fields are 0. A cover reached under these rules is reachable under
       the rules of dma_rd_tags.
   * - dma_rd_split
     - ``m_in_*``: a chunk with data is at most 4096 bytes long, segment 0
       is not longer than the chunk and ends inside its page, and when a
       second segment exists segment 0 ends at the page boundary and
       segment 1 fits in its page. Grants, landing events and the request
       queue are free.
   * - cmd_owner
     - ``m_free_recorded``: ``cpl_free`` names a context only after its
       completion record was taken and before it was freed.
       ``m_fetch_sqid``, ``m_free_sqid``: SQ numbers on ``fetch_cmd`` and
       ``cpl_free`` are below 4. ``m_free_ctx``, ``m_slot_ctx``,
       ``m_done_ctx``, ``m_fwdma_ctx``, ``m_fwcpl_ctx``, ``m_ret_ctx``:
       context numbers on the free, back-end, firmware and return inputs
       are below 8 while their valid is asserted. Otherwise slots, dones,
       chunk returns, firmware DMA requests and firmware completions are
       free, so stray and repeated ones reach the owner checks, and
       ``fetch_cmd`` may change its fields while it waits. The mailbox
       handshake is that of a firmware-bound dispatch (``prp_mbox_valid``
       is ``cmd_disp_valid`` with ``cmd_disp_fw``, ``prp_mbox_ready`` is
       ``cmd_disp_ready``), as csh_prp passes it.
   * - cmd_freelist
     - ``m_pop_head``: the parser pops only while the head is valid.
       ``m_free_held``: a context below 8 is freed only while it is out of
       the pool. The wrapper adds ``a_lemma_store``, which says that the
       proof model of the list RAM and the prefetch slots hold what the
       property module recorded as written, for the rows and slots that
       hold entries.
   * - cmd_stamp
     - ``m_alloc_sqid``: an accepted entry names an SQ below 4.
       ``m_rec_accepted``: a record names an SQ below 4 with an accepted
       entry, possibly the one accepted in the same cycle. Record data and
       ``cmd_cpl_ready`` are free. The wrapper adds ``a_lemma_rows``,
       ``a_lemma_write`` and ``a_lemma_read`` on the flops of the RAM model
       and the write register.
   * - all cpl proofs (section 2.1)
     - A CQ has 2 to 4 entries and is created only while it is invalid, the
       unit holds no record and its pipeline is empty. An SQ is created only
       while it holds no record and is not in the pipeline. Attribute rows
       come back one per accepted request with the size of the CQ read, an
       SQ size of 2 to 4 entries and a valid CQ ID, and with free bases.
       A head doorbell names a valid CQ and a value not above its size
       field, as the register file checks, and is otherwise free, so values
       beyond the posted entries reach the unit's own check.
       ``m_rec_free``: a record names a context that the unit does not
       hold. ``m_rec_stamp``: its SQ has been set up and its head stamp is
       not above the SQ size. Slot and sequence number are free. Deleting
       bits, stop, the CQ valid bits and the ready inputs are free.
   * - prp_segments
     - ``m_nbytes_max``, ``m_take_open``: a chunk is taken only while the
       pipeline is open and is at most 4096 bytes long. Each stage carries
       its own copy of the chunk length. Pointer rows, list windows, the
       chained pointer and the pending entry fields read by S5 are free.
   * - prp_map
     - ``cmd_disp`` and ``cmd_chunk`` hold valid and payload until ready.
       Chunks are at most 4096 bytes long and transfers at most 256 KiB.
       One context, chosen freely, is watched: its chunks are hardware
       chunks that come after its dispatch and never while a new dispatch
       of it waits, chunk k lies inside the transfer and is
       min(4096, L - 4096k) bytes long with total length L of 1 byte to
       256 KiB, and it is
       dispatched again only when none of its chunks is in the walker. No
       other context sends dispatches or chunks, and rows of other contexts
       read back free values. PRP1, PRP2 and the list values lie below
       16 MiB. Host memory answers one list read at a time with its beats in
       order and a free error bit, and every qword holds a page address that
       differs for every qword address.
   * - prp_map chain_cover
     - As prp_map, narrowed further for the cover only: every ready and the
       host are always high with no error, host memory is fixed, context 0
       is dispatched once with a 16 KiB transfer, PRP1 at 1000h and PRP2
       at 2FF0h, and chunk 2 of it follows at once.

4 End-to-end properties
=======================

Two requirements span several units: every fetched entry yields exactly one
completion with its own command and queue IDs (property 1), and PRP ranges
cover the transfer length exactly with no overlap (property 4). Each is
proved as a chain of unit proofs. A rule that one unit's proof assumes on
an input driven by another unit of the block is proved as an assertion on
the driving unit. Rules on the block's external ports stay assumptions and
are listed in section 4.3.

4.1 Entry to completion
-----------------------

The following table lists the links of property 1 from ``csh_fetch``
through ``csh_cmd`` and ``csh_cpl`` to the CQ entry write of
``csh_dma_wr``. The assumption column names the ``m_*`` rule, or the
wrapper rule, that the assertion discharges in the proof relying on it.
The depths of fetch_bmc and cpl_records are given in section 2.

.. list-table::
   :header-rows: 1
   :widths: 14 12 30 26 18

   * - Link
     - Unit
     - Assertion proved
     - Assumption it discharges
     - Proof
   * - fetch to cmd
     - csh_fetch
     - ``a_cmd_sqid``: an offered entry names an SQ below 4.
       ``a_cmd_hold``: an offered entry keeps valid and fields until taken
     - ``m_fetch_sqid`` of cmd_owner. cmd_owner does not assume the hold
     - fetch_bmc. ``a_cmd_sqid`` also fetch_ptr, ``a_cmd_hold`` also
       fetch_ring as ``a_out_hold``
   * - fetch to cmd
     - csh_fetch
     - ``a_slot_head``, ``a_ptr_range``: an entry carries the slot at the
       consumed head of its SQ, inside the queue
     - none in csh_cmd, which passes the slot on. Used by the stamp link
       below
     - fetch_bmc. ``a_ptr_range`` also fetch_ptr (unbounded), and
       ``a_slot_head`` argued from fetch_ptr and fetch_ring (section 2.2)
   * - ring to cmd
     - csh_fetch_ring
     - ``a_offer_ids``, ``a_pop_reserved``: entries leave in reservation
       order with the SQ ID and SQ slot of their reservation
     - none. Rests on ``m_rsv_count``, which fetch_ptr proves as
       ``a_rsv_count``
     - fetch_ring (unbounded)
   * - accept to context
     - csh_cmd
     - ``a_accept_pop``, ``a_pop_head``: an accepted entry takes the head
       of the free list in the same cycle, and the head is valid
     - ``m_pop_head`` of cmd_freelist
     - cmd_owner (bounded, 26)
   * - exclusive context
     - csh_cmd_freelist
     - ``a_pop_pool``: the popped context is in the pool
     - none. Restated on the whole unit as ``a_pop_free``
     - cmd_freelist (unbounded), cmd_owner (bounded, 26)
   * - one record per entry
     - csh_cmd
     - ``a_record_once``: at most one record per allocation.
       ``a_record_sqid``, ``a_record_cid``, ``a_record_slot``: the record
       carries the SQID, CID and slot of the accepted entry, on every path
       (hardware, firmware, abort, failed check)
     - ``m_rec_free`` of cpl_records, together with ``a_pop_free`` and
       ``m_free_recorded``: a record names a context that csh_cpl does not
       hold
     - cmd_owner (bounded, 26)
   * - records to stamp
     - csh_cmd
     - ``a_stamp_row_valid``: a record reaches the stamp only for an SQ
       below 4 with an accepted entry
     - ``m_rec_accepted`` of cmd_stamp
     - cmd_owner (bounded, 26)
   * - entries to stamp
     - csh_fetch
     - ``a_cmd_sqid``
     - ``m_alloc_sqid`` of cmd_stamp, through the parser by wiring
     - fetch_bmc, fetch_ptr
   * - SQ head stamp
     - csh_cmd_stamp
     - ``a_stamp_head``, ``a_stamp_record``: the stamp is the newest slot
       accepted on the record's SQ when the record loads, and the record
       leaves unchanged
     - ``m_rec_stamp`` of cpl_records, for the stamp value, together with
       ``a_ptr_range`` of csh_fetch. The part of ``m_rec_stamp`` that says
       csh_cpl knows the SQ is not proved by these proofs
     - cmd_stamp (unbounded)
   * - frees back to cmd
     - csh_cpl
     - ``a_rec_free_once``, ``a_rec_free_sqid``: a context is freed once
       per record, with the SQ of its record
     - ``m_free_recorded``, ``m_free_ctx``, ``m_free_sqid`` of cmd_owner
       and ``m_free_held`` of cmd_freelist
     - cpl_lists_ctx4 (four contexts), cpl_records (bounded, 20)
   * - record to CQ entry
     - csh_cpl
     - ``a_rec_entry_once``, ``a_rec_entry_ids``, ``a_rec_entry_status``:
       one CQ entry per record, carrying its SQID, CID, status and dwords
     - requirement
     - cpl_lists_ctx4 and cpl_data_ctx4 (four contexts), cpl_records
       (bounded, 20)
   * - CQ entry to host
     - csh_dma_wr
     - none
     - unproved. The entry handed to ``csh_dma_wr`` reaches host memory at
       its address unchanged, which is covered by simulation only
     - none

``a_record_once`` bounds the records of an allocation from above. That
every accepted entry is completed at all is a liveness property, which
these safety proofs do not show. It is covered by the reference model in
simulation. The links between csh_cmd and csh_cpl rely on each other
(``m_free_recorded`` in cmd_owner and ``m_rec_free`` in cpl_records),
which is sound because each assertion at a cycle rests only on what the
other unit guarantees at earlier cycles.

4.2 PRP ranges
--------------

The following table lists the links of property 4 from the dispatched
command through ``csh_cmd`` and ``csh_prp`` to the read and write movers.

.. list-table::
   :header-rows: 1
   :widths: 14 12 30 26 18

   * - Link
     - Unit
     - Assertion proved
     - Assumption it discharges
     - Proof
   * - cmd to prp
     - csh_cmd
     - ``a_disp_hold``, ``a_chunk_hold``: a dispatch and a chunk keep valid
       and fields until taken
     - handshake rules of the prp_map wrapper
     - cmd_owner (bounded, 26)
   * - cmd to prp
     - csh_cmd
     - ``a_chunk_total``, ``a_chunk_inside``, ``a_chunk_nbytes``,
       ``a_disp_len``: chunk k of a hardware command carries L, lies inside
       it and is min(4096, L - 4096k) bytes long, with L at most 256 KiB
     - chunk rules of the watched context in the prp_map wrapper. The
       wrapper also requires L to be non-zero, so a Flush, which carries
       length 0 and has no chunks, is not dispatched in prp_map
     - cmd_owner (bounded, 26)
   * - cmd to prp
     - csh_cmd
     - none
     - unproved. Chunks of a context come only after its dispatch, and a
       context is dispatched again only after all of its chunks have left
       csh_prp. Both follow from context ownership and the slot counting of
       the tracker, given that chunk returns come only for chunks sent, but
       no proof shows them
     - none
   * - prp host pages
     - csh_prp
     - ``a_map_seg0_addr``, ``a_map_seg0_len``, ``a_map_seg1_addr``,
       ``a_map_prp2_offset``: the segments name the host pages of the chunk
       per PRP1, PRP2, the list and the chained list page
     - requirement
     - prp_map (bounded, 16)
   * - pending store to lookup
     - csh_prp
     - ``m_nbytes_max``, ``m_take_open`` as assertions
     - the same rules of prp_segments
     - prp_map (bounded, 16)
   * - segment shape
     - csh_prp_lookup
     - ``a_seg_*``, ``a_nbytes_max``
     - ``m_in_*`` of dma_rd_split, passed through ``csh_dma`` by wiring
     - prp_segments (unbounded)
   * - reads of a chunk
     - csh_dma_rd_chunk
     - ``a_step_*``: the reads start at byte 0, follow on without gap or
       overlap, stay inside a page and the segment and end at the chunk
       length
     - requirement
     - dma_rd_split (unbounded)
   * - read queue to AR
     - csh_dma_rd_tag
     - none
     - unproved. A read leaves the request queue and is issued on AR with
       the same address and length
     - none
   * - host writes of a Read
     - csh_dma_wr
     - none
     - unproved. The write path of Read commands is covered by simulation
       only
     - none

Firmware DMA chunks take their length from firmware and are outside the
chain.

4.3 Assumptions left standing
-----------------------------

The following rules are made on values that come from the block's
external ports and pass through ``csh_be`` and ``csh_fw`` unchanged, so
they stay assumptions. At full size every context field is 8 bits wide for
256 contexts, so these range rules hold by width there and matter only at
the proof size.

==================================  =======================  ==========================================
Rule                                Source                   Statement
==================================  =======================  ==========================================
``m_slot_ctx``, ``m_done_ctx``      back end, csh_be         Slot and done name a context below 8
``m_fwdma_ctx``, ``m_fwcpl_ctx``    firmware APB, csh_fw     DMA request and completion name a context
                                                             below 8
==================================  =======================  ==========================================

Two rules on inputs driven by units of the block are not proved.
``m_ret_ctx`` of cmd_owner (a chunk return from ``csh_dma`` names a context
below 8) holds by width at full size only. The prp_map wrapper answers list
reads one at a time with beats in order, which stands for ``csh_dma_rd``
and is not proved.

5 Reachability
==============

Cover points in the wrappers and property modules show that the rules leave
the cases of interest reachable. The cmd, cmd_freelist, cmd_stamp, prp_map
and dma_rd proofs have cover tasks with the same wrapper, which ``make
formal`` runs and which pass only when every cover point is reached within
the depth. The cmd cover task removes the assertions before the search,
because cmd_owner checks them, so it searches under the assumptions alone.
The first step at which each cover point was reached is listed in the
following table.

=========================  ==============  ===================================================  ======
Cover                      Task            Case                                                 Step
=========================  ==============  ===================================================  ======
``c_stray``                cmd_cover       Stray firmware completion reported                   19
``c_record``               cmd_cover       Completion record taken                              22
``c_free``                 cmd_cover       Context freed by ``cpl_free``                        23
``c_chunk``                cmd_cover       Chunk of a dispatched hardware command offered       24
``c_fw_completion``        cmd_cover       Record of a firmware context taken                   25
``c_record_hw``            cmd_cover       Record of a hardware command taken                   25
``c_record_fw``            cmd_cover       Record of a firmware command taken                   25
``c_record_aborted``       cmd_cover       Record with Command Abort Requested taken            22
``c_record_failed``        cmd_cover       Record of a failed command taken                     22
``c_reuse``                cmd_cover       Freed context allocated again                        31
``c_mbox_wait_alone``      cmd_cover       Firmware-bound entry waits for the mailbox as the    27
                                           only context held by the hardware path
``c_row_check``            cmd_cover       Row of an allocated context read for an operation    23
``c_bypass``               freelist cover  Freed context goes straight into the prefetch        14
``c_reuse``                freelist cover  Context popped a second time                         15
``c_pool_empty``           freelist cover  Every context held                                   20
``c_stamp_hit``            stamp cover     Record loads while its SQ row is written             2
``c_stamp_back``           stamp cover     Record loads while the previous one leaves           3
``c_stamp_overwrite``      stamp cover     Row of a waiting record written again                3
``c_stamp_wr_hit``         stamp cover     Record loads in the cycle of the registered row      3
                                           write of its SQ
``c_stamp_both_hit``       stamp cover     Record loads beside an acceptance and the            3
                                           registered write of its SQ
``c_data_limit``           dma_rd_cover    28 tags hold data reads                              57
``c_all_busy``             dma_rd_cover    All 32 read tags busy                                65
``c_map_direct``           prp_map_cover   Chunk with segment 1 on PRP2                         11
``c_map_list``             prp_map_cover   Chunk resolved from a list entry after a list read   17
``c_map_chain``            chain_cover     Chunk resolved from the chained list page            30
``c_split_next_chunk``     dma_rd_split    Chunk loaded while the last read of the previous     4
                                           one waits for the queue
``c_split_two_segments``   dma_rd_split    Chunk split over two segments ends                   5
``c_split_full_page``      dma_rd_split    4096-byte chunk split into reads ends                10
``c_two_segments``         prp             Chunk resolved into two segments                     8
``c_offer``                fetch_cover     Entry taken on ``fetch_cmd``                         13
``c_free``                 fetch_cover     Last entry of SQ 0 in flight is freed                14
``c_head_wrap``            fetch           Consumed head of SQ 0 wraps to 0                     none
``c_head_wrap_twice``      fetch           Consumed head of SQ 0 wraps a second time            none
``c_offer``                ptr cover       Entry taken on ``fetch_cmd``, reference ring         8
``c_free``                 ptr cover       Last entry of SQ 0 in flight is freed                9
``c_head_wrap``            ptr cover       Consumed head of SQ 0 wraps to 0                     14
``c_drop``                 ring cover      Entry dropped after a read error                     4
``c_ring_full``            ring cover      Every ring slot reserved                             6
``c_offer_inside``         ring cover      Entry that is not the last of its read leaves        6
``c_offer``                ring cover      Entry taken on ``fetch_cmd``                         7
=========================  ==============  ===================================================  ======

The tag unit issues one AR every other cycle, so 28 data reads need at
least 56 cycles and 32 reads at least 64. With free inputs the cover task
did not get past step 55 in 7 minutes, so dma_rd_cover narrows its inputs
to one steady stream (section 3) and reaches both points at depth 70.

The context proof cmd_owner runs to depth 26, so the whole unit is checked
up to the first record, free and firmware record (steps 22 to 25) but not
up to the reuse of a context at step 31. A context is allocated, completed,
freed and allocated again only in cmd_cover. Exclusive allocation is
proved for all depths by cmd_freelist, whose cover task reaches a second
pop of the same context at step 15. The chained list case is reached by the
chain_cover task of prp_map at step 30 under the narrowed rules of section
3, while prp_map itself stops at depth 16, before the first list-resolved
chunk at step 17. The cover steps of the dma_rd_split and prp tasks, and the wrap covers
of the fetch task, come from separate runs of their cover tasks, which are
not part of ``make formal``. The ptr cover task (fetch_ptr_cover) runs with
the reference ring, whose entries may leave as soon as they are reserved,
so its steps come earlier than in the unit. It shows that fetch_ptr covers
offers, frees and wraps of the consumed head, and it is not a cover of the
real ring. The cover points of cpl_cover and cpl_records_cover, which
``make formal`` runs, are listed in section 2.1.

6 Assertions in simulation
==========================

The bind files of section 1 are listed in ``dv/chk/csh_units.f`` and in the
file lists of the cmd, prp, dma_rd and cpl unit tests, so the properties of
``csh_cmd``, ``csh_cmd_freelist``, ``csh_cmd_stamp``, ``csh_prp_lookup``,
``csh_dma_rd_tag``, ``csh_dma_rd_chunk`` and ``csh_cpl``, with their ``m_*``
rules, run in every unit test of those units and in every top-level test.
The property modules use no sequence operator, so nothing in them is beyond
what Verilator checks.

The occupancy lemma of ``csh_cmd_freelist_props`` compares every pool
context with every list entry, which is quadratic in the pool size, so it
is built only for pools of up to 16 contexts. It runs in the unit test
``cmd_small`` (8 contexts) and in the proof, and not at full size. The
other lemmas of the free list run at every size.

The following are not run in simulation:

* The ``a_map_*`` assertions of prp_map. They compare against a host memory
  whose qwords are a fixed function of their address, which holds only in
  the proof.
* ``a_lemma_store`` of cmd_freelist and ``a_lemma_rows``,
  ``a_lemma_write`` and ``a_lemma_read`` of cmd_stamp, which name flops of
  the proof models of the RAMs and the prefetch.
* The cover points and rules written in the wrappers themselves.
* The ``a_lemma_*`` and ``a_rec_lemma_*`` lemmas of the cpl proofs. They
  name rows of the RAM models and the shadow lists of the wrapper, which
  exist only in the proof.
* The lemmas of ``formal/csh_fetch_formal.sv``. They name the host tail,
  the landing and free rules of the environment and the flop rows of the
  RAM model, none of which exist in a test.
* The assertions and lemmas of ``formal/csh_fetch_ptr_formal.sv``, for
  the same reasons, and because they name the counts of the reference ring.
* ``a_watch_offer``, ``a_watch_drop`` and the ``a_lemma_*`` lemmas of
  ``formal/csh_fetch_ring_formal.sv``, which follow the watched slot and
  name the slot table rows of the RAM model. In simulation
  ``a_offer_ids`` and ``a_drop_sqid`` check every slot instead.

``csh_fetch_props`` and ``csh_fetch_ring_props`` are bound by
``dv/chk/csh_fetch_formal_binds.sv``, which is listed in
``dv/chk/csh_units.f`` and in the file list of the fetch unit tests. The
ring properties keep the IDs of every ring slot, so simulation checks the
IDs of every entry that leaves the ring. In simulation the last tail read at a pick stands for the host tail,
and the checker learns each SQ size from its first row read after creation.

7 Results
=========

The results of the last run of ``make formal FORMAL_JOBS=2`` (Yosys 0.69,
SBY 0.68, Yices 2.7.0, Bitwuzla 0.8.2), on the RTL of this revision, are
listed in the following table. The run was the formal step of ``.ci/run`` in
a clean clone on an eight-core host, beside the simulation steps of the same
run. It ended with ``formal: 27 passed, 0 failed`` after 973 seconds. The
elapsed time of a row is the wall time that SymbiYosys reports for its task,
and the process time is the processor time of its tools.

==================  ==================  =========  ======  ===========  ===========
Proof               Engine              Depth      Result  Elapsed (s)  Process (s)
==================  ==================  =========  ======  ===========  ===========
cmd_cover           smtbmc cover        34         PASS    357          181
cmd_owner           smtbmc bmc          26         PASS    119          55
cmd_freelist        smtbmc k-induction  unbounded  PASS    235          131
cmd_freelist_cover  smtbmc cover        30         PASS    7            2
cmd_stamp           smtbmc k-induction  unbounded  PASS    <1           <1
cmd_stamp_cover     smtbmc cover        12         PASS    <1           <1
prp_map             smtbmc bmc          16         PASS    221          214
prp_map_cover       smtbmc cover        18         PASS    100          101
prp_chain_cover     smtbmc cover        32         PASS    54           50
prp_segments        smtbmc k-induction  unbounded  PASS    2            2
fetch_ptr           smtbmc k-induction  unbounded  PASS    195          167
fetch_ring          smtbmc k-induction  unbounded  PASS    77           77
fetch_bmc           smtbmc bmc          9          PASS    44           46
fetch_cover         smtbmc cover        15         PASS    19           20
fetch_ring_cover    smtbmc cover        16         PASS    2            2
fetch_ptr_cover     smtbmc cover        15         PASS    18           18
cpl_records         abc bmc3            20         PASS    175          130
cpl_records_cover   smtbmc cover        20         PASS    9            10
cpl_cover           smtbmc cover        40         PASS    120          111
cpl_cq              smtbmc k-induction  unbounded  PASS    25           25
cpl_cq_ctx4         smtbmc k-induction  unbounded  PASS    26           26
cpl_lists_ctx4      smtbmc k-induction  unbounded  PASS    29           29
cpl_data_ctx4       smtbmc k-induction  unbounded  PASS    18           18
cpl_cover_ctx4      smtbmc cover        20         PASS    9            9
dma_rd_tags         smtbmc k-induction  unbounded  PASS    15           15
dma_rd_split        smtbmc k-induction  unbounded  PASS    18           18
dma_rd_cover        smtbmc cover        70         PASS    23           25
==================  ==================  =========  ======  ===========  ===========

Every task ended within half of the limit in its sby file. The longest
three, prp_map, cmd_freelist and cmd_cover, took 221 to 357 seconds of their
840.

No counterexample to a property was found by any run. The depths were set
by earlier runs on the same host at load averages of 20 to 35. cmd_owner at
depth 28 reached its 840-second limit while checking step 26, so its depth
is 26. On the previous revision, before the stamp and count changes of
csh_cmd, the task ``owner_deep`` of ``formal/cmd.sby`` (depth 31), run alone
by ``sby`` at a load average of about 17, found no counterexample up to step 29 and reached the limit while
checking step 30, one step before the first reuse of a context. prp_map found no counterexample up to step 16 and reached the limit
at step 17, so its depth is 16. cpl_records stops at depth 20, which covers
its cover events, because each further step about doubles its time
(section 2.1). cmd_cover with all assertions in it reached
its limit at step 31, so the task keeps the cover points only, and
cmd_owner checks the assertions. dma_rd_cover needs 70 steps because the
tag unit issues one AR every other cycle, and it passes only with the
narrowed rules of section 3. The covers reached by each cover task and
their steps are given in section 5.

8 Not proved
============

The following parts of the requirement list are not proved by these runs:

* Every fetched entry yields exactly one completion with its own command
  and queue IDs. The chain of section 4.1 shows at most one record per
  accepted entry, with its own IDs, within the bounded depth of cmd_owner
  only. The record link of csh_cpl (one CQ entry per record with its own
  SQ ID and CID, and one free per record) is unbounded at four contexts
  only. At eight contexts it is proved by cpl_records to depth 20, which
  covers the first CQ entry (step 15), the first frees (step 16) and a
  post that follows a list link (step 17), because the list layer of its
  induction did not finish there (section 2.1). Nothing proves that every
  entry is completed at all, nor that
  the CQ entry reaches host memory. The first link, from a submitted entry
  to its offer on ``fetch_cmd``, is checked on the whole unit by fetch_bmc
  to depth 9 only, before the first offer at step 13 that fetch_cover
  reaches. For all depths its parts are proved by fetch_ptr and fetch_ring,
  and the step from them to the slot of each offered entry is argued
  (section 2.2).
* The links marked unproved in section 4.
* The fetch, completion, context and PRP map proofs are bounded at the
  depths in section 2. They say nothing about states first reached later,
  for example a queue of more than 16 entries. cmd_owner (depth 26) ends
  before the first reuse of a context at step 31, and prp_map (depth 16)
  before the first list-resolved chunk at step 17, so neither reaches the
  event its property is mainly about. Both are misses against the goal of
  reaching those events. Only exclusive allocation on the free list is
  proved for all depths (cmd_freelist).
* The SQ head property (property 3) is proved by fetch_ptr for queues of
  up to 16 entries, so the 4 KiB page limit of an SQ read is never the
  smallest limit in the proof. It holds for the unit through the argument
  of section 2.2 that the reference ring allows every run of the real ring.
* ``m_free_open`` of dma_rd_tags is not proved against
  ``csh_dma_rd_land``. It is checked in simulation.
* prp_map serves one list read at a time, sends traffic for the watched
  context only and keeps host addresses below 16 MiB, so overlapping list
  reads, traffic of other contexts in the pending store and the upper
  address bits are not explored. Dispatches of length 0 (Flush) and
  firmware dispatches of the watched context are not explored. The
  chained list case is reached only by the narrowed cover task, not by the
  bounded proof.
* The cpl proofs give CQs and SQs 2 to 4 entries, so CQs whose entries
  span more than one 4 KiB page, and the address carry into the base, are
  not explored. Within that range cpl_cq is unbounded.
* Resets other than the first cycle are not explored.
