.. ============================================================================
.. mutants.rst
.. One-line RTL faults and the tests that catch them
.. ============================================================================

=====================================
Cashel-NVMe Mutants
=====================================

1 Method
========

A mutant is a one-line fault placed in a copy of the RTL. Each one is run
against the test named for it, and it is killed when that test fails, by a
checker message, a bound assertion or the testbench cycle watchdog. A test
that still passes leaves a survivor. A build error or a wall-clock time-out
is recorded as such and never counts as a kill.

The rows are kept in ``dv/mutants/mutants.tsv``. Every row gives the file,
the line number, the old and the new text of the line, the operator, whether
the line is control or data, the catching test and a status. Rows are only
added. A row leaves the table only if its mutant does not build or its line
is gone from the RTL.

2 Operators
===========

A line qualifies when at least one operator of the following table applies
to it. Operators act only on the right-hand side of an assignment written on
one line, or on an ``if`` condition written on one line. Selects and
replication counts are left alone, because changes there alter widths rather
than logic. A binary operator is recognized only with a space on each side,
as Verible formats it.

=============  ====================================================================
Operator       Change
=============  ====================================================================
eq_ne          ``==`` becomes ``!=``, and ``!=`` becomes ``==``
lt_le          ``<``, ``<=``, ``>``, ``>=`` become ``<=``, ``<``, ``>=``, ``>``
and_or         Binary ``&`` becomes ``|``, and ``|`` becomes ``&``
land_lor       ``&&`` becomes ``||``, and ``||`` becomes ``&&``
add_sub        Binary ``+`` becomes ``-``, and ``-`` becomes ``+``
const_flip     ``1'b0`` becomes ``1'b1``, and ``1'b1`` becomes ``1'b0``
index_off      A constant bit index ``[k]`` becomes ``[k-1]``, or ``[1]`` for ``[0]``
cond_negate    ``if (c)`` becomes ``if (!(c))``
=============  ====================================================================

Lines in a reset branch, lines with a comment and lines with a tab are not
drawn. A constant default at the top of a combinational block
(``x = {W{1'b0}};``) is not flipped, because the lines below it nearly always
overwrite it and the mutant would be equivalent.

The first draw was made with wider rules, which also admitted continuation
lines of an expression and ``case`` items. Its script also offered an
operator that replaced the right-hand side of a register by its reset value,
which drew no row. Later draws use the rules above.

3 Draw
======

The draw is made by ``scripts/mutants.py draw``. The 30 rows are shared
among the ten units and ``rtl/common`` in proportion to their lines of code,
with at least one row each. Half of the rows are control lines and half are
data lines. A line is control when it is an ``if`` condition or when it
drives a single bit, or a vector named as a valid, ready, state, counter,
pointer or similar. Any other vector is data.

For each unit and class, the candidate lines are put in order by ``shuf``
with a random source generated from a fixed seed, which the table records in
a comment line per draw together with the limits of the draw. The lines are
taken in that order. The operator and its position on the line are chosen by
a generator seeded with the same seed and the line's place. A mutant that
fails Verilator lint of its module is passed over for the next line in the
order, so drawn rows build.

The script refuses to draw over an existing table. Later rows are added with
``scripts/mutants.py draw --add N``, which uses the next seed and skips lines
already in the table. Option ``--units`` limits such a draw to the named
units, and it is needed when N is smaller than the number of units. Option
``--files`` limits it further to the named files of those units, so that a
file added after the last draw can be given a row of its own. New rows are
pending.

A unit with fewer candidate lines of one class than its share takes the rest
from the other class. This happens for ``csh_be``, whose qualifying lines are
all control lines, so its row m39 is a control row although a draw of one row
asks for a data line.

The catching test is set from the file the line is in, by the first pattern
of ``dv/mutants/tests.txt`` that matches its path. It is a unit test of that
unit's testbench, or the top-level test ``read_many`` for ``csh_dma.v`` and
``csh_dma_ret.v``, which no unit testbench covers. Five rows were moved to
another test after the draw, as given in the following table.

=====  ========================  ======================  ==================================================
Id     Drawn with                Now                     Reason
=====  ========================  ======================  ==================================================
m02    common_ram_1r1w_32x224    common_ram_1r1w_12x46   The line is built only for a RAM with fewer words
                                                         than one macro, so a test of that size was added
m04    regs_doorbell             regs_enable             The doorbell test never reads CC
m19    read_many                 slverr_mid_write        ``read_many`` raises no host error, so the error
                                                         arbiter is never exercised
m34    cpl_random                cpl_delete              The random test never deletes an SQ or stops the
                                                         controller
m37    regs_doorbell             regs_msix               The doorbell test makes no MSI-X access
=====  ========================  ======================  ==================================================

4 Running
=========

``make mutants`` runs every active row, and
``make mutants MUTANTS="m01 m05"`` runs the named rows only. Each mutant is
applied to a copy of ``rtl/``, ``dv/`` and ``formal/`` in
``build/mutants/<id>/``, and only the testbench of the row's test is built
there, with the options of ``make test``. Once the result of a copy is
known, only its logs are kept. A kill counts only for a test that passes on
the unchanged tree. That result is read from ``build/test/results.txt``,
which ``make test`` writes with a digest of ``rtl/``, ``dv/`` and
``formal/`` and its build options. A named test without a result of the
same tree and options is first run on an unchanged copy, as happens when
``make mutants`` runs alone. A row whose test failed in either run is
reported as an error. Up to ``NPROC`` mutants run at once, and each
Verilator build uses one job. A mutant's time-out is three times its test's
time on the unchanged tree plus 60 s, and at most ``TOP_TIMEOUT``.

The test builds go through ccache, and Verilator groups the generated C++
into the same four files whatever the number of build jobs. A mutant copy
therefore compiles only the groups that its change alters, together with
every group when the change alters the model's header.

The results are classed in the following table.

================  ======  ==========================================================
Result            Kill    Cause
================  ======  ==========================================================
killed            yes     The test failed, by a checker message, a bound assertion
                          or the testbench cycle watchdog
survived          no      The test passed
build error       no      The mutant did not build
timeout           no      The wall-clock time-out was reached
error             no      The old text was not found, or the test failed unchanged
================  ======  ==========================================================

The run ends with a line ``N passed, N failed``, where passed counts killed
mutants and failed counts the other results of rows that are not waived. The
table is printed and also written to ``build/mutants/report.txt``. A waiver
is a line in ``dv/mutants/waivers.txt`` with the row id and its reason. At
most two waivers are accepted, and one is in use (section 7).

A row is active when the unit tests of its testbench pass under
``make test-unit``. Pending rows are not run. Rows are moved with
``scripts/mutants.py mark active|pending <id>...``.

A row that survives because no port can observe it is proved equivalent
with eqy. Its config is ``dv/mutants/<id>.eqy``, and
``scripts/mutants.py prove <id>`` copies ``rtl/`` unchanged into
``build/mutants/eqy_<id>/gold/`` and with the mutant into ``gate/`` and runs
eqy there with ``NPROC`` jobs. ``make mutants`` runs every such proof before
the mutants, ``make mutants-eqy`` runs the proofs alone, and ``MUTANTS``
selects among them as for the runs. A proof passes only when eqy proves every
partition. An unproved partition, an error or the time-out of 30 minutes
fails the target.

The old text is compared with alignment spaces collapsed, because Verible
realigns lines when a file is edited. Of the lines of the file that hold the
old text, the one at the row's line is mutated, or else the one nearest to
it, and the run notes such a move in the result. The table is brought up to
date by ``scripts/mutants.py relines``. A row whose old text is gone, or
whose two nearest copies of it are equally far from its line, is reported and
left in the table. It is removed only by ``relines --drop-gone``. ``relines``
searches only the row's own file, so a line that moves to another file has
the file and line fields of its row edited by hand. This was done for m19
when the error arbiter of ``csh_dma.v`` moved, with the same text, into
``csh_dma_ret.v``, and for m31 when the row pipeline of ``csh_fetch.v`` moved
into ``csh_fetch_row.v``.

5 Results
=========

5.1 Table
---------

The table holds 34 rows, and every row is active, so the share of every unit
and of ``rtl/common`` runs in ``make mutants`` and in CI. Rows m01 to m30
come from draw 1. The per-queue state rework removed the lines of m03, m08,
m09, m22, m23 and m25, and those rows left the table. Rows m31 to m38 were
drawn for the units that lost them, and m39 for ``csh_be``, which had no
row. When the PRP lookup became a pipeline, the line of m14 was removed, and
m40 was drawn for ``csh_prp`` in draw 4. That draw gave a data line, so the
unit has two data rows where it had one of each class. Rows m06, m10 and m24
carry the lines onto which Verible joined their statements, with the same
operator change, and m26 its line with the new padding. A landing line of
``csh_prp`` later gained an error bit ahead of its valid bit, and m40 carries
that line with the same change to the valid bit. Row m41 was drawn in draw 5
for ``csh_dma_wr_gate.v``, which was added after draw 4, with the draw
limited to that file. It gave line 149, one of the two data lines of the
file.

The shares follow the line counts of draw 1. With the line counts of this
revision, the draw script would give ``csh_fetch``, ``csh_fw`` and
``csh_regs`` three rows each and ``csh_dma`` six, where the table holds two,
four, four and seven. No rows were drawn or removed for this.

Since the last run of every row, ten rows moved with their text unchanged.
Rows m11 (``csh_cmd_track.v``), m15 (``csh_prp_lookup.v``), m17, m20 and
m21 (``csh_dma_wr_hwq.v``), m33 and m34 (``csh_cpl.v``) and m40
(``csh_prp.v``) moved within their files and were followed to their new
lines. Row m19 moved with the error arbiter into ``csh_dma_ret.v``, and
m31 with the row pipeline into ``csh_fetch_row.v``, so their file fields were
edited by hand (section 4). When the burst limit of ``csh_fetch_row.v`` moved
into the fetch include file, ``relines`` followed m31 up
one line, to line 214. It found the old text of every other row at its own
line, so no row was redrawn or removed. The old text of
m02 also stands on line 112 of ``csh_ram_1r1w.v``, and that of m17 on lines
235 and 248 of ``csh_dma_wr_hwq.v``, so both rows depend on their line
fields (117 and 269). For every row, the line and the three lines above and
below it were compared with those of the revision of the last run of every
row, and they are the same apart from alignment, so every row still mutates
the statement that run mutated.

5.2 Runs
--------

The last run of every row was made with ``make mutants NPROC=2`` on the
previous revision, before m41 was drawn. Its RTL, testbenches and properties
are those of this revision. No ``build/test/results.txt`` of the same tree
existed, so the 20 tests named in the table were first run on unchanged
copies, and all 20 passed. The eqy proof of m05 ran first and passed, with
every partition proved. The run ended with ``30 passed, 0 failed``: 30 rows
were killed, and m05 survived and is waived. No row gave a build error, a
time-out or an error.

In this revision, which changed the mutant scripts and added m41, five rows
were run with ``make mutants NPROC=1``: m41 alone, then m12, m16, m19 and
m34 together. Their five tests were first run on unchanged copies, and all
five passed. All five rows were killed, and m12, m16, m19 and m34 with the
causes of the full run. The proof of m05 was run again with
``make mutants-eqy MUTANTS=m05 NPROC=1`` and proved all 1821 partitions. The
other 26 rows were not run in this revision, so their results in the
following table are those of the full run.

Rows m24 and m26 were run with ``make mutants MUTANTS="m24 m26" NPROC=2``
when they were put back. Their tests, ``cpl_random`` and ``irq_random``, were
first run on unchanged copies and passed, and both rows were killed, with the
causes given in the table. ``make mutants`` in CI runs every active row.

=====  ======  =======  ===========  ======================  ========  ======================================================
Id     Unit    Class    Operator     Test                    Result    Cause
=====  ======  =======  ===========  ======================  ========  ======================================================
m01    common  control  cond_negate  common_skid             killed    Output data out of order
m02    common  data     const_flip   common_ram_1r1w_12x46   killed    Read data differs from the written data
m04    regs    data     const_flip   regs_enable             killed    CC reads ``ffffc000`` after reset
m05    regs    data     const_flip   regs_doorbell           survived  Waived, proved equivalent by eqy (section 7)
m06    qctx    control  eq_ne        qctx_prims              killed    Assertion ``a_sq_has_cq`` of ``csh_qctx_chk``
m07    qctx    data     and_or       qctx_prims              killed    Interrupt client reads an SQ row of wrong attributes
m10    cmd     control  land_lor     cmd_traffic             killed    Assertion ``a_alloc_slot`` of ``csh_cmd_chk``
m11    cmd     control  land_lor     cmd_traffic             killed    Assertion ``a_reservation`` of ``csh_cmd_chk``
m12    cmd     data     const_flip   cmd_traffic             killed    Valid command completed with PRP Offset Invalid
m13    cmd     data     land_lor     cmd_traffic             killed    Dispatch of a command the model rejects
m15    prp     data     const_flip   prp_random              killed    Chunk reported with PRP Offset Invalid
m16    dma     control  land_lor     dma_rd_random           killed    Assertion ``m_free_open`` of ``csh_dma_rd_props``
m17    dma     control  cond_negate  dma_wr_misc             killed    MSI-X message written to a wrong address
m18    dma     control  eq_ne        dma_wr_misc             killed    Test not finished, 2 of 150 chunks sent
m19    dma     data     index_off    slverr_mid_write        killed    Assertion ``a_err_data`` of ``csh_dma_ret_chk``
m20    dma     data     const_flip   dma_wr_misc             killed    Shared-queue write with all strobes set
m21    dma     data     const_flip   dma_wr_misc             killed    Assertion ``a_aw_len`` of ``csh_axi_chk``
m24    cpl     data     const_flip   cpl_random              killed    Assertion ``a_rec_entry_ids`` of ``csh_cpl_props``
m26    irq     data     and_or       irq_random              killed    Message address or data of vector 11 wrong
m27    fw      control  eq_ne        fw_events               killed    Event enable register reads wrong
m28    fw      control  eq_ne        fw_events               killed    Event enable register reads wrong
m29    fw      data     const_flip   fw_mbox                 killed    MBOX_SQE dword 0 reads wrong
m30    fw      data     const_flip   fw_abort                killed    ARM of a slot delayed beside a quiet slot
m31    fetch   control  const_flip   fetch_wrr               killed    No fetch progress for 20000 cycles
m32    fetch   data     const_flip   fetch_wrr               killed    Assertion ``a_seq_next`` of ``csh_fetch_ring_props``
m33    cpl     control  cond_negate  cpl_random              killed    Assertion ``a_sq_owner`` of ``csh_cpl_props``
m34    cpl     data     and_or       cpl_delete              killed    Deleting SQ waits for CQ space
m35    irq     control  land_lor     irq_random              killed    Assertion ``a_send_clears_pba`` of ``csh_irq_chk``
m36    irq     data     const_flip   irq_random              killed    Second PBA dword wrong after traffic
m37    regs    control  land_lor     regs_msix               killed    Assertion ``a_msix_wr_bresp`` of ``csh_regs_chk``
m38    regs    data     const_flip   regs_shutdown           killed    Assertion ``a_prim_base_page`` of ``csh_regs_chk``
m39    be      control  land_lor     be_random               killed    Assertion ``a_no_accept_in_reset`` of ``csh_be_chk``
m40    prp     data     const_flip   prp_random              killed    No chunk out for 50000 cycles
m41    dma     data     const_flip   dma_wr_misc             killed    Test not finished, 2 of 150 chunks sent
=====  ======  =======  ===========  ======================  ========  ======================================================

The full run took 24 minutes of wall time and 35 minutes of processor time
on the shared 8-core machine, whose load average stayed between 1 and 4. The
eqy proof of m05 took 1.8 minutes of that wall time. The same run was made
on two earlier revisions, which lacked the checker ``csh_dma_ret_chk`` and
the later stop tests, and one of which kept the burst limit in
``csh_fetch_row.v``. It gave the same result for every row, except that m19
was caught by the check of ERR_INFO in ``slverr_mid_write``. Each of those
runs took 71 minutes of wall time at a load average of 15 to 27.

The runs of this revision were made at a load average of 15 to 21. The run
of m12, m16, m19 and m34 took 71 minutes of wall time, most of it in the two
builds of the top-level testbench with one job each. Row m41 and the proof
of m05 were each run twice, before and after the last change to the
argument parsing of the script, with the same results. The run of m41 took
2 minutes and then, with its builds in ccache, 1 minute. The proof took 5.4
and 8.2 minutes with one eqy job.

5.3 Earlier survivors
---------------------

Rows m34, m36, m37 and m38 survived their tests in an earlier run. None of
them is equivalent, so each got a check that sees its fault, and the design
was left as it is.

* m34 makes a deleting SQ wait for CQ space unless the controller is also
  stopping. ``cpl_random`` neither deletes an SQ nor stops the controller, so
  the row was moved to ``cpl_delete``, which does both.
* m36 sets the unused bits of the second PBA dword. ``irq_random`` now reads
  both PBA dwords after its traffic and compares them with its model.
* m37 lets the write engine answer an MSI-X table write on B before
  ``csh_irq`` has answered the request. ``csh_regs_chk`` now asserts
  (``a_msix_wr_bresp``) that no BAR0 write is answered while an MSI-X write
  request is pending or unanswered. ``regs_doorbell`` makes no MSI-X access,
  so the row was also moved to ``regs_msix``.
* m38 sets bits 11:0 of the admin queue base given to ``csh_qctx``.
  ``csh_regs_chk`` now asserts (``a_prim_base_page``) that this base starts
  on a page, because bits 11:0 of ASQ and ACQ are reserved.

6 Deliberate test bugs
======================

The two changes below are deliberate test bugs. Each is applied to a copy of
the tree for a check of test sensitivity, and neither is ever part of the
product or a row of ``dv/mutants/mutants.tsv``. P1 takes the stop out of
two places in ``csh_cmd``: a stop no longer sets every recorded-error flag,
and the operation that reaches the completion point during a stop is no
longer marked. P2 leaves the staging ring out of ``fetch_idle`` in
``csh_fetch``.

The tests ``stop_chunks_moving`` and ``stop_fetch_drop_reenable`` were
written for these changes from the stop, shutdown and DR-33 text of the
interface specification (sections 5.6, 10.2 and 10.4). In
``stop_chunks_moving`` the chunk return is the last checkpoint of 16
single-chunk Reads or Writes, because the back end sends ``be_done`` with each
slot. In ``stop_fetch_drop_reenable`` CC.EN is set again before a disable
has ended, while the entries of three failed SQ reads wait in the staging
ring behind a fourth. Both passed on the unchanged tree with ``make test-top
NPROC=2``.

P1 removes the ``regs_ctrl_stop`` branch of ``cmd_ctx_err_q`` in
``csh_cmd_track.v`` and the term ``regs_ctrl_stop`` of ``cmd_mark_s2`` in
``csh_cmd_update.v``. P2 removes ``fetch_ring_empty`` from the assignment of
``fetch_idle`` in ``csh_fetch.v``. In this revision each copy was cloned from
the committed tree, and the tests were run by ``scripts/run_tests.py`` with two
jobs and their seeds of ``dv/tests/top_tests.txt``. The six tests first passed
on an unchanged clone. Each bug was run on two copies, one with every checker
and one without the assertion that watches the changed logic inside its unit.
Cycles are testbench cycles, and r is the cycle r of the stop (interface
specification, section 5.6). The results are given in the following table.

=====  ==============================  ==================================  ======================================================
Bug    Checkers                        Test                                Result on the copy
=====  ==============================  ==================================  ======================================================
P1     All                             ``dr33_list_wait_disable``          Failed, assertion ``a_err_flag_set_by_stop`` of
                                                                           ``csh_cmd_chk`` at cycle 1440, two cycles after r of
                                                                           the first stop
P1     All                             ``dr33_write_list_wait_disable``    Failed, same assertion at cycle 1753, two cycles after
                                                                           r of the first stop
P1     All                             ``dr33_list_wait_shutdown``         Failed, same assertion at cycle 1440, two cycles after
                                                                           r of the first stop
P1     All                             ``stop_chunks_moving``              Failed, same assertion at cycle 1302, two cycles after
                                                                           r of the first stop
P1     No ``a_err_flag_set_by_stop``   ``dr33_list_wait_disable``          Failed, reference model at cycle 2021, buffer AR of a
                                                                           stopped Read 583 cycles after r (1438)
P1     Same                            ``dr33_write_list_wait_disable``    Failed, reference model at cycle 2022, host AR of a
                                                                           stopped Write 271 cycles after r (1751)
P1     Same                            ``dr33_list_wait_shutdown``         Failed, reference model at cycle 2021, buffer AR of a
                                                                           stopped Read 583 cycles after r (1438)
P1     Same                            ``stop_chunks_moving``              Failed, reference model at cycle 1320, buffer AR of a
                                                                           stopped Read 20 cycles after r (1300)
P2     All                             ``stop_fetch_drop_reenable``        Failed, assertion ``a_idle_no_entry`` of
                                                                           ``csh_fetch_chk`` at cycle 368, with one entry in the
                                                                           ring and before any stop
P2     All                             ``dr43_stop_fetch_landing``         Failed, same assertion at cycle 368, before any stop
P2     No ``a_idle_no_entry``          ``stop_fetch_drop_reenable``        Passed, 8407 cycles
P2     Same                            ``dr43_stop_fetch_landing``         Passed, 50287 cycles
=====  ==============================  ==================================  ======================================================

Without ``a_err_flag_set_by_stop``, P1 is seen at the ports by all four
tests. In each of them the reference model reported burst starts of stopped
commands at r + 8 or later after each stop, until the limit of 50 errors
ended the test. Read chunks that followed a stop went on with their buffer and
host bursts, and Write chunks with their host reads and buffer writes. The
three DR-33 tests also failed their own checks, which count the bursts after
the CC write and the bytes written to the host page or slot of the later
chunks. ``stop_chunks_moving`` reached the error limit before its own checks
ran.

In both tests P2 is caught only by ``a_idle_no_entry``, which fails at the
first entry that waits in the staging ring, in the traffic ahead of the first
stop. Without that assertion both tests passed. The port log of
``dr43_stop_fetch_landing`` was the same as on the unchanged clone, and
``stop_fetch_drop_reenable`` ended 4 cycles earlier (8407 cycles against 8411)
with no check failing. Neither test sees P2 at the ports. No other top-level
test was run on the P2 copies.

7 Survivors
===========

Row m05 sets the write strobe of an MSI-X read request to all ones. The
interrupt unit uses ``regs_msix_wstrb`` only together with
``regs_msix_write``, which is low for a read, so the simulation mutant
survives. Inside ``csh_nvme`` the strobe runs from ``csh_regs_bar`` through
``csh_regs`` to ``csh_irq`` and nowhere else. The mutant is therefore proved
equivalent on ``csh_mut_bar_irq`` (``dv/mutants/``), which joins those two
blocks and leaves every other port of either one free. The RAMs and the
interrupt aggregation are black boxes in both designs, because none of them
sees the MSI-X access port, and eqy proves their inputs equal like any other
net.

The strobe and the write flag are left unmatched, so both copies of each lie
in the partitions of ``irq_acc_wr`` and ``irq_acc_rd``. Those two partitions
are proved by abc pdr, which finds the invariant that the strobes differ only
while the flag is low. Every other partition is proved by induction at depth 5.
As in every eqy proof, an output is compared only where the unchanged design
drives a known value, so a register without reset is compared only once it
has been written. The waiver in ``dv/mutants/waivers.txt`` cites this proof.

To show that the proof can fail, it was run by hand with the strobe of an
MSI-X write request set to all ones instead, a change that lets a partial
write update the table. pdr then found a counterexample in the partition of
``irq_acc_wr`` at step 2. That check is not part of ``make mutants``.
