=================================
Nootka-MC Implementation
=================================

1 Flow
======

The design is implemented on ASAP7 with OpenROAD-flow-scripts, from one flow
configuration (syn/config.mk) and one constraint file (syn/nk.sdc) for every
block. Yosys reads the RTL through slang with NK_ASAP7 defined, so the clock
gate wrapper instantiates the ASAP7 integrated clock gate and the RAM
wrappers instantiate the fakeram and fakeregfile macros of the platform.
OpenSTA times the netlists. The flow is found through FLOW_HOME, and the
results are written below build/syn.

The platform lists every ICG cell as do-not-use, which keeps ABC and the
resizer from choosing one. The list does not remove an instantiated cell,
and the flow's own clock gate mapping instantiates ICGx1_ASAP7_75t_R in the
same way, so the wrapper keeps it. Its enable pin is timed for setup and hold
like a data pin. The resizer never sizes the gate, so clock tree synthesis
buffers the gated clock below it. A flop RAM wrapper of 16 words was taken
through clock tree synthesis outside the make targets. It kept its 17 gates,
each gated clock got its own tree, and setup and hold at the enables were met
after hold repair.

A unit netlist is flat. No run maps a whole tile. The tile and the cluster
are synthesized as the glue between blocks that keep netlists of their own,
and those blocks are read back as timing models or linked as netlists
(Section 5).

2 Constraints
=============

2.1 Clocks
----------

Both clocks are listed in the following table.

==========  ======  =============================================================
Clock       Period  Use
==========  ======  =============================================================
clk_i       2.5 ns  Every flip-flop of the cluster
clk_test_i  2.5 ns  The ALU and MAC of a lane under test, through nk_clk_sel
==========  ======  =============================================================

clk_test_i is timed at its nominal step only. The two clocks are asynchronous
groups, because the lane's operands are held still while it runs on
clk_test_i and its results are read only after it is back on clk_i. Both
clocks reach the lane's ALU and MAC flip-flops, which OpenSTA reports as
register pins with two clocks.

2.2 Ports
---------

Every data port of a block carries the delays of the following table,
relative to clk_i.

================  =======  ==========================================================
Delay             Value    Reason
================  =======  ==========================================================
Maximum           750 ps   30% of the period is left to the neighbouring block
Minimum, inputs   0 ps     A neighbour can launch from a flip-flop at its port with
                           no logic, and its clock-to-output time is not counted
Minimum, outputs  -20 ps   A neighbour can capture in a flip-flop at its port with
                           no logic, and ASAP7 flip-flops need their data held up to
                           19.4 ps after the edge (DFFHQNx2, slow corner)
================  =======  ==========================================================

2.3 Exceptions
--------------

The timing exceptions and settings that differ from a plain single-clock
analysis are listed in the following table.

=====================================  ========================================================
Exception                              Reason
=====================================  ========================================================
clk_i and clk_test_i asynchronous      No data crosses between the running clocks (2.1)
False path from rst_ni of nk_cluster   It reaches only the clear pins of nk_rst_sync. Inside
                                       the cluster every rst_ni is the synchronizer output and
                                       is timed as data
No recovery and removal checks         Resets are unbuffered until placement, so they are
before placement                       checked in layout only
nk_clk_sel kept as a module            With its select tied to clk_i, a flattened selector
                                       folds its gate enables to constants, and OpenSTA then
                                       passes only the falling clock edge through the ASAP7
                                       clock gate
=====================================  ========================================================

3 Make targets
==============

The synthesis and layout targets are listed in the following table. None of
them is part of CI.

=====================  ============================================================================
Target                 Action
=====================  ============================================================================
make synth-<unit>      Synthesizes one unit (nk_<unit>), times setup at the slow corner before
                       placement and writes build/syn/<unit>/summary.txt and timing.rpt.
                       SYN_MODULES=0 leaves out the module table
make synth-tile        Synthesizes the tile units and the tile glue, times the tile at both
                       corners with the unit models and writes build/syn/blocks/tile/summary.txt
make synth             Runs the blocks of make synth-tile and nk_axi, nk_part and nk_lhm,
                       times the cluster at both corners and writes build/syn/cluster/summary.txt
make pnr-<unit>        Lays out one unit to the end of the flow and checks it (Section 6)
make pnr               Runs make pnr-<unit> for the units of one tile and its router in turn
=====================  ============================================================================

The ABC mapping script is chosen per run with NK_MAP=area (the default) or
NK_MAP=speed, for example make synth-axi NK_MAP=speed. The area script is the
default because the speed script ran for more than 40 minutes on nk_axi alone
in make synth-axi.
Setup slack after synthesis is therefore pessimistic. SYN_THREADS sets the
threads of a run (3 by default), in Yosys and in the OpenSTA search.

A unit and its block of make synth share one flat netlist. After make synth,
make synth-<unit> maps nothing again and only adds the module table and the
timing of Section 4.

4 Unit summary
==============

A target passes when the worst setup slack at the slow corner is not
negative, no endpoint is left unconstrained, and the netlist has cells. The
lines of summary.txt are listed in the following table.

==========  ====================================================================================
Line        Content
==========  ====================================================================================
summary     Cells, area, worst and total negative setup slack, unconstrained endpoints
netlist     Flat or hierarchical, mapping script, flip-flops, macros
block       Instances, cells, flip-flops and macros of each black box (Section 5)
corner      Worst setup slack per corner, and worst hold slack where both corners are timed
paths       Worst setup slack from one instance of a black box into another, and through
            the boundary of each black box (Section 5)
path        The five worst setup paths over every path group
modules     Cells and flip-flops under each kept instance, one line per instance
result      PASS or FAIL
==========  ====================================================================================

The module table of a flat unit comes from a second, hierarchical run of the
same sources with the same mapping script, in which a module under 2,000
NAND2 equivalents is counted in its parent. ABC maps each kept module on its
own there, so the table adds up to more cells than the flat netlist. The
summary gives both totals. The table of the tile comes from its own
hierarchical netlist.

5 Tile and cluster timing
=========================

A whole tile adds up to about 870,000 cells, and a Yosys run of it had not
written its netlist after 36 minutes in ABC, so the tile and the cluster are
timed from their blocks. Each
block is synthesized once, flat, into build/syn/blocks/<unit> and timed at
the slow (WC) and fast (BC) corners, and OpenSTA extracts the block's model
at both corners with write_timing_model. A model holds the block's own port
timing with ideal clocks and without the port delays of Section 2.2. The
blocks are listed in the following table.

==========  =====================================  ================================
Parent      Black boxes                            Read as
==========  =====================================  ================================
nk_tile     nk_core, nk_vseq, nk_lane (five),      Timing models
            nk_xlane, nk_vlsu, nk_smem, nk_ni,
            nk_rtr
nk_cluster  nk_tile (sixteen)                      The tile's timing model
nk_cluster  nk_axi, nk_part, nk_lhm                Their netlists, linked in full
==========  =====================================  ================================

The tile netlist holds nk_tile, nk_lane_array and nk_xlane_spare, and the
cluster netlist holds nk_rst_sync and the wiring. Slang keeps the ports of a
black box, and its instance parameters are removed before synthesis because
OpenSTA does not read them. Every instance is therefore timed with the
block's default parameters, which the tile and the cluster do not override.

The cells, flip-flops and macros of a parent count each black box at the
figures of its own netlist (blocks/<unit>/count.txt), and its area adds the
blocks' areas. A model does not time the paths inside its block, which are
timed by the block's own run and by make synth-<unit>. The cluster summary
adds the worst setup slack at the slow corner of the paths from one tile to
another (the mesh links), and of the paths through the boundary of the tile
model, nk_axi, nk_part and nk_lhm. The cluster passes when no setup or hold
slack is negative at either corner and no endpoint is left unconstrained.

6 Layout
========

make pnr-<unit> runs the flow to its final stage and then checks the
layout. It fails on an unrouted signal net, a violation left by the detailed
router, or a negative setup or hold slack at the slow or fast corner with the
extracted parasitics. The result is written to build/syn/<unit>/pnr_summary.txt.

The tile units have several thousand ports each on a die of about 150 um, so
their pins are placed one routing track apart (PLACE_PINS_ARGS in
syn/config.mk). At two tracks nk_ni's 8,410 pins did not fit around its
die.

The layout runs so far are listed in the following table.

==========  ====================================  ===============================================
Unit        Stage reached (make pnr-<unit>)       Result
==========  ====================================  ===============================================
nk_ni       Clock tree (4_1_cts)                  Stopped: hold repair inserted 10,395 buffers and
                                                  reached the resizer's buffer limit with -412 ps
                                                  hold slack left at the write-data pins of the
                                                  response buffer's fakeregfile_32x46 macros
==========  ====================================  ===============================================
