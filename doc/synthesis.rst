.. ============================================================================
.. synthesis.rst
.. ASAP7 synthesis of csh_nvme
.. ============================================================================

=============================
Cashel-NVMe Synthesis
=============================

1 Design
========

The full-size block (``csh_nvme`` with 33 queue pairs and 256 contexts) is
synthesized for ASAP7 by the synthesis step of the OpenROAD flow scripts,
with Yosys reading the RTL through its slang front end. The files in
``rtl/csh_nvme.f`` are read with ``rtl/include`` on the include path. The
macro simulation models in ``rtl/macros`` are never read, because the RAM
wrappers instantiate the platform macros by name and the flow takes them as
black boxes from their Liberty files.

The run is started from the project root with ``FLOW_HOME`` pointing to the
flow scripts::

    make synth

The target clears earlier synthesis results, runs the flow up to the
synthesized database, times it with ``syn/synth_timing.tcl`` and prints the
figures of sections 4 and 6.1. It fails when the flow fails or when a figure
cannot be read from the flow's reports. A missed target is printed as MISSED and does
not fail the target. Output goes to ``build/syn``, and the flow's own log is
``build/syn/flow.log``.

2 Configuration
===============

``syn/config.mk`` is the flow configuration. Its settings are listed in the
following table.

=======================  ==================  =================================
Setting                  Value               Reason
=======================  ==================  =================================
SYNTH_HDL_FRONTEND       slang               Verilog-2005 with include files
SYNTH_ARGS               -noabc              Generic abc pass skipped, cells
                                             are mapped by the flow's abc
ADDER_MAP_FILE           empty               No full-adder extraction
VERILOG_FILES            from the file list  Nested lists expanded, repeats
                                             removed
ADDITIONAL_LEFS, LIBS    7 macro shapes      Exactly the shapes instantiated
CORNER, CORNERS          WC, WC BC           Slow corner for mapping
MACRO_PLACE_HALO         2 2                 Macro keep-out in um
GDS_ALLOW_EMPTY          fake.*              Macros have no layout
WORK_HOME                build/syn           Results stay out of the tree
=======================  ==================  =================================

The macro Liberty files hold one corner, so the WC and BC corners both use
them. The macro list must follow the RAM wrappers. A shape that is
instantiated but not listed stops the flow, and a shape that is listed but
not instantiated is reported by ``make synth``.

3 Constraints
=============

``syn/constraint.sdc`` holds one clock and the port delays, which are listed
in the following table. ASAP7 times are in picoseconds.

=======================  ==========  ========================================
Constraint               Value (ps)  Applies to
=======================  ==========  ========================================
Clock period             3125        ``clk`` (320 MHz)
Input delay, maximum     1000        All inputs except ``clk``
Input delay, minimum     20          All inputs except ``clk``
Output delay, maximum    1000        All outputs
Output delay, minimum    -20         All outputs
=======================  ==========  ========================================

Every partner of the block is assumed to register its side of the interface
on the same clock. The maximum delays leave a third of the period outside
the block for the partner's clock-to-output or setup time and the route
between blocks. The minimum input delay is the clock-to-output time of a
fast-corner flop with no wire credit, and the minimum output delay is minus
the hold time of the receiving flop.

There is one exception. The path from ``rst_n`` to the asynchronous reset
pins of the flops is false, because the reset net is unbuffered until the
reset tree is built during placement, so recovery and removal are not timed
before it. Paths from ``rst_n`` into ready logic are still timed as data.

4 Results
=========

The following figures were measured by ``make synth`` on the RTL of this
revision. Flip-flops are counted in the flattened netlist and attributed to
a unit by the first part of their instance name. A flop named after a
net of the top level is counted as top level.

=========  ============  ==========
Unit       Instance      Flip-flops
=========  ============  ==========
csh_regs   ``u_regs``    579
csh_qctx   ``u_qctx``    697
csh_fetch  ``u_fetch``   2,573
csh_cmd    ``u_cmd``     2,214
csh_prp    ``u_prp``     1,721
csh_dma    ``u_dma``     7,738
csh_be     ``u_be``      434
csh_cpl    ``u_cpl``     989
csh_irq    ``u_irq``     504
csh_fw     ``u_fw``      1,213
Top level                5
Total                    18,667
=========  ============  ==========

The macros in the netlist are given in the following table.

==================  =====  ==========
Macro               Count  Area (um²)
==================  =====  ==========
fakeram7_256x256    3      8,255.6
fakeram7_64x256     3      4,552.2
fakeram_256x128     2      2,751.9
fakeram_256x64      1      688.0
fakeram_512x8       2      344.0
fakeregfile_32x46   13     1,071.4
fakeregfile_64x64   12     2,751.9
==================  =====  ==========

The per-queue state held in RAM rows accounts for the register-file
macros. The CQ attribute copy of csh_cpl moved from flops into the twelfth
``fakeregfile_64x64`` in this revision, which took 2,176 flip-flops out of
csh_cpl, and the pipelined PRP lookup added 572 to csh_prp.

The figures and their targets are given in the following table. Slack is taken with ideal clocks and no wire load, so it
measures logic depth only.

=========================  ===========  ============  ===========
Figure                     Result       Target        Status
=========================  ===========  ============  ===========
Flip-flops                 18,667       < 24,000      MET
Standard-cell area         15,463 um²   < 30,000 um²  MET
Worst setup slack, WC      +1,362 ps    ≥ 0 ps        MET
Worst hold slack, BC       -2 ps        none          not checked
=========================  ===========  ============  ===========

The worst setup path runs from ``apb_paddr`` into the completion dwords
that firmware writes in csh_fw and carries the input budget. The hold
result is from flops that drive macro write-data pins directly, with ideal
clocks, and is left to hold repair after clock tree synthesis.

5 Gate-level checks
===================

Two make targets outside CI check the netlist that ``make synth`` writes
(``build/syn/results/asap7/csh_nvme/base/1_2_yosys.v``). Neither target
builds the netlist. Both fail when it is missing or older than any file under
``rtl`` or ``syn``, when a build fails, or when a test does not print
``TEST PASSED``.

``make gl-test`` builds the top-level testbench in Verilator against the
netlist, with ``dv/gl/gl.f`` in place of ``rtl/csh_nvme.f``, and runs the
top-level tests read_one and write_basic with their seeds from
``dv/tests/top_tests.txt``. The known-issues list is not applied. Each test
is then run on the RTL with the same seed (logs in ``build/gl/rtl``), and the
target fails unless the PORTLOG line of the netlist run equals that of the
RTL run in hash and cycle count. The port log is described in section 6 of
doc/coverage.rst. A run on the netlist that passes with other port traffic
than the RTL run therefore fails the target. The
combinational cells are the PDK models under
``$FLOW_HOME/platforms/asap7/verilog/stdcell``. The PDK models of the
sequential cells are written with UDP tables, which Verilator does not
accept, so ``dv/gl/csh_gl_cells.v`` models the two flops that the netlist
uses (``DFFHQx4_ASAP7_75t_R`` and ``DFFASRHQNx1_ASAP7_75t_R``). The RAM
macros use the models in ``rtl/macros``.

The checks of the top-level testbench that run on the netlist are given in
the following table.

================================================  ===  =======  ===========================
Check                                             RTL  Netlist  Reason
================================================  ===  =======  ===========================
Reference model, every completion and data byte   yes  yes
Port checkers (``dv/tb/csh_tb_binds.sv``)         yes  yes      Bound on ``csh_nvme`` ports
Port log (``dv/tb/csh_tb_portlog.sv``)            yes  yes      Bound on ``csh_nvme`` ports
Unit checkers (``dv/chk/csh_*_binds.sv``)         yes  no       Probe RTL hierarchy
Common-block checkers (FIFO, skid, arbiter, RAM)  yes  no       Modules are flattened
================================================  ===  =======  ===========================

``make gl-reset`` compiles the netlist in Icarus Verilog with the PDK cell
models (``*RVT*.v`` and ``empty.v``), whose sequential cells keep their UDP
tables and so propagate unknown values as the PDK defines them. The macro
models are compiled with ``CSH_RAM_X``, so the RAM contents start unknown as
well. The testbench ``dv/gl/csh_gl_reset_tb.v`` gives the design no initial
value. It drives valid inputs low, ready inputs high, data inputs to zero and
``msix_enable`` high, holds ``rst_n`` low for 16 cycles with the clock
running and releases it between clock edges. In each of the 500 cycles that
follow it checks that the 22 control outputs are 0 or 1. These are every
valid, ready and interrupt output of every port. Each output that is unknown
is named with the number of cycles and the first cycle in which it was.

The results on the netlist of this revision are given in the following
table. Run times are for the simulation alone. The build took 16 minutes
in Verilator here, and the Icarus build of gl-reset takes about 2 minutes.

==========  ===============  =========================================  =======
Target      Test             Result                                     Run (s)
==========  ===============  =========================================  =======
gl-test     read_one         PASSED, 656 cycles, 4,096 host bytes       0.5
                             checked, PORTLOG 22634a7e7c34fc53 cycles
                             1541 as on the RTL
gl-test     write_basic      PASSED, 94,343 cycles, 28 completions,     20.1
                             1,458,176 host bytes checked, PORTLOG
                             aa2564f46a1735dc cycles 95229 as on the
                             RTL
gl-reset    csh_gl_reset_tb  PASSED, 22 of 22 outputs known in all      n/a
                             500 cycles
==========  ===============  =========================================  =======

Both netlist runs give the same PORTLOG line as the RTL runs. gl-reset was
run on the same netlist. These results are from the netlist before the last
merge of the DR-33 changes (csh_dma_wr, csh_prp and others), and neither
target was run again after it, so the port log figures of the table differ
from those of doc/coverage.rst section 6.

An earlier revision reported write_basic at 94,547 cycles on the netlist
against 94,571 on the RTL, with the same bytes checked. The RTL count did
not change with the initial-value seed, and the difference came from the
testbench in two ways. First, the RAM models drew the read data of a write
cycle from ``$urandom``, the sequence that the testbench models draw their
latencies and choices from. The flop shape of ``csh_ram_sp`` does so only in
simulation of the RTL, because it is plain flops in the netlist, so the RTL
run drew more values and the testbench models got other latencies and
choices. The
models now have a generator of their own (doc/coverage.rst, section 6).
Second, with that fixed, the netlist run of write_basic still parted from
the RTL run at cycle 18,465, where the host memory returned a read beat of
ID 14 on the netlist and of ID 15 on the RTL. The host memory and the
back-end model both drew from ``$urandom`` in the same time steps, and
Verilator ran them in a different order in the two builds. Each model now
draws from a stream of its own. Neither fix changes the design, and a netlist
synthesized after them was identical to the one before.

6 Paths between units
=====================

The block is laid out unit by unit, and every unit port has the port delays
of section 3. A unit is therefore laid out on the assumption that the
partner across each of its ports takes at most 1000 ps of a path, which
counts clock-to-output and logic before an input, or logic and setup after
an output, and the route between the two units. A path that starts at a flop
of one unit and ends at a flop or macro of another is split at the unit
boundary, and each layout times its own part against 2125 ps. The whole path
meets the period when, at every boundary it crosses, the part before the
boundary or the part after it is within 1000 ps, because the layout on the
other side then holds the rest. Parts over 1000 ps on both sides of one
boundary are timed by neither layout.

6.1 Full-block check
--------------------

``syn/synth_timing.tcl`` searches, from the flops of each unit, the paths to
flops and macro pins of other units in the flattened netlist and prints the
worst path of each pair of units that is longer than 1000 ps. The length is
the clock period less the slack, so it includes clock-to-output and setup. A
path of 1000 ps or less fits both budgets whatever its split. ``make synth``
prints the pairs and fails when the list is missing or incomplete. Cells made
by the mapper carry no unit name, so the split of a path is not visible in
this netlist, and section 6.2 gives it.

The pairs found by ``make synth`` on the RTL of this revision are given in
the following table, worst path of each pair.

=========  =========  =======  ================================================
From       To         Length   End pin
                      (ps)
=========  =========  =======  ================================================
csh_qctx   csh_fetch  1,451    u_row_ram/wdata_in[14]
csh_regs   csh_fetch  1,361    u_row_ram/wdata_in[14]
csh_fw     csh_fetch  1,349    u_row_ram/wdata_in[14]
csh_cpl    csh_fetch  1,334    u_row_ram/wdata_in[14]
csh_dma    csh_prp    1,284    u_pending.prp_pend_state_flat[2]/D
csh_irq    csh_fetch  1,280    u_row_ram/wdata_in[14]
csh_fetch  csh_regs   1,274    u_db.u_tail_ram/raddr_in[1]
csh_fw     csh_cmd    1,203    u_track.u_outbuf.u_cpl_out.fifo_mem[0][100]/D
csh_cpl    csh_cmd    1,179    u_track.u_outbuf.cmd_cpl_wait_q[2]/D
csh_prp    csh_dma    1,177    u_wr.u_seg.intake_len0_m1_q[11]/D
csh_regs   csh_irq    1,174    u_table/wmask_in[0]
csh_qctx   csh_regs   1,163    u_db.u_tail_ram/raddr_in[1]
csh_regs   csh_cpl    1,157    cpl_sq_busy_q[29]/D
csh_fetch  csh_cmd    1,152    u_parse.cmd_end_lo_s1[31]/D
csh_qctx   csh_cpl    1,115    cpl_sq_busy_q[21]/D
csh_regs   csh_cmd    1,066    u_track.u_outbuf.cmd_cpl_wait_q[2]/D
csh_dma    csh_fetch  1,038    u_hrdq.fifo_mem[1][38]/D
csh_qctx   csh_cmd    1,029    u_track.u_outbuf.cmd_cpl_wait_q[2]/D
csh_be     csh_cmd    1,029    u_track.u_outbuf.cmd_res_cpl_q[1]/D
=========  =========  =======  ================================================

6.2 Parts per unit
------------------

``syn/port_paths.tcl`` measures, on one unit as its own top at WC, the
unit's part of every port path. For an output it is the worst arrival from a
flop, and for an input the worst logic and setup to a flop or macro. Both
are taken as the clock period less the 1000 ps port delay less the worst
slack of that port. A path from an input straight to an output is given as
its own logic delay. ``make pnr`` runs the same measurement on each routed
unit, and ``make pnr-report`` prints the worst input and output part of each
unit and flags a part over 1000 ps. The timing scripts and the report take
the 1000 ps from the ``set input_delay_max`` line of ``syn/constraint.sdc``
and stop with an error when that line is missing or cannot be read.

The parts were measured on each unit's netlist from the synthesis step of
the flow with ``PNR_UNIT`` set. The RTL was that of this revision except
for the ring reservation of csh_fetch, the CQ doorbell verdict of csh_regs,
the Create SQ hold of csh_fetch (DR-27 to DR-29) and the CQ ID dropped from
the queue events of csh_qctx, the pipelined PRP lookup of csh_prp and the
CQ attribute RAM of csh_cpl, which came later and were not measured. With
the PRP lookup, the pair from csh_dma to csh_prp grew from 1,137 to 1,284 ps
in section 6.1, ending at the take gate of the pending entries, and its
split was not measured again. The unit
connections of the top level pair them into the paths of the following
table, which lists every path with a part over 1000 ps and every path whose
two parts add up to more than 1000 ps.

==========  ========================  ==========  =======  ========  ==============================
Driver      Signal                    Receiver    Driver   Receiver  Action
                                                  (ps)     (ps)
==========  ========================  ==========  =======  ========  ==============================
csh_qctx    ``qctx_sq_deleting``      csh_fetch   108      1,321     Timed by the csh_fetch layout
csh_qctx    ``qctx_sq_valid``         csh_fetch   113      1,310     Timed by the csh_fetch layout
csh_qctx    ``fetch_qrd_ready``       csh_fetch   247      1,107     Timed by the csh_fetch layout
csh_regs    ``regs_arb_wrr``          csh_fetch   138      1,202     Timed by the csh_fetch layout
csh_fetch   ``fetch_sqt_rd_qid``      csh_regs    1,183    50        Timed by the csh_fetch layout
csh_qctx    ``qctx_fetch_rd_valid``   csh_fetch   89       1,109     Timed by the csh_fetch layout
csh_regs    ``regs_msix_addr``        csh_irq     99       1,073     Timed by the csh_irq layout
csh_regs    ``regs_fetch_enable``     csh_fetch   89       1,061     Timed by the csh_fetch layout
csh_regs    ``regs_cq_db_qid``        csh_cpl     247      898       Fits both budgets
csh_cpl     ``cmd_cpl_ready``         csh_cmd     711      362       Fits both budgets
csh_dma     ``prp_hrd_ready``         csh_prp     779      246       Fits both budgets
csh_regs    ``regs_ctrl_stop``        csh_cpl     89       925       Fits both budgets
csh_fw      ``fw_arb_mpw``            csh_fetch   109      905       Fits both budgets
==========  ========================  ==========  =======  ========  ==============================

No boundary has parts over 1000 ps on both sides, so every path of the
table is timed in full by one of the two layouts, and no path needed an
added register. Each part over 1000 ps faces a partner part of at most
250 ps. The sums differ from the lengths of section 6.1, because the full
block and the units are mapped in separate runs, and several paths of
section 6.1 cross a third unit.

Some units also have logic from an input straight to an output, which the
path then crosses as a third unit. The longest of these are given in the
following table. The same rule holds at each of the two boundaries. Every
path into one of these inputs starts with a part of at most 250 ps, and the
receivers of the three outputs take 50 ps (``fetch_sqt_rd_qid``), 362 ps
(``cmd_cpl_ready``) and 53 ps (``fw_cpl_ready``).

=========  ========================  ======================  ==========
Unit       Input                     Output                  Logic (ps)
=========  ========================  ======================  ==========
csh_fetch  ``qctx_sq_valid``         ``fetch_sqt_rd_qid``    980
csh_fetch  ``qctx_sq_deleting``      ``fetch_sqt_rd_qid``    969
csh_fetch  ``regs_arb_wrr``          ``fetch_sqt_rd_qid``    680
csh_cpl    ``regs_cq_db_qid``        ``cmd_cpl_ready``       557
csh_cpl    ``cmd_cpl_sqid``          ``cmd_cpl_ready``       536
csh_cpl    ``regs_ctrl_stop``        ``cmd_cpl_ready``       507
csh_cmd    ``dma_ret_ctx``           ``fw_cpl_ready``        491
csh_cmd    ``be_tdone_ctx``          ``fw_cpl_ready``        485
=========  ========================  ======================  ==========

7 What was not run
==================

``make synth`` stops at the synthesized netlist. Floorplan, placement, clock
tree synthesis, routing and the timing and hold checks that follow them
belong to ``make pnr``, which was not part of this work. The gate-level
checks of section 5 use the netlist before placement, so they see no buffer
or clock tree that placement adds.

The figures of section 6.1 come from the search of ``syn/synth_timing.tcl``
run alone on the database of ``make synth``. A whole ``make synth`` with
the new search was not run. The port parts of section 6.2 are from
synthesized unit netlists only, since no unit was laid out with the
measurement in ``syn/pnr_timing.tcl``.
