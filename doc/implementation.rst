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
is not timed by any run. Interface Section 16 (release on the second rising
edge of clk_i) therefore rests on that net meeting the half period left to it.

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
make synth-tile          Synthesizes the tile units and the tile glue, times the tile at both
                         corners with the unit models, writes build/syn/blocks/tile/summary.txt and
                         the budget table (Section 5.2)
make synth               Runs the blocks of make synth-tile and nk_axi, nk_part and nk_lhm,
                         times the cluster at both corners and writes build/syn/cluster/summary.txt
make syn-netlist-<unit>  Synthesizes one unit to its netlist without timing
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
TILE_LINKED    empty    Tile units linked into the tile as netlists instead of models. The model of
                        nk_smem was not written within 25 minutes, so TILE_LINKED=smem is used
TILE_MODEL     1        0 leaves out the tile's own model, which only make synth reads and which
                        takes longer than the run with a linked unit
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

An extracted model carries the insertion delay of its own clock net, which
is unbuffered before placement (1,846 ps in nk_ni). With an ideal clock,
OpenSTA takes that insertion off the model's output arcs, so nk_ni's clk_i to
tprsp_id_o[0] arc of 287 ps was timed as -1,559 ps. A parent that reads
models therefore propagates its clocks. The clock nets of its own netlist and
of a linked block are then unbuffered as well, which makes the hold slack of
such a run and the setup slack inside a linked block meaningless before
placement.

5.1 Links between the tile's units
----------------------------------

make synth-tile reports, for every pair of black boxes, the worst setup
slack at the slow corner of the paths from the outputs of one into the
inputs of the other, whether they end at those inputs or run on through the
receiving unit. The tile's ports take the even split of Section 2.2. The
run measured with TILE_LINKED=smem and TILE_MODEL=0 on the RTL with the
registered readies of nk_smem and nk_xlane is listed in the following
table, in ps, with nk_smem linked as its netlist and every other unit read
as its model. It took 2,600 s with make -j2 and SYN_THREADS=2.

==========  =========================================================================
From        To, worst setup slack (ps)
==========  =========================================================================
nk_core     nk_core +1,006, nk_lane +1,458, nk_ni +2,020, nk_smem +907, nk_vlsu +962,
            nk_vseq +962, nk_xlane +1,458
nk_lane     nk_core +1,118, nk_lane +726, nk_vlsu +1,786, nk_vseq +1,118, nk_xlane +726
nk_ni       nk_core +758, nk_lane +1,543, nk_ni +1,611, nk_rtr +1,172, nk_smem +758,
            nk_vlsu +1,413, nk_xlane +1,543, ports +1,042
nk_rtr      nk_ni +2,103, ports +1,076
nk_smem     nk_core -1,733, nk_lane +909, nk_ni -1,738, nk_vlsu -1,695, nk_vseq +925,
            nk_xlane +909
nk_vlsu     nk_core +1,354, nk_lane +100, nk_ni +1,997, nk_smem +951, nk_vlsu +951,
            nk_vseq +538, nk_xlane +100
nk_vseq     nk_core +826, nk_lane +261, nk_vlsu +760, nk_vseq +760, nk_xlane +261
nk_xlane    nk_core +966, nk_lane +100, nk_vlsu +1,045, nk_vseq +846, nk_xlane +1,112
ports       nk_core +705, nk_ni -89, nk_rtr -11, nk_smem +364, nk_vlsu +364, nk_vseq
            +709
==========  =========================================================================

The links into nk_vseq are positive now that vlreq_ready_o of nk_smem and
the readies of the lane array come from flip-flops (-858 ps and -171 ps in
the run before them). The three negative links from nk_smem are not
measured as logic. Its request registers are loaded through clock gates,
and the gated clock of a linked block is unbuffered in this run. The worst
path of the tile (-2,167 ps) starts at vl_bank_q of the tile port, whose
clock arrives 1,917 ps late with a slew of 4,200 ps, and runs through the
bank arbiter's grant to the home queue decode (2,034 ps of logic and
clock-to-output). The links to nk_core, nk_ni and nk_vlsu leave nk_smem
through the same grant (dgrant_o, hreq_ready_o, vlgrant_o), and their
launch clocks were not broken down further. The links from the tile's
ports into nk_ni and nk_rtr (-89 ps and -11 ps) have not been analysed. The
tile has 124 unconstrained endpoints: 107 bits of vd_vl_i and vc_rdata_i of
nk_core, six of rtr_in_flit_i, eight uop inputs of nk_xlane, vm_chk_cause_i,
the tile output err_kind_o[1] and one bit of d_size_q in nk_smem's tile
port. make synth-tile therefore fails on them as well as on its slack. The hold slack (-2,359 ps at the slow corner) comes from the same
unbuffered clock gates.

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
the tiles and the cluster's ports and keep the even split. make synth has not
timed the cluster, so the nets between the tiles and the edge nodes have no
measured budget.

5.3 Units under the budgets
---------------------------

The worst setup slack of every unit at the slow corner before placement is
listed in the following table, in ps. The even split was measured by the
unit's block run inside the make synth-tile run of Section 5.1
(build/syn/blocks/<unit>). The measured budgets were taken by make
synth-<unit> SYN_MODULES=0 with the table of that run for nk_smem and
nk_xlane, before the changes of Section 5.4, and with the table of the run
before the registered readies for the other tile units, whose figures under
the new table are not measured.

==========  ==========  ========  ===========================================================
Unit        Even split  Budgets   Worst path under the budgets
==========  ==========  ========  ===========================================================
nk_core     -858        -63       hold_i to dreq_valid_o (earlier table)
nk_vseq     -1,005      -444      lx_ready_i to the lx_avail state of the issue stage
                                  (earlier table)
nk_lane     -146        -14       mac_valid_i to VRF bank 5 read data (earlier table)
nk_xlane    -983        -112      alu_uop_i to lane_alu_range_o
nk_vlsu     -711        -121      vlgrant_tag_i to the load response enables (earlier table)
nk_smem     -939        -69       tprsp_src_i to drsp_valid_o
nk_ni       -49         -41       tile_id_i to the home response row (earlier table)
nk_rtr      -5          -6        rtr_out_credit_vc_i to an input buffer age (earlier table)
nk_axi      +354        +354      cfg weight to the queue hold state (even split, no table
                                  entries)
nk_part     +640        +640      in_flit_valid_i to the ejection count (even split)
nk_lhm      +533        +533      reg_addr_i to the history ring (even split)
==========  ==========  ========  ===========================================================

With the even split a path that passes through a unit from input to output
has no time at all, which is why nk_core, nk_vseq, nk_xlane, nk_vlsu and
nk_smem fail by up to 1,005 ps there. The tile run applies no BUFx2 driver
and no 10 fF load at the units' pins, which is the expected cause of misses
of a few tens of ps on links with positive slack in the tile, such as
nk_smem's NI responses passed through to the core. The table's entries at
nk_smem's pins carry the late gated clocks of Section 5.1, so nk_smem's
outputs get too much time and the inputs of their receivers too little.

5.4 Changes for the budgets
---------------------------

The changes made against the figures of Section 5.3 are listed in the
following table, each measured by make synth-<unit> SYN_MODULES=0 under the
table of Section 5.1 and, in parentheses, under the even split (SYN_BUDGET=).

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
