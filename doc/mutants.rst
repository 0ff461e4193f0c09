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
lines of an expression and ``case`` items, and had a tenth operator
(``reset_rhs``) that replaced the right-hand side of a register by its reset
value. Those rows stay in the table as drawn. Later draws use the rules above.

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

The catching test is set from the file the line is in. It is a unit test
of that unit's testbench, or the top-level test ``read_many`` for
``csh_dma.v``, which no unit testbench covers. Two rows were moved to
another test after the draw, as given in the following table.

=====  ========================  ======================  ==================================================
Id     Drawn with                Now                     Reason
=====  ========================  ======================  ==================================================
m02    common_ram_1r1w_32x224    common_ram_1r1w_12x46   The line is built only for a RAM with fewer words
                                                         than one macro, so a test of that size was added
m04    regs_doorbell             regs_enable             The doorbell test never reads CC
=====  ========================  ======================  ==================================================

4 Running
=========

``make mutants`` runs every active row, and
``make mutants MUTANTS="m01 m05"`` runs the named rows only. Each mutant is
applied to a copy of ``rtl/`` and ``dv/`` in ``build/mutants/<id>/``. Every
named test is first run on an unchanged copy, and a row whose test fails
there is reported as an error. Up to ``NPROC`` mutants run at once, and each
Verilator build uses two jobs. A mutant's time-out is three times its test's
time on the unchanged copy plus 60 s, and at most ``TOP_TIMEOUT``.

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

The old text is compared with alignment spaces collapsed, because Verible
realigns lines when a file is edited. When the old text is no longer at the
row's line but is found on exactly one other line of the file, the run
mutates that line and notes the move in the result. The table is brought up
to date by ``scripts/mutants.py relines``. A row whose old text is gone, or
is found on more than one line, is reported and left in the table. It is
removed only by ``relines --drop-gone``.

5 Results
=========

The last run was made with ``make mutants`` on every active row. It ended
with ``20 passed, 0 failed`` and one waived survivor. Rows m08 and m09 of the
fetch arbiter were killed in that run and have since left the table, because
the class rotation and I/O limit lines they changed are gone from the RTL.
The results of the remaining rows are given in the following table.

=====  ======  =======  ===========  ======================  ================
Id     Unit    Class    Operator     Test                    Result
=====  ======  =======  ===========  ======================  ================
m01    common  control  cond_negate  common_skid             killed
m02    common  data     const_flip   common_ram_1r1w_12x46   killed
m03    regs    control  lt_le        regs_doorbell           killed
m04    regs    data     const_flip   regs_enable             killed
m05    regs    data     const_flip   regs_doorbell           survived, waived
m06    qctx    control  eq_ne        qctx_prims              killed
m07    qctx    data     and_or       qctx_prims              killed
m10    cmd     control  land_lor     cmd_traffic             killed
m11    cmd     control  land_lor     cmd_traffic             killed
m12    cmd     data     const_flip   cmd_traffic             killed
m13    cmd     data     land_lor     cmd_traffic             killed
m14    prp     control  land_lor     prp_random              killed
m15    prp     data     const_flip   prp_random              killed
m16    dma     control  land_lor     dma_rd_random           killed
m17    dma     control  cond_negate  dma_wr_misc             killed
m18    dma     control  eq_ne        dma_wr_misc             killed
m20    dma     data     const_flip   dma_wr_misc             killed
m21    dma     data     const_flip   dma_wr_misc             killed
m22    be      control  land_lor     be_random               killed
=====  ======  =======  ===========  ======================  ================

Every active row built, and no row timed out. Rows m03 and m22 have since
left the table because their lines are gone from the RTL. The CQ head check
of m03 moved to the completion engine, and the ready of m22 is now gated by a
flop instead of ``rst_n``. Rows m04 and m05 followed their lines into
``csh_regs_cfg.v`` and ``csh_regs_bar.v`` and have not been run there. The run took about 28 minutes
on a shared eight-core machine that was also running other builds. Each
mutant needs its own Verilator build, so that time is set by the builds.

6 Survivors
===========

Two mutants survived. Row m05 sets the write strobe of an MSI-X read request
to all ones. The interrupt unit samples ``regs_msix_wstrb`` only together
with ``regs_msix_write``, so the fault cannot reach a port of ``csh_nvme``.
It is waived in ``dv/mutants/waivers.txt``. The waiver should be replaced by
an eqy proof over ``csh_regs`` and ``csh_irq`` together, which has not been
run.

Row m30 turns the one-hot slot decode of ``csh_fw_abort`` into a mask of the
addressed slot and every slot above it. An arm of one slot is then held
while any higher slot is in its quiet time. The tests miss it, because no
case arms a slot while a higher slot is quiet and checks that the write
completes without wait states. Such a case is needed in ``fw_abort``. The
row is pending with the other firmware rows.

7 Pending rows
==============

The rows in the following table are pending and are not run by
``make mutants``.

=====  ======  ======================  ==================================================
Id     Unit    Test                    Reason
=====  ======  ======================  ==================================================
m19    dma     read_many               ``csh_dma.v`` has no unit testbench, and the
                                       top-level build takes about 5 minutes
m23    cpl     cpl_random              The completion engine testbench does not build
m24    cpl     cpl_random              As m23
m26    irq     irq_random              The interrupt unit testbench does not build
m27    fw      fw_events               The firmware unit has not landed
m28    fw      fw_events               As m27
m29    fw      fw_mbox                 As m27
m30    fw      fw_abort                As m27, and the mutant survives (section 6)
=====  ======  ======================  ==================================================

The firmware rows were run by hand with ``scripts/mutants.py run``. Rows m27,
m28 and m29 were killed and m30 survived.
