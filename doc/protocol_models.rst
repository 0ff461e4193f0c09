.. ============================================================================
.. protocol_models.rst
.. Murphi models of the queue protocol
.. ============================================================================

=================================
Cashel-NVMe queue protocol models
=================================

1 Design
========

The queue protocol between the host driver and the block is checked in
two Murphi models before the RTL of ``csh_fetch`` and ``csh_cpl`` is
written. Both are run by the rumur model checker and are kept in
``model/``.

The message model (``csh_queue_msg.m``) treats the host, host memory and
the controller as agents that exchange messages. Every message that arrives
in a state that does not expect it stops the run with an error. It contains
the following:

* the host driver, which writes SQ entries, rings the SQ tail doorbell,
  reaps CQ entries by phase tag, rings the CQ head doorbell and reuses a
  CID only after it has reaped that CID's completion,
* host memory, holding the SQ, the CQ and one data buffer per CID,
* an ordered posted-write channel from the controller to host memory that
  carries data writes, CQ entries, MSI-X messages and the Delete SQ
  completion, as on the one host AXI write ID,
* an unordered read channel, on which SQ fetch reads land in any order,
* an ordered doorbell channel from the host to the controller,
* the controller: SQ tail and CQ head doorbell pointers, fetch pointer,
  consumed head, per-SQ in-flight count, staging ring consumed in issue
  order, contexts with an abort mark, the tracker, the per-SQ pending
  list, CQ tail and phase, and an MSI-X request that later CQ entries
  merge into,
* SQ deletion started by firmware at any time, with the deleting bit,
  abort checkpoints, implicit completion and the end condition of an idle
  fetch and a zero in-flight count.

The pipeline model (``csh_cpl_pipe.m``) is the ``csh_cpl`` row pipeline,
one rule firing per clock cycle with at most one operation issued. Every
next value is computed from the values held at the start of the cycle, and
no stall or bypass is present other than the busy and wait bits and the
doorbell hold of the architecture. It contains the following tables and
stages:

* the completion records with their slot, the list links, and the head,
  tail and valid bits of each SQ pending list,
* per SQ: the head copy, the busy bit and the wait bit,
* per CQ: tail, phase, head doorbell value, busy bit and parked bit,
* issue of one link, post or head doorbell per cycle. A link takes the next
  fetched slot of its SQ and moves the head copy to the slot after it. A
  doorbell is not taken while its CQ is busy or a post is in S1, and no
  post issues in a cycle with a doorbell,
* S1, where a post reads its CQ row and the head record's link and takes
  the CQ busy bit, or leaves with its SQ waiting when the CQ is busy or
  parked, and where a link is written onto its list,
* S2, where a post checks for a full CQ ((tail + 1) mod size = head) and
  either claims the slot with the head copy read at S1 as SQHD or parks the
  CQ, and where a doorbell is checked against the posted entries and
  written or refused,
* the host, which reaps by phase, takes the SQHD of each entry as its SQ
  head, submits only while its view of the SQ is not full, rings a head
  doorbell in any cycle and may abandon one CQ for good.

2 Sizes
=======

The sizes of each run are given in the following table. The make target
runs the message model twice, once at each SQ size.

=================  ==========  ==============  ============
Quantity           queue_msg   queue_msg_sq2   cpl_pipe
=================  ==========  ==============  ============
SQs                1           1               3
CQs                1           1               2
SQ entries         3           2               2 each
CQ entries         2           2               2 each
CIDs or records    2 CIDs      2 CIDs          3 records
Contexts           2           2               not modelled
Staging slots      2           2               not modelled
Write channel      4 deep      4 deep          not modelled
Doorbell channel   2 deep      2 deep          one at a time
=================  ==========  ==============  ============

An SQ of two entries holds one command at a time, because the host may
not fill the last slot and learns the head only from a completion. At
that size no two fetches are outstanding, so the main run uses an SQ of
three entries, the smallest at which two commands of one SQ are in flight
together and fetch reads return out of order. In the pipeline model SQ 0
and SQ 1 map to CQ 0 and SQ 2 maps to CQ 1. At most two records per CQ
are held at once, so that a CQ the host has abandoned cannot take the
whole record pool (the shared context pool is treated in the
architecture's flow control rules).

3 Properties
============

The properties checked are listed in the following table. Liveness in
rumur means that from every reachable state a state satisfying the
property can be reached, so a liveness failure is a state from which the
protocol can never recover. Deadlock detection is set to ``stuck``, and
the message model has one explicit end state (SQ deleted, every CID free,
every channel empty).

=======================================  ==========================================================
Property                                 How it is checked
=======================================  ==========================================================
CQ slot ownership                        A CQ entry that lands on a slot the host has not reaped
                                         is an error (both models). A parked CQ must be full at
                                         the head doorbell value (pipeline model invariant)
Data before completion                   The host reaping a CQ entry asserts that the data write
                                         of that CID has arrived. An MSI-X message that lands
                                         before the entry it signals is an error
Exactly one completion                   A fetch landing twice, a second CQ entry or implicit
                                         completion, or a fetched command with none at the end of
                                         Delete SQ is an error. Every held record must be on its
                                         own SQ list (pipeline model)
Correct CID and SQ ID                    The CQ entry carries the CID read from the SQ slot and
                                         must match an outstanding CID. The pipeline model checks
                                         that a record is posted on the CQ of its own SQ
Phase tag across wraps                   The host reaps by phase alone and asserts that the entry
                                         is new. An invariant states that a new entry at the host
                                         head carries the host phase
SQ head never passes tail                Fetch pointer stays between consumed head and tail
                                         doorbell. The host asserts that a reported SQ head lies
                                         between its own head and tail. A fetch of a slot the host
                                         has not written is an error
Freedom from deadlock                    No stuck state, and every command completes while the
                                         host reaps, also when the host holds its CQ until Delete
                                         SQ completes
No lost wake-up                          Every record of a CQ posts while the host reaps it
                                         (liveness per CQ)
A full CQ never blocks another CQ        CQ 1 records post while the host has abandoned CQ 0, and
                                         the other way round
SQ head past its own slot                Pipeline model: a claimed entry whose SQHD equals its own
                                         slot or lies beyond the fetched slots is an error
SQ head keeps moving                     Pipeline model: SQ 0 always gets room again while CQ 0
                                         is reaped (liveness), so a stale SQHD cannot hang the SQ
CQ head doorbell check                   Pipeline model: the accepted head never passes the tail,
                                         and the host head is always accepted
=======================================  ==========================================================

4 Results
=========

The last run was made with ``make model`` from the root of a clean clone
of this revision, which calls ``make -C model all``. The verifiers were
generated by rumur v2025.02.02 (Debian package 2025.02.02-1) and compiled by
gcc 12.4 with ``-std=c11 -O2 -mcx16`` on a machine with 8 hardware threads,
all of which each verifier used. Every run has a limit of 300 seconds. The
results are given in the following table.

===============  ======  ===========  ===========  ========
Run              Result  States       Rules fired  Time (s)
===============  ======  ===========  ===========  ========
queue_msg        pass    2,054,057    6,779,604    43
queue_msg_sq2    pass    23,034       64,015       0
cpl_pipe         pass    578,112      1,526,336    55
===============  ======  ===========  ===========  ========

The state and rule counts are the same as in the run recorded before this
one. Layout runs and test builds shared the machine during this run
(load average about 16), and the whole target took 2.3 minutes of wall
time, code generation and compilation included. Most of the pipeline
model's time is spent in the liveness pass, which runs on one thread. A
copy of the pipeline model in which a link does not move the head copy
fails with an entry whose SQHD is not past its own slot. Logs and verifiers
are written to ``build/model/``.

5 What the models leave out
===========================

The message model was not cut down to meet the time limit. The pipeline
model was, as listed below. The following are outside the message model:

* SQ fetch error responses and dropped staging slots,
* context credits and the admin reserve (two contexts serve two CIDs, so
  allocation never waits),
* more than one data write per command and the B responses that the
  tracker waits for. Data writes and the CQ entry keep their order on the
  one write ID, which is what the host check relies on,
* PRP handling, abort by CID, CC.EN and shutdown,
* re-creation of an SQ after deletion and more than one deletion per run,
* the fetch pipeline and its busy bit (a fetch is issued in one step, so
  the race of a deletion with a fetch past its attribute read is left to
  the formal property and directed test),
* interrupt aggregation and masking (an MSI-X request is sent at some time
  after a CQ entry and may cover several entries),
* a second SQ, so the SQ ID field is checked only in the pipeline model.

The following are outside the pipeline model:

* SQ deletion and implicit completion (checked atomically in the message
  model),
* records of one SQ that link out of fetch order, with head stamps ahead of
  their own slots. An SQ of two entries has one record in flight, and the
  model was cut to that size to stay inside the time limit. The testbench
  cases ``cpl_dr17_order`` and ``cpl_head_laps`` and the bound checker cover
  this,
* the SQ row set-up after Create SQ and the attribute copy,
* the output queue and backpressure from the host write queue (every claim
  is accepted in its cycle),
* refused doorbells. The model host rings only values it has reaped to,
  and the testbench case ``cpl_db_refuse`` covers refusals,
* the arbiter's order. Any eligible list may be picked, so liveness shows
  that progress is always possible, not that a round-robin arbiter is
  fair,
* the phase and MSI-X paths beyond the entry's phase bit.

6 Decisions for the specification
=================================

The following rules were fixed while building the models, where the
architecture left them open. Each rule that can be seen at the ports is now
stated in the Cashel-NVMe Interface Specification, in the section given in
the last column. The others concern the inside of ``csh_cpl`` and are marked
internal. D7 is internal but can lengthen the wait for ``be_done``, which
the specification states.

====  =============================================================  =========
No.   Decision                                                       Section
====  =============================================================  =========
D1    A CQ head doorbell is not taken while its CQ is busy or a      internal
      post is in S1, and no post issues while a doorbell waits.
      There is no recheck bit and no bypass of the head value
D2    A post that finds its CQ busy or parked at S1 leaves the       internal
      pipeline and sets its SQ's wait bit. Every CQ release clears
      all wait bits, and the clear wins over a set in that cycle
D3    The SQ head copy is moved at link time by the record's own     3.1
      slot, not by a message from the fetch unit
D4    A refused head doorbell changes neither the head nor the       5.7
      parked bit
D5    A parked CQ is woken by every accepted head doorbell, also     5.7
      one that frees no slot. A CQ that is still full is parked
      again at S2
D6    The CQ busy bit is set at S1 by a post and at issue by a       internal
      doorbell, and cleared when S2 writes the row
D7    A record is not linked to an SQ list while an operation on     6.1
      that SQ is in the pipeline, counting the issue cycle
D8    The record is freed when the write request is accepted,        5.7
      not when the host reaps the entry
D9    Once the deleting bit is set, no record of that SQ claims a    10.5
      CQ slot. The claim stage samples the bit, and a record of a
      deleting SQ is freed there without a write and without moving
      the tail. Entries that claimed a slot earlier are written
      normally and reach host memory before the Delete SQ
      completion, which uses the same write ID. Implicit
      completions therefore never appear on the CQ, and every CID
      of the SQ without a CQ entry ahead of the Delete SQ
      completion was completed implicitly or never fetched
D10   Delete SQ must finish when the host does not reap its CQ       10.5
      until the Delete SQ completion arrives
D11   An SQ tail doorbell that arrives while the SQ is deleting is   3.7
      written to the tail pointer and starts no fetch. One that
      arrives after the SQ became invalid is an invalid doorbell
      write
D12   The SQ head field of a CQ entry reaped after the Delete SQ     10.5
      completion refers to the deleted SQ and carries no meaning
      for a new SQ
D13   A CQ head doorbell is beyond the posted entries when (new -    3.7
      old) mod size > (tail - old) mod size, where old is the
      current head doorbell value
D14   An MSI-X request that is pending when a further CQ entry of    9.1
      the CQ is posted covers that entry too. The message is always
      queued after the last entry it covers
====  =============================================================  =========

7 Counterexamples
=================

Each case below was seen during development and is reproduced by a
directed test on the RTL, named with the case. Cycle numbers count from the
pick.

**C1 Completion reaped after Delete SQ completes (message model).**
Stimulus: the host submits one command, the controller posts its CQ entry,
firmware deletes the SQ, and the Delete SQ completion arrives before the
host reaps the entry. Expected: the entry is a valid completion and is
reaped normally. Seen: the model's host applied the entry's SQ head to
the SQ state it had reset, and the check that the SQ head does not pass
the tail failed. Fix: the host ignores the SQ head of entries of a
deleted SQ (D12). Test: the top-level test ``delete_sq_in_flight``. The
host holds CQ 1 full with three entries posted and more commands waiting,
firmware deletes SQ 1, and the host reaps the posted entries only after the
Delete I/O Submission Queue completion. They must be reaped as normal
completions, and no further entry may reach CQ 1 once the deletion has
started.

**C2 Append during the claim pipeline (pipeline model).**
Stimulus: the SQ 0 list holds one record R0. Cycle 0: the arbiter picks
SQ 0 and S1 reads R0's link, which is empty. Cycle 1: the tracker
appends R2 to SQ 0, writing R0's link. Cycle 2: S3 claims the slot for R0
and pops the list with the link read in cycle 0. Expected: the SQ 0 list
head becomes R2. Seen: the link is empty although the list is not, so R2
is lost and never posted. Fix: D7. Test: the ``csh_cpl`` unit test
``cpl_c2_append_in_pipe``. It appends a second record to SQ 0 at each of
six offsets from the submission of the first, so the append meets S1, S2
and S3 in turn, and checks that all 12 records are posted.
The ``csh_cpl_chk`` assertion ``a_no_link_on_busy`` flags a record linked
onto an SQ list while that SQ is in the row pipeline.

**C3 Head doorbell in the S2 cycle (pipeline model).**
Stimulus: CQ 0 holds one unreaped entry (tail 1, head doorbell 0) and
SQ 1 has a record. Cycle 0: S1 picks SQ 1 and reads head 0. Cycle 1: the
host reaps and its CQ 0 head doorbell write of 1 lands while S2 checks.
Expected: the record is posted. Seen: S2 used the registered recheck bit,
which was clear, and parked CQ 0. The event set recheck on a CQ that then
left the pipeline, no further doorbell could come, and the record waited
forever with the CQ empty. Fix: D1. Test: the ``csh_cpl`` unit test
``cpl_c3_db_in_s2``, which sets up this case with a CQ of two entries and
lands the head doorbell while S2 checks. It fails if the race does not
reach the full check or if the record is not posted.

**C4 Head doorbell in the S1 cycle (pipeline model).**
Stimulus: CQ 0 holds one unreaped entry (tail 1, head doorbell 0) and
SQ 0 has a record. Cycle 0: the arbiter picks SQ 0 while the host's CQ 0
head doorbell write of 1 lands, and the RAM returns the old head 0.
Expected: the record is posted. Seen: the busy bit was still clear, so
the event set no recheck, and the CQ was not parked, so the event was
dropped. S2 found the CQ full and parked it, and the record waited
forever with the CQ empty. Fix: D1 and D2. Test: the ``csh_cpl`` unit
test ``cpl_c4_db_in_s1``. The doorbell event arrives in the pick cycle and
the head pointer moves one cycle later, so the pick reads the old head. It
has the same two checks as ``cpl_c3_db_in_s2``.

The checks themselves were tested by injecting one fault at a time into a
copy of a model. Every fault below was caught, and each also makes a
directed test or a mutant for the RTL. The check named is the first one
that failed.

==============================================  ========  ===============================================
Injected fault                                  Model     Caught by
==============================================  ========  ===============================================
CQ entry posted without the full check          message   CQ head doorbell beyond the posted entries
Phase not inverted at the CQ wrap               message   New CQ entry at host head carries the host phase
Tracker completes before the data write         message   CQ entry seen before its data
SQ head reported from the fetch pointer         message   Fetch of an SQ slot the host has not written
Fetch reads one entry past the tail             message   Fetch pointer stays between head and tail
Deleting SQ's records wait for CQ space         message   Deadlock with the host holding its CQ
Delete SQ ends before the in-flight count is 0  message   Deletion ends with a fetch in flight
No busy bit                                     pipeline  CQ slot claimed while the host still owns it
No full check at S2                             pipeline  CQ slot claimed while the host still owns it
Head doorbell does not wake a parked CQ         pipeline  Parked CQ is full at the head doorbell value
Full CQ always parked, recheck ignored          pipeline  Parked CQ is full at the head doorbell value
Busy bit cleared at S2 when the record passes   pipeline  CQ slot claimed while the host still owns it
Arbiter blocked by a parked list ahead of it    pipeline  Liveness of CQ 1 with CQ 0 abandoned
Append not stalled during the pipeline          pipeline  List link lost by the claim pipeline
==============================================  ========  ===============================================

Two of these faults at first went unseen, and the models were changed so
that they are caught. The deleting SQ fault passed while the model's host
always kept reaping, so the host may now hold its CQ until the Delete SQ
completion (D10). The early busy clear passed while S1 read the tail after
S3 had written it in the same rule, which acted as a bypass that the RTL
does not have. S1 now reads the values held at the start of the cycle.
