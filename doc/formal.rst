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
``formal/csh_dma_rd_split_props.sv``). For ``csh_cmd``, ``csh_prp_lookup``,
``csh_dma_rd_tag``, ``csh_dma_rd_chunk`` and ``csh_cpl`` they are bound by the bind files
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
``csh_formal_ram_sp.v``        None, every read returns a free value       fetch proofs, cpl_cq,
                                                                           cpl_cover
``csh_formal_ram_sp_exact.v``  Every row in flops                          cmd_owner, cpl_records
``csh_formal_ram_sp_watch.v``  One row at a symbolic address in flops,     prp_map
                               every other row reads a free value
=============================  ==========================================  ========================

``csh_ram_1r1w`` is used unchanged, except in the cpl proofs (section 2.1).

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
   * - fetch_head_tail
     - csh_fetch
     - Consumed head and fetch pointer of every SQ stay inside the queue,
       and the fetch pointer never passes the tail, nor the head the fetch
       pointer (``a_ptr_range``, ``a_head_ptr_tail``)
     - smtbmc bmc
     - 10
   * - fetch_inflight
     - csh_fetch
     - ``fetch_sq_idle`` is never 1 while an entry of that SQ is reserved
       in the staging ring or offered on ``fetch_cmd`` (``a_idle_ring``,
       ``a_idle_cmd``)
     - smtbmc bmc
     - 10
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
     - A context leaves the free list only while free, gets one completion
       record per allocation, and a firmware completion passes the owner
       check only for a context allocated to firmware and not yet completed
       (``a_pop_free``, ``a_record_once``, ``a_fwcpl_owner``,
       ``a_fwcpl_after_disp``, ``a_disp_owner``). Chunk k of a dispatched
       hardware command carries the dispatched length L and covers bytes
       4096k to min(4096(k + 1), L) (``a_chunk_total``, ``a_chunk_inside``,
       ``a_chunk_nbytes``)
     - smtbmc bmc
     - 28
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
     - smtbmc bmc
     - 12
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
     - 18
   * - cmd_cover, prp_map_cover, cpl_cover
     - as above
     - Every cover point of the wrapper is reached within the depth (section
       5)
     - smtbmc cover, bitwuzla (cpl: yices)
     - 31, 18, 40

A bounded proof shows that no counterexample exists within the stated
number of cycles after reset and is not a proof for longer runs. The
k-induction proofs close with the lemmas ``a_lemma_*`` and
``a_count_exact``, which are asserted and proved with the property, never
assumed. The abc pdr engine did not finish on the remaining proofs: on
``csh_cmd`` it ran for 20 minutes without a result, and earlier runs gave
15 minutes to ``csh_fetch`` and ``csh_cpl``. Induction on
``fetch_inflight`` failed from unreachable states of the staging pipeline.
The abc bmc3 engine was slower than smtbmc with bitwuzla past step 28 on
``csh_cmd`` and past step 16 on ``csh_prp``, and the cost of each further
step roughly doubles on both, which sets the depths of cmd_owner and
prp_map.

2.1 Completion engine proofs
----------------------------

The cpl proofs check ``csh_cpl`` at four queues and eight contexts against a
reference kept in ``csh_cpl_props``. For every CQ the reference holds the
size and base from the accepted attribute row, a tail and phase that count
the entries written since creation, and the head of the last doorbell that
was accepted. For every SQ it holds the size and CQ ID of the row that was
set up and a head copy that is one past the stamp of the newest record
taken. For every record it holds the SQ ID, CID, status and both dwords,
and every SQ has a reference list of its records in the order they were
taken. The wrapper gives CQs and SQs 2 to 4 entries, so wraps and full
queues occur within a few entries. All three tasks replace ``csh_ram_1r1w``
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
keep the pending attribute read away from a valid copy, and give the
contents of each pipeline stage. The ``a_rec_lemma_*`` lemmas, read only by
cpl_records, number the records of each SQ list in a shadow of the wrapper
and tie the record RAM, the link RAM, the list fields of the SQ rows, the
output queue and the free register to the reference. cpl_cq uses the free
model of ``csh_ram_sp`` for the record and link RAMs and drops the
``a_rec_*`` assertions. cpl_records uses the model that holds every row.
It assumes the assertions that cpl_cq proves (``a_cq_*``, ``a_sq_*``,
``a_lemma_*``), which is sound because the free model allows every
behaviour of the exact one.

cpl_records is not unbounded. Its k-induction task (``records_prove``,
depth 2) passed the base case, but the induction step was still undecided
when the 840-second limit was reached, in two runs with Yices on a host
with a load average of about 36 (the second with the cpl_cq assertions
assumed) and in one run each with Bitwuzla and Boolector. Every
counterexample to induction found before that was removed by a lemma, and
the lemmas are kept. ``make formal`` therefore runs the bounded task
``records_bmc`` at depth 12, the deepest that finished in a few minutes on
that host (step 11 alone took 4.5 minutes). This is a miss: in the cover
traces the first CQ entry is written at step 15 and the first free follows
at step 16 (a cover run without the guide also found the first full CQ
at step 18), so
within depth 12 the assertions on entries and frees (``a_rec_free_*``,
``a_rec_entry_*``, ``a_rec_order``) are never exercised, and only the list
properties of the records taken are checked. The entry and free properties
are checked in simulation by the binds of section 6.

The rules assumed by both proofs are listed in section 3. Two of them are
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
     - cmd_owner, bounded at 28. The step from the two assertions to the
       rule is argued, not proved
   * - A context is freed only after its record was taken and before it
       was freed
     - csh_cpl
     - ``a_rec_free_once``
     - ``m_free_recorded`` of cmd_owner
     - unproved (cpl_records at depth 12 reaches no free)
   * - A free names the SQ of its record
     - csh_cpl
     - ``a_rec_free_sqid``
     - the ``cpl_free`` rule of fetch_head_tail and fetch_inflight, for the
       SQ ID only
     - unproved (as above)
   * - One CQ entry per record with its own SQ ID and CID, never dropped
       while the CQ is full
     - csh_cpl
     - ``a_rec_entry_once``, ``a_rec_entry_ids``, ``a_rec_free_entry``
     - requirement
     - unproved (cpl_records at depth 12 reaches no entry)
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
``c_cq_refused``            CQ head doorbell refused                       9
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

The three tasks were run by ``make -f mk/formal.mk formal-proofs`` with
``FORMAL_PROOFS`` set to each of them, two at a time, on the revision of
this section (Yosys 0.69, Yices 2.7.0), on a host with a load average of
about 31 on eight cores. The results are listed in the following table.
The whole of ``make formal`` was not run after these changes.

===========  ==================  =========  =======  ========
Proof        Engine              Depth      Result   Time (s)
===========  ==================  =========  =======  ========
cpl_cq       smtbmc k-induction  unbounded  PASS     97
cpl_records  smtbmc bmc          12         PASS     169
cpl_cover    smtbmc cover        40         PASS     374
===========  ==================  =========  =======  ========

Before the induction lemmas were written, abc pdr ran on cpl_cq with these
queue sizes for about 6 minutes without a result, and smtbmc bmc needed
34 seconds for step 14 alone, with the time doubling at each step, so a
bounded proof could not have reached the second wrap at step 30.

3 Assumptions
=============

Every proof assumes the following:

* reset is low in the first cycle only,
* queue and context numbers on inputs are below 4 and 8,
* the valid inputs modelled by the wrapper are low while reset is low.

The further rules of each proof are listed in the following table. Section
4 shows which ``m_*`` rules another proof asserts. ``m_free_open`` and
``m_free_recorded`` are checked in simulation only.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Proof
     - Rules assumed
   * - fetch_head_tail, fetch_inflight
     - An SQ has 1 to 16 entries and is created only while it is invalid and
       ``fetch_sq_idle`` is 1. Its tail is 0 after reset and creation, and
       otherwise moves forward from the old tail without reaching the
       consumed head, inside the queue, in any cycle. Queue rows come back
       in request order, one per accepted request, with the size of the
       queue they were read for. A read beat lands only on a half slot of an
       accepted SQ read that has not landed yet. ``cpl_free`` names an SQ
       only while an entry of that SQ has left on ``fetch_cmd`` and is not
       yet freed. Doorbell events, valid and deleting bits, arbitration
       settings and the enable are free.
   * - dma_rd_tags
     - ``m_free_open``: a tag is released by the landing logic only while
       its read is outstanding on AR. Request inputs from fetch, PRP and the
       chunk mover are free.
   * - dma_rd_split
     - ``m_in_*``: a chunk with data is at most 4096 bytes long, segment 0
       is not longer than the chunk and ends inside its page, and when a
       second segment exists segment 0 ends at the page boundary and
       segment 1 fits in its page. Grants, landing events and the request
       queue are free.
   * - cmd_owner
     - ``m_free_recorded``: ``cpl_free`` names a context only after its
       completion record was taken and before it was freed. Slots, dones,
       chunk returns, firmware DMA requests and firmware completions are
       free, so stray and repeated ones reach the owner checks.
   * - cpl_cq, cpl_records, cpl_cover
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
     - ``m_nbytes_max``, ``m_take_idle``, ``m_chunk_held``: a chunk is taken
       only while the engine is idle, is at most 4096 bytes long, and keeps
       its length and skip bit from the pointer step until the engine is
       idle again. Pointer rows, list windows and the chained pointer are
       free.
   * - prp_map
     - ``cmd_disp`` and ``cmd_chunk`` hold valid and payload until ready.
       Chunks are at most 4096 bytes long and transfers at most 256 KiB.
       One context, chosen freely, is watched: its chunks are hardware
       chunks that come after its dispatch and never while a new dispatch
       of it waits, chunk k lies inside the transfer and is
       min(4096, L - 4096k) bytes long with total length L, and it is
       dispatched again only when none of its chunks is in the walker. No
       other context sends dispatches or chunks, and rows of other contexts
       read back free values. PRP1, PRP2 and the list values lie below
       16 MiB. Host memory answers one list read at a time with its beats in
       order and a free error bit, and every qword holds a page address that
       differs for every qword address.

4 PRP range chain
=================

The requirement that PRP ranges cover the transfer exactly with no overlap
is proved as a chain of unit proofs. The following table lists each link,
the proof that relies on it and the proof that asserts it.

.. list-table::
   :header-rows: 1
   :widths: 30 18 30 22

   * - Link
     - Relied on by
     - Asserted by
     - Status
   * - Chunk k of a hardware command carries L and covers bytes 4096k to
       min(4096(k + 1), L)
     - prp_map
     - cmd_owner (``a_chunk_total``, ``a_chunk_inside``,
       ``a_chunk_nbytes``)
     - proved to depth 28
   * - Segments name the host pages of the chunk per PRP1, PRP2 and the list
     - requirement
     - prp_map (``a_map_seg0_addr``, ``a_map_seg0_len``,
       ``a_map_seg1_addr``)
     - proved to depth 16
   * - The pending store holds the chunk under lookup
       (``m_nbytes_max``, ``m_take_idle``, ``m_chunk_held``)
     - prp_segments
     - prp_map, where the rules are assertions
     - proved to depth 16
   * - Segment shape (``m_in_*`` of the split)
     - dma_rd_split
     - prp_segments (``a_seg_*``, ``a_nbytes_max``), passed through
       ``csh_dma`` by wiring alone
     - proved unbounded
   * - Reads of a chunk cover its two segments exactly
     - requirement
     - dma_rd_split (``a_step_*``)
     - proved unbounded

The following links have no proof and are covered by simulation only:

* The back end hands a slot only for a command whose descriptor it has
  received (section Obligations of the back end). The watched-context rule
  of prp_map relies on it.
* A context is dispatched again only after all of its chunks have returned.
  This follows from the context ownership properties of cmd_owner together
  with the slot counting of the tracker, which is not proved.
* A read request leaves the request queue of ``csh_dma_rd_chunk`` and is
  issued on AR with the same address and length. The queue is a
  ``csh_fifo`` and the issue logic is in ``csh_dma_rd_tag``.
* Firmware DMA chunks take their length from firmware and are outside the
  chain.
* The host write path of Read commands (``csh_dma_wr``) is not covered.

5 Reachability
==============

Cover points in the wrappers and property modules show that the rules leave
the cases of interest reachable. The cmd and prp_map proofs have cover tasks
with the same wrapper, which ``make formal`` runs and which pass only when
every cover point is reached within the depth. The first step at which each
cover point was reached is listed in the following table.

=========================  ==============  ===================================================  ======
Cover                      Task            Case                                                 Step
=========================  ==============  ===================================================  ======
``c_stray``                cmd_cover       Stray firmware completion reported                   19
``c_record``               cmd_cover       Completion record taken                              21
``c_free``                 cmd_cover       Context freed by ``cpl_free``                        22
``c_fw_completion``        cmd_cover       Record of a firmware context taken                   24
``c_chunk``                cmd_cover       Chunk of a dispatched hardware command offered       24
``c_reuse``                cmd_cover       Freed context allocated again                        31
``c_data_limit``           dma_rd cover    28 tags hold data reads                              none
``c_all_busy``             dma_rd cover    All 32 read tags busy                                none
``c_map_direct``           prp_map_cover   Chunk with segment 1 on PRP2                         11
``c_map_list``             prp_map_cover   Chunk resolved from a list entry after a list read   17
``c_map_chain``            chain_cover     Chunk resolved from the chained list page            none
``c_split_next_chunk``     dma_rd_split    Chunk loaded while the last read of the previous     4
                                           one waits for the queue
``c_split_two_segments``   dma_rd_split    Chunk split over two segments ends                   5
``c_split_full_page``      dma_rd_split    4096-byte chunk split into reads ends                10
``c_two_segments``         prp             Chunk resolved into two segments                     8
``c_free``                 fetch           Last entry of SQ 0 in flight is freed                14
``c_head_wrap``            fetch           Consumed head of an SQ wraps to 0                    none
=========================  ==============  ===================================================  ======

The tag unit issues one AR every other cycle, so 28 data reads need at
least 56 cycles and 32 reads at least 64. The cover task of dma_rd (depth
70) did not get past step 55 in 7 minutes, so the all-busy state is not
shown reachable by these runs. The dma_rd_tags proof is unbounded, so this
leaves its result standing, and the unit test ``dma_rd_tag_limit`` drives
the tag limit in simulation.

The context proof cmd_owner runs to depth 28 in ``make formal``, so it does
not include the reuse of a context at step 30. A run of the ``owner_deep``
task (depth 31, smtbmc with bitwuzla), which is not part of ``make formal``,
found no counterexample up to step 28 and was stopped after 9 minutes while
checking step 29, so no depth-31 result exists. The chained list case needs
three lookups and two list reads and was not reached by the ``chain_cover``
task of prp_map within 18 steps in 8 minutes, so chained lists are proved by
none of these runs. The unit test ``prp_chain`` and the top-level test
``prp_chain_across_page`` cover them in simulation. The cover steps of the
dma_rd_split, prp and fetch tasks come from separate runs of their cover
tasks, which are not part of ``make formal``. The cover points of
cpl_cover, which ``make formal`` runs, are listed in section 2.1.

6 Assertions in simulation
==========================

The bind files of section 1 are listed in ``dv/chk/csh_units.f`` and in the
file lists of the cmd, prp, dma_rd and cpl unit tests, so the properties of
``csh_cmd``, ``csh_prp_lookup``, ``csh_dma_rd_tag``, ``csh_dma_rd_chunk``
and ``csh_cpl`` run in every unit test of those units and in every
top-level test. The property modules use no sequence operator, so nothing
in them is beyond what Verilator checks.

The following are not run in simulation:

* The ``a_map_*`` assertions of prp_map. They compare against a host memory
  whose qwords are a fixed function of their address, which holds only in
  the proof.
* The cover points and rules written in the wrappers themselves.
* ``csh_fetch_props``. It is not yet bound in simulation.
* The ``a_lemma_*`` and ``a_rec_lemma_*`` lemmas of the cpl proofs. They
  name rows of the RAM models and the shadow lists of the wrapper, which
  exist only in the proof.

7 Results
=========

The cpl rows of the following table come from the bounded tasks that
``make formal`` ran before the cpl proofs were changed. The current cpl
results are in section 2.1.

The results of the last run of ``make formal`` (Yosys 0.69, SBY 0.68,
Yices 2.7.0, Bitwuzla 0.8.2), on the RTL of this revision, are listed in the
following table. The run used ``FORMAL_JOBS=4`` on a shared host with a load
average of about 20 on eight cores, so the run times are longer than on an
idle host. It ended with ``formal: 11 passed, 0 failed``.

===============  ==================  =========  =======  ========
Proof            Engine              Depth      Result   Time (s)
===============  ==================  =========  =======  ========
cmd_cover        smtbmc cover        34         PASS     421
cmd_owner        smtbmc bmc          28         PASS     274
prp_map          smtbmc bmc          16         PASS     312
prp_map_cover    smtbmc cover        18         PASS     303
cpl_records      smtbmc bmc          14         PASS     3
fetch_head_tail  smtbmc bmc          10         PASS     156
cpl_cq           smtbmc bmc          18         PASS     54
fetch_inflight   smtbmc bmc          10         PASS     148
dma_rd_tags      smtbmc k-induction  unbounded  PASS     62
dma_rd_split     smtbmc k-induction  unbounded  PASS     50
prp_segments     smtbmc k-induction  unbounded  PASS     4
===============  ==================  =========  =======  ========

In this run ``c_reuse`` of cmd_cover was reached at step 31. An earlier run,
before the depth changes below, used ``FORMAL_JOBS=2`` at a load average of
about 35 and ended with cmd_owner, prp_map and cpl_records at their time
limits.

The cmd_owner proof ran on Yices in that run and reached the limit on its
last step. Its task was then moved to Bitwuzla, and a separate run of
``owner_bmc`` on the same host passed at depth 28 in 357 seconds. The
prp_map proof found no counterexample up to step 16 and reached the limit
while checking step 17, so its depth was then set to 16, where it finishes.
The first chunk resolved from a list entry leaves at step 17, so at depth 16
prp_map checks direct PRP1 and PRP2 chunks only, and list chunks are checked
by the unit and top-level tests. The completion record stage that csh_cmd
gained for the SQ head stamp delays records by one cycle, and cmd_cover at
depth 31 then missed ``c_reuse``, so its depth was raised to 34. The table
above is from the run after both changes. Yices was slower than
Bitwuzla on this proof past step 12. The cpl_records proof reached its
420-second limit under this load. The dma_rd_cover task was stopped at step
55 of 64 once it was clear that 64 steps are too few, because the tag unit
issues one AR every other cycle. Its depth was raised to 70, and a separate
run of the task stopped after 7 minutes while checking step 55 without
reaching either cover point, so the task was taken out of ``make formal``.
No counterexample to a property was found by any run.

8 Not proved
============

The following parts of the requirement list are not proved by these runs:

* Every fetched entry yields exactly one completion with its own command
  and queue IDs. The proofs cover the pieces inside single units
  (``a_record_once`` in ``csh_cmd``, the ``a_rec_*`` assertions in
  ``csh_cpl``). The link from a fetched entry to its record through the
  tracker, and the head stamp rule of ``csh_cmd`` (``m_rec_stamp``), are
  left to simulation against the reference model.
* The links listed in section 4 as covered by simulation only.
* The fetch, completion record, context and PRP map proofs are bounded at
  the depths in section 2. They say nothing about states first reached later,
  for example a queue of more than 16 entries.
* The SQ head property is proved for queues of up to 16 entries, so the
  4 KiB page limit of an SQ read is never the smallest limit in the proof.
* ``m_free_open`` of dma_rd_tags is not proved against
  ``csh_dma_rd_land``. It is checked in simulation.
* prp_map serves one list read at a time, sends traffic for the watched
  context only and keeps host addresses below 16 MiB, so overlapping list
  reads, traffic of other contexts in the pending store and the upper
  address bits are not explored. The chained list case is not reached
  within its depth.
* The cpl proofs give CQs and SQs 2 to 4 entries, so CQs whose entries
  span more than one 4 KiB page, and the address carry into the base, are
  not explored. Within that range cpl_cq is unbounded.
* Resets other than the first cycle are not explored.
