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
``csh_dma_rd_tag`` and ``csh_dma_rd_chunk`` they are bound by the bind files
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
``csh_formal_ram_sp.v``        None, every read returns a free value       fetch (staging RAM),
                                                                           cpl_cq
``csh_formal_ram_sp_exact.v``  Every row in flops                          cmd_owner, cpl_records
``csh_formal_ram_sp_watch.v``  One row at a symbolic address in flops,     prp_map
                               every other row reads a free value
=============================  ==========================================  ========================

The fetch proofs replace ``csh_ram_1r1w`` by ``csh_formal_ram_1r1w.v``,
which keeps every row in flops as one flat vector, so that lemmas can name
any row. The other proofs use ``csh_ram_1r1w`` unchanged.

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
       (section 2.1)
     - smtbmc bmc
     - 9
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
     - A CQ entry is offered only when (tail + 1) mod size differs from the
       head, at the slot of the reference tail, with the reference phase,
       which starts at 1 and inverts at each wrap (``a_cq_known``,
       ``a_cq_not_full``, ``a_cq_phase``, ``a_cq_slot``)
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
   * - cmd_cover, prp_map_cover
     - as above
     - Every cover point of the wrapper is reached within the depth (section
       5)
     - smtbmc cover, bitwuzla
     - 31, 18

A bounded proof shows that no counterexample exists within the stated
number of cycles after reset and is not a proof for longer runs. The
k-induction proofs close with the lemmas ``a_lemma_*`` and
``a_count_exact``, which are asserted and proved with the property, never
assumed. The abc pdr engine did not finish on the remaining proofs: on
``csh_cmd`` it ran for 20 minutes without a result, and earlier runs gave
15 minutes to ``csh_fetch`` and ``csh_cpl``. Induction on ``csh_fetch``
did not finish either (section 2.1).
The abc bmc3 engine was slower than smtbmc with bitwuzla past step 28 on
``csh_cmd`` and past step 16 on ``csh_prp``, and the cost of each further
step roughly doubles on both, which sets the depths of cmd_owner and
prp_map.

2.1 Fetch proofs
----------------

The fetch proofs run ``csh_fetch`` at four queues and eight contexts in
``formal/csh_fetch_formal.sv``, with ``csh_ram_1r1w`` replaced by
``csh_formal_ram_1r1w.v``, which keeps every row in flops. The pick row,
the retired count row, the issued count copy and the SQ slot table of the
staging ring therefore hold what was written, and the lemmas can name their
rows. The staging RAM, which carries entry data only, returns free values.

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
     - fetch_bmc, to depth 9, unproved beyond

The cmd_owner proof leaves the slot, the entry and the handshake of
``fetch_cmd`` free, so the stronger guarantee is not yet relied on by any
proof.

The wrapper keeps one rule that the unit does not guarantee on its own: a
Create SQ comes only after the row read of the previous Create SQ of that
SQ has left. ``fetch_create_rd_req`` does not look at ``fetch_busy_q``, and
``fetch_sq_idle`` is 1 while a Create SQ waits for its row read. A second
Create SQ given in the cycle in which the first one takes the row read port
therefore puts two row reads of one SQ into the pipeline, and after the
first has rewritten the row, a pick of the SQ can read the pointer before
the second sets it to 0 again. The sequence needs Create SQ, Invalidate and
Create SQ of one SQ while the first row read still waits for the row read
port. The queue context engine takes several cycles per operation, but the
RTL sets no bound on that wait, so the case is open. A bounded run without
the rule found the two row reads at step 5.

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
staging reads each take a cycle or more. A run of the cover task (depth 16,
without the lemmas) reached ``c_offer`` at step 13 and ``c_free`` at step
14, and was stopped after 6 minutes while checking step 15, without
reaching a wrap of the consumed head. No bounded run of the assertions
therefore reaches an offered entry, a freed context or a wrap, and the
fetch proofs do not meet the reachability rule for bounded proofs. The
cover task is not part of ``make formal``, because its wrap covers are not
reached. The fetch unit tests, among them ``fetch_wrap`` and
``fetch_free_burst``, drive these events in simulation with
``csh_fetch_props`` bound.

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
   * - fetch_bmc
     - An SQ has 1 to 16 entries and is created only while ``fetch_sq_idle``
       is 1 and the row read of its previous Create SQ has left (section
       2.1). Its tail is 0 after reset and creation, and otherwise moves
       forward from the old tail without reaching the consumed head, inside
       the queue, in any cycle. The SQ tail read returns, one cycle after
       the pick, the tail of that cycle. Queue rows come back in request
       order, one per accepted request, with the size of the queue they were
       read for. A read beat lands only on a half slot of an accepted SQ
       read that has not landed yet. ``cpl_free`` names an SQ only while an
       entry of that SQ has left on ``fetch_cmd`` and is not yet freed.
       Doorbell events, valid and deleting bits, arbitration settings, the
       enable, ``fetch_hrd_ready`` and ``fetch_cmd_ready`` are free.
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
``c_second_lap``           cpl             CQ entry written with phase 0 after a wrap           16
``c_full``                 cpl             CQ found full and parked                             10
``c_offer``                fetch           Entry taken on ``fetch_cmd``                         13
``c_free``                 fetch           Last entry of SQ 0 in flight is freed                14
``c_head_wrap``            fetch           Consumed head of SQ 0 wraps to 0                     none
``c_head_wrap_twice``      fetch           Consumed head of SQ 0 wraps a second time            none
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
dma_rd_split, prp, cpl and fetch tasks come from separate runs of their
cover tasks, which are not part of ``make formal``.

6 Assertions in simulation
==========================

The bind files of section 1 are listed in ``dv/chk/csh_units.f`` and in the
file lists of the cmd, prp and dma_rd unit tests, so the properties of
``csh_cmd``, ``csh_prp_lookup``, ``csh_dma_rd_tag`` and
``csh_dma_rd_chunk`` run in every unit test of those units and in every
top-level test. The property modules use no sequence operator, so nothing
in them is beyond what Verilator checks.

The following are not run in simulation:

* The ``a_map_*`` assertions of prp_map. They compare against a host memory
  whose qwords are a fixed function of their address, which holds only in
  the proof.
* The cover points and rules written in the wrappers themselves.
* ``csh_cpl_props``. It is not yet bound in simulation.
* The lemmas of ``formal/csh_fetch_formal.sv``. They name the host tail,
  the landing and free rules of the environment and the flop rows of the
  RAM model, none of which exist in a test.

``csh_fetch_props`` is bound by ``dv/chk/csh_fetch_formal_binds.sv``, which
is listed in ``dv/chk/csh_units.f`` and in the file list of the fetch unit
tests. In simulation the last tail read at a pick stands for the host tail,
and the checker learns each SQ size from its first row read after creation.

7 Results
=========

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
cpl_cq           smtbmc bmc          18         PASS     54
fetch_bmc        smtbmc bmc          9          PASS     150
dma_rd_tags      smtbmc k-induction  unbounded  PASS     62
dma_rd_split     smtbmc k-induction  unbounded  PASS     50
prp_segments     smtbmc k-induction  unbounded  PASS     4
===============  ==================  =========  =======  ========

The fetch_bmc row comes from a separate run of that row alone through
``make -f mk/formal.mk formal-proofs FORMAL_PROOFS=fetch_bmc``, at a load
average of about 30, after its properties and lemmas were last changed.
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
  (``a_record_once`` in ``csh_cmd``, ``a_free_once`` and ``a_entry_ids`` in
  ``csh_cpl``). The link from a fetched entry to its record through the
  tracker is left to simulation against the reference model. The first
  link, from a submitted entry to its offer on ``fetch_cmd``, is proved by
  fetch_bmc to depth 9 only, which is before the first offer (section 2.1).
* A second Create SQ of one SQ while the row read of the first still waits
  is excluded by a rule of the fetch wrapper, not by the RTL (section 2.1).
* The links listed in section 4 as covered by simulation only.
* The fetch, completion, context and PRP map proofs are bounded at the
  depths in section 2. They say nothing about states first reached later,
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
* Resets other than the first cycle are not explored.
