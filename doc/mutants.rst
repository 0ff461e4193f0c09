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
a comment line per draw. The lines are taken in that order. The operator and
its position on the line are chosen by a generator seeded with the same seed
and the line's place. A mutant that fails Verilator lint of its module is
passed over for the next line in the order, so drawn rows build.

The script refuses to draw over an existing table. Later rows are added with
``scripts/mutants.py draw --add N``, which uses the next seed and skips lines
already in the table. Option ``--units`` limits such a draw to the named
units, and it is needed when N is smaller than the number of units. New rows
are pending.

A unit with fewer candidate lines of one class than its share takes the rest
from the other class. This happens for ``csh_be``, whose qualifying lines are
all control lines, so its row m39 is a control row although a draw of one row
asks for a data line.

The catching test is set from the file the line is in. It is a unit test
of that unit's testbench, or the top-level test ``read_many`` for
``csh_dma.v`` and ``csh_dma_ret.v``, which no unit testbench covers. Five rows were moved to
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
there, with the options of ``make test``. A kill counts only for a test that
passes on the unchanged tree. That result is read from
``build/test/results.txt``, which ``make test`` writes with a digest of
``rtl/``, ``dv/`` and ``formal/`` and its build options. A named test
without a result of the same tree and options is first run on an unchanged
copy, as happens when ``make mutants`` runs alone. A row whose test failed
in either run is reported as an error. Up to ``NPROC`` mutants run at once,
and each Verilator build uses one job. A mutant's time-out is three times
its test's time on the unchanged tree plus 60 s, and at most
``TOP_TIMEOUT``.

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
most two waivers are accepted, and one is in use (section 6).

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
realigns lines when a file is edited. When the old text is no longer at the
row's line but is found on exactly one other line of the file, the run
mutates that line and notes the move in the result. The table is brought up
to date by ``scripts/mutants.py relines``. A row whose old text is gone, or
is found on more than one line, is reported and left in the table. It is
removed only by ``relines --drop-gone``. ``relines`` searches only the row's
own file, so a line that moves to another file has the file and line fields
of its row edited by hand. This was done for m19 when the error arbiter of
``csh_dma.v`` moved, with the same text, into ``csh_dma_ret.v``, and for m31
when the row pipeline of ``csh_fetch.v`` moved into ``csh_fetch_row.v``.

5 Results
=========

The table holds 31 rows, and every active row runs in ``make mutants`` and so
in CI. In the whole ``.ci/run`` of this revision, 30 rows were killed and
m05 survived, waived, with its eqy proof passing. Every unit has at least one active row. The rows m01 to m30 that are
still in the table were killed in the last CI run before the per-queue state
rework, apart from m05, which survives and is waived (section 6). The rework
and the Verible formatting that came with it moved many lines. Rows whose text
moved were followed to their new lines, and rows m06 and m10, whose statements
Verible joined onto one line, now carry the joined line with the same
operator change. Rows m03, m08, m09, m22, m23, m24, m25 and m26 left the table
because the rework removed their lines. Rows m31 to m38 were drawn for the
units that lost them, and m39 for ``csh_be``, which had no row. When the
PRP lookup became a pipeline, the line of m14 was removed and the row left
the table, and m40 was drawn for ``csh_prp`` in draw 4. The draw gave a data
line, so the unit now has two data rows where it had one of each class. Row
m15 was followed to its new line. Both prp rows were then run by
``scripts/mutants.py run m15 m40``, which runs the test on an unchanged copy
first as ``make mutants`` does, and both were killed. m15 made prp_random
report a chunk with PRP Offset Invalid that the model expects to succeed, and
m40, which lands every list line as invalid, left prp_random with no chunk
out for 50,000 cycles. A landing line later gained an error bit ahead of its
valid bit, and m40 now carries that line with the same change to the valid
bit. Run alone with ``make mutants MUTANTS="m40" NPROC=1``, it was killed in
the same way.

For this revision every row's old text was checked against the RTL. It was
found at the row's line for every row but m31, which was followed to its new
line with ``relines``. The rows listed in the following table were run with
``make mutants MUTANTS="..." NPROC=2``. Row m19 was run again because its
last run was made before the mutant copies carried ``formal/``.

=====  ================  ========  =========================================================
Id     Test              Result    Cause
=====  ================  ========  =========================================================
m19    slverr_mid_write  killed    Wrong error information in ERR_INFO and ERR_ADDR
m31    fetch_wrr         killed    No fetch progress for 20000 cycles
m32    fetch_wrr         killed    Sequence number differs from the model
m33    cpl_random        killed    Assertion ``a_sqhd_is_copy`` of ``csh_cpl_chk``
m34    cpl_random        survived  No deletion or stop in the test, moved to cpl_delete
m34    cpl_delete        killed    Deleting SQ waits for CQ space
m35    irq_random        killed    Assertion ``a_send_clears_pba`` of ``csh_irq_chk``
m36    irq_random        survived  Second PBA dword not read, test extended (below)
m36    irq_random        killed    Second PBA dword wrong, once the test reads it
m37    regs_doorbell     survived  No MSI-X access in the test, checker extended
m37    regs_doorbell     survived  Again with the extended checker, moved to regs_msix
m37    regs_msix         killed    Assertion ``a_msix_wr_bresp`` of ``csh_regs_chk``
m38    regs_shutdown     survived  Admin queue base not checked, checker extended
m38    regs_shutdown     killed    Assertion ``a_prim_base_page`` of ``csh_regs_chk``
m39    be_random         killed    Assertion of ``csh_be_chk``
=====  ================  ========  =========================================================

Rows m34, m36, m37 and m38 survived their tests. None of them is equivalent,
so each got a check that sees its fault, and the design was left as it is.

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

Rows m34 and m37 were run against ``cpl_delete`` and ``regs_msix`` by the
same trial code as ``make mutants``, but without the run of the test on an
unchanged copy that ``make mutants`` makes first. ``regs_msix`` and
``cpl_delete`` pass in ``make test``. Row m38 and rows m36 and m37 on their old tests were run
with ``make mutants`` again after the checks were added.

The run of m19 and m31 to m38 took 109 minutes of wall time on the shared
8-core machine, which was loaded far beyond its cores by other work during the run.
Most of it was spent in C++ compiles: each build of the ``csh_cpl`` unit
testbench took 30 to 40 minutes, and the build of the top-level testbench
for m19 about 30 minutes, once for the unchanged copy and once for the
mutant. Rows m33 and m34 add two ``csh_cpl`` builds to every CI run of
``make mutants``. The eqy proof of m05 took 12 minutes of wall time with two
jobs on the same machine, for 3.5 minutes of processor time.

The rows are listed in the following table.

=====  ======  =======  ===========  ======================  =======
Id     Unit    Class    Operator     Test                    Status
=====  ======  =======  ===========  ======================  =======
m01    common  control  cond_negate  common_skid             active
m02    common  data     const_flip   common_ram_1r1w_12x46   active
m04    regs    data     const_flip   regs_enable             active
m05    regs    data     const_flip   regs_doorbell           active
m06    qctx    control  eq_ne        qctx_prims              active
m07    qctx    data     and_or       qctx_prims              active
m10    cmd     control  land_lor     cmd_traffic             active
m11    cmd     control  land_lor     cmd_traffic             active
m12    cmd     data     const_flip   cmd_traffic             active
m13    cmd     data     land_lor     cmd_traffic             active
m15    prp     data     const_flip   prp_random              active
m16    dma     control  land_lor     dma_rd_random           active
m17    dma     control  cond_negate  dma_wr_misc             active
m18    dma     control  eq_ne        dma_wr_misc             active
m19    dma     data     index_off    slverr_mid_write        active
m20    dma     data     const_flip   dma_wr_misc             active
m21    dma     data     const_flip   dma_wr_misc             active
m27    fw      control  eq_ne        fw_events               active
m28    fw      control  eq_ne        fw_events               active
m29    fw      data     const_flip   fw_mbox                 active
m30    fw      data     const_flip   fw_abort                active
m31    fetch   control  const_flip   fetch_wrr               active
m32    fetch   data     const_flip   fetch_wrr               active
m33    cpl     control  cond_negate  cpl_random              active
m34    cpl     data     and_or       cpl_delete              active
m35    irq     control  land_lor     irq_random              active
m36    irq     data     const_flip   irq_random              active
m37    regs    control  land_lor     regs_msix               active
m38    regs    data     const_flip   regs_shutdown           active
m39    be      control  land_lor     be_random               active
m40    prp     data     const_flip   prp_random              active
=====  ======  =======  ===========  ======================  =======

6 Survivors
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
