==========================
Nootka-MC Verification
==========================

1 Unit testbenches
==================

Each unit testbench is run by make test and prints one result line.

1.1 Router
----------

The mesh testbench (dv/unit/rtr, make test-rtr) builds a 4x4 mesh of nk_rtr
with the six edge nodes of Section 6.1. Every node is a testbench endpoint
that injects packets with credit flow control and ejects them into four-flit
buffers per VC. Back-pressure is modelled by draining those buffers at a
random rate, which delays the returned credits. Ports that lead to no node
are tied off, and a flit sent to one fails the test. A scoreboard written
from Sections 6 and 7 checks every ejected flit. Nothing may be lost or
duplicated, a packet must leave at the node its destination names, its flits
must arrive contiguous on their VC, packets of one source, destination and VC
must keep their order, payload and sideband must be intact, and the head's
age may not exceed the cycles it spent beyond the unloaded latency. The
unloaded latency comes from a route walk in the testbench that follows
Section 6.1 column by column, at three cycles per router passed. Each test
ends when all packets have arrived, and 3,000 cycles without an arrival are
reported as a deadlock. A cycle watchdog ends the run at 400,000 cycles.

Bound checkers (dv/sva/rtr) are active in every test. They keep their own
credit balance per VC on every link of every router, from the port signals
alone, and require that no input buffer holds more than four flits, that no
credit is returned without a flit, that no output sends beyond its credits,
that every input buffer neither overflows nor underflows, that the credit
availability seen by the allocators equals the reference count plus a credit
on the link, that head, body and tail flits follow each other correctly on
every VC at every input and output, that an output VC is served by one input
from head to tail, and that every link is quiet while rst_ni is low. A
failing assertion stops the simulation, so the run ends without its result
line and the test summary counts it as a failure.

The tests are listed in the following table. Each prints one PASS or FAIL
line, and the run ends with the line "N passed, M failed".

=========================  ===========  ==============================================================
Test                       Seed         Checks
=========================  ===========  ==============================================================
latency_all_pairs          0x1a7e0001   One single-flit packet at a time between all 462 ordered pairs
                                        of nodes, VC rotating. Latency exactly 3 cycles per router and
                                        age 0.
stream_rate_vc0 to vc3     0x57420000   200 flits in five-flit packets from tile (0,0) to tile (3,3) on
                           + VC         one VC. Every flit follows the one before by one cycle on the
                                        east link of router (1,0) and at the sink.
age_accumulation           0x0a9e0005   Two five-flit packets to tile (1,0) on one VC in the same cycle.
                                        The second waits for the first's tail and arrives with age 5.
responses_pass_requests    0x0b1c0002   Tile (1,1) stops draining vnet 0 while every other node sends it
                                        requests. All responses to tile (1,1) arrive while requests
                                        are held.
uniform_light              0x00011197   4,000 cycles of uniform random traffic, 4% packets per node and
                                        cycle, sinks draining every cycle.
uniform_heavy              0x00024ea7   25% packets per node and cycle, sinks draining 70% of cycles.
slow_sinks                 0x00035105   30% packets, sinks draining 15% of cycles.
edge_hotspot               0x0004ed9e   20% packets, 60% of them to the edge nodes, sinks at 40%.
saturated                  0x00055a70   A packet offered every cycle at every node, sinks at 100%.
reset_mid_traffic          0x4e570001   rst_ni falls in the middle of a cycle of heavy traffic. Random
                                        flits and credits are driven while it is low and must have no
                                        effect. Every node injects in the first cycle after the release,
                                        and all later traffic is delivered.
=========================  ===========  ==============================================================

In the random tests every node draws its own injection rate between 50% and
150% of the listed rate, and packets have 1, 2, 3 or 5 flits on both vnets and
both VC levels.

The proof dv/unit/rtr/formal/nk_rtr_arb.sby (make formal-rtr) checks the
allocator arbiter alone, for four and five requesters, with abc pdr
(unbounded). It shows that a grant goes only to a requester, that at most
one is granted, that some requester is granted whenever one requests, that
the granted requester has the largest age, and that a requester at the
saturated age 63 loses at most N - 1 times in a row when the pointer moves on
every grant. In the router an arbiter's pointer moves only when its grant is
used, so the proof gives no bound for the router as a whole.

1.2 Tile memory
---------------

test-smem drives nk_smem alone against a SystemVerilog reference model of
the banks, windows and reservations, written from this specification. The
model applies each access in its handshake cycle and predicts every local
response, home response and bank trace entry two cycles later, and the
testbench stands in for the core, nk_vlsu and the NI (with random ready and
hrsp_space). Its phases are listed in the following table.

==============================  ====================================================================
Phase                           Content
==============================  ====================================================================
Read-modify-write hazards       sw then lw, sw then sd, eight byte stores then ld, AMO then another
                                hart's sd, SC then another hart's sd, partial vector word then ld
Model counterexamples           The four cases of Section 8.13
LR/SC race                      Four rounds of LR by two harts of two partitions, then both SC;
                                exactly one succeeds; 32-bit LR/SC
Vector against scalar           40 eight-word vector requests against AMO and narrow-write traffic
                                on every bank from the core and all four home queues
Window faults                   Core, refill, local and remote vector, and home faults, with
                                memory checked afterwards; three remote refills in a row
Random traffic                  Seeds SEED_MIXED_TRAFFIC, SEED_HOME_HEAVY, SEED_VECTOR_HEAVY,
                                4,000 cycles each
Weighted bank share             All four home queues on one bank for 4,096 cycles; each share of
                                bank cycles within 5% of WEIGHT / sum of weights
Tile port regulator             Rate 0.5 word per cycle, burst 8: words passed within the bucket
                                limits
Reset in traffic                Reset during SEED_AFTER_RESET traffic, a request in the first
                                cycle after it, an SC after reset fails
Final read back                 Every word used, read through the vector port
==============================  ====================================================================

Every response is checked for its exact cycle, data and tag, every port for
its fault, every remote request for its fields on the NI channel, the local
priority over remote response beats, and the wait of every request against
the bound of Section 8.9. Any request that stays unaccepted for 3,000 cycles,
remote ones included, is a failure. The run ends with the line "N passed, M failed".
The bound checkers in dv/sva/smem check every request and response
handshake, the two rules of Section 8.8 in each bank, the fixed response
latencies, hrsp_space before a home grant, and that no port is ready before
the first cycle of operation.


The cluster testbench, its checks and its program conventions are described
in the document Nootka-MC Top-Level Verification (dv/tb). One Verilator
build serves every program. nk_tile is a hierarchical block, compiled once
for its 16 instances, and the monitors and the tile memory backdoor are bound
inside it. The build and simulation figures in the following table were
measured on the eight-core machine while other builds and simulations kept
it loaded (load average 20 to 30), so wall-clock times are longer than on an
idle machine and CPU seconds are the better measure. Every build ran with
JOBS=3.

====================================  ==================  ==================  ==================
Figure                                Lane array as block nk_tile as block    nk_tile, -O2
====================================  ==================  ==================  ==================
Build CPU time (make build-cluster)   1,606 s             426 s               923 s
Build wall time, loaded machine       46.5 min            11.0 min            23.2 min
Build peak memory                     2.1 GB              0.38 GB             0.54 GB
Simulation, dram_share                361 cycles/s        478 cycles/s        not measured
Simulation, random_alu_kelp           355 cycles/s        499 cycles/s        480 cycles/s
Simulation, vec_unit_stride           357 cycles/s        596 cycles/s        not measured
====================================  ==================  ==================  ==================

Simulation speed is in clock cycles per CPU second of the cluster run of
make test-top, with the seed of that run. The C++ of the model is compiled
with -O1; -O2 doubles the build time and leaves the simulation speed
unchanged within 3%. After the program end the testbench now waits only
until the cluster is quiet, at most 3,000 cycles, so a short program such as
isa_alu takes 1,625 cycles instead of 4,370.

1.3 Lane health monitor
-----------------------

test-lhm drives nk_lhm alone. The testbench holds models of every unit
around it, and a reference model (dv/unit/lhm/nk_lhm_ref_pkg.sv) written
from Section 13 of the specification predicts what the monitor must do. The
models are listed in the following table.

======================  ==========================================================================
Model                   Behaviour
======================  ==========================================================================
Clock controller        Four-phase step handshake with a random delay of 1 to 4 cycles, or 1 to
                        26 cycles in the slow-acknowledge phase, on both edges
Temperature sensor      One sample per request after 1 to 8 cycles, the code rising by 3 from
                        40 to 120 and wrapping
Tiles and lanes         Test registers, start after 1 to 6 idle cycles, test length 4 to 20
                        cycles, ABORTED answer to an ABORT before the start. A lane can be set
                        never idle, worn at steps 2 and above, or worn at every step
Lane map responders     Acknowledge after 2 to 40 cycles, drop after 1 to 4, apply the map
Mesh                    Credit-checked router buffer drained at 70% of cycles, packet checks,
                        a memory for the safety partition's windows (tile 5 and the first MiB of
                        DRAM), ACCESS for every other address, ACKs out of order after 2 to 30
                        cycles
Software                Configuration accesses through the register bus, and a reader that moves
                        HIST_RDPTR over the ring at a set pace
======================  ==========================================================================

The reference model follows every visit from the test bus. It checks that
the visited lane is eligible and due, and that no lane that the scan passes
over since the previous visit was due then, within two ticks. It predicts
the words and word codes of every pattern, the step at every ARM, the
retest at step 0, every history entry with its time stamp, temperature,
step and dropped count, the drops themselves, every lane map request with
its copy and map, every interrupt pulse other than HIST, and the records
read through LANE_INFO. The entries read from the ring must equal the
predicted ones in order. The bound checker in dv/sva/lhm is active and
stops the run on a failed assertion. The phases are listed in the following
table.

=====================  ===================================================================
Phase                  Content
=====================  ===================================================================
reset_values           Register access in the first cycle after reset, reset values,
                       SLVERR for a hole and for slot 5, OKAY for a read-only write
pattern_load           12 patterns of random shape loaded and read back, a partial
                       strobe and a write with PAT_COUNT set refused
schedule_clean         Tiles 0 and 1, 12,000 cycles, every record at IVL_MAX and
                       DEPTH_MIN afterwards
fast_step_fail         Steps 0, 2, 3 with slow acknowledges, lane 1.2 worn at fast
                       steps: retests pass, intervals halve, no fence
confirmed_fail         Lane 0.1 worn: copy to the spare, map 0x6A0, FENCED, never
                       tested again
spare_bad_exhausted    Spare 1.4 worn (UNUSABLE, SPARE_BAD), then lane 1.0 (WORN,
                       EXHAUSTED), no map request
abort_skip             Lane 0.3 never idle: ABORT after TIMEOUT, SKIPS, record kept
hist_ring_wrap         An 8-entry ring read slowly in tile memory, then a ring in DRAM
hist_overflow          Ring full and not read: table filled, passes dropped and counted,
                       fails kept, then everything drained in order
hist_blocked_window    Ring outside the windows: ERR, nothing lost, ring moved, drained
hold_held              held only with no write outstanding, no write started while held
repo_reload            PAT_COUNT zero during visits, new patterns, cursors at pattern 0
lane_map_writes        Writes naming a fenced or unusable slot or a repeated slot refused,
                       a map change without a copy, a byte-strobe write
reset_mid_test         Reset while a test is armed, quiet outputs, access in the first
                       cycle after the release
restore_after_reset    The fenced map written back, lane 0.1 not tested again
stray_flit             A request flit sent to nk_lhm is dropped and credited
=====================  ===================================================================

The run prints one PASS or FAIL line per phase, a line of activity counts,
and "nk_lhm: N passed, M failed". A cycle watchdog ends it at 400,000 cycles.
The tiles, the clock controller and the mesh are testbench models here. The
lane side of Section 13.8 and the fence of Section 13.9 are tested against
the lane model in make test-lane (the lane_lhm tests, lane_copy and
lane_fence). No test runs nk_lhm and the lanes together: the monitor's
top-level tests and the cluster testbench's clock controller, temperature
sensor and wear-out models are not written yet.

2 Cluster
=========

The cluster testbench, its checks and its program conventions are described
in the document Nootka-MC Top-Level Verification (dv/tb). One Verilator
build serves every program. nk_tile is a hierarchical block, compiled once
for its 16 instances, and the monitors and the tile memory backdoor are bound
inside it. The figures below were measured on the eight-core machine while
other builds and simulations kept it loaded (load average 20 to 30), so
wall-clock times are longer than on an idle machine and CPU seconds are the
better measure. The builds are listed in the following table. Each ran with
JOBS=3 from an empty object folder.

====================================  ===================  ===================  ===================
Build (make build-cluster)            Lane array as block  nk_tile as block     nk_tile, C++ at -O2
====================================  ===================  ===================  ===================
CPU time                              1,606 s              426 s                923 s
Wall time on the loaded machine       46.5 min             11.0 min             23.2 min
Peak memory                           2.1 GB               0.38 GB              0.54 GB
Simulator size                        17.2 MB              3.4 MB               not recorded
====================================  ===================  ===================  ===================

Simulation speed is given in clock cycles per CPU second for the cluster
run of a program with its make test-top seed, the two builds of each
comparison run one after the other. The comparisons are listed in the
following table.

=====================  ===========================  ===========================
Program                Lane array as block          nk_tile as block
=====================  ===========================  ===========================
random_alu_kelp        268 cycles/s                 503 cycles/s
dram_share             275 cycles/s                 538 cycles/s
=====================  ===========================  ===========================

With nk_tile as block, random_alu_kelp ran at 478 cycles per CPU second
with the C++ at -O1 and at 480 at -O2, so -O1 is kept. After the program end
the testbench waits until the cluster is quiet, at most 3,000 cycles, where
it used to wait 3,000 cycles every time, so a short program such as isa_alu
now takes 1,625 cycles instead of 4,370.

3 Lane health monitor on the cluster
====================================

The monitor is tested at the top level through its ports only: the clock
controller, the temperature sensor and lane wear-out are testbench models
(dv/tb/nk_tb_clkctl.sv, nk_tb_temp.sv, nk_tb_wear.sv), and the safety
partition's software in each program reads the history ring and takes the
monitor's interrupts. The models, plusargs and scenarios are described in
Section 7 of the document Nootka-MC Top-Level Verification (dv/tb). Every
run is also a cluster check, so the retire streams and the final memory are
compared with the model, which has no nk_lhm, and must agree.

Every cluster run of the present build stops at its second cycle after
reset in the bound checker nk_tile_fence_chk (see the known issues). The
runs below were therefore made on builds that leave that checker out and
are otherwise the same. The scenarios of make lhm-top are listed in the
following table.

=============  ======  =================================================================
Scenario       Result  Run
=============  ======  =================================================================
fast_fail      Pass    11,294 cycles, five visits of the worn lane with a passing retest
fence_kernel   Pass    78,991 cycles, one fence during the kernels, one interrupt
spare_bad      Pass    8,151 cycles, UNUSABLE then WORN, SPARE_BAD and EXHAUSTED
hist_ring      Pass    50,025 cycles, 275 visits, overflow and 400 entries read
reload         Pass    47,799 cycles, 410 visits, 44 register expectations and the
                       refused writes
reset_visit    Pass    21,755 cycles, reset at cycle 6,000 at a fast step, 15 visits
                       after it
=============  ======  =================================================================

The FIR kernel was run by make lhm-fir with the monitor off and with the
shortest setup (TICK 0, interval bounds 0, the other registers at their
reset values, step 8). Both runs passed against the model. The figures are
listed in the following table.

================================  ==========================  ==================
Figure                            Result                      Target
================================  ==========================  ==================
MAC rate, monitor off             170.0 MAC/cycle (66.4%)     80% of 256
MAC rate, shortest interval       162.3 MAC/cycle (63.4%)     None
Rate lost to the monitor          4.53%                       At most 1%
================================  ==========================  ==================

Both targets are missed. The measured span is eight blocks of each hart,
about 3,100 cycles, so each test that delays a block's chain costs a
noticeable share of it.

make lhm-equiv has run all 82 programs with the aggressive setup, in two
parts, with the watchdog at 150,000 cycles (the make target now allows
three times that). 52 passed against the model. The other 30 failed in the
same way with the monitor off on the same build: 25 of them are listed for
their cluster check in dv/tests/cases/known_issues.txt, and vec_lmul_int,
vec_lmul_mask, vec_lmul_wide, vec_reduce and vec_slide reach the watchdog
with the monitor off as well, with the same number of model mismatches
(none for the vec_lmul programs, 45 and 143 for the others). Only
amo_local, part_sc_local, vec_reduce, vec_slide and vec_lmul_* were rerun
with the monitor off for this comparison; for the listed programs the
known issue is taken as the monitor-off result. The monitor made 3,145
visits in the second part alone. In the long programs it stops once its
ring and table are full, after about 4,350 entries.

4 Partition service targets
===========================

The fairness and victim latency targets are measured by make svc with the
programming of Section 11.8 of the specification. Each run also passed its
comparison with the model (no mismatch, tohost 1), on the cluster RTL
before nk_lhm was placed, with the DRAM slave at its default timing (ready
in 70% of cycles, 4 to 60 cycles of latency, 15% of response cycles idle).
The figures are listed in the following table. Shares are per 4,096-cycle
window, windows 3 to 10.

===============================  =====================================================  ==========
Figure                           Result                                                 Target
===============================  =====================================================  ==========
Shares, bank scenario            p0 0.392 to 0.407, p1 0.298 to 0.305, p2 0.194 to       5%
                                 0.205, p3 0.095 to 0.107; worst deviation 6.7%
Shares, AXI scenario             p0 0.369 to 0.374, p1 0.301 to 0.308, p2 0.214 to       5%
                                 0.218, p3 0.109 to 0.110; worst deviation 10.3%
Victim worst latency, bank       91 cycles unloaded, 99 loaded, ratio 1.09              2
Victim worst latency, DRAM       138 cycles unloaded, 138 loaded, ratio 1.00            2
===============================  =====================================================  ==========

Both share targets are missed. In the AXI scenario every partition is
served below its programmed rate (p0 83%, p1 91%, p2 97%, p3 99% of it), the
same in every window, so the partition with the highest rate loses most of
its share. In the bank scenario the shares scatter from window to window,
most for p3, which completes about 85 reads a window.
