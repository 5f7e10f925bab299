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

The port constraints are in syn/nk_ports.sdc, which syn/nk.sdc reads. The
flow resynthesizes every block when nk.sdc changes, so the values that follow
the budgets are kept in the second file. Every data port carries the delays
of the following table, relative to clk_i.

====================  ===========  ===================================================
Delay                 Value        Reason
====================  ===========  ===================================================
Maximum, cluster      750 ps       30% of the period is left outside the cluster
ports                              (m_axi_*, s_axil_*, clk_step_*, temp_*, irq_o)
Maximum, between      1,250 ps     The driving and the receiving block share the
blocks                             period, half each, unless the budget table of
                                   Section 5.2 gives the split
Minimum, inputs       20 ps        A neighbour can launch from a flip-flop at its port
                                   with no logic; the fastest ASAP7 flip-flop switches
                                   22.5 ps after its clock (DFFASRHQNx1, fast corner)
Minimum, outputs      -20 ps       A neighbour can capture in a flip-flop at its port
                                   with no logic, and ASAP7 flip-flops need their data
                                   held up to 19.4 ps after the edge (DFFHQNx2, slow
                                   corner)
====================  ===========  ===================================================

Every delay counts from the clock at one of the block's own flip-flops
(-reference_pin), not from its clock port. The neighbouring blocks hang on
the same balanced tree, so after clock tree synthesis their flip-flops see
about this block's insertion delay (390 to 480 ps in nk_rtr at the slow
corner). Counted from the port, every input needed that much hold padding,
which stopped the first nk_ni and nk_rtr layouts at the resizer's buffer
limit. Before clock tree synthesis the reference pin is ideal and the
delays are the same as from the port.

Every output drives 10 fF, about 50 um of wire and four BUFx2 inputs, and
every input except rst_ni is driven by a BUFx2. rst_ni reaches every
flip-flop of a block and is buffered only in layout, so before placement it
keeps an ideal driver.

A path from a flip-flop in one block to a flip-flop in the next may use the
driving block's part of the period and the receiving block's part, which add
up to at most the period on every net, so blocks that meet their own
constraints also meet the path between them. A path that passes through a
block from an input to an output gets only what is left between the two
port delays (zero with the even split).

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
False path through the rst_ni pins of  Before placement the synchronizer output drives about
the blocks in nk_cluster               216 pF through one INVx3, 459 ns at the slow corner.
                                       Each block times the release from its own rst_ni port
Clock tree arcs removed from the       The other arcs of a model are found with an ideal
timing models                          clock, and a parent with an ideal clock would subtract
                                       the unbuffered clock net's delay from them (Section 5)
No recovery and removal checks         Resets are unbuffered until placement. The layout check
before placement                       times them from rst_ni with its port budget (Section 6)
nk_clk_sel kept as a module            With its select tied to clk_i, a flattened selector
                                       folds its gate enables to constants, and OpenSTA then
                                       passes only the falling clock edge through the ASAP7
                                       clock gate
=====================================  ========================================================

The release of the cluster reset is timed in part. Each block's own reset
net, from its rst_ni port to the clear and set pins, is timed for recovery
and removal in that block's layout, with the release arriving at its port
budget (1,250 ps). The net from nk_rst_sync to the rst_ni ports of the
sixteen tiles, nk_axi, nk_part and nk_lhm, and inside the tile to its units,
is not timed by any run, and make synth cuts it at the blocks' rst_ni pins.
Interface Section 16 (release on the second rising edge of clk_i) therefore
rests on that net meeting the half period left to it.

3 Make targets
==============

The synthesis, layout and gate-level targets are listed in the following
table. None of them is part of CI.

=======================  ============================================================================
Target                   Action
=======================  ============================================================================
make synth-<unit>        Synthesizes one unit (nk_<unit>), times setup at the slow corner before
                         placement with the port budgets of Section 2.2 and writes
                         build/syn/<unit>/summary.txt and timing.rpt. SYN_MODULES=0 leaves out the
                         module table
make synth-tile          Synthesizes the tile units and the tile glue, writes the unit models, times
                         the tile at both corners, writes build/syn/blocks/tile/summary.txt and the
                         budget table (Section 5.2)
make synth               Runs the blocks of make synth-tile and nk_axi, nk_part and nk_lhm, writes
                         the tile's model, times the cluster at both corners and writes
                         build/syn/cluster/summary.txt (Section 5.5)
make syn-netlist-<unit>  Synthesizes one unit to its netlist without timing
make syn-model-<block>-  Writes the timing model of a tile unit or of the tile (block tile) at the
<corner>                 slow (WC) or fast (BC) corner, after the block's own timing (Section 5)
make pnr-<unit>          Lays out one unit to the end of the flow and checks it (Section 6)
make pnr                 Runs make pnr-<unit> for the units of one tile and its router in turn
make gls                 Simulates the gate-level boot run in Icarus Verilog (Section 7)
make gls-rtl             Runs the same boot with the RTL of nk_core (Section 7)
make gls-all             Runs make gls and make gls-rtl, which share their netlists
=======================  ============================================================================

The ABC mapping script is chosen per run with NK_MAP=area (the default) or
NK_MAP=speed, for example make synth-axi NK_MAP=speed. The area script is the
default because the speed script ran for more than 40 minutes on nk_axi alone
in make synth-axi.
Setup slack after synthesis is therefore pessimistic. SYN_THREADS sets the
threads of a run (3 by default), in Yosys and in the OpenSTA search.

The settings of the tile run and the unit runs are listed in the following
table.

=============  =======  ===========================================================================
Setting        Default  Effect
=============  =======  ===========================================================================
TILE_LINKED    smem     Tile units linked into the tile and its model as netlists instead of
                        models. TILE_LINKED= reads nk_smem as a model too
SYN_BUDGET     table    The budget table that a unit run and a layout use. It is
                        build/syn/blocks/tile/budget.tcl where that exists. SYN_BUDGET= forces the
                        even split
=============  =======  ===========================================================================

A unit and its block of make synth share one flat netlist. After make synth,
make synth-<unit> maps nothing again and only adds the module table and the
timing of Section 4.

4 Unit summary
==============

A target passes when the worst setup slack at the slow corner is not
negative, no endpoint is left unconstrained, and the netlist has cells. The
count of unconstrained endpoints is taken from OpenSTA's own check, which
words a single one as "There is 1 unconstrained endpoint." and several as
"There are N unconstrained endpoints.", and a check result in any other form
fails the run. The lines of summary.txt are listed in the following table.

==========  ====================================================================================
Line        Content
==========  ====================================================================================
summary     Cells, area, worst and total negative setup slack, unconstrained endpoints
netlist     Flat or hierarchical, mapping script, flip-flops, macros
budget      The port budgets used, the even split or the table named
block       Instances, cells, flip-flops and macros of each black box (Section 5)
corner      Worst setup slack per corner, and worst hold slack where both corners are timed
paths       Worst setup slack from one instance of a black box into another, and through
            the boundary of each black box (Section 5)
link        Worst setup slack from the outputs of one black box to the inputs of another,
            and between the black boxes and the ports (Section 5.1)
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

A whole tile adds up to about 760,000 cells, and a Yosys run of it had not
written its netlist after 36 minutes in ABC, so the tile and the cluster are
timed from their blocks. Each block is synthesized once, flat, into
build/syn/blocks/<unit> and timed at the slow (WC) and fast (BC) corners.
OpenSTA then extracts the model of every tile unit but nk_smem, and of the
tile, with write_timing_model, in one run per corner, so that make -j writes
the corners side by side. A model holds the block's own port timing with
ideal clocks and without the port delays of Section 2.2. The blocks are
listed in the following table.

==========  =====================================  ================================
Parent      Black boxes                            Read as
==========  =====================================  ================================
nk_tile     nk_core, nk_vseq, nk_lane (five),      Timing models
            nk_xlane, nk_vlsu, nk_ni, nk_rtr
nk_tile     nk_smem                                Its netlist, linked in full
nk_cluster  nk_tile (sixteen)                      The tile's timing model, with
                                                   nk_smem's netlist inside
nk_cluster  nk_axi, nk_part, nk_lhm                Their netlists, linked in full
==========  =====================================  ================================

The tile netlist holds nk_tile, nk_lane_array and nk_xlane_spare, and the
cluster netlist holds nk_rst_sync and the wiring. Slang keeps the ports of a
black box, and its instance parameters are removed before synthesis because
OpenSTA does not read them. Every instance is therefore timed with the
block's default parameters, which the tile and the cluster do not override.

The cells, flip-flops and macros of a parent count each black box at the
figures of its own netlist (blocks/<unit>/count.txt), and its area adds the
blocks' areas. The cluster summary adds the worst setup slack at the slow
corner of the paths from one tile to another (the mesh links), and of the
paths through the boundary of the tile model, nk_axi, nk_part and nk_lhm.
The cluster passes when no setup or hold slack is negative at either corner
and no endpoint is left unconstrained.

Every run keeps its clocks ideal. write_timing_model writes the arcs of a
model from an ideal clock, but it also writes the delay of the block's
unbuffered clock net (1,846 ps in nk_ni) as min_clock_tree_path and
max_clock_tree_path arcs, and a parent with an ideal clock subtracts that
delay from every arc of the model. nk_ni's clk_i to tprsp_id_o[0] arc of
287 ps was timed as -1,559 ps in that way. syn/sta_synth.tcl therefore
removes the two arcs from every model it writes. A linked netlist, with the
clock gates of nk_smem, then sees an ideal clock in its parent as it does
in its own run. The parents propagated their clocks before, which put the
unbuffered gated clocks of the linked nk_smem into the tile's links (about
-1,700 ps on the links leaving nk_smem).

nk_smem is linked into the tile, so that the tile's run and its model time
its netlist against the other units. Its model can be read instead
(TILE_LINKED=), and make syn-model-smem-WC syn-model-smem-BC TILE_LINKED=
writes it in 38 s and 39 s. write_timing_model runs one search per input bit
and edge, 13,630 searches for the 6,815 input bits of nk_smem, of which 46%
are write data and 33% the partition configuration cfg_i. A make synth run
on the earlier RTL (65,543 cells) had not written that model at the slow
corner within 25 minutes. The same netlist, synthesized again, was modelled
outside the make targets in 69 s at the slow corner in a block run like
that one (both corners, every report, two threads), and the present netlist
in 32 s with three threads on one core. The time-out therefore does not
follow from the netlist, its three clock gates, its sixteen macros, the
corner or the threads, and its cause was not found. The tile's own model,
with nk_smem inside, is written in 7 to 16 s per corner.

The models and the cuts leave the following out of make synth:

- The paths inside a block read as a model, which its own run and make
  synth-<unit> time, and the paths inside the tile, which the tile's own
  run times (Section 5.1).
- Hold slack through a model's delay arcs. write_timing_model keeps one
  delay per arc, that of the latest path, and a hold check uses it as well.
  A test block whose input reached its output through 21 ps and through
  62 ps, modelled outside the make targets, got an arc of 62 ps. Setup
  and hold checks at a model's inputs keep the worst margin of each.
- The clock tree. Setup and hold are those of ideal clocks before placement,
  at the cluster as in every block.
- The reset net from nk_rst_sync to the blocks' rst_ni pins, which the
  cluster cuts (Section 2.3).

5.1 Links between the tile's units
----------------------------------

make synth-tile reports, for every pair of black boxes, the worst setup
slack at the slow corner of the paths from the outputs of one into the
inputs of the other, whether they end at those inputs or run on through the
receiving unit. The tile's ports take the even split of Section 2.2. The
tile timed by make synth is listed in the following table, in ps, with
nk_smem linked as its netlist and every other unit read as its model.

==========  =========================================================================
From        To, worst setup slack (ps)
==========  =========================================================================
nk_core     nk_core +1,032, nk_lane +1,435, nk_ni +2,017, nk_smem +865, nk_vlsu +878,
            nk_vseq +878, nk_xlane +1,435
nk_lane     nk_core +1,070, nk_lane +767, nk_vlsu +1,673, nk_vseq +1,070, nk_xlane +767
nk_ni       nk_core +758, nk_lane +1,555, nk_ni +1,611, nk_rtr +1,172, nk_smem +758,
            nk_vlsu +1,438, nk_xlane +1,555, ports +1,042
nk_rtr      nk_ni +2,103, ports +1,076
nk_smem     nk_core +543, nk_lane +1,390, nk_ni +650, nk_vlsu +352, nk_vseq +1,035,
            nk_xlane +1,390
nk_vlsu     nk_core +1,329, nk_lane +67, nk_ni +2,007, nk_smem +1,295, nk_vlsu +1,347,
            nk_vseq +636, nk_xlane +67
nk_vseq     nk_core +821, nk_lane +782, nk_vlsu +782, nk_vseq +923, nk_xlane +782
nk_xlane    nk_core +984, nk_lane +67, nk_vlsu +980, nk_vseq +947, nk_xlane +1,126
ports       nk_core +705, nk_ni -84, nk_rtr -11, nk_smem +352, nk_vlsu +352, nk_vseq
            +689
==========  =========================================================================

Every link between two units is positive. The links leaving nk_smem
(dgrant_o, hreq_ready_o and vlgrant_o among them) are measured as logic now
that the tile keeps its clocks ideal, and they had shown -1,733, -1,738 and
-1,695 ps to nk_core, nk_ni and nk_vlsu while the unbuffered gated clocks of
the linked netlist were propagated. The worst setup slack of the tile is
-84.3 ps, from the tile port tile_id_i into nk_ni's model, followed by
tile_out_credit_vc_i into nk_rtr (-10.5 ps). Both start at a tile port with
the even split, and the cluster ties tile_id_i to a constant. Hold slack is
+5.3 ps at the slow corner and +11.4 ps at the fast corner.

The tile has 124 unconstrained endpoints, all of them pins that no arc of
the block behind them times: 54 bits of vd_vl_i and 53 of vc_rdata_i of
nk_core, six of rtr_in_flit_i of nk_rtr, eight uop inputs of nk_xlane,
vm_chk_cause_i of nk_core, the tile output err_kind_o[1] and the data pin
of one bit of d_size_q in nk_smem's tile port. make synth-tile therefore
fails on them as well as on its slack.

5.2 Budget table
----------------

make synth-tile also writes build/syn/blocks/tile/budget.tcl. At every pin
of a black box it takes the latest arrival and the earliest required time at
the slow corner, and places the boundary midway between them. An input pin
gets that point as its input delay, and an output pin the rest of the period
as its output delay. A net's driver therefore keeps its own delay and half of
the slack, its receivers keep the other half, and the two parts add up to at
most the period on every net, glue logic included. Where the slack is
negative both sides lose half of it, so both units' own runs show the miss.
Each unit takes the largest delay over its instances (the five lanes). An
output that nothing in the tile receives (the trace ports of nk_core) gets an
output delay of zero, and a pin without an arrival keeps the even split. A
pin of a linked block is read at its driver or its loads inside the block.
The table is written at build time and is not part of the repository.

The port delays of Section 2.2 and the budget table apply to make
synth-<unit> and to make pnr-<unit>. nk_axi, nk_part and nk_lhm sit between
the tiles and the cluster's ports and keep the even split, because the
cluster run writes no table.

5.3 Units under the budgets
---------------------------

The worst setup slack of every unit at the slow corner before placement is
listed in the following table, in ps. The even split was measured by the
unit's block run in make synth (build/syn/blocks/<unit>). The budgets were
taken by make synth-<unit> SYN_MODULES=0 under earlier tables, written while
the tile propagated its clocks: for nk_smem and nk_xlane the table of the
run with the registered readies, before the changes of Section 5.4, and for
the other tile units the table of the run before them. No unit has been run
under the table that make synth writes now.

==========  ==========  ========  ===========================================================
Unit        Even split  Budgets   Worst path under the budgets
==========  ==========  ========  ===========================================================
nk_core     -858        -63       hold_i to dreq_valid_o (earlier table)
nk_vseq     -1,009      -444      lx_ready_i to the lx_avail state of the issue stage
                                  (earlier table)
nk_lane     -45         -14       mac_valid_i to VRF bank 5 read data (earlier table)
nk_xlane    -502        -112      alu_uop_i to lane_alu_range_o
nk_vlsu     -586        -121      vlgrant_tag_i to the load response enables (earlier table)
nk_smem     -676        -69       tprsp_src_i to drsp_valid_o
nk_ni       -49         -41       tile_id_i to the home response row (earlier table)
nk_rtr      -5          -6        rtr_out_credit_vc_i to an input buffer age (earlier table)
nk_axi      +354        +354      cfg weight to the queue hold state (even split, no table
                                  entries)
nk_part     +656        +656      err_valid_i to the error log pointer (even split)
nk_lhm      +446        +446      hold_i to the endpoint's token bucket (even split)
==========  ==========  ========  ===========================================================

With the even split a path that passes through a unit from input to output
has no time at all, which is why nk_core, nk_vseq, nk_xlane, nk_vlsu and
nk_smem fail by up to 1,009 ps there. The tile run applies no BUFx2 driver
and no 10 fF load at the units' pins, which is the expected cause of misses
of a few tens of ps on links with positive slack in the tile, such as
nk_smem's NI responses passed through to the core. The earlier tables'
entries at nk_smem's pins carried the late gated clocks, so nk_smem's
outputs got too much time and the inputs of their receivers too little.

5.4 Changes for the budgets
---------------------------

The changes made against the figures of Section 5.3 are listed in the
following table, each measured by make synth-<unit> SYN_MODULES=0 under the
earlier table of Section 5.3 and, in parentheses, under the even split
(SYN_BUDGET=).

==========  ===================================  ======  ===============  ============================
Unit        Change                               Cells   Worst (ps)       Worst path under the table
==========  ===================================  ======  ===============  ============================
nk_xlane    ALU and MAC ports send from an       58,418  -69.4 (-501.9)   vec_busy_i to lane_pending_o
            output register (Interface Section
            10.6)
nk_smem     The vector local fault checks the    64,953  -215.7 (-675.6)  dreq_addr_i to dreq_fault_o
            first and the next page at once
==========  ===================================  ======  ===============  ============================

The registered ALU and MAC ports remove the path from nk_vseq's
micro-operation through the element ranges into the lanes and cost one
cycle of latency (make test-lane: shortest ALU latency 7 cycles, MAC 6).
The remaining misses of nk_xlane are the OR of the work flags into
lane_pending_o and the lanes' readies and dones passed through to nk_vseq,
nk_vlsu and the other lanes. A registered lane_pending_o was tried and not
kept, because it lets a lane start a test in the cycle in which work first
appears at the array. The two-page check moved
vlreq_addr_i to vlreq_fault_o from -939.3 to -587.5 ps under the even split.
The worst path of nk_smem under the table, the core's window check, is not
changed by it and moved by about 150 ps with the new mapping.

5.5 Cluster
-----------

make synth times the cluster at both corners with the sixteen tiles read as
the tile's model and nk_axi, nk_part and nk_lhm linked as their netlists.
Its figures before placement are listed in the following table.

==============================  ====================================================================
Figure                          Result
==============================  ====================================================================
Cells                           12,297,338: sixteen tiles of 758,499, nk_axi 94,730, nk_part 49,759,
                                nk_lhm 16,859 and 6 of glue
Flip-flops and macros           1,934,719 and 568
Setup, slow corner              +353.5 ps, inside nk_axi from cfg_weight_q to the queue's hold_q
Setup, fast corner              +1,467.2 ps
Hold, slow corner               +5.3 ps
Hold, fast corner               -2.3 ps, inside nk_axi from r_data_q to the write data of the read
                                buffer's fakeregfile_128x64
Mesh links, tile to tile        +1,127.3 ps at the slow corner
Paths through nk_axi            +1,157.8 ps at the slow corner
Paths through nk_part           +1,131.0 ps at the slow corner
Paths through nk_lhm            +1,131.0 ps at the slow corner
Unconstrained endpoints         0
==============================  ====================================================================

The worst setup slack of every link between two black boxes at the slow
corner is listed in the following table, in ps.

==========  =========================================================================
From        To, worst setup slack (ps)
==========  =========================================================================
nk_tile     nk_tile +1,127, nk_axi +1,749, nk_part +1,746, nk_lhm +1,769
nk_axi      nk_tile +1,158, ports +1,493
nk_part     nk_tile +1,131, ports +1,382
nk_lhm      nk_tile +1,131, ports +1,567
ports       nk_axi +1,517, nk_part +1,616, nk_lhm +1,715
==========  =========================================================================

The cluster fails on the hold slack at the fast corner. r_data_q of nk_axi
drives the write data of the macro with no logic between, and the macro's
library asks for 50 ps of hold while the flip-flop switches after 47.7 ps
with an ideal clock. The margin is the kind that the hold repair of a
layout adds, and nk_axi is not laid out by make pnr. Without the cut of
Section 2.3 the reset net from nk_rst_sync gave -456,686.5 ps of setup
slack into every tile.

6 Layout
========

make pnr-<unit> runs the flow to its final stage and then checks the
layout. It fails on an unrouted signal net, a violation left by the detailed
router, a negative setup or hold slack at the slow or fast corner with the
extracted parasitics, or an unconstrained endpoint, counted as in Section 4.
The setup and hold slacks include recovery and removal at the clear and set
pins, which are also given on their own lines (recovery at the slow corner,
removal at the fast corner). The result is written to
build/syn/<unit>/pnr_summary.txt. No layout has been checked with these
lines yet.

The flow fixes the port delays when it writes 1_synth.sdc, so a layout whose
constraints are older than nk_ports.sdc or the budget table starts again
from that step.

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
nk_rtr      Clock tree (4_1_cts), 30% port        Stopped the same way: 14,620 endpoints, every
            delays from the clock port            one an input or rst_ni, failed hold by up to
                                                  420 ps, and hold repair reached the buffer
                                                  limit after 11,922 buffers
nk_rtr      Global routing (5_1_grt), 30% port    Clock tree with 648 hold buffers, no setup or
            delays from a flip-flop's clock,      hold violation after clock tree synthesis or
            20 ps minimum input delay             global routing (setup +116 ps after clock
                                                  tree synthesis). Detailed routing was killed
                                                  at 17.3 GB by the machine's memory limit while
                                                  other builds ran
==========  ====================================  ===============================================

Both nk_rtr runs used the earlier budget of 30% of the period on each side
of every port, not the budgets of Section 2.2. On the placed nk_rtr of the
second run, the present budgets give -394 ps of setup slack after clock tree
synthesis and no hold violation.

7 Gate-level run
================

make gls simulates synthesized netlists in Icarus Verilog 13 from unknown
state and boots one hart. The whole cluster is too large for this, because
Icarus took 16 min 55 s to compile its RTL alone, so the run uses a reduced
top level (dv/gls/nk_gls_row0.v). It holds tile 0, nk_axi, nk_part, nk_lhm
and nk_rst_sync, wired as in nk_cluster. Tile 0 keeps its west link to row 0
of nk_axi. The links toward tiles 1 to 15 and the mesh ports of nk_part and
nk_lhm are idle, and the absent tiles report as held with no errors.

The units named in GLS_UNITS (core, axi, part and lhm by default) are read
from their netlists, the routed netlist where a layout exists and the Yosys
netlist otherwise, with the ASAP7 cell models of the platform (the RVT files
and empty.v). make gls-rtl runs the same boot with the units of
GLS_RTL_UNITS (GLS_UNITS less core) from their netlists and nk_core from its
RTL. Icarus does not apply the cells' specify blocks, so both runs have zero
delay. nk_axi, nk_part and nk_lhm drive every control output of the
cluster. A lane netlist keeps nk_clk_sel as a module of its own, which
clashes with the RTL selector, so nk_lane cannot be named.

The testbench (dv/gls/nk_gls_tb.v) holds an AXI4-Lite master and an AXI4
DRAM model of 64 KiB at 0x80000000 that serves one read and one write burst
at a time. rst_ni is unknown for two clock edges, low for eight cycles and
released between edges. The checks are listed in the following table.

=================================  ================================================================
Check                              Passes when
=================================  ================================================================
Control outputs in reset           The m_axi valid and ready outputs, the s_axil ready and valid
                                   outputs, clk_step_req_o, temp_req_o and irq_o are low at every
                                   falling edge from rst_ni low to the release (Interface
                                   Section 16)
Control outputs after the release  The same outputs are neither X nor Z at every falling edge
                                   from the second rising edge after rst_ni rises to the end, and
                                   the AXI address, ID, length, strobes and read data are known
                                   while their valid is high
First cycle after the release      A read of ID presented in that cycle returns 0x4E4B0100 with
                                   OKAY (Interface Section 4.2)
Program                            After FETCH_EN = 1, hart 0 runs dv/gls/gls_boot.S from DRAM and
                                   writes 1 to tohost within 3,000 cycles. Its sum of the squares
                                   of 1 to 8, the old value that amoadd.d returns from tile memory
                                   and the word loaded after it (the sum plus 130) match the values
                                   the testbench computes itself
=================================  ================================================================

The sum of squares is a loop whose conditional branch is taken seven times
and then falls through, and a second conditional branch, not taken, ends
the program with code 1 if amoadd.d returns another value than the stored
sum. The branch history counters are reset (Interface Section 10.7), so
every prediction is known from the first branch. The measured runs are
listed in the following table.

==================================  ==============================================================
Run                                 Result
==================================  ==============================================================
make gls (netlists of nk_core,      PASS. Program end 205 cycles after the release. Compile 48 s,
nk_axi, nk_part and nk_lhm)         simulation 60 s
make gls-rtl (RTL of nk_core,       PASS. Program end 205 cycles after the release. Compile 56 s,
netlists of nk_axi, nk_part and     simulation 75 s
nk_lhm)
==================================  ==============================================================

Every function of the RTL reads only its arguments. Icarus evaluates a
continuous assignment that calls a function again only when one of the
arguments changes, so a function that read other module signals would keep
a stale result there, while Verilator and synthesis evaluate it on every
change of what it reads. The RTL core stalled in ID in this run while
src_check and issue_ok read module signals.
