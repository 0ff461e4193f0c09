.. ============================================================================
.. coverage.rst
.. Code and cover point coverage of csh_nvme
.. ============================================================================

=============================
Cashel-NVMe Coverage
=============================

1 Design
========

Every testbench of ``make test`` is built with Verilator coverage enabled,
so each test run on its usual seed leaves its coverage data, and coverage is
measured by merging the data of all runs. The report is made from the
project root::

    make coverage

It reads the data of the last ``make test``. When ``build/test/results.txt``
holds no result of every test from the same ``rtl/``, ``dv/`` and
``formal/`` trees and build options, ``make coverage`` runs ``make test``
first. The builds add ``--coverage-line --coverage-user`` to the test
options, and toggle coverage is left off. Each run writes
``build/coverage/data/<test>.dat``.
The files are merged by ``verilator_coverage --write`` into
``build/coverage/merged.dat``, which ``scripts/coverage_report.py`` reads.
Annotated sources are written to ``build/coverage/annotate`` by
``verilator_coverage --annotate``, and the printed report, which ends with
the uncovered points of the design, to ``build/coverage/report.txt``. The
tests are run by ``scripts/run_tests.py``, so a failing test is reported in
the same table as in ``make test``. A test that stops on an error leaves no
data, and the report lists it by name.

Only files under ``rtl/`` are counted. Testbench and checker code is left
out. A point of a module is counted once, however many instances, parameter
sets and testbenches contain it, and it is covered when any run reaches it.
The target exits non-zero when the line or branch figure is below its
target, or when a cover point is unhit and not listed as a known miss. It
also stops with an error when the data cannot be merged or the merged file
holds a line that the report cannot read. A figure with no points fails.

2 Metrics
=========

Verilator 5.052 places the points of the following table. Its
``--coverage-line`` option places both the line and the branch points, and
``verilator_coverage`` reports them as separate types. The branch type is the
one that stands for branches.

============  ==========  ==================================================  ======
Metric        Type        Point                                               Target
============  ==========  ==================================================  ======
Line          ``line``    Every procedural block, every arm of an ``if``      90%
                          chain with an ``else``, every ``case`` item
Branch        ``branch``  Both arms of every ``if`` without an ``else``, and  90%
                          both arms of every conditional operator
Cover points  ``user``    Every ``cover property`` in the checkers under      100%
                          ``dv/chk``, counted once per statement
============  ==========  ==================================================  ======

Line points are blocks, not source lines, so a file of continuous
assignments and instances only (``csh_nvme.v``, ``csh_dma.v``,
``csh_dma_rd.v``, ``csh_fw.v`` and the macro wrappers) has no point. The cover point target is
every cover point of the test plan, which lives in the checkers. Every
``cover property`` must carry a label, by which it is counted, and a cover
statement of a checker that no testbench binds counts as unhit.

3 Exclusions
============

Exclusions are kept in ``dv/coverage/exclusions.txt``, one per line as file,
line range and reason. A line without a reason, or one that names a missing
file, stops the report. An exclusion that no longer matches a point is
printed as such. Only code that cannot be reached by design is excluded. The
exclusions are listed in the following table.

====================================  =========  ===============================================
File                                  Lines      Reason
====================================  =========  ===============================================
``rtl/macros/*.v``                    all        Simulation models of the ASAP7 hard macros,
                                                 black boxes in synthesis
``rtl/include/csh_clog2.vh``          all        Constant function, evaluated during elaboration
``rtl/include/csh_ram_shape_fn.vh``   all        Constant functions, evaluated during elaboration
``rtl/fw/csh_fw_mbox.v``              142-143    Default arm of the mailbox write state machine
``rtl/fw/csh_fw_mbox.v``              242-243    Default arm of the mailbox read state machine
``rtl/fw/csh_fw_qop.v``               199-200    Default arm of the queue operation state machine
``rtl/fw/csh_fw_xfer.v``              374-375    Default arm of the transfer read state machine
``rtl/qctx/csh_qctx.v``               456-457    Default arm of a full case (all 8 states named)
``rtl/regs/csh_regs_bar.v``           318-319    Default arm of the BAR0 write state machine
``rtl/regs/csh_regs_bar.v``           374-375    Default arm of the BAR0 read state machine
``rtl/regs/csh_regs_ctrl.v``          386-387    Default arm of the controller state machine
``rtl/regs/csh_regs_db.v``            262-263    Default arm of the doorbell state machine
====================================  =========  ===============================================

Every state register with an excluded default arm is reset and is only
assigned named states, so its default arm can be reached only from an
illegal encoding. The exclusions remove 8 line points from the design RTL,
besides the macro models and the constant functions.

4 Results
=========

The figures below were measured by ``make coverage`` on this revision in a
clean clone, on the data of all 264 tests of ``make test`` in ``.ci/run``.
Every test left data, and every one passed but the two seeds of
``random_control`` listed as known issues, which fail their own check that
the case was reached.

The overall figures are given in the following table.

============  ===========  ======  =====================================
Metric        Measured     Target  Result
============  ===========  ======  =====================================
Line          647/652      90%     PASS
              (99.2%)
Branch        1404/1412    90%     PASS
              (99.4%)
Cover points  151/151      100%    PASS
              (100%)
============  ===========  ======  =====================================

The report lists the uncovered line and branch points by file and line
(build/coverage/report.txt). In this run they are one branch of csh_cpl,
two of csh_dma_rd_chunk, one of csh_dma_wr_align, one of csh_fw_qop, two of
csh_regs_bar, one of csh_regs_db and five lines of csh_regs_ctrl.

Every cover point of every checker was hit, so ``dv/coverage/known_misses.txt``
lists none. An unhit point that is not listed there fails the run.

5 Uncovered Areas
=================

The points left uncovered are listed per unit in the following table, with
the kind of test that would reach them.

========  ======================================  ===========================================
Unit      Location                                Missing case
========  ======================================  ===========================================
regs      ``csh_regs_ctrl.v`` 254                 CC.EN cleared while the controller waits
                                                  for the admin queues to be created
regs      ``csh_regs_ctrl.v`` 276-280, 293-297    Admin CQ or SQ creation failing, and CC.EN
                                                  cleared during either creation
regs      ``csh_regs_bar.v`` 301, 357             MSI-X table write or read not granted in
                                                  the cycle it is requested
dma       ``csh_dma_rd_chunk.v`` 199-200          Read chunk whose first segment is empty
dma       ``csh_dma_wr_align.v`` 235              Aligner beat emitted without consuming
                                                  input
fw        ``csh_fw_qop.v`` 193                    Flush step of a queue operation with an
                                                  abort still pending
regs      ``csh_regs_db.v`` 240                   CQ head doorbell answered by csh_cpl in the
                                                  cycle its request is taken
cpl       ``csh_cpl.v`` 357                       One direction of the link test of the
                                                  first-pick flag while a pick waits
========  ======================================  ===========================================

6 Initial Values
================

Control state is reset, so the traffic at the ports of ``csh_nvme`` must not
depend on the values that flops and RAM rows hold at power-up. The top-level
testbench checks this with a port log. The monitor
``dv/tb/csh_tb_portlog.sv`` is bound on ``csh_nvme`` in every top-level build,
RTL and netlist. In each cycle it folds every completed handshake, with its
cycle number and a code for its channel, into a 64-bit hash. When the test
ends it prints one line::

    PORTLOG <hash> cycles <n>

where ``n`` is the testbench cycle at ``$finish``, as in the last ``INFO``
line of the test. ``+PORTLOG_TRACE`` also prints every folded handshake,
which finds the first transfer in which two runs part.

The folded transfers are given in the following table.

========================  ===========================  ==================================
Port                      Transfer                     Fields
========================  ===========================  ==================================
BAR0 (AXI4-Lite)          AW, W, B, AR, R              Address, strobe, data, response
Host AXI4                 AW, W, B, AR, R              ID, address, length, size, burst,
                                                       strobe, data, last, response
Buffer AXI4               AW, W, B, AR, R              As host, without ID
APB                       Access with PREADY           Direction, address, write data,
                                                       read data of reads, PSLVERR
Back end                  cmd, abort, slot, chunk,     Every payload field
                          done
Levels                    Any change                   ``rst_n``, ``msix_enable``,
                                                       ``msix_fn_mask``, ``fw_irq``
========================  ===========================  ==================================

Bytes of a write beat whose strobe is low and the read data of an APB write
carry no information and are folded as zero.

Verilator gives every flop and variable without a reset value a random
initial value (``--x-initial unique``, ``+verilator+rand+reset+2``) drawn
from ``+verilator+seed``. The RAM models under ``rtl/macros`` and the flop
shape of ``csh_ram_sp`` take their power-up rows and the read data of a
write cycle from a generator of their own, which starts from such an initial
value. The random choices of the testbench depend on ``+SEED`` alone. The
test module reseeds ``$urandom`` from ``+SEED`` at time 0, and the models of
the host and buffer memories, the back end, the BAR0 and APB masters and the
firmware each draw from a stream of their own (``csh_tb_rng`` in
``csh_tb_pkg``), seeded from ``+SEED`` and the model's name. A model's draws
therefore do not depend on the order in which the simulator runs the
processes of one time step, which can change from one build to the next.
The option ``--init-seed`` of ``scripts/run_tests.py`` changes
``+verilator+seed`` alone.

``make test-init``, which ``make test`` runs after its tests, runs
read_one, write_basic, perf_rand_read and random_mixed, each on its first seed in ``dv/tests/top_tests.txt``, a second
time with initial-value seed 90001 (``INITVAL_SEED``). The first run is the
log of ``make test`` in ``build/test`` when it is newer than the testbench
and every file under ``rtl`` and ``dv``. Otherwise the target runs the test
itself with the initial values seeded by the test seed. The check fails when
either run fails, when a PORTLOG line is missing, or when the two lines
differ in hash or cycle count. The logs are kept in ``build/initval``.

The results of ``make test-init`` on this revision are given in the
following table.

==============  ====  ================  =======  ==========
Test            Seed  Hash              Cycles   Result
==============  ====  ================  =======  ==========
read_one        1     f08d0970b1786ad9  1,545    Same
write_basic     47    3eac2e8d6f5aad37  95,237   Same
perf_rand_read  43    e994e00e2fd87e34  439,432  Same
random_mixed    1     635da012f3d74d42  45,819   Same
==============  ====  ================  =======  ==========

Run alone with ``NPROC=2``, the target took 5.6 minutes, most of it in the
testbench builds. With the logs of ``make test`` in place it ran only the
four second runs, and on the previous revision that took 1.7 minutes at
``NPROC=1``, of which perf_rand_read took about one minute. On the shared machine, write_basic took 10.2 seconds before the
monitor was added and between 9.6 and 15.6 seconds in five runs with it.

The first version of the monitor also folded the bytes under a low strobe,
and random_mixed then gave a different hash for the same cycle count with
the two seeds. The RAM models still drew from ``$urandom`` at that time, and
which of the two changes removed the difference was not separated. The RAM
models and the netlist comparison are described in section 5 of
doc/synthesis.rst.

7 Further Seeds
===============

``make regress`` runs one random test of the top-level testbench on seeds
that CI does not run. The test is given by ``REGRESS_TEST`` (``random_mixed``
by default) on the make command line, and it runs on the ``SEEDS`` seeds
from ``SEED0`` on (20 from 1000 by default). The testbench is the build of
``make test`` with the same coverage options. Each seed writes its log to
``build/regress/logs/<test>.<seed>.log`` and its coverage data to
``build/regress/coverage``, so these runs neither overwrite a log of
``make test`` nor count in the figures of section 4. The runner's table of
every seed is written to ``build/regress/summary.txt`` and decides each seed
by the same rules as ``make test``. The target prints each row of that
table that is not a pass, then its count line, and exits non-zero when a
seed fails.

The runs on this revision are given in the following table. They were made
one after another in a clean clone with ``NPROC=2``, beside layout runs on
the shared machine, and each printed ``20 passed, 0 failed``. Cycles and I/O
commands are summed over the seeds, from the ``STATS`` line and the closing
``INFO`` line of each log. Both sums are the same as in the runs of the
previous revision, before the shutdown and abort changes of csh_cmd,
csh_regs and csh_fw.

==============  =========  ======  ======  =========  ============  ==================================
Test            Seeds      Passed  Failed  Cycles     I/O commands  Measured by
==============  =========  ======  ======  =========  ============  ==================================
random_mixed    1000-1019  20      0       937,025    1,291         ``make regress NPROC=2``
random_errors   1000-1019  20      0       877,697    1,298         ``make regress NPROC=2
                                                                    REGRESS_TEST=random_errors``
random_control  1000-1019  20      0       1,052,985  1,272         ``make regress NPROC=2
                                                                    REGRESS_TEST=random_control``
==============  =========  ======  ======  =========  ============  ==================================

No log of the 60 holds an ERROR, ``%Error`` or ``%Fatal`` line. The counts
below were read from the logs of the previous revision's runs. In
random_errors the seeds injected 194 host faults and reported 14 buffer
error windows, in 8 of the 20 seeds, and firmware read 939 error captures,
each matched to an injected fault. In random_control they checked 44 bad
doorbells, 41 vector masks, 12 Function Masks, 8 MSI-X disables, 20 queue
churns, 18 downloads and 12 missed aborts. The burst window check after a
chunk error covered 126, 334 and 160 commands in the three tests, with no
late burst.

Note that the three tests draw the same traffic plan from a seed. The plan
lines that each log prints at time 0 were the same in all three tests on
every seed, so the 60 runs add faults or control actions to 20 traffic
plans. ``random_reset``, ``random_host_faults`` and ``random_reserve`` were
not run on further seeds.

The testbench build took 7.5 CPU-minutes, and the seeds of the three tests
3.3, 3.9 and 3.1 CPU-minutes.

8 Not Measured
==============

Toggle, expression and FSM coverage are not measured. Covergroups are not
used, because ``get_coverage()`` returns 0 in this Verilator, and cover points
are read from the coverage data instead. On the shared 8-core machine used
here, under a load of other builds, a run that rebuilt every testbench took
24 minutes and a run with most testbenches unchanged took 8 minutes. Nearly
all of the time is spent in the C++ builds, and the tests take about two
minutes.
