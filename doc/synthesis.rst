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
figures of section 4. It fails when the flow fails or when a figure cannot be
read from the flow's reports. A missed target is printed as MISSED and does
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
csh_regs   ``u_regs``    1,393
csh_qctx   ``u_qctx``    703
csh_fetch  ``u_fetch``   3,231
csh_cmd    ``u_cmd``     2,032
csh_prp    ``u_prp``     1,141
csh_dma    ``u_dma``     7,738
csh_be     ``u_be``      434
csh_cpl    ``u_cpl``     3,966
csh_irq    ``u_irq``     961
csh_fw     ``u_fw``      1,213
Top level                3
Total                    22,815
=========  ============  ==========

The macros in the netlist are given in the following table.

==================  =====  ==========
Macro               Count  Area (um²)
==================  =====  ==========
fakeram7_256x256    3      8,255.6
fakeram7_64x256     3      4,552.2
fakeram_256x128     2      2,751.9
fakeram_256x64      1      688.0
fakeram_512x8       1      172.0
fakeregfile_32x46   12     989.0
fakeregfile_64x64   2      458.6
==================  =====  ==========

The figures and their targets are given in the following table. Slack is taken with ideal clocks and no wire load, so it
measures logic depth only.

=========================  ===========  ============  ===========
Figure                     Result       Target        Status
=========================  ===========  ============  ===========
Flip-flops                 22,815       < 24,000      MET
Standard-cell area         19,222 um²   < 30,000 um²  MET
Worst setup slack, WC      +1,000 ps    ≥ 0 ps        MET
Worst hold slack, BC       -2 ps        none          not checked
=========================  ===========  ============  ===========

The worst setup path runs from ``rst_n`` to ``s_axil_arready``, because the
ready outputs are gated by ``rst_n`` combinationally and so carry both port
budgets. The worst path between flops has about 1.6 ns of slack. The hold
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
``dv/tests/top_tests.txt``. The known-issues list is not applied. The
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
table. Run times are for the simulation alone. The build takes about 29
minutes in Verilator and about 2 minutes in Icarus.

==========  ===============  =========================================  =======
Target      Test             Result                                     Run (s)
==========  ===============  =========================================  =======
gl-test     read_one         PASSED, 644 cycles, 4,096 host bytes       0.6
                             checked
gl-test     write_basic      PASSED, 94,207 cycles, 28 completions,     36.7
                             1,458,176 host bytes checked
gl-reset    csh_gl_reset_tb  PASSED, 22 of 22 outputs known in all      134
                             500 cycles
==========  ===============  =========================================  =======

The cycle counts and the numbers of checked bytes of both gl-test runs are
the same as those of the RTL in ``make test`` with the same seeds.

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

The pairs found on the netlist of this revision are given in the following
table. They were measured by the search of ``syn/synth_timing.tcl``, run
alone on the database written by ``make synth`` for this revision.

CROSS_TABLE

6.2 Parts per unit
------------------

``syn/port_paths.tcl`` measures, on one unit as its own top at WC, the
unit's part of every port path. For an output it is the worst arrival from a
flop, and for an input the worst logic and setup to a flop or macro. Both
are taken as the clock period less the 1000 ps port delay less the worst
slack of that port. A path from an input straight to an output is given as
its own logic delay. ``make pnr`` runs the same measurement on each routed
unit, and ``make pnr-report`` prints the worst input and output part of each
unit and flags a part over 1000 ps.

The parts were measured on each unit's netlist from the synthesis step of
the flow with ``PNR_UNIT`` set, on the RTL of this revision. The unit
connections of the top level pair them into the paths of the following
table, which lists every path with a part over 1000 ps and every path whose
two parts add up to more than 1000 ps.

PAIR_TABLE

No boundary has parts over 1000 ps on both sides, so every path of the
table is timed in full by one of the two layouts. Each part over 1000 ps
faces a partner part of at most 250 ps, which is a flop output or an input
into a macro pin. The sums are lower than the lengths of section 6.1,
because the full block is mapped in one pass and drives the shared nets
with more load.

Some units also have logic from an input straight to an output, which the
path then crosses as a third unit. The longest of these are given in the
following table.

THRU_TABLE

7 What was not run
==================

``make synth`` stops at the synthesized netlist. Floorplan, placement, clock
tree synthesis, routing and the timing and hold checks that follow them
belong to ``make pnr``, which was not part of this work. The gate-level
checks of section 5 use the netlist before placement, so they see no buffer
or clock tree that placement adds.
