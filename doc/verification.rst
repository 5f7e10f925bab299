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

The bound checker nk_rtr_alloc_chk adds the wait bounds of Section 2.2 for
every input VC, and the input and output checkers add the two facts that the
allocator proofs take from the ports around them: the flit at the front of a
VC ages by one in every cycle it waits, saturating at 63, and an output VC
that is held by a packet keeps its credit until that packet sends.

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
=======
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
The tiles, the clock controller and the mesh are testbench models here; the
lane side of Section 13.8 and the map change of Section 13.9 are not built
yet, so no test runs them.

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

3 Formal proofs
===============

SymbiYosys reads the RTL as it is, through read_slang, and wraps it in a
harness in dv/unit/<unit>/formal that drives every input the module can see,
constrained only by the rules of the specification that the harness states.
Each harness picks one requester freely at the start of the run (the victim)
and counts how long it waits. make formal runs every proof listed in
dv/formal/proofs.txt, three at a time under a one-hour limit each, and prints
one line per proof with its engine, depth and run time. It fails when a proof
fails, times out or ends without a result, and when a starvation trace that
the list names as a known issue is no longer reached, so that the list is
kept up to date. make formal-rtr and make formal-smem run the proofs of one
unit.

3.1 Router arbiter
------------------

nk_rtr_arb.sby checks one nk_rtr_arb with its nk_rtr_age for four requesters
(the input stage of switch allocation) and five (VC allocation and the output
stage), with the pointer moved on every grant. The properties are listed in
the following table.

======================  ===================================================================
Property                Statement
======================  ===================================================================
Grant shape             A grant goes only to a requester, at most one is granted, and one
                        is granted whenever any requester requests
Oldest first            The granted requester has the largest age among the requesters
Tie break               Among requesters of equal age, the winner is the nearest to the
                        pointer
Pointer                 After a used grant the pointer names the requester after the winner
Wait in a row           A requester at age 63 loses at most N - 1 times in a row
Shared eligibility      A requester that asks in every cycle in which any requester asks,
                        and whose age never falls, loses at most N - 1 times at age 63
                        before its grant (task shared5)
======================  ===================================================================

3.2 Router allocation
---------------------

nk_rtr_alloc.sby checks nk_rtr_alloc in a harness that stands in for the five
input ports and the output VC state. Every input VC shows the flit at its
front until it is popped. That flit ages by one in every cycle it waits,
saturating at 63, a packet keeps its route from head to tail, and the next
flit of an open packet takes over the age of the flit that left, as in
nk_rtr_input. Arrivals, flit types, routes and arrival ages are otherwise
free. An output VC is busy from its VC grant until its tail moves, as in
nk_rtr_out. Credits are free, except that the credit of the output VC that the
victim's packet holds stays once it has come, because no other packet sends
on that VC. The two port facts are asserted in the mesh testbench (Section
1.1), not proved. The lemmas are proved by k-induction to depth 3 (smtbmc
with yices), which makes them unbounded. They are listed in the following
table.

=====================  =====================================================================
Lemma                  Statement
=====================  =====================================================================
Age phase              A head that finds its output VC free with a credit and is not granted
                       it, or an allocated flit that has a credit and does not move, waits
                       no more such cycles than its age, plus the cycles it spends at age 63
VC eligibility         A head asks for its output VC exactly when that VC is free and has a
                       credit, the same condition for every head that wants it
Input stage            A saturated allocated flit with a credit is its input's pick, or the
                       pick is a saturated VC nearer the input's pointer. While it waits its
                       distance from that pointer never grows and shrinks whenever another
                       VC of its input moves
Output stage           When picked and not moved, it loses its output only to a saturated
                       pick nearer the output's pointer, and each move of another input
                       through that output shrinks its distance from the pointer. The
                       output grants someone whenever it is picked
Speculative grant      An output grant that moves nothing went to an unallocated head that
                       lost its VC in the same cycle, and that output VC is busy in the next
                       cycle
=====================  =====================================================================

The wait bounds follow from the lemmas and from the Shared eligibility
property of Section 2.1.

* VC allocation. A head whose output VC is free with a credit loses it at
  most 67 times: at most one loss per cycle in the 63 cycles its age needs to
  saturate, then at most four, because the arbiter of that VC sees every
  waiting head in every cycle in which it grants and moves its pointer on
  every grant.
* Switch allocation. An allocated flit waits at most 655 cycles in which its
  output VC has a credit: at most 63 before its age saturates, then T(3) =
  592, where T(k) bounds the wait of a saturated flit with k VCs of its input
  nearer the pointer. While it is picked, its output grants at most four
  other inputs that move and at most seven speculative heads that lose their
  VC (three free VCs, and one more for every tail that leaves), so a run of
  picked cycles lasts at most 11. A VC nearer the pointer takes the pick at
  most five times as an unallocated head (four VC losses and its win) and
  once as an allocated flit, which lasts its own wait plus the cycle it
  moves. Hence T(0) = 11 and T(k) = 11 (1 + 6k) + sum over the nearer VCs of
  (6 + T(j)), with j = 0 to k - 1, which gives 94, 260 and 592.

nk_rtr_alloc_chk asserts both bounds for every input VC of every router in
the mesh testbench (wait counters below 656 and 68). The derivation is by
hand from the proved lemmas. A direct proof of a saturated wait bound on the
whole allocator did not finish: abc pdr ran for more than ten minutes without
a result, and abc bmc3 found a saturated wait of 12 cycles at depth 15 and
did not get past depth 18 in four minutes.

3.3 Bank arbitration
--------------------

nk_smem_arb.sby checks nk_smem_arb as it is. The harness models each bank's
pipeline: a granted word may hold its row in the next cycle and take the port
for its write back in the cycle after. Rows are cut to their low bit, which
keeps every same-row and different-row case of the hazard check. Weights are
0 or 1, the own partition and the victim are picked by the solver, a request
costs one bank cycle per word and two per read-modify-write word, the core
names one bank and a refill all eight. A request keeps its fields from its
first cycle as a source until it is granted, and, as Section 8.9 allows, any
source other than the victim may stop being a source and come back.

The proof turns shows that a waiting request sees at most four turns of each
partition (the one in progress included) when no source withdraws during its
wait and every request costs at least one bank cycle. With the turn length of
48 x W + 2 cycles it would give the bound of Section 8.9, but that turn length
does not hold, and the bound is not proved. Two cover tasks each reach a
lasso, a state that comes back with the victim still waiting, which the same
inputs repeat forever.

* lasso_withdraw. The current partition's first source waits for a hazard,
  withdraws (hrsp_space_i falls) and comes back, and another of its sources
  becomes first and waits for a hazard in between. The hazards come from
  greedy grants to other partitions, which are not charged, so the turn never
  ends and a home request of another partition is never granted. Only home
  queues withdraw; the tile port's sources stay.
* lasso_zero_cost. The vector local port sends a write with a zero mask in
  every cycle. It names no bank and costs nothing, so the current partition's
  credit never falls and its turn never ends, while greedy grants of other
  partitions keep a bank of the victim busy. No source withdraws.

nk_smem_arb_bound_chk asserts, for every source, the wait bound of Section
8.9 for a request that stays a source with the same fields (restarted when
the weights or the own partition change), and the four-turn limit for waits
during which no other source withdraws. The bind is
dv/sva/smem/nk_smem_arb_bound_bind.sv. The cluster testbench compiles every
file in dv/sva and so runs both; the test-smem file list does not name them.

3.4 Results
-----------

The proofs are listed in the following table with the results and run times
of one make formal run on a shared machine.

