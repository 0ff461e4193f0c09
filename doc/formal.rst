.. ============================================================================
.. formal.rst
.. SymbiYosys proofs at small sizes
.. ============================================================================

===========================
Cashel-NVMe formal proofs
===========================

1 Design
========

The proofs run SymbiYosys on single units at four queues and eight
contexts (``NUM_QUEUES`` = 4, ``NUM_CTX`` = 8). Each proof has a wrapper in
``formal/`` that instantiates the unit, drives its inputs as free values,
and restricts them only by the handshake rules of the interface
specification (section Handshakes) and by the channel rules stated in
section 3. A property module is bound into the unit and holds the
properties as clocked ``assert property`` statements of one expression
each, which Yosys and Verilator both accept. The fetch property module is
instantiated in its wrapper instead, because the tail and the consumed head
it checks against are kept by the wrapper. Lemmas that only help a proof
close sit in the wrapper.

Yosys reads the sources through ``read_slang``. Reset is low in the first
cycle and high after it. Internal signals are reached by hierarchical
reference from the wrapper or through the bind.

Two replacement models of ``csh_ram_sp`` are used in place of the wrapper
from ``rtl/common``. The free model returns an unconstrained value on every
read, which covers every RAM content. It is used where RAM data never steers
the logic under proof (the SQE staging ring in ``csh_fetch`` and the
completion record RAM in the ``cpl_cq`` proof). The exact model keeps the
contents in flops with the read timing of the wrapper, and returns a free
value on the read port in a write cycle. It is used by the ``csh_cmd`` and
``cpl_records`` proofs. The fetch proofs replace ``csh_ram_1r1w`` by a model
that keeps its rows in one flat vector of flops, with the read timing of the
wrapper and the old row on a read of the row being written. The rows start
from free values, and the wrapper's lemmas name the fields of every row. The
``csh_cpl`` proofs use a flop model with the timing of the wrapper
(``formal/csh_formal_ram_1r1w_cpl.v``) for the SQ rows, CQ rows and
attribute copy, starting from any contents. The other proofs use
``csh_ram_1r1w`` unchanged.

2 Proofs
========

The proofs and the requirement each one covers are listed in the following
table. The engine and depth are those run by ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 16 12 44 16 12

   * - Proof
     - Unit
     - Property
     - Engine
     - Depth
   * - fetch_head_tail
     - csh_fetch
     - Consumed head and fetch pointer (from the pick row) of every SQ stay
       inside the queue, the fetch pointer never passes the tail, nor the
       head the fetch pointer, and each entry leaves the staging ring with
       the slot index at the consumed head of its SQ (``a_ptr_range``,
       ``a_head_ptr_tail``, ``a_slot_head``)
     - smtbmc bmc
     - 10
   * - fetch_inflight
     - csh_fetch
     - ``fetch_sq_idle`` is never 1 while an entry of that SQ is reserved
       in the staging ring or offered on ``fetch_cmd`` (``a_idle_ring``,
       ``a_idle_cmd``), with the in-flight count from the issued and
       retired rows, the owed bit and the ring occupancy as lemmas
     - smtbmc bmc
     - 10
   * - dma_rd_tags
     - csh_dma_rd_tag
     - No AR is issued on an ARID whose read is still outstanding, so at
       most 32 reads are outstanding, and at most 28 tags hold data reads
       (``a_ar_id_free``, ``a_ar_busy``, ``a_open_busy``,
       ``a_data_bound``, ``a_data_busy``)
     - smtbmc k-induction
     - unbounded
   * - cmd_owner
     - csh_cmd
     - A context leaves the free list only while free, gets one completion
       record per allocation, and a firmware completion passes the owner
       check only for a context allocated to firmware and not yet completed
       (``a_pop_free``, ``a_record_once``, ``a_fwcpl_owner``,
       ``a_fwcpl_after_disp``, ``a_disp_owner``)
     - smtbmc bmc
     - 28
   * - cpl_cq
     - csh_cpl
     - A CQ entry is claimed only when (tail + 1) mod size differs from the
       last head doorbell value the unit accepted, at the slot of the
       reference tail, with the reference phase, which starts at 1 and
       inverts at each wrap (``a_cq_known``, ``a_cq_not_full``,
       ``a_cq_phase``, ``a_cq_slot``)
     - smtbmc bmc
     - 18
   * - cpl_records
     - csh_cpl
     - Each record is freed once, with its own SQ, and its CQ entry carries
       its own SQID and CID (``a_free_once``, ``a_free_sqid``,
       ``a_entry_held``, ``a_entry_ids``)
     - smtbmc bmc
     - 14
   * - prp_segments
     - csh_prp_lookup
     - Segment 0 of a resolved chunk is not longer than the chunk, is not
       empty and ends inside its page. When a second segment exists,
       segment 0 ends exactly at the page boundary and segment 1 starts a
       page and fits in it (``a_seg_sum``, ``a_seg0_nonempty``,
       ``a_seg0_in_page``, ``a_seg0_to_boundary``, ``a_seg1_in_page``)
     - smtbmc k-induction
     - unbounded

A bounded proof shows that no counterexample exists within the stated
number of cycles after reset and is not a proof for longer runs. The abc
pdr engine was tried first on every proof and did not finish in the time
given (15 minutes for ``csh_fetch`` and ``csh_cpl``, 7 for
``csh_dma_rd_tag``, 4 for ``csh_cmd`` and 1 for ``csh_prp_lookup``). The
proofs are therefore bounded or, where the wrapper lemmas make the property
inductive, proved by k-induction. Induction on ``fetch_inflight`` failed
from unreachable states of the staging pipeline, so that proof is bounded
too.

``csh_fetch`` clears its row RAMs after reset, one row per cycle, and serves
a queue only once its rows are clear. An I/O SQ also waits two cycles for
the lookup of its class after it turns pending. The first pick of SQ 0 can
come in cycle 2 after reset and the first pick of SQ 3 in cycle 7, so the
fetch proofs at depth 10 reach fewer picks of the I/O queues than the depth
suggests. Depth 12 was
tried on both fetch proofs. ``fetch_inflight`` passed in 297 seconds with two
proofs in parallel and ``fetch_head_tail`` reached the 420-second limit, so
both stay at depth 10 in ``make formal``.

3 Assumptions
=============

Every proof assumes the following:

* reset is low in the first cycle only,
* queue and context numbers on inputs are below 4 and 8,
* the valid inputs modelled by the wrapper are low while reset is low.

The further channel rules of each proof are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Proof
     - Channel rules assumed
   * - fetch_head_tail, fetch_inflight
     - An SQ has 1 to 16 entries and is created only while it is invalid and
       ``fetch_sq_idle`` is 1. Its tail is 0 after reset and creation, and
       otherwise moves forward from the old tail without reaching the
       consumed head, inside the queue, in any cycle. Queue rows come back
       in request order, one per accepted request, with the size of the
       queue they were read for. The SQ tail read port answers one cycle
       after a read with the tail held before that cycle's change, and with
       a free value in any other cycle. The consumed head is kept by the
       wrapper and moves as an entry leaves or is dropped from the staging
       ring. A read beat lands only on a half slot of an
       accepted SQ read that has not landed yet. ``cpl_free`` names an SQ
       only while an entry of that SQ has left on ``fetch_cmd`` and is not
       yet freed. Doorbell events, valid and deleting bits, arbitration
       settings and the enable are free.
   * - dma_rd_tags
     - A tag is released by the landing logic only while its read is
       outstanding on AR. Request inputs from fetch, PRP and the chunk
       mover are free.
   * - cmd_owner
     - ``cpl_free`` names a context only after its completion record was
       taken and before it was freed. Slots, dones, chunk returns, firmware
       DMA requests and firmware completions are free, so stray and
       repeated ones reach the owner checks.
   * - cpl_cq, cpl_records
     - A CQ has 2 to 16 entries and is created only while it is invalid and
       the unit holds no record. An SQ is created only while it holds no
       record. Attribute rows come back one per accepted request with the
       size of the CQ read, an SQ size of 2 to 16 entries and a valid CQ ID.
       A head doorbell names a valid CQ and a value below its size, as the
       register file checks, and is otherwise free, so values beyond the
       posted entries reach the unit's own check. A record names a context
       that the unit does not hold, with any slot, sequence number and
       head stamp. Deleting bits and stop are free. Neither proof reads the
       SQ head, so ``cmd_cpl_head_slot`` is left free and no assumption
       stands for the stamp rule of ``csh_cmd``.
   * - prp_segments
     - A chunk is taken only while the engine is idle, holds its length and
       skip bit until the engine is idle again, and is at most 4096 bytes
       long. Pointer rows, list windows and the chained pointer are free.

Cover statements in the wrappers check that the assumptions leave the
interesting cases reachable. The first step at which each was reached by
smtbmc in cover mode is listed in the following table. The fetch cover run
stopped at its 420-second limit while checking step 17, and ``c_slot_wrap``
was not reached in the 16 steps checked, so the bounded fetch proofs do not
see an entry leave from the last slot of an SQ. In ``csh_cpl`` a record waits for the SQ row set-up
after Create SQ, which takes about ten cycles, and the cover run stopped
at its time limit while solving step 17 with ``c_second_lap`` and
``c_full`` unreached. The bounded ``cpl_cq`` and ``cpl_records`` proofs
therefore see the first posts of a run but no wrap and no full CQ, which
are covered by the unit testbench and its bound checker. These runs are
not part of ``make formal``.

=====================  ==================================================  =====
Cover                  Case                                                Step
=====================  ==================================================  =====
``c_slot_wrap``        Entry at the last slot of SQ 0 leaves the ring      none
``c_free``             Last entry of SQ 0 in flight is freed               14
``c_second_lap``       CQ entry written with phase 0 after a wrap          none
``c_full``             CQ found full and parked                            none
``c_refused``          CQ head doorbell refused                            9
``c_fw_completion``    Record of a firmware context taken                  24
``c_stray``            Stray firmware completion reported                  19
``c_two_segments``     Chunk resolved into two segments                    8
=====================  ==================================================  =====

4 Assertions in simulation
==========================

The property modules are bound in the same way in Verilator runs. Several
properties already exist in the bound checkers of ``dv/chk``, as listed in
the following table. The others are to move into the checker named.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Formal assertion
     - Checker
     - Existing concurrent assertion
   * - ``a_data_bound``, ``a_data_busy``
     - csh_dma_rd_chk
     - ``a_data_tags``, ``a_data_tags_busy``
   * - ``a_ar_busy``
     - csh_dma_rd_chk
     - ``a_ar_tag_busy``
   * - ``a_ar_id_free``, ``a_open_busy``
     - csh_dma_rd_chk
     - none, from ``csh_dma_rd_props``
   * - ``a_seg_sum``, ``a_seg0_nonempty``, ``a_seg0_in_page``
     - csh_prp_chk
     - ``a_seg0_in_page``
   * - ``a_seg0_to_boundary``, ``a_seg1_in_page``
     - csh_prp_chk
     - ``a_seg1_shape``, with the segment 1 length bounded by
       ``a_chunk_page`` of csh_dma_rd_chk
   * - ``a_free_once``, ``a_free_sqid``
     - csh_cpl_chk
     - ``a_free_once``, ``a_free_sqid``
   * - ``a_entry_held``, ``a_entry_ids``
     - csh_cpl_chk
     - ``a_entry_matches_record``
   * - ``a_cq_not_full``
     - csh_cpl_chk
     - ``a_not_full_at_claim``
   * - ``a_cq_known``, ``a_cq_phase``, ``a_cq_slot``
     - csh_cpl_chk
     - none, from ``csh_cpl_props``
   * - ``a_ptr_range``, ``a_head_ptr_tail``, ``a_slot_head``
     - csh_fetch_chk
     - ``a_ptr_in_queue``, ``a_ptr_order``, ``a_read_tail``, ``a_slot_order``
   * - ``a_idle_ring``, ``a_idle_cmd``
     - csh_fetch_chk
     - ``a_idle_exact``, with the count kept by the checker
   * - ``a_pop_free``, ``a_record_once``, ``a_fwcpl_owner``,
       ``a_fwcpl_after_disp``, ``a_disp_owner``
     - csh_cmd_chk
     - none, from ``csh_cmd_props``

5 Results
=========

The results of the last run of ``make formal`` (Yosys 0.69, SBY 0.68,
Yices 2.7.0) are listed in the following table. The run took 1 minute 52
seconds with seven proofs in parallel. Each proof stops after 420 seconds,
and a proof that stops early is reported as UNKNOWN and fails the target.
Under a heavily loaded host, ``cmd_owner`` at depth 30 and ``cpl_records``
at depth 16 reached that limit, so the depths above were chosen to finish
with margin.

===============  ==================  =========  ======  ==========
Proof            Engine              Depth      Result  Time (s)
===============  ==================  =========  ======  ==========
fetch_head_tail  smtbmc bmc          10         PASS    202
fetch_inflight   smtbmc bmc          10         PASS    178
dma_rd_tags      smtbmc k-induction  unbounded  PASS    8
cmd_owner        smtbmc bmc          28         PASS    98
cpl_cq           smtbmc bmc          18         PASS    38
cpl_records      smtbmc bmc          14         PASS    10
prp_segments     smtbmc k-induction  unbounded  PASS    1
===============  ==================  =========  ======  ==========

The two fetch rows come from a later run of those two proofs alone, two in
parallel, through the same rules of ``mk/formal.mk``, after the fetch rows
moved into RAM. About 100 seconds of each are spent by Yosys building the
model.
The ``cpl_cq`` and ``cpl_records`` rows come from running their two sby
tasks on their own after the completion engine moved its state into row
RAMs. Deeper runs of the same tasks (depths 26 and 22) were stopped
unfinished, without a counterexample, after the steps given in section 6.

Two proofs are unbounded and five are bounded. No counterexample to a
property was found. The k-induction attempts on ``fetch_inflight`` failed
only in unreachable starting states, not in runs from reset.

6 Not proved
============

The following parts of the requirement list are not proved by these runs:

* Every fetched entry yields exactly one completion with its own command
  and queue IDs. The proofs cover the pieces inside single units
  (``a_record_once`` in ``csh_cmd``, ``a_free_once`` and ``a_entry_ids`` in
  ``csh_cpl``). The chain through ``csh_prp``, ``csh_be`` and the tracker,
  which links a fetched entry to its record, spans several units with RAMs
  and is left to simulation against the reference model.
* PRP ranges cover the transfer length exactly with no overlap. Only the
  shape of each chunk's two segments is proved. The chunk lengths made by
  the tracker, the host pages chosen from PRP1, PRP2 and list entries, and
  the list walk across chained pages are not proved.
* The fetch, completion and context proofs are bounded at the depths in
  section 2. They say nothing about states first reached later, for example
  a queue of more than 16 entries or a context reused more than once.
* The SQ head property is proved for queues of up to 16 entries, so the
  4 KiB page limit of an SQ read is never the smallest limit in the proof.
* The proofs of ``csh_dma_rd_tag`` and ``csh_prp_lookup`` cover those
  sub-blocks alone. Their assumptions (tags released only while
  outstanding, a chunk held by the pending store) are not proved against
  ``csh_dma_rd_land`` and ``csh_prp_pending``.
* Resets other than the first cycle are not explored.
* The ``csh_cpl`` proofs reach at most the first posts of a run, because a
  record waits about ten cycles for the SQ row set-up after Create SQ. A
  CQ wrap, a full CQ, the SQ head copy and the head doorbell check are
  left to the unit testbench and the bound checker. The deeper runs of
  ``cq_bmc`` at depth 26 and ``records_bmc`` at depth 22 stopped unfinished
  at the 420-second limit of the sby file, after steps 18 and 19 had
  passed.
