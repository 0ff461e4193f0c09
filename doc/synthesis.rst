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

``rst_n`` drives only the asynchronous reset pins of the flops. Its paths
to them are false in synthesis and placement, because until placement it is
one unbuffered net with a load at every reset flop, and recovery and removal
would be timed on a net that the layout has not built yet. Global placement
puts a buffer on the port (``buffer_ports``), and ``repair_design`` in the
resize step of placement (``3_4_place_resized``) splits the net into a buffer
tree where its loads exceed the slew, capacitance or fanout limits. Clock
tree synthesis builds the clock nets only and leaves this tree as it is.

The exception holds only before clock tree synthesis. The synthesis step
reads ``SDC_FILE``, and each later stage reads the SDC that the stage before
it wrote (``2_floorplan.sdc`` and ``3_place.sdc`` up to placement,
``4_cts.sdc`` from clock tree synthesis on, and ``6_final.sdc`` at the end).
``syn/config.mk`` sets the flow hook ``PRE_CTS_TCL`` to
``syn/reset_release.tcl``, which removes the exception before clock tree
synthesis starts. The SDC of clock tree synthesis and of every later stage
therefore holds no exception, and recovery and removal of every reset flop
are timed at both corners with the port delays of ``rst_n`` given above. The
hook stops the flow when OpenSTA has recovery and removal checks disabled
(``sta_recovery_removal_checks_enabled``) or when no path from ``rst_n`` to
a reset pin is timed after the removal.

``syn/pnr_timing.tcl`` times the routed unit from ``6_final.sdc`` and prints
the worst slack of each check at each corner in the lines of the following
table, with ``<corner>`` WC or BC and the slack in ps.

==================================  =====================================
Line                                Figure
==================================  =====================================
``pnr_timing setup <corner>``       Worst setup slack
``pnr_timing hold <corner>``        Worst hold slack
``pnr_timing recovery <corner>``    Worst recovery slack at a reset pin
``pnr_timing removal <corner>``     Worst removal slack at a reset pin
==================================  =====================================

The setup and hold lines take the worst slack of every path end, so they
include the recovery and removal checks, and a hold line equals the removal
line of its corner when a removal check is the worst. A recovery or removal
line reads ``none`` when no path ends at a reset pin.
``make pnr-report`` fails when any of the eight lines is missing or holds no
number, and also fails, with the unit marked MISSED, when a slack is
negative. The worst recovery and removal paths of each corner are written in
full to ``pnr_timing.rpt`` in the unit's report folder.

4 Results
=========

The following figures were measured by ``make synth`` on the RTL of this
revision. Flip-flops are counted in the flattened netlist and attributed to
a unit by the first part of their instance name. A flop named after a
net of the top level is counted as top level. csh_dma is counted as one
instance, although it is laid out as three units (section 6).

=========  ============  ==========
Unit       Instance      Flip-flops
=========  ============  ==========
csh_regs   ``u_regs``    581
csh_qctx   ``u_qctx``    697
csh_fetch  ``u_fetch``   2,573
csh_cmd    ``u_cmd``     2,500
csh_prp    ``u_prp``     1,723
csh_dma    ``u_dma``     8,341
csh_be     ``u_be``      437
csh_cpl    ``u_cpl``     1,061
csh_irq    ``u_irq``     773
csh_fw     ``u_fw``      1,230
Top level                8
Total                    19,924
=========  ============  ==========

The previous netlist had 19,522 flip-flops. csh_irq has 269 more, for the
cover bits of timed messages and the entry and answer counters behind them,
csh_dma 100 more, for the run flop and the wider last-byte field of the read
mover's request and tag stages, csh_fw 18 more, for the fence window, csh_cmd
10 more, for the slot mask, csh_be 3 more, for the fence count, and csh_regs
2 more, for the shutdown view. The other units have the same counts as
before.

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
macros. The netlist holds 129,769 cells, of which 36 are macros, 5,794 are
``DFFASRHQNx1_ASAP7_75t_R`` flops with asynchronous reset and 14,130 are
``DFFHQx4_ASAP7_75t_R`` flops without reset. The cell count is not printed
by ``make synth`` and was read from the report that it writes
(``build/syn/reports/asap7/csh_nvme/base/synth_stat.txt``), whose chip area
of 37,790.1 um² includes the macros.

The figures and their targets are given in the following table. Slack is
taken with ideal clocks and no wire load, so it measures logic depth only.

=========================  ===========  ============  ===========
Figure                     Result       Target        Status
=========================  ===========  ============  ===========
Flip-flops                 19,924       < 24,000      MET
Standard-cell area         17,375 um²   < 30,000 um²  MET
Worst setup slack, WC      +1,244 ps    ≥ 0 ps        MET
Worst hold slack, BC       -2 ps        none          not checked
=========================  ===========  ============  ===========

``make synth`` prints the area as 17,375.1 um² and the setup slack as
1,243.9 ps. The worst setup path runs from the input ``apb_paddr[4]`` into
the DMA request count of csh_fw (``u_fw.u_xfer.fw_xfer_dma_out_q[4]``) and
carries the input budget. The worst path from a flop starts at a flush flag
of csh_dma_rd (``u_dma.u_rd.u_land``) and ends at the output
``m_axi_host_rready`` with 1,330.5 ps of slack. The hold result is from the
``qctx_rd_row`` flops of csh_qctx, which drive the write-data pins of its RAM
macro directly, with ideal clocks, and is left to hold repair after clock
tree synthesis.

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
table. The RTL runs use the same seeds, and their PORTLOG lines equal those
of doc/coverage.rst, section 6. Run times are for the simulation alone.

==========  ===============  =========================================  =======
Target      Test             Result                                     Run (s)
==========  ===============  =========================================  =======
gl-test     read_one         PASSED, 660 cycles, 4,096 host bytes       0.3
                             checked, PORTLOG f08d0970b1786ad9 cycles
                             1545 as on the RTL
gl-test     write_basic      PASSED, 94,351 cycles, 28 completions,     20.9
                             1,458,176 host and 1,298,432 flash bytes
                             checked, PORTLOG 3eac2e8d6f5aad37 cycles
                             95237 as on the RTL
gl-reset    csh_gl_reset_tb  PASSED, 22 of 22 outputs known in all      66
                             500 cycles
==========  ===============  =========================================  =======

Both netlist runs give the same PORTLOG line as the RTL runs, in hash and
cycle count, and gl-reset was run on the same netlist. The PORTLOG lines
and cycle counts are also the same as on the netlist of the previous RTL,
because neither test reaches a case that the changes of this revision
alter. Both targets were run beside a layout run and a CI run that kept the
eight cores busy, and ``make gl-test`` with ``NPROC=2``. The whole
``make gl-test`` took 20.6 minutes, most of it in the Verilator builds of
the netlist and the RTL.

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
prints the pairs and fails when the list is missing or incomplete. Units are
named by their instance in ``csh_nvme``, so csh_dma stands for its three
layout units. Cells made by the mapper carry no unit name, so the split of a
path is not visible in this netlist, and section 6.2 gives it.

The pairs found by ``make synth`` on the RTL of this revision are given in
the following table, worst path of each pair. An end pin is named from the
instance of the receiving unit. A pin of a RAM macro is named by its
csh_ram wrapper instance, without the generate path inside the wrapper, and
a flop by its register, without the cell suffix that Yosys adds.

=========  =========  =======  ================================================
From       To         Length   End pin
                      (ps)
=========  =========  =======  ================================================
csh_dma    csh_prp    1,438.3  ``u_bank0_ram/wd_in[206]``
csh_qctx   csh_fetch  1,418.8  ``u_row.u_row_ram/wdata_in[4]``
csh_fw     csh_fetch  1,351.2  ``u_row.u_row_ram/wdata_in[4]``
csh_regs   csh_cpl    1,295.3  ``cpl_sq_busy_q[19]/D``
csh_regs   csh_fetch  1,284.2  ``u_row.u_row_ram/wdata_in[4]``
csh_dma    csh_fetch  1,268.1  ``u_row.u_hrdq.fifo_mem[2][38]/D``
csh_qctx   csh_cpl    1,234.4  ``cpl_sq_busy_q[19]/D``
csh_fetch  csh_regs   1,234.1  ``u_db.u_tail_ram/raddr_in[2]``
csh_cpl    csh_fetch  1,230.1  ``u_row.u_row_ram/wdata_in[4]``
csh_fetch  csh_fw     1,197.9  ``u_abort.fw_beabort_seq[4]/D``
csh_fw     csh_cmd    1,188.9  ``u_track.cmd_ctx_err[251]/D``
csh_cpl    csh_cmd    1,184.6  ``u_stamp.cmd_head_q[10]/D``
csh_regs   csh_irq    1,174.3  ``u_table/wmask_in[0]``
csh_irq    csh_fetch  1,169.6  ``u_row.u_row_ram/wdata_in[4]``
csh_prp    csh_dma    1,168.6  ``u_wr.u_seg.intake_len0_m1_q[12]/D``
csh_fetch  csh_cmd    1,157.0  ``u_parse.cmd_end_lo_s1[31]/D``
csh_regs   csh_cmd    1,113.9  ``u_stamp.cmd_head_q[10]/D``
csh_cmd    csh_cpl    1,100.6  ``cpl_sq_busy_q[19]/D``
csh_qctx   csh_regs   1,099.2  ``u_db.u_tail_ram/raddr_in[2]``
csh_qctx   csh_cmd    1,018.8  ``u_stamp.cmd_head_q[10]/D``
csh_be     csh_cmd    1,011.6  ``u_track.u_outbuf.cmd_res_cpl_q[1]/D``
=========  =========  =======  ================================================

Twenty-one pairs are over 1000 ps, as on the netlist of the previous RTL,
where the worst was 1,452.0 ps from csh_qctx into the row RAM of csh_fetch.
The pairs from csh_fetch to csh_fw and from csh_cmd to csh_cpl are new in
the list, and those from csh_dma to csh_cmd and from csh_cmd to csh_be left
it. The path from csh_fetch to csh_fw runs from the next sequence number into
the age check of the slot requests and the abort output register of
``csh_fw_abort``. The path from csh_dma to csh_prp, 1,275.5 ps on the
previous netlist, is now 1,438.3 ps and ends at the write data of a RAM of
csh_prp (``u_bank0_ram``). Its split is given in section 6.2. Pairs between units whose RTL
did not change move from one netlist to the next, because the full block is
mapped in one run and a change in one unit alters the mapping of the
others. The split of csh_dma into its layout units was not traced on this
netlist.

6.2 Parts per unit
------------------

``syn/port_paths.tcl`` measures, on one unit as its own top at WC, the
unit's part of every port path. For an output it is the worst arrival from a
flop, and for an input the worst logic and setup to a flop or macro. Both
are taken as the clock period less the 1000 ps port delay less the worst
slack of that port. A path from an input straight to an output is given as
its own logic delay, for each pair of input and output bus that it joins.
The timing scripts and the report take the 1000 ps from the
``set input_delay_max`` line of ``syn/constraint.sdc`` and stop with an
error when that line is missing or cannot be read.

All of these figures come from one procedure, ``report_port_parts``.
``syn/unit_parts.tcl`` calls it on the synthesized netlist of a unit and
``syn/pnr_timing.tcl`` on the routed unit, with the tag ``unit_parts port``
or ``pnr_timing port``. The lines that it prints, with every figure in ps,
are given in the following table.

====================================  ==============================================
Line                                  Figure
====================================  ==============================================
``<tag> in <bus> <part>``             Part of an input bus
``<tag> through <in> <out> <logic>``  Logic from an input bus to an output bus
``<tag> out <bus> <part>``            Part of an output bus
``<tag> worst in <part>``             Worst input part of the unit
``<tag> worst out <part>``            Worst output part of the unit
====================================  ==============================================

``make pnr-report`` reads the two ``worst`` lines of each routed unit and
flags a part over 1000 ps.

The parts of this revision come from ``make port-parts`` on the twelve
units in ``PNR_UNITS`` of the Makefile, which are the netlists that
``make pnr`` lays out. For each unit the target runs the flow's ``synth``
target with ``PNR_UNIT`` set and a work folder of its own under
``build/parts``, and then ``syn/unit_parts.tcl``, which loads
``1_synth.odb``. The lines go to ``build/parts/<unit>.parts``, and the
target fails when a unit gives none. The parts were paired into paths along
the port connections of ``csh_nvme`` and ``csh_dma``. No make target does
this pairing, and the tables below were formed from the ``.parts`` files by
a script outside the project.

The tables below and section 6.3 were formed on the previous revision, when
the target was run on all twelve units. For this revision it was run on the
six units whose RTL changed, csh_dma_rd, csh_fw, csh_cmd, csh_irq, csh_regs
and csh_be, with ``NPROC=2`` beside a layout run. The other six units have
the RTL of the previous revision. The parts of the six changed units are
given after the tables.

A path that passes through a unit from an input to an output crosses two
boundaries, and the rule of section 6 holds at each of them with the parts
on either side added up. A path from unit A through unit B into unit C
therefore fits when A's part, or B's and C's parts together, are within
1000 ps, and also when A's and B's parts together, or C's part, are within
1000 ps. B's layout times its own logic against 1125 ps, the period less
both port delays.

On the previous revision, of the 451 paths between units formed in this way, none has parts over
1000 ps on both sides of a boundary, so every path is timed in full by the
layouts and no register was added. The three paths added since the previous
RTL are ``cmd_mbox_taken`` from csh_cmd to csh_regs, and ``prp_mbox_valid``
and ``prp_mbox_ready``, which csh_cmd now receives from csh_prp and csh_fw.
Ten paths pass through two units, and none of them adds up to more than
1000 ps. Eight parts are over 1000 ps, seven in csh_fetch and one in
csh_irq, and each faces parts of at most 278.1 ps on the other side. No part
of csh_cmd, csh_regs or csh_fw is over 1000 ps. The paths between two units
with a part over 1000 ps or a sum over 1000 ps are given in the following
table.

==========  ========================  ==========  =======  ========  ==============================
Driver      Signal                    Receiver    Driver   Receiver  Action
                                                  (ps)     (ps)
==========  ========================  ==========  =======  ========  ==============================
csh_qctx    ``qctx_sq_deleting``      csh_fetch   125.3    1,290.3   Timed by the csh_fetch layout
csh_qctx    ``qctx_sq_valid``         csh_fetch   124.8    1,285.4   Timed by the csh_fetch layout
csh_fw      ``fw_arb_burst``          csh_fetch   108.2    1,282.7   Timed by the csh_fetch layout
csh_dma_rd  ``prp_hrd_ready``         csh_prp     795.9    505.7     Fits both budgets
csh_qctx    ``fetch_qrd_ready``       csh_fetch   247.1    1,011.0   Timed by the csh_fetch layout
csh_regs    ``regs_cq_db_qid``        csh_cpl     281.1    965.1     Fits both budgets
csh_fetch   ``fetch_sqt_rd_qid``      csh_regs    1,190.3  50.0      Timed by the csh_fetch layout
csh_regs    ``regs_arb_wrr``          csh_fetch   150.9    1,082.7   Timed by the csh_fetch layout
csh_regs    ``regs_msix_addr``        csh_irq     99.3     1,072.6   Timed by the csh_irq layout
csh_cpl     ``cmd_cpl_ready``         csh_cmd     789.3    368.0     Fits both budgets
csh_qctx    ``qctx_fetch_rd_valid``   csh_fetch   89.1     1,012.1   Timed by the csh_fetch layout
csh_regs    ``regs_fetch_enable``     csh_fetch   89.1     976.5     Fits both budgets
csh_regs    ``regs_ctrl_stop``        csh_cpl     89.1     965.3     Fits both budgets
csh_qctx    ``qctx_sq_deleting``      csh_cpl     125.3    907.2     Fits both budgets
==========  ========================  ==========  =======  ========  ==============================

The paths through a third unit whose parts add up to more than 1000 ps are
given in the following table. In each, one side of both boundaries is
within 1000 ps.

==========  ==========  ============================================  ==========  ======================  ========
Driver      Through     Input to output of the through unit           Receiver    Parts (ps)              Sum (ps)
==========  ==========  ============================================  ==========  ======================  ========
csh_cpl     csh_qctx    ``cpl_qrd_valid`` to ``fetch_qrd_ready``      csh_fetch   129.7, 148.4, 1,011.0   1,289.1
csh_fetch   csh_qctx    ``fetch_qrd_valid`` to ``fetch_qrd_ready``    csh_fetch   128.0, 147.5, 1,011.0   1,286.5
csh_regs    csh_qctx    ``regs_qrd_valid`` to ``fetch_qrd_ready``     csh_fetch   108.2, 164.1, 1,011.0   1,283.3
csh_regs    csh_cpl     ``regs_cq_db_qid`` to ``cmd_cpl_ready``       csh_cmd     281.1, 612.1, 368.0     1,261.2
csh_irq     csh_qctx    ``irq_qrd_valid`` to ``fetch_qrd_ready``      csh_fetch   112.4, 94.4, 1,011.0    1,217.8
csh_qctx    csh_fetch   ``qctx_sq_valid`` to ``fetch_sqt_rd_qid``     csh_regs    124.8, 968.0, 50.0      1,142.8
csh_qctx    csh_fetch   ``qctx_sq_deleting`` to ``fetch_sqt_rd_qid``  csh_regs    125.3, 958.5, 50.0      1,133.8
csh_regs    csh_cpl     ``regs_ctrl_stop`` to ``cmd_cpl_ready``       csh_cmd     89.1, 619.9, 368.0      1,077.0
csh_qctx    csh_cpl     ``qctx_sq_deleting`` to ``cmd_cpl_ready``     csh_cmd     125.3, 554.7, 368.0     1,048.0
==========  ==========  ============================================  ==========  ======================  ========

The worst parts of the three units whose RTL changed are given in the
following table. The logic through csh_cmd runs from the inputs that csh_be,
csh_dma_ret and csh_fw drive (valid, context and ``dma_ret_fw``) to the
ready outputs that answer them, and is at most 577.7 ps (``fw_cpl_ctx`` to
``fw_dma_ready``). With the parts of its drivers and receivers, the paths
through csh_cmd add up to at most 885.6 ps (``be_tslot_ctx`` from csh_be to
``fw_dma_ready`` of csh_fw). csh_regs and csh_fw have no path from an input
to an output.

=========  =====================  =========  =======================  =========
Unit       Worst input            Part (ps)  Worst output             Part (ps)
=========  =====================  =========  =======================  =========
csh_cmd    ``be_tslot_ctx``       759.3      ``fw_dma_ready``         719.7
csh_regs   ``dma_msix_done``      483.2      ``regs_qrd_qid``         313.0
csh_fw     ``apb_paddr``          577.3      ``fw_abort_armed``       193.1
=========  =====================  =========  =======================  =========

Against the previous RTL, the parts of these units that the tables above
gave moved by at most 6.5 ps (``cmd_cpl_ready`` of csh_cmd from 361.5 to
368.0 ps, ``regs_cq_db_qid`` from 278.6 to 281.1 ps and ``regs_arb_wrr``
from 145.7 to 150.9 ps).

The worst parts of the six units whose RTL changed, from ``make port-parts``
on this revision, are given in the following table, with the largest logic
from an input to an output of the unit.

==========  ======================  =======  ===================  =======  ==============================  =======
Unit        Worst input             Part     Worst output         Part     Worst input to output           Logic
                                    (ps)                          (ps)                                     (ps)
==========  ======================  =======  ===================  =======  ==============================  =======
csh_dma_rd  ``m_axi_host_rvalid``   724.0    ``prp_hrd_ready``    780.1    ``fetch_hrd_valid`` to          255.4
                                                                           ``prp_hrd_ready``
csh_fw      ``fetch_seq_next``      731.5    ``fw_abort_armed``   193.5    none
csh_cmd     ``fw_abort_seq_flat``   869.6    ``fw_cpl_ready``     682.5    ``dma_ret_ctx`` to              537.3
                                                                           ``fw_cpl_ready``
csh_irq     ``regs_msix_addr``      1,072.6  ``cpl_irq_ready``    423.0    ``irq_qrd_ready`` to            76.7
                                                                           ``cpl_irq_ready``
csh_regs    ``dma_msix_done``       477.4    ``regs_qrd_qid``     274.7    none
csh_be      ``fw_befence_pend``     428.6    ``be_abort_sqid``    370.2    ``be_chunk_ready`` to           22.1
                                                                           ``be_tchunk_taken``
==========  ======================  =======  ===================  =======  ==============================  =======

Every part of these units is within 1000 ps except the input
``regs_msix_addr`` of csh_irq, which is the same as before and faces at
most 274.7 ps in csh_regs, so each boundary of a changed unit has its own
side within 1000 ps. The new channels between units are within this bound
on the side of the changed unit: ``fetch_seq_next`` into the fence window
of csh_fw (731.5 ps, against 1,197.9 ps for the whole path in the full
block), ``fw_befence_pend`` from csh_fw (166.1 ps) into csh_be (428.6 ps),
the slot mask from csh_cmd (92.9 ps) into csh_fw (245.6 ps),
``regs_fw_shn_normal`` from csh_regs (97.1 ps) into csh_fw (104.4 ps), and
``cpl_cqe_valid`` into csh_irq (248.2 ps). ``prp_hrd_ready`` of csh_dma_rd,
the driver of the 1,438.3 ps path of section 6.1, is 780.1 ps. The paths
through csh_cpl into ``cmd_cpl_ready`` of csh_cmd (384.4 ps) keep the parts
of csh_regs and csh_cpl, or of csh_cpl and csh_cmd, within 1000 ps. The
pairing of every path along the port connections was not repeated on this
revision.

The parts grow in layout, and ``make pnr`` prints the same lines for each
routed unit. On the csh_cpl layout of this revision the worst logic through
the unit is 932.6 ps, from ``regs_ctrl_stop`` to ``cmd_cpl_ready``. The
drivers of its inputs on these paths take at most 274.7 ps in csh_regs and
the receiver of ``cmd_cpl_ready`` 384.4 ps in csh_cmd, in the unit netlists
of this revision, so one side of each boundary on them stays within
1000 ps.

6.3 PRP and DMA units
---------------------

csh_dma is laid out as csh_dma_rd, csh_dma_wr and csh_dma_ret. csh_dma_ret
steers each chunk of csh_prp to one mover by ``prp_chunk_dir`` and returns
the ready of that mover as ``prp_chunk_ready``, with no flop on the way, so
the chunk handshake crosses two boundaries. The chunk fields go from csh_prp
to both movers directly. In csh_dma_wr, ``dma_wr_chunk_ready`` also depends
on ``dma_wr_chunk_nbytes`` and ``dma_wr_chunk_skip``, so a path leaves
csh_prp, passes csh_dma_wr and csh_dma_ret and comes back to csh_prp. The
host-read handshake of csh_prp goes to csh_dma_rd only, where
``prp_hrd_ready`` is a grant that depends on the free read tags and on both
requests (``prp_hrd_valid`` and ``fetch_hrd_valid``).

The parts of these paths, from the ``make port-parts`` runs of section 6.2,
are given in the following table, with the units in the order the path
crosses them.

==============================  ========================  ========================  ========  ================
Path                            Units                     Parts (ps)                Sum (ps)  Result
==============================  ========================  ========================  ========  ================
``prp_chunk_valid`` to          csh_prp, csh_dma_ret,     108.7, 22.1, 310.3        441.1     Fits
``dma_rd_chunk_valid``          csh_dma_rd
``prp_chunk_valid`` to          csh_prp, csh_dma_ret,     108.7, 22.1, 337.8        468.6     Fits
``dma_wr_chunk_valid``          csh_dma_wr
``prp_chunk_dir`` to            csh_prp, csh_dma_ret,     99.3, 23.4, 310.3         433.0     Fits
``dma_rd_chunk_valid``          csh_dma_rd
``prp_chunk_dir`` to            csh_prp, csh_dma_ret,     99.3, 35.7, 337.8         472.8     Fits
``dma_wr_chunk_valid``          csh_dma_wr
``dma_rd_chunk_ready`` to       csh_dma_rd, csh_dma_ret,  308.9, 52.0, 430.2        791.1     Fits
``prp_chunk_ready``             csh_prp
``dma_wr_chunk_ready`` to       csh_dma_wr, csh_dma_ret,  391.0, 23.0, 430.2        844.2     Fits
``prp_chunk_ready``             csh_prp
``prp_chunk_dir`` to            csh_prp, csh_dma_ret,     99.3, 53.4, 430.2         582.9     Fits
``prp_chunk_ready``             csh_prp
``prp_chunk_nbytes`` to         csh_prp, csh_dma_wr,      99.3, 437.7, 23.0, 430.2  990.2     Fits
``prp_chunk_ready``             csh_dma_ret, csh_prp
``prp_chunk_skip`` to           csh_prp, csh_dma_wr,      99.3, 132.3, 23.0, 430.2  684.8     Fits
``prp_chunk_ready``             csh_dma_ret, csh_prp
``prp_chunk_nbytes``, worst     csh_prp, csh_dma_wr       99.3, 640.9               740.2     Fits
chunk field of csh_dma_wr
``prp_chunk_seg0_len``, worst   csh_prp, csh_dma_rd       99.1, 577.8               676.9     Fits
chunk field of csh_dma_rd
``prp_hrd_ready``               csh_dma_rd, csh_prp       795.9, 505.7              1,301.6   Fits, each part
                                                                                              within 1000 ps
``prp_hrd_valid`` to            csh_prp, csh_dma_rd,      146.3, 317.2, 505.7       969.2     Fits
``prp_hrd_ready``               csh_prp
``fetch_hrd_valid`` to          csh_fetch, csh_dma_rd,    146.7, 335.3, 505.7       987.7     Fits
``prp_hrd_ready``               csh_prp
``dma_prp_rsp_valid``           csh_dma_rd, csh_prp       231.3, 259.9              491.2     Fits
==============================  ========================  ========================  ========  ================

Every path of the table except ``prp_hrd_ready`` adds up to at most
1000 ps, so it fits the budget of every port it crosses whatever the split.
The ``prp_hrd_ready`` path, which is the csh_dma to csh_prp pair of
section 6.1, adds up to 1,301.6 ps, with 795.9 ps in csh_dma_rd and
505.7 ps in csh_prp. Each part is within 1000 ps, so each layout holds its
own part and the partner stays within the budget it assumes. The parts in
csh_dma_ret are 22.1 to 53.4 ps. No register was added.

The unit sums differ from the lengths of section 6.1, because the full
block and the units are mapped in separate runs. The ``prp_hrd_ready``
path is 1,275.5 ps in the full block, and the worst path from csh_prp into
csh_dma_wr is 1,201.4 ps there, against 736.3 ps of parts for the same
signal (``prp_chunk_seg0_len``, 99.1 and 637.2 ps). In the full-block
netlist that path runs from the csh_prp flop through a chain of eight
majority cells, and even there the csh_prp side is only its flop. The
layouts are built from the unit netlists, so the unit parts are the ones
that the layouts time.

7 What was not run
==================

``make synth`` stops at the synthesized netlist. Floorplan, placement, clock
tree synthesis, routing and the timing checks that follow them belong to
``make pnr``, whose results are given in the README (Layout). For this
revision ``make pnr`` was run on the units of the first layout table there,
and not on the units that the README names as not yet laid out. The gate-level checks of section 5 use the
netlist before placement, so they see no buffer or clock tree that
placement adds.

The pairing of section 6.2 and the path searches of section 6.1 for csh_dma
were made by scripts outside the project, on the outputs of
``make port-parts`` and ``make synth`` of the previous revision, and were
not repeated on this one. The parts of the six units that changed were
measured again.

The port parts of sections 6.2 and 6.3 come from synthesized unit netlists
with ideal port drivers and no wires. Wires and buffers added in layout
lengthen the parts, so a path that fits here can still miss after layout,
which ``make pnr-report`` checks on the routed units. The paths of section
6.2 start and end at unit flops and macros, and paths that start or end at
a port of ``csh_nvme`` were not paired.
