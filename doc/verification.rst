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

The bound checker nk_rtr_alloc_chk adds the wait bounds of Subsection 3.3
for every input VC, and nk_rtr_order_chk compares every flit on an output
link with the front of the input VC that the switch granted two cycles
earlier, with the XY route of its packet. The input and output checkers add
the two facts that the allocator proofs take from the ports around them: the
flit at the front of a VC ages by one in every cycle it waits, saturating at
63, and an output VC that is held by a packet keeps its credit until that
packet sends.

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
Bank arbitration, zero-cost     A zero-mask vector write every cycle from the own partition while
stream                          partition 2 keeps bank 6 taken ahead of a 64-byte read of partition
                                3, 3,000 cycles
Bank arbitration, withdrawing   The own home queue loses hrsp_space every other cycle, a vector
head                            read overlaps it, and partitions 0 and 2 place narrow writes on
                                the banks of whichever is not first, 3,000 cycles
Tile port regulator             Rate 0.5 word per cycle, burst 8: words passed within the bucket
                                limits
Reset in traffic                Reset during SEED_AFTER_RESET traffic, a request in the first
                                cycle after it, an SC after reset fails
Final read back                 Every word used, read through the vector port
==============================  ====================================================================

Every response is checked for its exact cycle, data and tag, every port for
its fault, every remote request for its fields on the NI channel, the local
priority over remote response beats, and the wait of every request against
the bound of Section 8.9. The two bank arbitration phases exceed that bound
on an arbiter that keeps granting other sources while its first source waits
for a hazard, or that charges nothing for a grant reaching no word. Any
request that stays unaccepted for 3,000 cycles, remote ones included, is a
failure. The run ends with the line "N passed, M failed".
The bound checkers in dv/sva/smem check every request and response
handshake, the two rules of Section 8.8 in each bank, the fixed response
latencies, hrsp_space before a home grant, and that no port is ready before
the first cycle of operation. They also count the nk_vlsu local requests
taken and not yet granted and require vlreq_ready_o to be high exactly while
at most one of them waits (Section 8.1). The testbench makes the same check
from its own queue, and it fails when no vector request was taken behind a
waiting one or no core request waited between two vector requests (1,820
and 1,356 of them in the last make test-smem).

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
its copy and map, every interrupt pulse other than HIST and UNTESTED in
order, the number of UNTESTED pulses, and the records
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
untested_report        Lanes 0.2 and 0.3 never idle: one report per lane until its bit is
                       cleared, no UNTESTED pulse with UT_IE clear, one when UT_IE is set
                       over a reported lane, one per report while UT_IE is set
repository_refusal     Pattern 7 of the image rewritten to operations that nk_vseq never
                       issues (vwredsum at SEW 64, part 2 of vwredsumu, vmulh and vsmul
                       at SEW 64, a divide, an undefined code, vzext.vf8 at SEW 32, part
                       1 of vadd): MISMATCH and REFUSED at pattern 7, no visit; issued
                       combinations accepted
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
lane_fence). In lane_lhm_yield, vec_busy_i of the lane array rises at
random points of 160 tests. Every answer must be the pattern's own, a test
whose ARM and ABORT both fall inside vector work must be answered ABORTED,
and the run fails if no test yielded (47 tests yielded in the last make
test-lane). lane_lhm_image runs every pattern of the committed image and
fails when a pattern names an operation that nk_vseq never issues, when a
position word breaks the rules of interface Section 13.3, or when no
pattern tests the last v0 window of a register or the second word of a mask
logical operation. lane_lhm_position runs patterns of every kind of element
width at those mask indices and at the first word. nk_lhm and the lanes run
together only on the cluster (Section 4).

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

2.1 Programs on the cluster
---------------------------

make test-top runs every program on the cluster, each once with its seed,
and three of them a second time for one reset, one axireset and one
axistress check (random_mem_harbor twice, dram_block). make test, and so CI,
leaves two groups of cluster checks to other suites and keeps their model,
bank-emulator, cosim and QEMU checks. The programs of
dv/cover/ci_programs.txt have their cluster check in make cover-cluster, on
the instrumented cluster, where a failing run fails the suite as it does
here. The programs of dv/tests/cases/long_programs.txt, every run of 60,000
cycles or more, are run on the cluster by make test-top-long in the release
run. make test-top-reruns, also in the release run, repeats the reset and
AXI checks for every program of the lists in dv/tb/top.mk. A
failing program is listed in dv/tests/cases/known_issues.txt, where make
test-top reports it as known. The overlap programs (vec_overlap_layout, vec_mask_data,
vec_overlap_widen, vec_overlap_ext, vec_overlap_mask, vec_overlap_wredsum,
vec_overlap_v0data, vec_overlap_narrow, vec_overlap_sweep,
vec_overlap_linkend, vec_overlap_vstart, vec_overlap_v0empty,
vec_overlap_index and vec_overlap_index_fault) pass every check of make
test-top with the conversions of Section 10.8 of the specification.

Vector programs that read every result back with scalar loads from DRAM
retire about one instruction every 20 cycles, because the loads wait for
the DRAM model. The long ones now store each result group into its own
DRAM slot (``KEEP`` of dv/sw/nk_vec_test.h, and the same in the vec, vcmp
and vext streams), which the final memory comparison checks byte for byte,
and QEMU compares every vector register after every instruction. Their
cluster runs are listed in the following table: the cycles with the
results read back and with them kept, the CPU seconds of the run with them
kept, and the watchdog of dv/tests/cases/cycle_limits.txt, about one and a
half times those cycles. All twelve pass with no mismatch.

======================  ================  ============  ==========  ==========
Program                 Read back         Kept          CPU s       Watchdog
======================  ================  ============  ==========  ==========
vec_arith               137,042           18,395        64.7        30,000
vec_lmul_int            over 150,000      58,416        198.5       90,000
vec_lmul_mask           over 150,000      43,562        155.0       70,000
vec_lmul_wide           over 150,000      59,848        201.8       90,000
random_vec_anemone      over 150,000      22,649        79.6        35,000
random_vec_bullkelp     over 150,000      22,499        82.7        35,000
random_vec_sculpin      over 150,000      43,264        153.9       65,000
random_vcmp_chiton      over 150,000      22,951        82.9        35,000
random_vcmp_limpet      over 150,000      22,253        81.2        35,000
random_vext_manatee     not measured      21,723        81.8        35,000
random_vext_narwhal     not measured      24,050        91.8        40,000
random_vext_wrasse      not measured      44,029        163.1       70,000
vec_slide               429,888           30,958        103.8       150,000
vec_vstart              over 150,000      77,508        238.3       150,000
random_vmem_halibut     over 150,000      97,443        not read    150,000
random_vmem_lamprey     over 150,000      131,320       not read    150,000
======================  ================  ============  ==========  ==========

The last four rows were measured later, in a make test-top run of 13
programs (Subsection 2.3). vec_slide and vec_vstart have no line in
cycle_limits.txt yet and run under the default watchdog. They pass with no
mismatch. The two vmem streams now end, but fail the final memory
comparison with 8 and 18 DRAM differences in their result areas, so their
CPU time was not printed. In both the first difference lies in the span
kept after a masked unit-stride store to DRAM that starts inside a 64-byte
block and crosses into the next (``vse32.v v16, (t3), v0.t`` at e32, vl 3,
56 bytes into a block, and ``vse8.v v16, (t3), v0.t`` at e8, vl 67, 37
bytes into a block). An active element keeps the old bytes or other bytes
in the design. The model's values are those that QEMU loads back from the
same bytes later in each stream, so the design is at fault.

In a clean-clone CI run on the idle machine, before the two groups were
left to other suites, the 146 cluster runs of make test-top took 8,027 CPU
seconds, about 2 ms of CPU per cycle (vec_sub_mem, 169,000 cycles in 331 s).
The nine longest made 2,010 CPU seconds of that.

2.2 Planted faults of the vector units
--------------------------------------

nk_vseq and nk_vlsu have no testbench of their own, so their rows of
dv/mutants/mutants.tsv (unit vec) name make test-top. For each such row,
dv/mutants/run.py copies the tree, plants the fault in the copy, builds the
cluster testbench from it and runs the cluster checks of the programs that
dv/mutants/top_programs.txt lists for the unit, each with its make test-top
seed. A row may name its own programs instead (test-top:NAME+NAME). The row
is killed when one of those checks fails, through a model mismatch, a final
memory difference, a failure code of the program, an assertion or the cycle
watchdog. A build failure or the wall-clock limit of 3,600 seconds is
reported as such and is no kill. The output of each row is kept in
build/mutants. The rows are part of make mutants and so of CI. The cluster
build of a copy goes through ccache, whose cache the tree's own build has
filled, and Verilator keeps each module's C++ in its own files. A one-line
fault in nk_vseq then recompiles a few small files, and the build of a row
costs about two CPU minutes, most of it Verilator's own run. A row runs its
programs one at a time and starts none after the first failure. make
mutants-vec runs these rows alone. The programs of the list must pass on
the unmodified cluster.

make mutants-vec ran the eight rows with the six programs vec_arith,
vec_chain_remote, vec_chain_widen, vec_masked_fault, vec_fault_vstart and
vec_strided_indexed. M26 and M41, which survived, were then run alone with
programs written for them added to the list (vec_pmp_tor, then also
vec_store_edges). Each row took 5 to 9 minutes of wall time with its
build, and M11 20 minutes, because every program ran to its watchdog. The
results are listed in the following table.

=====  ============================  ========  ==========================================================
Row    Line                          Result    Checks that failed
=====  ============================  ========  ==========================================================
M07    rtl/vec/nk_vseq_head.v:624    Killed    All six programs: 8 to 82 model mismatches with DRAM
                                               differences, and failure code 1 of vec_masked_fault
M11    rtl/vec/nk_vseq.v:357         Killed    All six programs: cycle watchdog
M18    rtl/vec/nk_vseq_legal.v:79    Killed    Five programs: an unexpected illegal-instruction trap
                                               (code 258) or failure code 1, and 200 mismatches in
                                               vec_fault_vstart. vec_strided_indexed passed
M19    rtl/vec/nk_vseq_legal.v:176   Killed    vec_arith only: an unexpected illegal-instruction trap
M24    rtl/vec/nk_vseq_head.v:387    Killed    vec_chain_widen (32 model mismatches) and vec_arith
                                               (cycle watchdog)
M26    rtl/vec/nk_vlsu_check.v:152   Survived  None, with vec_pmp_tor added
M29    rtl/vec/nk_vlsu_remote.v:275  Survived  None
M41    rtl/vec/nk_vlsu_remote.v:372  Killed    vec_store_edges only (68 model mismatches, 68 DRAM
                                               differences). The six programs and vec_pmp_tor passed
=====  ============================  ========  ==========================================================

The five nk_vseq rows were run again on the present RTL, one at a time
with dv/mutants/run.py, JOBS=1 and SIM_JOBS=1, at the lines of the table.
Each was killed by vec_arith, the first program of its list: M07 by 8 model
mismatches, M11 by the cycle watchdog, M18 and M19 by failure code 258,
and M24 by assertion a_writes_still_held of nk_vseq_release_chk. Each row
took 2 to 5 minutes with its build.

vec_pmp_tor runs unit-stride, masked, strided and indexed accesses in U
mode against a TOR region whose lower bound is the address of an OFF entry,
and against entry 0 as a TOR region from address 0, with faults at both
bounds. The six programs set NAPOT entries only. vec_store_edges fills a
DRAM target first and then stores into it with unit-stride, masked, vstart
and mask stores that begin or end inside a 64-byte block, so a byte written
outside the store's elements differs in the final memory comparison. Both
programs were written from the specification and pass on the unmodified
cluster, on the model and against QEMU.

M26 has left the table: its line went with the PMP rework of the nk_vlsu
check, which now matches at the core's 8-byte grain and has no line for
NA4 (the core's pmpcfg rules turn NA4 into NAPOT, so it never reached the
check). M29 sets the reset value of iss_rel_q in the nk_vlsu remote port.
blocks_q resets to zero, so iss_rel_q is compared only with a zero count
until the first load start overwrites it, and neither reset value can reach
a port. That is an argument, not a proof: M29 is marked known in the table,
so make mutants reports it and counts it neither way, until an equivalence
proof with eqy replaces the argument. Two rows of the table are waived (M20,
M22).

2.3 Runs of single programs
---------------------------

make test-top was run for the following 13 programs with SIM_JOBS=3:
dr_commit_fetch, vec_slide, vec_vstart, random_vmem_halibut,
random_vmem_lamprey, vec_unit_stride, amo_local, vec_arith,
vec_chain_remote, vec_chain_widen, vec_masked_fault, vec_fault_vstart and
vec_strided_indexed, with every check kind (model, ordered model, cosim,
QEMU where not excluded, cluster, and the reset run of vec_chain_remote).
The run took 9.5 minutes of wall time and reported 60 checks passed, none
failed and two known failures. The results that differ from the table of
Subsection 2.1 are these:

* dr_commit_fetch passes (9,813 cycles). The model now takes a committed
  table after the retirements of the icache_inv cycle (Nootka-MC
  Top-Level Verification, Section 4).
* vec_slide and vec_vstart pass, with their results kept in DRAM slots.
* random_vmem_halibut and random_vmem_lamprey end within the watchdog and
  fail the final memory comparison (Subsection 2.1). They are listed in
  dv/tests/cases/known_issues.txt, so make test-top counts them as known
  failures.

The other 79 programs were not run again. vec_pmp_tor and
vec_store_edges were run alone on the cluster with their make test-top
seeds and passed (8,993 and 9,997 cycles), and on the model and
against QEMU.

2.4 Vector ordering and address programs
----------------------------------------

Six programs check the ordering rules of the vector unit and its address
arithmetic against the model. make test-top was run for them with
SIM_JOBS=2 and every check kind, vec_scalar_range and vec_scalar_word again
on the cluster after the store range of interface Section 10.4 was built
again. Their cluster results are listed in the following table. Each passes
the model, ordered and cosim checks, and vec_addr_wrap the QEMU check; the
others use tile memory or two harts and are not compared with QEMU.

=================  =======  =========================================================  ======
Program            Cycles   Content                                                    Result
=================  =======  =========================================================  ======
vec_order_span     6,646    Unit-stride, strided and indexed stores across the end of  Pass
                            tile 0, each followed at once by loads of each part; a
                            load then a store over the same bytes; the same with the
                            far part in DRAM
vec_scalar_range   31,112   Scalar loads of every size inside, straddling each end     Pass
                            of and just outside a pending unit-stride store, a
                            strided store at e32 with a stride of -12 and one at e8
                            with a stride of -7, in local, remote and DRAM memory
vec_scalar_word    6,025    Word, half-word and byte loads inside, across and just     Pass
                            outside each end of a pending unit-stride store of 114
                            bytes to tile 5 and to tile 15, each load checked
                            against the pattern in the program
fence_vector_flag  14,197   Hart 0 writes vector data, FENCE, then a scalar or         Pass
                            vector flag; hart 5 checks every element after the
                            flag; data in a third tile, in DRAM and in the writer's
                            tile, flag in either hart's tile, FENCE w,w and rw,rw
vec_addr_wrap      4,640    Strides of -2^40, 2^63 and -2^41, masked strides that      Pass
                            wrap to the base, indices at EEW 64 with the top bit
                            set, an indexed store that faults midway, is repaired
                            and resumes from vstart
vec_addr_space     4,527    A unit-stride load that runs past 2^40, a strided load     Pass
                            into a closed window, an indexed store whose faulting
                            element is not its lowest address, an indexed load
                            against PMP in U mode
=================  =======  =========================================================  ======

With the store range, scalar loads in vec_scalar_range and vec_scalar_word
pass pending stores whose bytes they do not read. Before the model compared
a load's bank word only on the bytes the load reads, each program gave eight
model mismatches on the cluster, each a word whose unread bytes the pending
store had not yet written, and the cosim check, which now moves such a load
ahead of the store's write at random, gave 2 to 14 on seeds 1 to 3 and on
the programs' make test-top seeds.

fence_vector_flag keeps its flag and acknowledgment in tile memory. A
flag in DRAM would race the reader's polling loads with the writer's store,
which the model cannot check because it performs the DRAM accesses of two
harts in program order (Top-Level Verification, Section 6).

vec_addr_wrap and vec_addr_space pass: mtval holds the whole 64-bit
address of a faulting element, and a masked stride that is the base again
modulo 2^64 is taken.

The programs that use ``KEEP`` now start with their result area filled
with 0xa5. They pass the model, ordered and cosim checks with it, and make
test-top was run for them on the cluster with SIM_JOBS=2. vec_arith
(18,834 cycles), vec_lmul_int (58,600), vec_lmul_mask (43,465),
vec_lmul_wide (60,155), vec_slide (30,958) and vec_vstart (77,508) pass with
no difference. vec_mask_data and vec_overlap_layout pass as well, with
the scratch-word conversion.

2.5 Corner-case coverage
------------------------

The cluster testbench counts the corner cases of the requirements in every
run and prints them at its end (Top-Level Verification, Section 8). The
runs that reach each case are listed in the following table. They were
run alone with the command of Section 2 of that document and the program's
plusargs, and passed. The lane fence is reached
in the fence_kernel scenario of make lhm-top, run with its plusargs of
dv/tests/cases/lhm/scenarios.txt.

==============================  ==================  =======================  =====
Corner case                     Run                 Seed                     Count
==============================  ==================  =======================  =====
lrsc_two_partitions             part_lrsc_home      +verilator+seed+1        33
indexed_store_vstart_resume     vec_addr_wrap       make test-top            1
lane_fence_chained_kernel       fence_kernel        +verilator+seed+1        1
commit_under_traffic            commit_traffic      +verilator+seed+1        3
axi_ids_exhausted_out_of_order  part_axi_ids_even   make test-top (716204)   16
==============================  ==================  =======================  =====

``dv/tb/cover_report.py build/top/log build/top/lhm`` sums the counts of a
make test-top and a make lhm-top run and fails when a case is not reached.
A full make test-top run with the counting testbench has not been made
yet, so the report over a whole run has not been seen.

AXI ID exhaustion depends on the run's random timing. part_axi_ids_even
passes with its make test-top seed (64 bursts outstanding), but with
+verilator+seed+1 it reaches at most 61 and fails its
+axi_expect_outstanding=64 check, with no mismatch.

2.6 Programs of reported defects
--------------------------------

Sixteen programs cover reported defects on the cluster. They were not part
of the CI run of Subsection 2.1. The vector programs refill all 32 registers
before each case (RANDOM_VREGS of dv/sw/nk_vec_test.h), write every operand
at the width at which the instruction reads it, run the instruction with
tail and mask undisturbed and keep all 32 registers in a DRAM slot, which
the final memory comparison checks. Each of the first six overlap programs
of the table covers every SEW and LMUL at which RVV 1.0 permits its
overlap. Forms that read one register at two element widths, which RVV 1.0
reserves, are left out (vwmacc and vwadd.wv with vs2 equal to vd), except
that vec_overlap_v0data and vec_overlap_v0empty read v0 as the mask and as
data, which the specification executes. The programs are
listed in the following table with their cluster results. The vec_overlap
rows come from one make test-top run of the overlap programs with SIM_JOBS=2
on the present RTL, the other rows from earlier runs with SIM_JOBS=2 and 3.

=======================  ======  =====================================================  ======  ============
Program                  Cases   Content                                                Cycles  Result
=======================  ======  =====================================================  ======  ============
vec_overlap_widen        54      vwadd.vv, vwsubu.vv, vwaddu.vx, vwmul.vv, vwmulsu.vx   30,974  Pass
                                 and vwsub.wv with a source in the top of vd, e8 to
                                 e32, LMUL 1 to 4
vec_overlap_ext          42      vzext and vsext vf2, vf4 and vf8 with the source in    23,312  Pass
                                 the top of vd
vec_overlap_mask         64      vmseq.vv, vmsltu.vv, vmsgt.vx and vmadc.vvm writing    35,147  Pass
                                 the low register of a source group, e8 to e64, LMUL
                                 1 to 8
vec_overlap_wredsum      36      vwredsum and vwredsumu with vd on the first or last    19,646  Pass
                                 register of the vs2 group, e8 to e32, LMUL 1 to 8
vec_overlap_v0data       80      vadd, vsub, vmerge, vmacc and vredsum reading the v0   42,616  Pass
                                 group as data under v0.t, e8 to e64, LMUL 1 to 8
vec_overlap_narrow       36      vnsrl, vnsra, vnclipu and vnclip onto the low part of  21,684  Pass
                                 their source, e8 to e32, LMUL 1 to 4, vxsat read
vec_overlap_linkend      22      The widening, extension, mask, narrowing and           13,796  Pass
                                 vwredsum overlaps with vl ending before the last
                                 converted group, with vl 0 and with vstart equal to
                                 vl, each followed by a reader at the new width
vec_overlap_vstart       19      vwmul, vwmulu and vwmulsu on the MAC port, vwadd,      11,947  Pass
                                 vzext and vsext vf2 to vf8, vmseq and vnsrl on the
                                 ALU port, each with vstart above 0
vec_overlap_v0empty      8       vadd and vmacc reading v0 as data under v0.t with vl   5,422   Pass
                                 0, vstart equal to vl and vl ending in the first
                                 group
vec_overlap_index        19      vluxei8, vluxei16 and vluxei32 at e64 m8 with the      38,479  Pass
                                 index in the top of vd, vluxei64 with vd on the base
                                 of the index group at e8 to e32, with tail,
                                 masked-off and prestart elements
vec_overlap_index_fault  3       Indexed loads onto their index group whose first       8,733   Pass
                                 faulting element lies in the shared register, and
                                 their restart from vstart
vec_sub_red_link         14      A masked reduction into v0 and vwredsum with vd in     12,570  Pass
                                 its vs2 group behind two older reductions that hold
                                 both ALU slots, at e16, m8, ta, mu and vl 239, each
                                 operand left at the width of its last write, and
                                 the variants that need no tail link
vec_slide_war            72      vslideup, vslidedown (.vi and .vx), vslide1up and      -       Pass
                                 vslide1down between an older vredxor.vs or vdivu.vx
                                 writing the destination and a younger vmax.vx or
                                 vmul.vx writing the source, at e16 m4, e32 m2, e8 m8
csr_counters             1       cycle and instret against mcycle and minstret in M     -       Pass
                                 mode with mcounteren 0, writes of cycle and instret,
                                 time, mcounteren read back as 5, U-mode reads under
                                 every enable
part_quota_zero          1       AXI_QUOTA written 0 for partitions 1 and 2, hart 6 in  14,584  Pass
                                 partition 2 booting from DRAM, quota raised and
                                 committed while it runs, then a commit of partition 0
part_rate_zero           1       The same with enabled MESH_RATE and PORT_RATE of 0     4,540   Pass
                                 and bursts of 0 for partitions 1 and 3, hart 12
=======================  ======  =====================================================  ======  ============

The number after a failure is the count of differing DRAM words. The
testbench prints the lowest 16 of them in address order, so the first
failing case of a program is among them. In the same run every overlap
program also passed the model, ordered-model and co-simulation checks, and
every one not listed in dv/tests/cases/qemu_excluded.txt (vec_overlap_v0data
and vec_overlap_v0empty are) passed the QEMU comparison, which checks the
model's vector registers after every instruction.

The cluster testbench binds nk_vseq_link_chk into nk_vseq for every program.
It checks that a linked reshuffle rewrites a word in place only after every
micro-operation of its instruction that reads the word in the old layout is
done, that no such micro-operation issues afterwards (the vwredsum seed
excepted, which is converted back), and that a link closes within 256
cycles of its instruction's last done while nothing else is in flight.

csr_counters checks the order of back-to-back reads of mcycle and cycle and
a difference below 64 cycles itself, because the model takes the design's
value for cycle reads. instret and minstret are compared with the model.
The model's mcounteren keeps bits 0 and 2 only, as Section 18 of the
specification gives. The partition programs check the register values
stated for a zero quota and a zero enabled rate (a write of 0 reads back as
1, and an enabled rate of 0 as 0x0001 in bits 15:0) through
``.nk_expect_cfg``, the commit count in COMMIT_STATUS, and that a later
commit of partition 0 takes effect. In part_quota_zero hart 6 also checks
that no store of its loop waited 2,500 cycles or more, which is the commit
bound of 2,000 cycles plus 500 for refetching the loop from DRAM after the
icache_inv pulse. part_commit_strided commits partition 2 while a vlse8.v of
512 elements, each in its own DRAM block, runs under AXI_QUOTA 1 against a
DRAM that answers in 40 to 60 cycles. It checks that the load takes at least
512 x 40 cycles, that hart 7's longest gap between stores starts after the
load starts and ends after it ends, and that the gap stays within the bound
of Section 11.4 of the specification, 512 x (60 + 16) + 2,000 cycles, plus
500 cycles of refetch. It passed on the cluster in 52,848 cycles. The
measured gap is kept in tile memory and was not printed. The testbench
reports a commit whose STATUS bit 0 is still set after 20,000 polls.

vec_slide_war and csr_counters were written ahead of their fixes and failed
then. Both pass on the present tree in the cluster check of make test-top,
whose run did not record their cycle counts. The programs that fail are
listed in dv/tests/cases/known_issues.txt.

2.7 Memory ordering and vector subset programs
----------------------------------------------

The programs of this subsection check the order of one hart's scalar and
vector accesses to shared bytes (interface Sections 10.4 and 14), FENCE
between the vector stores of one hart and the scalar loads of another,
atomics next to vector accesses, vector stores across the boundary of two
homes, and the parts of the vector subset that no program reached before.
Every access is followed by the one that must be ordered behind it with no
instruction between them, in the tile's own memory, a remote tile's memory
and DRAM where the case allows. Loaded vector groups go to result slots in
DRAM, so a load that passed an older store, or a store that passed an
older load, differs in the final memory comparison. The programs are listed
in the following table with their cluster runs at their make test-top
seeds, run one by one on the integration RTL.

======================  =======  =============================================================  ======
Program                 Cycles   Content                                                        Result
======================  =======  =============================================================  ======
vec_ord_scalar          18,349   Scalar loads and stores right behind unit-stride, strided      Pass
                                 (both signs), indexed and masked vector stores and loads to
                                 the same, overlapping and disjoint bytes, both directions and
                                 write after write, local, remote and DRAM
vec_ord_vector          13,902   Vector loads after vector stores of other kinds, widths and    Pass
                                 misalignments over shared bytes, load, store, load over one
                                 range, whole-register, mask and fault-only-first loads
vec_ord_amo             37,339   Every AMO kind after vector stores of its word; LR, then a     Pass
                                 vector store over the word, over the other half of the word,
                                 over the block with the word masked off, a vector load, and a
                                 store of the next word, then SC; AMO and SC followed by
                                 vector accesses; hart 0 counts with LR/SC while hart 5 stores
                                 the other words of both blocks with masked vector stores
vec_ord_flag            54,354   Hart 0 writes vector data (unit-stride, strided, indexed,      Pass
                                 twice written under a mask), FENCE w,w or rw,rw and a scalar
                                 or vector flag; hart 6 reads every element with scalar loads;
                                 data in either tile, a third tile, DRAM and across the end of
                                 tiles 0, 2 and 5
vec_ord_home            7,619    Hart 1 at the end of tile 0 (remote, then local) and tile 4,   Pass
                                 hart 0 at the end of tile 7: scalar, vector, AMO and LR/SC
                                 accesses on either side right behind stores over the boundary
vec_ord_war             22,367   A local ld, lwu, lr.d, amoadd.d and amoswap.d, each followed   Pass
                                 by a vector access of its word, behind a tile-port bucket of
                                 one word refilled at 1/16 word a cycle
vec_ord_loads           13,812   ld, then vle64.v of a word that hart 1 counts up, local        Pass
                                 behind the same bucket and remote; the vector load must not
                                 return an older count
vec_sub_forms           30,440   The forms that no program reached and those reached at few     Pass
                                 SEW and LMUL, at all 16 pairs, masked, with vstart, under the
                                 four tail and mask policies
vec_sub_mem             168,974  Unit-stride, strided, indexed, fault-only-first and            Pass
                                 whole-register loads and unit-stride, strided and indexed
                                 stores at all 16 pairs, masked, with vstart, under the four
                                 policies
vec_sub_illegal         7,178    Encodings outside the subset and the ones RVV 1.0 reserves,    Pass
                                 which trap with mtval holding the instruction, and the
                                 whole-register work that runs while vill is set
vec_sub_group_rules     16,979   Every rule of the illegal-instruction table of interface       Pass
                                 Section 10.8 at two or three LMULs, broken (51 traps, the
                                 handler checking mcause 2 and that mtval holds the word at
                                 mepc) and in its nearest legal form, whose result is kept
vec_sub_group_edges     3,600    Mask results, vmadc and vmsbc writing v0 under a mask or       Pass
                                 carry, vmsbf, vmsif, vmsof, viota and vid into v0 under a
                                 mask, extensions whose source is less than one register, and
                                 masked reductions into v0
vec_sub_masked_forms    17,032   The forms that ran only unmasked, and vmsleu.vx, which no      Pass
                                 program ran, masked and unmasked at eight SEW and LMUL pairs,
                                 under the four policies and vxrm modes, with vstart, vxsat
                                 and the vl of every fault-only-first load kept
vec_sub_policy_forms    21,395   The forms that ran only under tu, mu, masked with a tail       Pass
                                 under ta, ma, and at SEW 32 and 64 under ta, mu and tu, ma
vec_sub_pairs           15,568   Ten forms that ran at few pairs, at all 16 pairs, masked       Pass
                                 and unmasked, policies in a Latin square, vxrm stepping
vec_sub_pairs_fixed     15,515   Six fixed-point forms and four mask results that ran at few     Pass
                                 pairs, at all 16 pairs in the same way as vec_sub_pairs
vec_sub_pairs_int       16,159   Seven single-width integer and fixed-point forms and vmor.mm   Pass
                                 that ran at few pairs, at all 16 pairs in the same way
vec_sub_mem_eew         14,243   Unit-stride, strided and indexed loads and stores of every     Pass
                                 EEW against SEW 8 to 64 at LMUL 1 wherever EMUL is at most
                                 8, at vl 3, masked and not, with vstart
vec_sub_mem_eew_m2      13,516   The same at LMUL 2                                             Pass
random_vpol_grunion     23,676   vext stream under random tail and mask policies, vstart        Pass
                                 before 35% of the instructions that honour it
random_vpol_tautog      23,005   The same with another seed                                     Pass
random_vhaz_pilchard    9,660    Sequencer hazard stream of 300 steps (kind vhaz), legal RVV    Pass
                                 1.0 on random overlapping groups with no store until the end
random_vhaz_sablefish   10,557   The same with another seed                                     Pass
random_vhazx_greenling  16,452   Hazard stream of 300 steps with the reserved overlaps and      Pass
                                 illegal encodings (kind vhazx)
random_vhaz_wolffish    6,343    vhaz stream of 150 steps (seed 12), a run of back-to-back      Pass
                                 reductions ending in a vwredsumu.vs with vd inside vs2
vec_red_v0_seed_e32m8   1,784    Masked vwredsum.vs into v0 with vs1 in the second register of  Pass
                                 vs2, at e32, m8 and vl 64 after a vsetvli x0, x0
vec_red_v0_seed_e8m8    1,780    The same with vwredsumu.vs and vs1 in the third register of    Pass
                                 vs2, at e8, m8
vec_red_v0_seed_e8m4    1,573    The same with vs1 in the second register of vs2, at e8, m4     Pass
======================  =======  =============================================================  ======

Every program passes the model, ordered and cosim checks. The ordered
check of vec_ord_loads failed until Section 10.4 of the interface gave the
order of a vector load behind an older scalar load of the same bytes and
the bank emulator of that check kept it (Subsection 2.8). vec_sub_forms,
vec_sub_mem, the vpol streams and the nine programs from
vec_sub_group_rules to vec_sub_mem_eew_m2 and the three vec_red_v0_seed
programs also pass the QEMU comparison. The others use tile memory, two harts or encodings that
QEMU executes and the specification makes illegal, and are listed in
dv/tests/cases/qemu_excluded.txt. QEMU's fault-only-first load may shorten
vl when an element lies in a page that its TLB does not hold, which RVV 1.0
allows, so vec_sub_mem keeps its source within one page.

The reference model was changed for these programs, each change following
the specification or RVWMO. A scalar load or LR of a hart that its bank has
not performed yet reads the word as it was before a younger vector store of
the hart, which the model applies at retirement, and such an LR leaves no
reservation. An older SC or AMO still waiting for its bank is applied at a
vector memory instruction's retirement, as older plain stores were, and its
bank event is checked later. The second model of the cosim check now keeps
the stall rules of Section 10.4 and of the core's atomics, and delivers
nk_vlsu's requests and accesses after the hart's older retirements.

On the local path the core port and the nk_vlsu port reach the bank
arbiter separately, where the order among a partition's own sources is free
(Section 14), so only a rule of the design keeps a vector access behind an
older scalar load or atomic of the same bytes. vec_ord_war and vec_ord_loads
pass with the slow tile-port bucket, which makes the younger access reach
the tile port while the older one still waits there. Subsection 2.8 probes
these orders on every path and home.

The claimed instruction forms that no program or random stream executed
before these programs were vor.vx, vmsle.vi, vmadc.vx, vmadc.vxm,
vmadc.vim, vmsbc.vvm, vmsbc.vx, vwmaccu.vv and vwsubu.vx. No instruction
ran under a tail-agnostic or mask-agnostic policy, and no program checked
that the encodings outside the subset trap. Counted over the model's
commit logs of every vector program, all nine forms now run at every SEW
and LMUL at which they are legal, and the agnostic policies reach every
class through vec_sub_forms, vec_sub_mem and the vpol streams.

A later survey ran every program and random stream on the model with its
commit log and named each executed vector instruction from the program's
disassembly, with the vtype in force (from vsetvli, vsetivli and the
operand of vsetvl). It found vmsleu.vx never executed, 17 forms never
masked (vsadd.vv, vmsne.vx, vmulh.vv, vssubu.vv, vssub.vx, vasubu.vv,
vwmul.vx, vwmulu.vx, vwmaccsu.vv, vwaddu.wv, vwaddu.wx, vwsubu.wx,
vnsra.wi and the four fault-only-first loads) and 111 forms other than the
whole-register ones never under ta or never under ma. vec_sub_masked_forms
and vec_sub_policy_forms close these lists. vec_sub_pairs,
vec_sub_pairs_fixed and vec_sub_pairs_int bring 28 forms that ran at few
pairs to all 16, and vec_sub_mem_eew and vec_sub_mem_eew_m2 add accesses
of every EEW at SEW 8 to 64 and LMUL 1 and 2. Counted again with the new
programs, every form of the subset runs, every maskable form runs masked and unmasked, and every
form runs under ta and under ma except the whole-register loads, stores
and moves, which vtype does not reach. The forms of the following table
still run at fewer than all their legal SEW and LMUL pairs, with the count
of missing pairs in parentheses. Widening reductions are counted at LMUL 1
to 4, as interface Section 10.8 gives.

=============  ==============================================================
Class          Forms (missing pairs)
=============  ==============================================================
Single-width   vand.vi (4), vxor.vv (4), vsra.vx (6), vmulhu.vv (4), vdivu.vx
               (6), vremu.vv (6), vnmsac.vv (4)
Fixed point    vssra.vi (5), vssubu.vv (6), vaaddu.vx (4), vnclipu.wx (5),
               vnclip.wv (2)
Widening and   vwmulu.vv (3), vwmacc.vx (1), vwmaccsu.vx (3), vwaddu.wx (3),
narrowing      vwsubu.wv (4), vwsub.wx (5), vnsrl.wx (4), vnsra.wi (1)
Unit-stride    vle8.v (1), vse8.v (3), vle16.v (3), vse16.v (1), vle32.v (1),
               vse32.v (1), vse64.v (1), vle8ff.v (6), vle16ff.v (5), vle32ff.v
               (4), vle64ff.v (1), vlm.v (2), vsm.v (3)
Strided        vlse8.v (3), vsse8.v (1), vlse16.v (2), vsse16.v (2), vlse32.v
               (1), vsse64.v (1)
Indexed        vsuxei8.v (2), vluxei16.v (4), vloxei16.v (10), vsuxei16.v (9),
               vsoxei16.v (4), vluxei32.v (2), vloxei32.v (7), vsuxei32.v (4),
               vsoxei32.v (4), vluxei64.v (2), vloxei64.v (4), vsuxei64.v (3),
               vsoxei64.v (2)
=============  ==============================================================

vec_sub_group_rules tries each rule of the table of interface Section 10.8
once broken and once in the nearest legal form. Widening reductions are
tried at SEW 64, the one case in which the table makes them illegal. Its
legal vwmacc.vx keeps vs2 apart from vd, because a source in the top of
the accumulator reads one register at two widths, which RVV 1.0 reserves
and QEMU traps. vec_sub_group_edges tries the exemptions and edges of the table: an
extension whose source group is less than one register may not overlap its
destination at all, vmsbf, vmsif and vmsof may not write v0 under a mask,
and a masked reduction may write v0. The masked reductions into v0 hung the
vector unit before nk_vseq kept v0 in the mask layout for their steps and
converted it behind them (Section 10.8 of the specification), so they come
last in the program.

The hazard streams (kinds vhaz and vhazx of dv/tests/cases/nk_randgen.py)
aim at the sequencer of interface Section 10.8 rather than at the forms.
The vec, vext and vpol streams store every result before the next
instruction, so the queue of nk_vseq rarely holds more than one of their
instructions. The hazard streams store nothing until the end. Each
instruction takes aligned register groups at random from the whole file at
the LMUL in force, and a source is one of the last six destinations more
often than not, so most instructions depend on one still in flight. About
one instruction in three is masked, and instructions come in bursts of one
to four of one group, so that one functional unit takes them back to back.
The groups are listed in the following table with their share of the
draw. A widening or narrowing draw at SEW 64 or LMUL 8 falls through to
the extensions.

=========================  =====  ==============================================================
Group                      Share  Registers
=========================  =====  ==============================================================
Single-width integer,      20%    vd, vs2 and vs1 anywhere, overlapping freely, vd never v0
fixed point, multiply-add         under a mask
Compares, vmadc, vmsbc     13%    vd anywhere, v0 included under a mask or carry; at LMUL 2 to 8
and mask logic                    only on the lowest register of a source group
Reductions, single-width   15%    vd and vs1 anywhere, inside vs2 or in v0, and a masked one
and widening                      writes v0 one time in three; widening ones at LMUL 1 to 8
Widening                   10%    Narrow sources in the upper half of vd or apart from it; the
                                  sources of vwmacc forms apart from the accumulator
Narrowing                  6%     vd on the low part of vs2 in three cases of ten
Extensions                 4%     Source in the top of vd, or apart when below one register
Slides                     9%     Slide-up apart from vs2, slide-down anywhere, offsets from 0 to
                                  511 and -1
Moves, merges, vadc, vsbc  6%     vmv.v.v, vmv.v.x, vmv.v.i, vmv.s.x, and the v0 forms with vd
                                  never v0
Whole-register moves       4%     One, two, four or eight registers
Scalar results             4%     vmv.x.s, vcpop.m and vfirst.m into twelve scalar registers
vid, viota, vmsbf, vmsif,  4%     vd apart from vs2, never v0 under a mask
vmsof
Loads and stores           5%     Unit-stride and strided at EEW SEW in a 4 KiB DRAM buffer
=========================  =====  ==============================================================

Between the instructions, 8% of the steps change vtype with vsetvli,
vsetivli or vsetvl, to any SEW, LMUL 1 to 8 and any tail and mask policy,
with AVL 0, 1, random, VLMAX or above it. One change in five is ``vsetvli
x0, x0``, which keeps vl. While vl is above 1, vstart is set before 8% of
the instructions that honour it, and vxsat is read, which waits for every
older instruction, at 1% of the steps. A masked instruction in the vhaz
kind never reads v0 as data, and vs1 of a widening reduction stays out of
vs2, so a vhaz stream is legal RVV 1.0 and is also compared with QEMU.
vhazx adds the cases that RVV 1.0 reserves and Section 10.8 of the
specification defines: masked single-width, multiply-add, merge and carry
forms that read v0 as data, widening reductions whose vs1 lies inside vs2
(with vd outside it), and ``vsetvli x0, x0`` with a new ratio. It also
places illegal encodings at 2% of the steps (vrgather, vrgatherei16,
vcompress, a misaligned group, a masked vadd into v0, a reduction after
vstart is set to 1, which leaves vstart for the next instruction, and a
fractional LMUL that sets vill, followed by an arithmetic instruction,
which traps, and a vmv1r.v, which runs). Its handler logs mcause and mtval
of each trap and resumes after the instruction. A stream ends by storing
vl, vtype, vstart, vxsat, vxrm and the scalar results to a signature and
every vector register with vs8r.v to an area filled with 0xa5, which the
final memory comparison covers together with the buffer.

The hazard streams leave out indexed, fault-only-first, mask and
whole-register accesses, EEW other than SEW, tile memory, faults and the
restart from vstart, more than one hart, the monitor and the overlaps that
Section 10.8 lists as not converted, whose results are not the model's.
The vmem, vtile, vfault and vord streams and the directed programs
exercise those accesses, faults and harts, and no program exercises the
overlaps that are not converted. make vec-sweep (dv/tests/vec_sweep.mk, outside make
test and the release run) runs SWEEP_COUNT streams of each kind, named
vhaz_sweep_n and vhazx_sweep_n with seed n from SWEEP_FIRST, of
SWEEP_LENGTH steps, on the model and the cluster under a watchdog of
SWEEP_MAX_CYCLES.

make vec-sweep was run at its defaults (150 steps, a watchdog of 40,000
cycles) for seeds 1 to 50 of both kinds, two streams at a time, 100 streams
on the model and on the cluster. Every stream passes the model. 99 pass on
the cluster in 4,285 to 30,872 cycles (median 8,251) with no difference
from the model. random_vhazx_sweep_3 reaches the watchdog after 234
retirements with no mismatch and is listed in
dv/tests/cases/known_issues.txt. It passes in 57,443 cycles under a
watchdog of 200,000, of which its three strided byte stores to DRAM
(vsse8.v of 64 elements, one element request at a time as Section 10.9 of
the specification gives) take about 49,000.

The programs below were cut down from streams that hung, by removing lines
for as long as the model still ended the program and the cluster still
stopped. Each keeps the setup of its stream, which loads every register
from a random table at EEW 64. random_vhaz_wolffish (vhaz_sweep_12) needs
no reduction into v0, and the model gives element 0 of v23 as 0x80f3cbb4
and element 0 of v1 as 0x7fd8. It runs at e16, m8, tu, ma and vl 256::

   vremu.vv     v8, v24, v8, v0.t
   vredminu.vs  v1, v16, v13, v0.t
   vredor.vs    v23, v16, v14, v0.t
   vredmax.vs   v1, v16, v24, v0.t
   vwredsumu.vs v23, v16, v1

The case of vhaz_sweep_10 ends in a masked reduction into v0, for which
the model gives element 0 of v0 as 0x2bafde5bd64aad7a. It starts at e32,
m1, ta, mu and vl 16::

   vwsubu.vv    v2, v6, v8
   vsetvli      x0, x0, e64, m2, ta, ma
   vmsif.m      v4, v0
   vredmaxu.vs  v6, v26, v21, v0.t
   vredminu.vs  v10, v6, v6, v0.t
   vredminu.vs  v0, v22, v4, v0.t

Both of these stopped on the hold of a tail-linked reduction's final step,
which vec_sub_red_link (Subsection 2.6) checks behind two older reductions.
vec_red_v0_seed_e32m8, vec_red_v0_seed_e8m8 and vec_red_v0_seed_e8m4 come
from vhazx_sweep_25, 41 and 47. In each, a vsetvli x0, x0 that changes the
ratio keeps vl at 64, and one masked widening reduction into v0 follows,
whose vs1 lies in its vs2 group::

   vsetvli      x0, x0, e32, m8, tu, ma
   vwredsum.vs  v0, v24, v25, v0.t

The other two run vwredsumu.vs v0, v24, v26, v0.t at e8, m8, tu, ma and
vwredsumu.vs v0, v12, v13, v0.t at e8, m4, ta, mu. Such a reduction needs
both deferred conversions of Section 10.8 of the specification, vs1 to
2 x SEW for the seed and back before a later step reads it, and v0 to the
destination width behind the accumulation steps. nk_vseq converts vs1
through the link and v0 through a second reshuffle on the other
cross-lane slot, which waits for every accumulation step, and the final
step waits for that reshuffle. Every instruction of these cases is legal
RVV 1.0 or a reserved case that Section 10.8 of the specification
defines, and the specification gives no case in which an instruction does
not complete.

Assertion a_issue_progress of nk_vseq_issue_chk fails when the queue head
or a lane slot holds work and 256 cycles pass with no micro-operation done,
no memory group moved and no slot allocated, while no memory slot waits on
nk_vlsu or memory and no scalar result waits for the core. The longest
micro-operation, a SEW-64 divide, is done in under 80 cycles, after at most
one lane test of 64 cycles (Section 13.8 of the specification). The
assertion stops each of the three programs above on RTL that lacks the
second reshuffle, about 1,200 cycles into the run, and it did not fail in
the sweep or in the vector programs. A stall that leaves a memory slot
waiting on nk_vlsu or memory is left to the watchdog, because the
specification bounds no memory latency.

2.8 Ordering probes
-------------------

The programs and streams of this subsection probe the orders that Section
10.4 of the interface gives for a vector access behind one hart's scalar
load or atomic of the same bytes, and the orders between the paths of the
vector unit that Sections 10.4 and 10.9 give. In the written programs each
pair runs back to back behind buckets of partition 0 (tile port one word at
1/16 or 1/4 word a cycle, NI two flits at 1/4 flit a cycle), which a vector
store to the same home empties before each round, and the wait before the
pair is stepped through 8 or 16 lengths. The younger access can therefore
reach its port while the older one still waits for tokens there, at many
offsets between the two. The vord streams draw the bucket rates from their
seed and empty the buckets before 40% of their pairs. Every written program
checks its own values from its own arithmetic, and every program and
stream is compared with the model. Their cluster runs with the make
test-top seed are listed in the following table, run with make test-top
TOP_KINDS=cluster SIM_JOBS=2 (vec_ord_loads_paths alone again with
SIM_JOBS=1 after the model change described below).

=====================  ======  ======  =========================================================  ======
Program                Cycles  CPU s   Content                                                    Result
=====================  ======  ======  =========================================================  ======
vec_ord_war_paths      58,053  252     ld, lwu, lhu, lbu and lw, each followed by a vector store  Pass
                                       of its word: vse64.v and vse8.v (local or remote port),
                                       masked vse64.v, vsse64.v, vsuxei16.v and vsoxei16.v
                                       (element engine), in local, remote and DRAM memory and a
                                       deferred store over the end of tile 0 on both ports; the
                                       load must return the word before the store, 16 rounds
                                       each
vec_ord_loads_paths    46,195  124     Hart 3, in an unregulated partition, counts the words of   Pass
                                       one block in tile 0 and one in tile 9 with scalar and
                                       masked vector stores. Hart 0 reads a word with ld, lr.d
                                       or amoor.d and at once with vle64.v, misaligned vle8.v,
                                       a block vle64.v, vlse64.v or vluxei64.v; the vector load
                                       must not return an older count, 16 rounds each
vec_ord_atomic_paths   70,543  285     amoadd.d, amoswap.w, amoxor.d, amoand.d, LR with a         Pass
                                       successful SC (.d and .w), each followed by a vector load
                                       or store of its word on each path; LR, a vector store of
                                       the other half and a failing SC; in tile 0, tile 13 and
                                       over the end of tile 0
vec_ord_ports          97,866  408     Vector store then load, load then store and store then     Pass
                                       store of the same words, each pair on two paths (local
                                       or remote port against the element engine, a
                                       permutation, the reverse order, a misaligned store
                                       against byte elements, a deferred store over the end of
                                       tile 0 against loads of either half), checked with
                                       vmsne.vv and vcpop.m, in local, remote and DRAM memory,
                                       8 rounds each
vec_ord_fence_ports    36,030  149     Hart 0 writes six parts of a round with vector stores on   Pass
                                       every path (own tile, tile 5, DRAM, strided into tile 9,
                                       over the end of tile 0, indexed into DRAM), FENCE w,w,
                                       rw,rw or iorw,iorw, and a scalar or vector flag in hart
                                       9's, its own or a third tile; hart 9, in an unregulated
                                       partition, reads every part with vector loads on other
                                       paths and two elements with scalar loads, and in the
                                       last variant polls the flag with a vector load
vec_ord_amo_ports      95,557  326     Vector stores and loads on each path, each followed at     Pass
                                       once by amoadd, amoswap.w, amoxor, amoor, amoadd.w or LR
                                       and SC of a word they reached, in tile 0, tile 11 and
                                       over the end of tile 0
random_vord_eelpout    41,204  147     150 random pairs (kind vord): scalar load, store, LR/SC    Pass
                                       or AMO against a vector load or store, and vector
                                       against vector, at random EEW, vl, stride, index order
                                       and mask, in local, remote and DRAM memory and over the
                                       end of tile 0
random_vord_skate      51,993  166     The same with another seed and bucket rates                Pass
random_vord_urchin     45,836  135     The same with another seed and bucket rates                Pass
=====================  ======  ======  =========================================================  ======

Each program and stream was also run on the cluster with two more
testbench seeds (+seed_name set to the program's name with .second or
.third appended, +verilator+seed+11 and +12, +max_cycles=250000), as were
vec_ord_loads and vec_ord_war. Those runs were started by hand outside make
test-top, and their results are listed in the following table.

=====================  ===============  ==============  ======
Program                Cycles .second   Cycles .third   Result
=====================  ===============  ==============  ======
vec_ord_war_paths      57,343           57,686          Pass
vec_ord_loads_paths    46,194           46,127          Pass
vec_ord_atomic_paths   70,250           70,419          Pass
vec_ord_ports          97,746           98,327          Pass
vec_ord_fence_ports    36,167           35,830          Pass
vec_ord_amo_ports      95,566           95,434          Pass
random_vord_eelpout    42,160           41,485          Pass
random_vord_skate      51,761           52,084          Pass
random_vord_urchin     44,811           45,381          Pass
vec_ord_loads          13,785           13,746          Pass
vec_ord_war            22,472           22,413          Pass
=====================  ===============  ==============  ======

The buckets make these programs slow, so the watchdogs of
dv/tests/cases/cycle_limits.txt are about 1.6 times the cycles above. The
model checks (iss, order and cosim) pass for all of them. They use tile
memory and are not compared with QEMU.

The model's bank check reports a vector store's write that reaches a bank
ahead of an older scalar load of the bytes it writes, or of an older store,
LR, SC or AMO of the word. It also reports a vector read of a word that was
requested after an older scalar load, LR, SC or AMO of the hart to that
word retired and that reaches the bank before it, but only where every
vector load that may have sent the read had to wait, because nk_vlsu reads
whole words and blocks around the elements. The model notes the bytes that
the active elements of each vector load read, per word, and takes the
hart's next instruction when it is a vector load that has not retired yet.
A younger load may read the word first where its active elements read
none of the scalar load's bytes (none of the atomic's word), and an older
load where the scalar load's bytes lie outside its range. A load whose
64-byte blocks miss the word is not counted, and when no noted load can
have sent the read, nothing is reported. A remote access does not name its
requester in the bank trace, and a read is then taken as the older scalar
load's, so the check acts on accesses to the tile's own memory. Where the
order is broken and no
other hart's store changes the word in between, the values are the same,
so this check and the programs' own values probe different cases. At a
DRAM home the order of two loads is not probed with a second hart, because
the model performs the DRAM accesses of two harts in program order
(Top-Level Verification, Section 6), so vec_ord_war_paths, vec_ord_ports
and the vord streams check DRAM with one hart.

The model was changed for these programs, following the specification.
The bank emulator of the ordered check holds a vector load while an older
scalar load or LR of the hart to a byte the load may read is in flight, and
the bank check reports the vector writes that the previous paragraph
gives. A scalar read performed before the model steps it, or one that
finds another hart's vector store bytes that reached the bank before the
model stepped that store, is
accepted as a later read of the word before or after the store is. An AMO
that the model applied at a younger vector memory instruction's retirement
is performed again on the bank's old word when another hart wrote the
AMO's bytes in between. vec_ord_loads_paths showed that case: hart 0's
vle64.v retired before its older amoor.d reached the bank while hart 3
wrote the word, and the values were still in order, as Section 10.4
allows. The model does not follow an LR or AMO that reaches its bank ahead
of another hart's vector store to the word that the model already applied,
nor an SC applied early whose word another hart wrote, so the words that
vec_ord_loads_paths reads with LR and AMO get scalar stores only.

Two copies of the model with a deliberate fault in the bank emulator were
run once by hand to see that these checks fail where the order is broken.
Without the hold of a vector load behind older scalar loads, the ordered
checks of vec_ord_loads and vec_ord_loads_paths end with failure code 1.
With vector writes let past the hart's older accesses of their bank, the
ordered check of vec_ord_war_paths reports 249 mismatches, while that of
vec_ord_atomic_paths still passes, because the emulator also holds every
vector memory instruction behind a pending LR, SC or AMO.
A copy of the cosim check's second model that delivers a vector load's
reads of a word ahead of the bank access of an older scalar load or LR of
the hart to it was run the same way, with seeds 1 to 3. The vector read
check reported 3 to 9 reads on vec_ord_loads, 2 to 5 on
vec_ord_loads_paths and 0 to 4 on each vord stream. In four runs of the
vord streams it was the only report, and the same copy run against the
model without the check gave no mismatch there. vec_ord_war, vec_ord_war_paths, vec_ord_atomic_paths,
vec_ord_amo_ports, vec_ord_ports and vec_scalar_range gave no mismatch with
that copy.

2.9 Ordering checks over seeds
------------------------------

The order and cosim checks draw the timing of their bank events from
their seed, so make order-seeds runs both checks of the programs above
with seeds 1 to 10, beside the make test-top seed of each. The programs
are vec_ord_*, fence_*, the vord streams, vec_order_span, vec_scalar_*,
vec_load_order and lrsc_window, 24 in all. It runs on the model alone
(dv/tb/run_programs.sh with NK_SEEDS) and is a suite of make test. On the
eight-core machine with SIM_JOBS=2 it took 62 s of wall time and 98 CPU
seconds, program builds included, before the model changes below, and 83 s
of wall time beside a cluster run after them. Both runs passed 460 checks
with none failed.

The cosim check's second model lets a scalar load go once every older
vector memory instruction of its hart has retired and its bytes lie
outside the span of the pending accesses of each kind, as the store and
load ranges of interface Section 10.4 give. Such a load's bank access is
moved, at random, ahead of one of the older store's writes that follow
the store's retirement, where no other access touches the load's word and
no other access of the hart its bank in between. Before, a scalar load
waited for every bank write of an older vector store unless that store
also wrote other bytes of the load's own word.

With the vector read check in the model, make test-top TOP_KINDS=cluster
was run with SIM_JOBS=2 for the programs in the following table, each with
its make test-top seed. Every run passed with no model mismatch.

=====================  ======
Program                Cycles
=====================  ======
vec_ord_loads          13,300
vec_ord_loads_paths    44,414
vec_ord_war            22,274
random_vord_eelpout    40,921
random_vord_skate      51,779
random_vord_urchin     44,420
vec_ord_amo            37,295
vec_ord_atomic_paths   70,866
vec_ord_fence_ports    35,851
fence_vector_flag      13,967
vec_ord_war_paths      56,700
vec_ord_flag           54,771
vec_ord_scalar         18,133
vec_ord_vector         13,904
vec_ord_home           7,669
fence_remote           5,216
vec_ord_ports          97,313
vec_ord_amo_ports      94,788
=====================  ======

These are every vec_ord_* and fence_* program and the three vord streams.
vec_order_span, vec_scalar_* and vec_load_order have not been run on the
cluster with this check. make test-top TOP_KINDS='iss order cosim qemu' over every program,
with this model and second model, passed 503 checks with none failed and
four known failures (the checks of vec_sub_mask_vs1), in about three
minutes of wall time with SIM_JOBS=2.

The cosim check of fence_vector_flag and vec_ord_flag failed with seeds
other than their make test-top seeds on a model that did not yet accept a
scalar read of another hart's vector store bytes that reached the bank
before the model stepped the store. Section 10.9 of the interface lets an
element request of a vector store reach its bank while the core keeps the
instruction at WB, so such a read is allowed and the model was at fault.
The model accepts it now, and both programs pass with seeds 1 to 10 (make
order-seeds). Before the second model's change above they also passed with
40 further seeds each.

With lrsc_window added and the model of Section 2.10, make order-seeds
passed 480 checks with none failed, in 78 s of wall time and 93 CPU
seconds beside a cluster run. lrsc_window's 20 checks took about 5 s of
that.

The cosim check of lrsc_window had no end with seeds 1 and 2, with no
mismatch. Hart 3 stores 3 and then 4 to its handshake flag without waiting
for hart 1, and hart 1 waited for the value 3 alone, so it polled for good
whenever both stores fell between two of its loads. The order of the two
harts' accesses is free (interface Section 14), so the program was at
fault, not the model or the design. Hart 1 now waits for a value of 3 or
more, and lrsc_window is one of the programs of make order-seeds.

2.10 Vector load values
-----------------------

nk_vlsu may read a word of a vector load before or after the load retires,
and another hart's store to the word may reach the bank in between, an
order that interface Section 14 leaves free. The model therefore takes
each word of a vector load from its hart's read of that word in the bank
trace, as the model's own memory held the word at that point of the bank
order, and checks the bank's word against it on the bytes that the
elements read (Top-Level Verification, Section 4). It steps the hart past
the load only once those reads have been seen. The earlier model read the
words at retirement, reported a read that matched none of its copies as a
race, and then took the hart's next vmv.x.s, vcpop.m and vfirst.m results
from the design. That path is removed, and no value of a vector load is
taken from the design.

Before the change, the cluster runs of the programs in the following table
took results from the design. They were run with their make test-top seeds
through dv/tb/run_programs.sh on a cluster build linked with the earlier
model.

=====================  ==========================  ========================
Program                Results taken from design   Reads reported as races
=====================  ==========================  ========================
vec_load_order         12                          12
vec_ord_loads          62                          80
vec_ord_loads_paths    112                         656
vec_ord_fence_ports    2                           308
fence_vector_flag      0                           0
vec_ord_flag           0                           0
vec_scalar_order       0                           2
=====================  ==========================  ========================

Every run passed, so each result taken from the design agreed with the
program's own check of its loaded values. No other program was run on that
build.

A unit-stride load is also given the words that its path reads around its
elements (the rest of its span on the local port, whole 64-byte blocks on
the remote port), so that a younger load does not take them. The cosim
check's second model read only the words of the elements, so its
unit-stride loads now read those words too, as nk_vlsu does.

The model also keeps, for the view of a word at a vector read, the bytes
of each vector store that the bank wrote before the model stepped it. The
element requests of a strided or indexed store that reach their bank after
the store's step are told from a younger store's writes by the request's
place among the hart's retirements, because a store's requests follow the
retirement of the vector memory instruction before it. Without that rule
random_vord_skate failed on the cluster with 15 reports of a vector load
reading bytes of a younger store of its hart, with no data difference.

That rule needs the word as it was before each stepped store until the
store's bank write of it is seen, because nk_vseq queues checked
instructions and a store's last writes may follow the retirement of
several younger vector memory instructions (interface Sections 10.8 and
10.9). The model kept these words in a ring of 256 entries that gave up the
oldest one when full. In the lhm fence_kernel scenario, while four harts
stored their samples, more than 256 words waited at once from cycle 9,632
on, 2,768 were given up, and the tail writes of a hart's sample stores
(for hart 0 the store retired at cycle 10,912 wrote its last four words at
cycle 11,002, after two younger stores retired) were taken for writes of a
younger store, which gave 772 reports with no data difference. The model
now keeps 1,024 entries, never gives up one whose write is still to come,
and reports a store word that finds no free entry.
With it, make lhm-top passed its 11 scenarios with no model mismatch,
make order-seeds passed 480 runs, and make test-top with TOP_KINDS='iss
order cosim cluster' over vec_load_order, vec_ord_loads,
vec_ord_loads_paths, vec_ord_fence_ports, random_vord_skate and
commit_traffic passed 24 checks with no model mismatch. The other cluster
programs were not run again with this change.

With the changed model, make test-top TOP_KINDS='iss order cosim qemu'
over every program passed 543 checks with none failed (3 min 20 s of wall
time, 327 CPU seconds), and make order-seeds passed as given in Section
2.9.

On the cluster, the programs in the following table were run with the
changed model by make test-top TOP_KINDS=cluster SIM_JOBS=2 with their make
test-top seeds: every ordering program of make order-seeds, lrsc_window,
and the vector programs whose loads take the local, remote and element
paths. All 31 passed with no model mismatch, in 21.5 minutes of wall time
and 2,506 CPU seconds. The other programs with vector loads (among them
random_vtile_sturgeon, the vec_sub_*, vec_overlap_* and vec_lmul_*
programs, fir and the svc and part programs) were not run on the cluster
with this model.

=====================  =======  ======
Program                Cycles   Result
=====================  =======  ======
vec_load_order           6,981  Pass
lrsc_window             11,344  Pass
fence_remote             5,216  Pass
fence_vector_flag       14,101  Pass
vec_ord_amo             37,443  Pass
vec_ord_amo_ports       95,059  Pass
vec_ord_atomic_paths    70,537  Pass
vec_ord_fence_ports     36,203  Pass
vec_ord_flag            54,262  Pass
vec_ord_home             7,679  Pass
vec_ord_loads           13,291  Pass
vec_ord_loads_paths     44,326  Pass
vec_ord_ports           98,234  Pass
vec_ord_scalar          18,401  Pass
vec_ord_vector          14,241  Pass
vec_ord_war             22,241  Pass
vec_ord_war_paths       56,700  Pass
vec_order_span          15,352  Pass
vec_scalar_order         2,584  Pass
vec_scalar_range        31,008  Pass
vec_scalar_word          6,207  Pass
random_vord_eelpout     40,989  Pass
random_vord_skate       51,038  Pass
random_vord_urchin      44,712  Pass
vec_chain_remote         4,633  Pass
vec_strided_indexed     12,710  Pass
vec_unit_stride         24,072  Pass
vec_chain_tile          11,226  Pass
vec_misaligned           8,736  Pass
commit_traffic          16,489  Pass
random_vtile_grouper   110,172  Pass
=====================  =======  ======

2.11 Reservations
-----------------

The model keeps the LR/SC reservations where interface Sections 8.8 and 14
place them, one per hart in each of the 128 banks of tile memory, each on
the 8-byte word of the hart's last LR in that bank. Beside them it keeps
each core's record of its last LR address. The rules it applies are listed
in the following table with the sections of the interface that give them.

==========================================  ================================================  ==============
Event                                       Effect                                            Interface
==========================================  ================================================  ==============
LR of a hart                                Sets the hart's entry in the word's bank,         8.8, 14
                                            replacing the entry before
LR from a requester without a hart          Reserves nothing                                  8.8
SC at its bank                              Writes only while the hart's entry in that bank   8.8, 19.1
                                            holds the word, and clears that entry in either
                                            case
Write of any byte of the word               Clears every hart's entry of the word: stores,    8.4, 14, 19.1
                                            AMOs, successful SCs and vector words with a
                                            non-zero mask, from any requester
Failed SC, read, refill, zero-mask word     No change                                         8.4, 8.8
Reset                                       Clears every entry                                8.12
Trap, xRET, partition commit                No change at the banks, which no section lists    -
                                            among the events that clear an entry
SC off the core's last LR address           Fails in the core without a request (rd = 1),     8.2, 14, 17.1
                                            after the tile port's check, as does an SC after
                                            a trap or xRET
LR, SC or AMO outside tile memory           Access fault at the tile port (LR cause 5, SC     3, 8.5
                                            and AMO cause 7), mtval the address
==========================================  ================================================  ==============

The core sends an SC only to the address of its last LR, with no trap or
xRET since, so the bank that receives it holds the hart's entry of that
very LR unless a write or an SC has cleared it since. One reservation per
hart, as the model kept before, and one per bank therefore give the same
outcome for every SC that reaches a bank, and the programs below check
the core's rule at the top level.

An SC at the last LR's address that follows another SC with no LR between
is in neither case of interface Section 14, while RISC-V has every SC end
the hart's reservation. Interface Section 11.4 also drops an instruction at
WB of a held tile at the icache_inv pulse "as an interrupted one would be"
without saying whether that ends the core's record. The model therefore
lets the core either fail or send the next SC after another SC or after a
commit that involved its tile, and a sent one is decided at its bank like
any other. After an SC that reached the bank it fails there, because that
SC cleared the hart's entry. After an SC to another address, which failed
in the core, the entry is still valid, so by Sections 8.8 and 14 it
succeeds, which RISC-V does not allow (LR X, SC Y, SC X). The README lists this among the
known issues. The model reads the design's choice from the retire trace
(rd written at WB or late) or from a bank access of the SC before its
retirement (Nootka-MC Top-Level Verification, Section 4). The ordered
model and the cosim check's second model draw the choice from their seed,
and the model alone fails such an SC in the core, as QEMU does.

In ordered mode a vector store clears the reservations of a word when the
bank trace shows its write, since the bank may perform that write before
or after the store's retirement, and a write from nk_lhm clears them as
well. The earlier model cleared them at the store's retirement and not for
nk_lhm.

The programs written for these rules are listed in the following table.
Each checks its own SC results and words from its own arithmetic, and
none is compared with QEMU (dv/tests/cases/qemu_excluded.txt gives the
reasons). They were run by make test-top TOP_KINDS="iss order cosim
cluster" with SIM_JOBS=2 and their make test-top seeds, and every check
passed.

================  ======  ====================================================================
Program           Cycles  Content
================  ======  ====================================================================
lrsc_bank_pairs   2,527   One hart on its own tile and on tile 5: LR A, LR B, SC B, SC A (A
                          fails in the core), both pairs in turn, LR A again after LR B, own
                          stores and AMOs to another bank, another row, the word and its other
                          half, lr.d with sc.w, lr.w with an sc.w of the other half, a repeated
                          SC, an SC after an SC to another address, and an SC after an ecall
lrsc_bank_dram    2,011   LR, SC and AMOs in DRAM and in the control region fault with their
                          causes and mtval and leave memory unchanged, with or without a
                          reservation in tile memory, and the fault makes the next SC in tile
                          memory fail in the core
lrsc_bank_store   3,966   Hart 9 stores to the other bank, another row of the bank, the word's
                          other half, adds to another row, and wins an LR/SC race, while hart 3
                          holds reservations in two banks of its own tile, and the reverse
lrsc_part_banks   7,952   Harts of partitions 1 and 2 race 24 LR/SC increments each on one word,
                          with a load between LR and SC, each first reserving a word in another
                          bank and one in the word's bank, which a hart of partition 3 adds to;
                          a repeated SC after each increment must fail
lrsc_irq          1,635   A timer interrupt between an LR and its SC makes the SC fail in the
                          core, and a new LR after the interrupt lets it succeed
lrsc_commit       3,667   A commit of the hart's partition between its LR and SC, marked by
                          mtime writes through the configuration port; the SC may fail in the
                          core or succeed, and memory must agree
================  ======  ====================================================================

In the retire traces of the runs of lrsc_bank_pairs and lrsc_part_banks
(+trace) the cluster failed in the core every SC that followed another SC
without a new LR (rd written at WB, 51 of them), and in that of lrsc_commit the SC went to its bank after
the commit and succeeded. lrsc_part_banks reached the lrsc_two_partitions
corner case 90 times, and 45 of its 93 increment SCs failed.

In scratch copies of the model, which are deliberate test faults and not
part of the project, a core that sends every SC made lrsc_bank_pairs,
lrsc_bank_dram and lrsc_bank_store fail with code 2 on the model alone,
and writes that leave reservations alone made lrsc_bank_pairs fail with
code 11 and lrsc_bank_store with code 1. A cosim second model that sends
every SC gave 25 to 28 mismatches and 2 to 5 unperformed accesses on the
same three programs. lrsc_part_banks and lrsc_commit passed both copies on
the model alone, which steps its harts one instruction at a time and makes
no commit, so their rules are checked on the cluster only.

With the changed model, the same make test-top command was run for every
other program that uses LR or SC, together with the programs above (108
checks, lrsc_irq and the final lrsc_part_banks in runs of their own), and
every check passed. The main run took about 16 minutes of wall time
beside other runs. The cluster cycles of the other programs are listed in
the following table.

=====================  ======  =====================  ======
Program                Cycles  Program                Cycles
=====================  ======  =====================  ======
amo_local               2,893  vec_ord_amo_ports      95,059
amo_share              21,353  vec_ord_atomic_paths   70,537
lrsc_race              17,853  vec_ord_home            7,679
lrsc_window            11,344  vec_ord_loads_paths    44,326
part_block             16,730  vec_ord_war            22,241
part_lrsc_home          8,644  random_share_puffin    13,704
part_sc_local           1,449  random_share_otter     15,191
smem_rmw                1,849  random_vord_eelpout    40,989
trap_misaligned         1,311  random_vord_skate      51,038
vec_ord_amo            37,443  random_vord_urchin     44,712
=====================  ======  =====================  ======

make order-seeds passed 480 checks with none failed. The new programs are
not among its programs, so the order and cosim checks of the 25 programs
that use LR or SC, lrsc_window aside, were also run with seeds 1 to 10
(dv/tb/run_programs.sh with NK_SEEDS) and passed 500 checks. The iss,
order, cosim and qemu checks of every program (dv/tb/run_programs.sh
without a cluster) passed 580 checks with none failed. The cluster checks
of the remaining 127 programs, those of dv/tests/cases/long_programs.txt
aside, were run on the same build with SIM_JOBS=2 in about 50 minutes of
wall time: 126 passed and part_axi_ids_61 failed as listed in
dv/tests/cases/known_issues.txt.

3 Formal proofs
===============

SymbiYosys reads the RTL as it is, through read_slang, and wraps it in a
harness in dv/unit/<unit>/formal. The harness drives every input of the
module freely, constrained only by the rules of the specification that it
states, and picks the requester, flit or bit that it follows once at the
start of the run. Proofs by abc pdr are unbounded. Proofs by k-induction
(smtbmc with yices or bitwuzla) are unbounded as well, and the harness then
asserts the state invariants that the induction needs. Cover tasks show that the traces
a property talks about are reachable. Units whose payload registers sit
behind clock gates run with multiclock on, so one clock cycle there takes two
solver steps.

make formal runs every line of dv/formal/proofs.txt, three at a time, each
under a limit of FORMAL_TIMEOUT seconds of CPU time for each of its
processes (1,800 by default) and three times that of wall-clock time, and
prints one
line per proof and a last line with the passed and failed counts. The proofs
start in order of the CPU time that the list gives for each, longest first,
so that the short ones fill in at the end. The outcomes are listed in the
following table.

==========  ====================================================================
Line        Meaning
==========  ====================================================================
PROVED      Every assertion holds, to the stated depth for a bounded run, or
            every cover is reached
FAILED      A counterexample was found (the line names the trace folder), a
            cover was not reached, or the proof did not finish
UNDECIDED   No result within the time limit, or the engine gave up
KNOWN       A failure that the list names as known, with its reason
==========  ====================================================================

The target fails on any FAILED or UNDECIDED line, and also when a known
failure no longer fails, so that the list is kept up to date. FAILED and
UNDECIDED lines are counted as failed. KNOWN lines are counted apart and
never as passes. make formal-rtr, make formal-smem and make formal-part run
the proofs of one unit.

make formal-ci runs the lines marked for CI in the ci column of proofs.txt,
and make test runs it as one of its suites. Every proof is marked except
nk_rtr_alloc inputs5, the allocator with flits on all five inputs. The CI set
still proves every property once, the allocator's on task inputs3 with flits
on three inputs (Subsection 3.3).

Every property below is also written as concurrent SVA in dv/sva and runs in
the unit testbench and the cluster testbench, except where the table of
Subsection 3.7 says otherwise.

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

3.2 Router input port
---------------------

nk_rtr_input.sby checks one nk_rtr_input at every router position. The
upstream sender keeps four credits per VC and sends whole packets to valid
nodes. The allocators are free, except that a VC is granted only to an
unallocated head or single flit at its front and a flit is popped only from a
VC that holds its output VC. A reference queue per VC, written from Section
6 of the interface specification, holds the type, destination and tags of
every flit taken. The properties are listed in the following table.

=================  ==========================================================================
Property           Statement
=================  ==========================================================================
FIFO per VC        Two tagged flits of one VC leave in the order they came, and neither
                   leaves twice or without having entered
Front              A VC shows a flit exactly when its reference queue is not empty, with the
                   first and last flags of the flit at the front of the queue
Switch flit        A popped flit is on the switch register in the next cycle with its VC,
                   type, destination and tags, and its credit is returned in that cycle
Route              A waiting head or single flit names the XY port of Section 6.1, computed
                   by the harness, and an allocated VC names the port of its packet's head
Age                The flit at the front ages by one in every cycle it waits, saturating at
                   63, and the next flit of an open packet takes over the age of the flit
                   that left
=================  ==========================================================================

The properties are proved by k-induction to depth 4 (two clock cycles). The
induction closes over two steps, so a deeper run proves nothing more and only
lengthens the base case. The task reach shows the second tagged flit gone
with VC 0 holding four flits. At the earlier depth of 6, a copy of
nk_rtr_input that reads the slot behind the front failed the Switch flit
property in step 9, and one that routes south-bound flits north failed the
Route property in step 5. Those copies were not run at depth 4, where a fault
past the base case makes the induction fail and the proof is reported as
undecided.

3.3 Router allocation
---------------------

nk_rtr_alloc.sby checks nk_rtr_alloc in a harness that stands in for the five
input ports and the output VC state. Every input VC shows the flit at its
front until it is popped, with the age rule of Subsection 3.2. A packet keeps
its route from head to tail. Arrivals, flit types, routes and arrival ages
are otherwise free. An output VC is busy from its VC grant until its tail
moves, as in nk_rtr_out. Credits are free, except that the credit of the
output VC that the followed packet holds stays once it has come, because no
other packet sends on that VC. That credit rule is asserted in the mesh
testbench, not proved. Task inputs5 lets flits arrive on every input, and
task inputs3 on inputs 0 to 2 only, with every output and VC kept. The
properties are proved by k-induction to depth 3 and are listed in the
following table.

=====================  =====================================================================
Property               Statement
=====================  =====================================================================
VC wait                A head whose output VC is free with a credit loses it at most 67
                       times. At age 63 each loss goes to a saturated head nearer the
                       pointer of that output VC's arbiter, which then moves past it, so the
                       losses at age 63 and the distance from that pointer add up to at
                       most four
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
Picked run             A saturated allocated flit with a credit stays its input's pick
                       without moving for at most 11 cycles in a row. In every such cycle
                       twice its distance from the output's pointer, plus the free output
                       VCs of that output beside its own, falls by at least one
Speculative grant      An output grant that moves nothing went to an unallocated head that
                       lost its VC in the same cycle, and that output VC is busy in the next
                       cycle
Moves                  A move takes the flit popped from one input VC to the output that its
                       route names, on the output VC of the same {vnet, vc}. Every pop is
                       taken by exactly one output
Ownership              A VC grant marks exactly the output VC of the granted head's route,
                       and only the input VC that holds an output VC moves on it, so packets
                       never interleave on an output VC
=====================  =====================================================================

A copy of nk_rtr_alloc whose VC requests ignore whether the output VC is
free fails the VC eligibility lemma in step 3. The VC bound of interface
Section 6.8 is the VC wait property. The switch bound is composed from the
Age phase, Input stage and Picked run properties as follows.

* An allocated flit waits at most 63 cycles with a credit before its age
  saturates (Age phase), then T(3) = 592, where T(k) bounds the wait of a
  saturated flit with k VCs of its input nearer the pointer.
* While it is picked it moves within 11 cycles (Picked run). A VC nearer the
  pointer takes the pick at most five times as an unallocated head (four VC
  losses at age 63 and its win, VC wait) and once as an allocated flit,
  which lasts its own wait plus the cycle it moves. After it moves it ranks
  behind the followed flit (Input stage).
* Hence T(0) = 11 and T(k) = 11 (1 + 6k) + sum over the nearer VCs of
  (6 + T(j)), with j = 0 to k - 1, which gives 94, 260 and 592.

The steps of the last two items other than the Picked run are by hand. A
direct proof of a saturated switch wait bound on the whole allocator did not
finish: abc pdr ran for more than ten minutes without a result, and abc bmc3
found a saturated wait of 12 cycles at depth 15 and did not get past depth 18
in four minutes. nk_rtr_alloc_chk asserts the VC wait, the Picked run and the
switch bound for every input VC of every router in the mesh testbench and the
cluster testbench (at most 67, 11 and 655 cycles).

3.4 Router order and deadlock freedom
-------------------------------------

Per-VC ordering through one router follows from Subsections 3.2 and 3.3. An
input VC is a FIFO, every pop is moved to the output that the XY route of its
packet names on the same {vnet, vc}, and an output VC carries one packet from
its head to its tail. nk_rtr_out then registers the moved flit twice without
reordering. That last step, and the whole chain from input link to output
link, are checked in simulation by nk_rtr_order_chk, which keeps a queue per
input VC and compares every flit on an output link with the front of the
input VC that the switch granted two cycles earlier. A proof of the whole
router with tagged flits (nk_rtr_order.sby) was tried. abc bmc3 checked 18
steps (9 clock cycles) in 22 minutes with no counterexample and was stopped
there, and no unbounded run finished. It is not part of make formal.

Deadlock freedom of the mesh is argued, not proved by a tool, from four
facts. Routing is XY (Subsection 3.2) and a flit keeps its {vnet, vc} from
link to link (Subsection 3.3), so the channels of one VC depend on each other
only along XY paths, which form no cycle. The only turns from a column back
into a row lead out of the mesh through an edge port, to nk_axi, nk_part or
nk_lhm, which are taken to consume what they receive (not checked here).
Requests and responses use separate virtual networks, and a response always
drains because nk_ni reserves its buffer space before the request is sent
(not checked here either). A flit whose output VC has a credit leaves within
the wait bounds of Subsection 3.3.

3.5 Bank arbitration
--------------------

nk_smem_arb.sby checks nk_smem_arb as it is. The harness models each bank's
pipeline: a granted word may hold its row in the next cycle and take the port
for its write back in the cycle after. Rows are cut to their low bit, which
keeps every same-row and different-row case of the hazard check. The weights,
the own partition and the followed request (the victim) are registers without
reset that keep their value, so the solver picks them once per run, every
weight from 0 to 255 included. A request costs one bank cycle per word and
two per read-modify-write word, the core names one bank and a refill all
eight, and every source carries a free operation. The vector port and the
home queues may send writes with a zero mask, which name no bank (interface
Section 8.8). A request keeps its fields, operation included, from its first
cycle as a source until it is granted, and, as interface Section 8.9 allows,
any source other than the victim may stop being a source and come back. The
tasks are listed in the following table.

===============  =====================  ===========================================================
Task             Method                 Statement
===============  =====================  ===========================================================
turns            abc pdr                A request that stays a source overlaps at most four turns
                                        of each partition, the one in progress included
bound_grants     k-induction, depth 1   In a turn the first source waits at most two cycles in a
                                        row for a hazard and is granted at most 16 x W times
bound_turn       k-induction, depth 1   A turn lasts at most 48 x W cycles
bound_wait       k-induction, depth 1   The victim waits at most
                                        192 x (W(0) + W(1) + W(2) + W(3)) cycles
bound_reach      cover, depth 12        A wait that goes on after a turn of the current
                                        partition has ended is reachable under the
                                        assumptions of bound_wait
amo              abc pdr                At most one granted source carries an AMO in a cycle
lasso_withdraw   abc bmc3, depth 12     No reachable state comes back with the victim still
                                        waiting, with home queues that withdraw and come back
lasso_zero_cost  abc bmc3, depth 12     The same, with a stream of zero-mask writes from the
                                        vector port
lasso_reach      cover, depth 12        A victim that still waits three cycles after the state
                                        copy of the lasso searches is reachable in the
                                        environment they share
===============  =====================  ===========================================================

The bound of interface Section 8.9 is proved in four parts on the same
harness. Task turns cuts the arbiter's credit (credit_left) to a free value
in every cycle, so a turn may end at any grant of its first source, and the
four turns then hold for any credit and so for every weight. A turn runs
from one cycle of rotate to the next. The three bound tasks prove the
following invariants in order, with smtbmc and bitwuzla, each task taking
those of the task before it, and task bound_wait also the four turns, as
assumptions. A property proved on the same harness, or on one with more
freedom such as the cut credit of task turns, holds in every reachable state,
so its assumption removes none.

* bound_grants: the credit left, before the charges of the cycle, is at most
  16 x W of the current partition less the first source's grants in the
  turn, and never below -2,048, so the turn grants its first source at most
  16 x W times. The first source waits at most two cycles in a row, because
  no bank is granted or held after such a wait.
* bound_turn: the cycles of the turn are at most three times those grants
  plus the first source's hazard waits in a row, so below 48 x W.
* bound_wait: each partition starts a wait of the victim with a budget of
  4 x 48 x W(p) cycles, and every cycle of the wait is taken from the budget
  of the current partition. A partition that is not current holds at least
  48 x W(p) for each of its turns still to come, and the current one also
  the rest of its turn, so the budget of the current partition never runs
  out and the wait is at most the sum of the budgets. This task cuts rotate
  and the grants to free values, which the turn length and the four turns
  constrain, so the arbiter's grant logic drops out of the induction.

A copy of nk_smem_arb in which a grant that reaches no word costs nothing,
the fault behind the second lasso below, fails bound_grants in step 3 when
the task is run to depth 20. The sum is made by the harness, which takes
every cycle of the wait from one budget, and is not asserted as a count. An assertion of the wait count
against the sum of 48 x W(p) over the turns that ended, plus the cycles of
the turn in progress, gave no result in runs of four to nine minutes with
yices, bitwuzla and abc pdr on the loaded machine, and was replaced by the
budgets.

The two lasso searches reproduce the starvation found on the arbiter before
the head-wait and minimum-charge rules of interface Section 8.9. On that
arbiter each reached a lasso in step 5: a turn that never ended while its
first source changed every cycle and met a hazard left by an uncharged grant
of another partition, and a turn kept open by grants of zero-mask writes that
cost nothing. On the present arbiter neither is reached within 12 cycles.

Each search asserts that the copied state does not come back, and abc bmc3
checks that assertion for 12 cycles. This is the same bound as a cover
search by smtbmc with yices, which found no lasso either and took about
three times the CPU time (221 and 249 s against 67 and 64 s). An assertion
that fires on a victim still waiting three cycles after the copy, put in
place of the lasso condition in a copy of the harness, failed in step 5 under
abc bmc3, so the assertion is not vacuous.

nk_smem_arb_bound_chk asserts, for every source, the wait bound for a
request that stays a source with the same fields (restarted when the weights
or the own partition change), the four-turn limit for waits during which no
other source withdraws, the turn length, the grants of the first source in a
turn and its hazard wait in a row (for turns in which the weights do not
change), and the AMO rule. Its bind is dv/sva/smem/nk_smem_arb_bound_bind.sv.
All of them run in test-smem and in the cluster testbench.

3.6 Partition table commit
--------------------------

nk_part_commit.sby checks nk_part_commit as it is, with the table writes of
the configuration port free. Sixteen tiles and nk_lhm are modelled as
requesters that issue accesses and complete them in any order. A requester
raises held only while hold is high and it has nothing outstanding, and once
it has raised held it issues nothing until hold falls. It may see hold late,
so it can still issue after hold rises. Every consumer registers the
configuration bus once (Section 11.1). The harness follows one access of one
requester from its issue to its completion, and one bit of the bus. The
properties are listed in the following table.

==================  =========================================================================
Property            Statement
==================  =========================================================================
Old table           An access completes under the table it was checked under: the
                    requester's partition and every bit of that partition's block, as the
                    consumers see them, do not change between its issue and its completion
Bus changes         A bit of the bus changes only while a commit is in progress
Release             A hold falls only after the bus has been still for two cycles, so every
                    consumer holds the new table, and a tile's hold only after an
                    instruction cache invalidate for that tile in the same commit
Settings that move  No block of the active or the shadow table holds AXI_QUOTA 0, or an
                    enabled mesh or tile-port bucket whose rate is 0
==================  =========================================================================

The properties are proved by k-induction to depth 5. The induction closes
over four steps, at depth 12 as at depth 5, so the shorter base case proves
the same. The task reach shows a
commit that changes the followed bit and releases its holds while the
followed access of a requester that is not involved stays outstanding, and
an access issued after hold rose that completes before the copy. At the
earlier depth of 12, with the wait for held removed from a copy of
nk_part_commit, the proof failed, and without the lemmas the Old table
property failed in step 5. Neither copy was run at depth 5.
With the write legalization removed from a copy of nk_part_commit, the
Settings that move property failed in step 2. nk_part_commit_chk asserts
the Release and Settings that move properties (the latter on the active
table) in test-part and in the cluster testbench, and nk_part_chk asserts that the bus changes only during a
commit and that the copy waits for held.

3.7 Results
-----------

The results and run times of every proof are listed in the following table,
with the checkers that assert the same properties in simulation. The
nk_smem_arb lines come from one run of make formal-smem, the nk_rtr_alloc
lines from single runs of their sby tasks as make formal starts them, and the
nk_rtr_arb and nk_rtr_input lines from an earlier run of make formal-ci on
the same RTL and harnesses, and the nk_part_commit lines from one run of make
formal-part. The machine was shared with other
builds (load average 24 to 40 on eight cores), so the wall times are two to
seven times the CPU times, and the CPU times are the better measure.

=============================  ======================  =========  =========  ========  ==================================
Proof (sby file, task)         Method                  Wall       CPU        Result    SVA in simulation
=============================  ======================  =========  =========  ========  ==================================
nk_rtr_arb inputs4             abc pdr                 4 s        1 s        proved    nk_rtr_arb_chk, except the wait in
                                                                                       a row, which nk_rtr_alloc_chk
                                                                                       bounds for the whole allocator
nk_rtr_arb ports5              abc pdr                 84 s       29 s       proved    as above
nk_rtr_arb shared5             abc pdr                 89 s       32 s       proved    as above
nk_rtr_alloc inputs5           k-induction, depth 3    1,497 s    498 s      proved    nk_rtr_alloc_chk (VC wait, picked
                                                                                       run, switch bound), nk_rtr_chk
                                                                                       (ownership), nk_rtr_order_chk
                                                                                       (moves). The age, input and output
                                                                                       stage and speculative grant lemmas
                                                                                       have no checker of their own
nk_rtr_alloc inputs3           k-induction, depth 3    965 s      148 s      proved    as above
nk_rtr_input prove             k-induction, depth 4    395 s      124 s      proved    nk_rtr_order_chk (order, route),
                                                                                       nk_rtr_input_chk (front, age)
nk_rtr_input reach             cover, depth 40         54 s       20 s       reached   none needed
nk_smem_arb turns              abc pdr                 97 s       48 s       proved    nk_smem_arb_bound_chk, for waits
                                                                                       with no other source withdrawing
nk_smem_arb bound_grants       k-induction, depth 1    10 s       4 s        proved    nk_smem_arb_bound_chk (grants in a
                                                                                       turn, hazard wait in a row)
nk_smem_arb bound_turn         k-induction, depth 1    8 s        4 s        proved    nk_smem_arb_bound_chk (turn
                                                                                       length)
nk_smem_arb bound_wait         k-induction, depth 1    16 s       8 s        proved    nk_smem_arb_bound_chk (wait bound)
nk_smem_arb bound_reach        cover, depth 12         6 s        2 s        reached   none needed
nk_smem_arb amo                abc pdr                 15 s       6 s        proved    nk_smem_arb_bound_chk (AMO rule)
nk_smem_arb lasso_withdraw     abc bmc3, depth 12      288 s      131 s      no lasso  nk_smem_arb_bound_chk (wait bound)
nk_smem_arb lasso_zero_cost    abc bmc3, depth 12      155 s      68 s       no lasso  nk_smem_arb_bound_chk (wait bound)
nk_smem_arb lasso_reach        cover, depth 12         10 s       4 s        reached   none needed
nk_part_commit prove           k-induction, depth 5    31 s       33 s       proved    nk_part_commit_chk (release,
                                                                                       settings that move),
                                                                                       nk_part_chk (bus changes, copy
                                                                                       after held). The old table
                                                                                       property needs the tiles and is
                                                                                       not asserted on its own
nk_part_commit reach           cover, depth 16         22 s       16 s       reached   none needed
=============================  ======================  =========  =========  ========  ==================================

The CPU times of the proofs that make formal-ci runs add up to 678 s. It
starts three at a time, longest first, so on eight free cores it should take
about a third of that, some four minutes, with nk_rtr_alloc inputs3 the
longest at 148 s. A whole run of make formal-ci was started on the shared
machine and stopped during its first proof, so the figure has not been
measured. make formal adds nk_rtr_alloc inputs5.

Three tasks of the last release were dropped. first_source is replaced by
bound_grants, which proves its two statements for every weight by induction
in 4 s instead of 326 s of abc pdr for weights 0 and 1. turn_length (no
result in 40 minutes of abc pdr) is replaced by bound_turn. The nk_rtr_alloc
run of the whole allocator is now task inputs5. nk_rtr_order.sby is not run
by make formal (Subsection 3.4).

4 Lane health monitor on the cluster
====================================

The monitor is tested at the top level through its ports only: the clock
controller, the temperature sensor and lane wear-out are testbench models
(dv/tb/nk_tb_clkctl.sv, nk_tb_temp.sv, nk_tb_wear.sv), and the safety
partition's software in each program reads the history ring and takes the
monitor's interrupts. The models, plusargs and scenarios are described in
Section 7 of the document Nootka-MC Top-Level Verification (dv/tb). Every
run is also a cluster check, so the retire streams and the final memory are
compared with the model, which has no nk_lhm, and must agree.

The scenarios of make lhm-top are listed in the following table. All but
reset_visit were run on the present build. reset_visit was last run on an
earlier build that left the bound checker nk_tile_fence_chk out (it then
stopped every run at its second cycle after reset), and its figures are
from that run.

=============  ======  =================================================================
Scenario       Result  Run
=============  ======  =================================================================
fast_fail      Pass    11,320 cycles, five visits of the worn lane with a passing retest
fence_kernel   Pass    63,892 cycles, one fence during the kernels, one interrupt
spare_bad      Pass    8,167 cycles, UNUSABLE then WORN, SPARE_BAD and EXHAUSTED
hist_ring      Pass    49,935 cycles, overflow and 400 entries read
reload         Pass    47,801 cycles, register expectations and the refused writes
reset_visit    Pass    21,755 cycles, reset at cycle 6,000 at a fast step, 15 visits
                       after it (earlier build)
untested_irq   Pass    20,485 cycles, five reports with UT_IE set, UNTESTED taken by the
                       safety hart and cleared, irq_o raised two to five times and low
                       at the end
count_restart  Pass    12,206 cycles, PAT_COUNT one less written during the check,
                       REPO_STATUS MISMATCH at pattern 0, no visit
count_again    Pass    11,473 cycles, the image count written again during the check,
                       REPO_STATUS OK, 20 passes read from the ring
=============  ======  =================================================================

The three scenarios added last were run alone on the present build. On the
build before the UNTESTED interrupt, untested_irq fails with code 4 (no
interrupt taken). The other scenarios were not run again after the safety
handler of dv/sw/nk_lhm_test.h began to clear bit 5 as well.

The FIR kernel was run by make lhm-fir with the monitor off and with the
shortest setup (TICK 0, interval bounds 0, the other registers at their
reset values, step 8), on a build with every bound checker. Both runs
passed against the model, and the monitor made 162 visits, 3 of them
skipped. The figures are listed in the following table.

================================  ==========================  ==================
Figure                            Result                      Target
================================  ==========================  ==================
MAC rate, monitor off             210.3 MAC/cycle (82.2%)     80% of 256
MAC rate, shortest interval       210.3 MAC/cycle (82.2%)     None
Rate lost to the monitor          0.00%                       At most 1%
================================  ==========================  ==================

Both targets are met. The kernel is the one of interface Section 10.5, in
which even taps form their operand with vslide1down.vx and odd taps with
vle16.v. The measured span runs from the first hart's start to the last
hart's end, and it is 2,493 cycles in both runs, as is every hart's own
span, because a lane test starts only while nk_vseq holds no instruction
and yields to one that arrives. An earlier FIR schedule and RTL lost 1.00%
(168.3 against 170.0 MACs per cycle), all of it in a later start of hart
15.

make lhm-equiv is part of make test. It runs the programs of
dv/tests/cases/lhm/equiv_programs.txt, and make lhm-equiv-all in the
release run every test program, with the aggressive setup and three times
the normal watchdog, and a program fails
it unless the run passes against the model. A program whose cluster check
is listed in dv/tests/cases/known_issues.txt is reported as known when it
fails here too. Those programs start first, because most of them run to
the watchdog.

An earlier build, which left nk_tile_fence_chk out, ran all 82 programs of
that time with the aggressive setup: 52 passed and the other 30 failed as
they did with the monitor off. On the present build 13 programs were run
with the aggressive setup and all passed: amo_share, axi_quota,
commit_window, dram_share, fir, isa_alu, lrsc_window, part_block,
random_alu_kelp, random_mem_harbor, svc_share_bank, vec_chain_remote and
vec_unit_stride. The whole target was not run on the present build. The
time of twelve of them (all but part_block) is listed in the following
table, against their cluster checks in make test-top, which ran earlier
on the same machine under a lighter load.

========================================  ==================  ==================
Figure                                    Monitor aggressive  Monitor off
========================================  ==================  ==================
Cycles                                    372,575             328,381
CPU time                                  1,630 s             806 s
Wall time, two runs at once, load 20-27   46 min              not measured
========================================  ==================  ==================

The monitor lengthens the runs by 13% in cycles, because a vector
operation waits for a test in progress.

On the present RTL the whole target ran with SIM_JOBS=6 in 2,058 seconds
of wall time: 80 programs passed with the aggressive setup, and the 10
programs whose cluster check is listed in dv/tests/cases/known_issues.txt
were not run with the monitor, because they have no passing run with the
monitor off to agree with. They are reported as known.

5 Partition service targets
===========================

5.1 Shares and victim latency
-----------------------------

The fairness and victim latency targets are measured by make svc with the
programming of Section 11.8 of the specification, with the DRAM slave at
its default timing (ready in 70% of cycles, 4 to 60 cycles of latency, 15%
of response cycles idle). Shares are taken per 4,096-cycle window, in
windows 3 to 10. In the bank scenario the share is counted from the words
that tile 5's banks read from the target area for each partition
(testbench +bank_log), and the reads that the program credits are printed
beside it. In the AXI scenario the share is counted from the credited
reads. Every run also passed its comparison with the model (no mismatch,
tohost 1). The figures of this subsection and the next were measured on
the present RTL by make svc, the shares by its two share runs alone (make
svc SVC_RUNS="share-bank:svc_share_bank share-axi:svc_share_axi") after
svc_share_bank last changed. They are listed in the following table.

===============================  =====================================================  ==========
Figure                           Result                                                 Target
===============================  =====================================================  ==========
Shares, bank scenario, bank      p0 0.398 to 0.400, p1 0.300 to 0.302, p2 0.200 to       5%
words                            0.202, p3 0.099 to 0.100; worst deviation 0.9%
Shares, bank scenario, reads     p0 0.395 to 0.404, p1 0.299 to 0.304, p2 0.194 to       not judged
credited by the program          0.206, p3 0.095 to 0.107; worst deviation 7.1%
Shares, AXI scenario             p0 0.390 to 0.394, p1 0.301 to 0.303, p2 0.201 to       5%
                                 0.205, p3 0.101 to 0.103; worst deviation 2.6%
Victim worst latency, bank       94 cycles unloaded, 97 loaded, ratio 1.03              2
Victim worst latency, DRAM       141 cycles unloaded, 141 loaded, ratio 1.00            2
===============================  =====================================================  ==========

Both share targets and both latency targets are met. In the bank scenario
p3 receives 672 words in every window, 98.4% of the 683 that its rate
allows. The credited reads scatter more (p3 80 to 90 reads a window),
because a window boundary splits the credit of a load in proportion to
time, which is off by up to one read per hart and window. In the AXI
scenario each partition is served at 94% to 99% of its programmed rate (p0
94% to 96%, p1 97% to 98%, p2 and p3 98% to 99%), so the partition with the
highest rate loses most and p3 ends up above its share. The mean victim
latency is 91.3 cycles unloaded and 91.8 loaded in tile memory, and 112.4
and 113.7 cycles in DRAM.

The share program of both scenarios (svc_share_bank) runs window_end, the
routine that closes a window, once before its loads. Without that, its
first call at the start of window 3 missed the instruction cache. The
refill is a DRAM read, charged to the partition's own mesh bucket and
queued at the NI behind the hart's block reads, and it held hart 12 for 817
cycles. On the same RTL the bank scenario then gave p3 608 words in window
3 against 672 in every later window, a share of 0.093 and a deviation of
7.4%, while windows 4 to 10 stayed within 0.9%.

5.2 Byte stores against block reads
-----------------------------------

svc_share_bytes, also run by make svc, checks that the regulators charge
flits rather than bytes. Partition 2 sends byte stores to tile 5 and
partition 3 reads 64-byte blocks of it, both with MESH_RATE 0x18 and
WEIGHT 2. A byte store costs two flits and a block read six (Section 9.10
of the specification), so the two partitions must each take half of the
flits. The flits are counted from tile 5's bank log, each access weighted
by its charge, and the share is judged against the 5% of the fairness
target. The results are listed in the following table.

=================================  ==========================================  ==========
Figure                             Result                                      Target
=================================  ==========================================  ==========
Flit shares, windows 3 to 10       p2 0.500, p3 0.500 in every window          5%
Flits served a window              1,536 for each partition, 1.000 of the      not judged
                                   programmed 1,536
=================================  ==========================================  ==========

5.3 Commit under traffic
------------------------

part_commit_stores commits a table that takes a region away from partition
1 while its vector and posted stores to the region are in flight. Partition
2 is not involved, and its harts 8 and 10 read tile 9 and DRAM throughout.
make svc reads their worst latencies before the commit and while it runs,
and the program itself fails if a latency during the commit exceeds twice
the one before. Each of the two harts writes its figures to DRAM only once
both have ended their measurement. Its four stores go to one 64-byte block,
which nk_axi issues one write after another. Before the program waited for
both harts, a DRAM read of the other hart queued behind those writes
(Section 12.2 of the specification) and took 195 cycles against 97 before
the commit with the make test-top seed, although no aggressor traffic was
involved. The results were measured by make svc
SVC_RUNS=commit:part_commit_stores, which runs that scenario alone, after
the program last changed, and they are listed in the following table.

======================  ================  ================  ==========
Figure                  Before commit     During commit     Limit
======================  ================  ================  ==========
Hart 8, tile 9 read     33 cycles         34 cycles         2x
Hart 8, DRAM read       86 cycles         79 cycles         2x
Hart 10, tile 9 read    33 cycles         33 cycles         2x
Hart 10, DRAM read      100 cycles        101 cycles        2x
======================  ================  ================  ==========

The worst ratio is 1.03. The program also passed its own check with the
make test-top seed and with testbench seeds 1 and 2
(+verilator+seed+N), each giving the figures above.

5.4 Partition programs on the cluster
-------------------------------------

The partition programs were run by make test-top on the present RTL. Each
runs on the model with bank reordering and co-simulation checks and on the
cluster, and none of them is compared with QEMU. The results are listed in
the following table. The four part_axi_ids programs run against a DRAM
slave that answers after 400 to 900 cycles in random order and require 64
bursts outstanding at some point.

====================  ========  ==========================================================  ======
Program               Cycles    Content                                                     Result
====================  ========  ==========================================================  ======
part_block            16,818    Blocked scalar, AMO, LR/SC, fetch and vector accesses       Pass
                                trap and leave memory unchanged
part_lrsc_home        8,644     LR/SC races of a home hart and two remote partitions on a   Pass
                                shared page
part_commit_stores    32,303    Commit with vector stores, posted stores and AMOs in        Pass
                                flight
part_commit_posted    34,140    Commit inside a stream of 48 regulated posted stores        Pass
part_axi_ids          58,684    Quotas 4, 12, 20, 28, one partition per row                 Pass
part_axi_ids_spread   43,645    Quotas 4, 12, 20, 28, partitions of 1, 3, 5 and 7 tiles     Pass
part_axi_ids_even     39,796    Quota 16 each, one partition per row                        Pass
part_axi_ids_61       62,430    Quotas 61, 1, 1, 1, one partition per row, strided reads    Fail
====================  ========  ==========================================================  ======

part_axi_ids, part_axi_ids_spread and part_axi_ids_even each reach 64
bursts outstanding with their make test-top seeds and match the model in
every byte. In part_axi_ids the quota of 28 for partition 3 is filled only
when its four harts hold seven vector writes each at the same time (Section
8.4 of the specification). part_axi_ids_spread places partitions 0 and 1 in
row 0 and partitions 2 and 3 in row 2, all on VC level 0, where under
Section 12.3 of the specification a partition at its quota stops the other
partition of its level at the row's ejection buffer, so its 64 bursts
depend on the run's timing rather than on a promise of the specification.

part_axi_ids_61 runs the four harts of partition 0 and one hart of each
other row, each reading its own area with strided loads of 64 elements,
one per 64-byte block. It reaches at most 21 bursts outstanding, so
partition 0 never holds its 61 IDs, and every byte matches the model. A hart
keeps at most four element reads of a strided access outstanding (Sections
8.4 and 10.9 of the specification), so the four harts of partition 0 hold at
most 20 IDs with one instruction refill each. The program was run with the
make test-top seed and is listed as a known failure.

6 Line and branch coverage
==========================

Line and branch coverage of the RTL and the cover points of the test plan
are collected by make cover-cluster, a suite of make test. Two kinds of
build carry Verilator coverage. The unit testbenches of nk_rtr, nk_ni,
nk_smem, nk_axi, nk_part, nk_core, the lane array and nk_lhm are built with
``--coverage-line`` (switch COVER, on by default), and each run writes its
data file into build/cover/unit/UNIT. The suite builds a second cluster
testbench in build/cover/top with ``--coverage-line --coverage-user``, the
cover points of dv/cover/nk_cover_points.sv and its own simulation loop
(dv/cover/nk_cover_main.cpp). The shared cluster build, which make
test-top, lhm-top, lhm-equiv, the target measurements and the planted
faults use, is made without coverage (switch COVER_TOP at 0), with a
Verilator command that holds no coverage option, so those runs keep their
speed.
dv/cover/cover.vlt turns line coverage off for the testbenches, monitors
and bound checkers and for the clock gate model.

make cover-cluster runs each program of dv/cover/ci_programs.txt as its
cluster check, with the seed, watchdog and plusargs of make test-top, and
each ``lhm:`` entry as the monitor scenario of make lhm-top. A run that ends
normally writes NAME.KIND.dat beside its output. A failing run ends in
$fatal and leaves no data. dv/cover/rtl_coverage.py then merges the data of
every run with that of the unit testbenches (``verilator_coverage
--write``), annotates the sources into build/cover/cover-cluster/report,
applies the exclusions and prints the figures of each unit, the whole RTL
and the cover points. Inside make test the program runs start with the
other suites, and the report waits for the unit suites, whose data it
merges.

make cover-all, a step of the release run, runs the unit testbenches again,
then every program and every monitor scenario on the instrumented cluster,
and reports in the same way into build/cover/cover-all.

6.1 Figures
-----------

Points are merged over every instance of a module, so a point counts as
covered when any tile, lane or router reached it. The unit of a point is
taken from its file, as listed in the following table.

===========  ==========================================================
Unit         Files
===========  ==========================================================
nk_core      rtl/core
nk_vseq      rtl/vec/nk_vseq*
nk_lane      rtl/vec/nk_lane* and the lane functions rtl/include/nk_lane*
nk_xlane     rtl/vec/nk_xlane*
nk_vlsu      rtl/vec/nk_vlsu*
nk_smem      rtl/smem
nk_ni        rtl/ni
nk_rtr       rtl/rtr
nk_axi       rtl/axi
nk_part      rtl/part
nk_lhm       rtl/lhm
top          rtl/top (nk_tile and nk_cluster)
common       rtl/common
===========  ==========================================================

The figures are defined in the following table. The target of the
requirements is 90% of lines and 90% of branches, and it is applied to each
unit and to the whole RTL.

=========  =====================================================================
Figure     Definition
=========  =====================================================================
Lines      Source lines that carry a statement point, counted as covered when
           every point whose line list holds the line was reached
Branches   Arms of every if, case and conditional operator (Verilator's
           v_branch points and the case and elsif points of v_line), each
           counted as covered when it was reached
=========  =====================================================================

Each unit, the whole RTL and each cover point is one check. A figure below
the target or a cover point that was never reached fails its check, unless
dv/tests/cases/known_issues.txt lists it as SUITE:NAME (cover-cluster:nk_vseq,
cover-all:all), in which case it is reported as KNOWN and counted neither
way. A failing run fails the suite unless its check is listed there, as for
make test-top. The report also fails when a passing run has no data file, a
unit folder holds none, verilator_coverage cannot merge, a line of the data
or of the exclusion list cannot be parsed, a point lies in a file that no
unit claims and no exclusion covers, a unit has no point, a cover point of
the test plan is missing from the data, or a line exclusion matches no
point. The last line gives the checks passed and failed.

6.2 Cover points
----------------

The corner cases of the test plan (Subsection 2.5) are counted by the
cluster testbench in every run. In the instrumented build
dv/cover/nk_cover_points.sv, bound into nk_tb_top, turns each count into a
``cover property`` that is hit in every cycle in which the count rises. The
report reads the hits from the merged data file, because get_coverage()
returns 0 in Verilator. The points and the runs of dv/cover/ci_programs.txt
that reach them are listed in the following table, with the hits of the
last make cover-cluster run.

==============================  ==================  ====
Cover point                     Run                 Hits
==============================  ==================  ====
lrsc_two_partitions             part_lrsc_home      30
indexed_store_vstart_resume     vec_addr_wrap and   2
                                vec_misaligned
lane_fence_chained_kernel       lhm:fence_kernel    1
commit_under_traffic            commit_traffic      2
axi_ids_exhausted_out_of_order  part_axi_ids_even   205
==============================  ==================  ====

The counts that the testbench prints, and dv/tb/cover_report.py sums, are
events, and a cover point counts cycles, so the two agree where no two
events share a cycle (part_lrsc_home prints 30 races and its point has 30
hits).

6.3 Exclusions
--------------

dv/cover/exclusions.txt holds every exclusion with its reason, one a line,
as a file glob, the text of the source line or ``*`` for the whole file,
and the reason. Matching by text keeps an exclusion on its line when code
above it moves. The present entries are listed in the following table. No
line of the RTL is excluded.

=========================  ==========================================================
Files                      Reason
=========================  ==========================================================
dv/*                       Testbench, model glue and checkers, not instrumented for
                           lines; the cover properties of the bound checkers, which
                           --coverage-user counts, are not part of the test plan
rtl/sim/*                  Models of the ASAP7 fakeram and fakeregfile macros, which
                           layout replaces with the macros
\*/Vnk_tile/nk_tile.sv     Wrapper that Verilator writes for the nk_tile hierarchical
                           block
rtl/common/nk_clk_gate.v   Latch model of the ICG cell that synthesis instantiates
                           instead; not instrumented, because its counters, run at
                           every edge of every gate, made the cluster runs about 1.7
                           times as long
=========================  ==========================================================

6.4 Cost
--------

The instrumented cluster build writes the counts before the final blocks
run, because the final block of each nk_tile hierarchical block deletes the
tile's model, counters included. Its code that runs once is compiled at -O0,
because gcc took about 13 minutes at -O1 on the file that registers the
tile's coverage points. The costs of make cover-cluster were measured with
JOBS=2 and SIM_JOBS=2 on the eight-core machine shared with other work, and
are listed in the following table.

==================================================  ===========  ==========  ============
Step                                                Wall time    CPU time    Load average
==================================================  ===========  ==========  ============
Instrumented cluster build, ccache cold             9.5 min      632 s       15 to 20
(CCACHE_RECACHE)
Instrumented cluster build, ccache warm (object     1.9 min      112 s       10 to 15
folder removed, Verilator run again)
The 16 runs of dv/cover/ci_programs.txt and the     23.2 min     1,596 s     8 to 10
report (make cover-cluster, build up to date)
Report alone (merge, annotate, figures) of 81       2.9 s        2.8 s       about 10
data files
==================================================  ===========  ==========  ============

The monitor scenario runs on one of the SIM_JOBS simulations
(COVER_LHM_JOBS) beside the programs on the others, because fence_kernel
alone takes about a fifth of the CPU time. The runs of the list are given in
the following table, with their cycles and CPU seconds in the run of the
table above and the coverage points that no other run and no unit
testbench reaches.

=========================  ========  =======  ===========
Run                        Cycles    CPU s    Own points
=========================  ========  =======  ===========
part_lrsc_home             8,575     34.3     1
vec_addr_wrap              6,917     35.6     0
commit_traffic             16,329    70.9     0
part_axi_ids_even          39,130    190.6    0
lhm:fence_kernel           63,554    332.0    4
vec_arith                  18,679    118.8    27
vec_fixed                  36,764    152.7    16
vec_sub_corners            3,832     21.6     14
vec_sub_illegal            7,178     40.2     10
vec_overlap_linkend        13,796    90.2     8
vec_slide                  30,794    159.3    6
vec_ord_vector             13,902    87.4     4
vec_strided_indexed        12,971    85.3     2
vec_misaligned             8,989     59.3     2
vec_overlap_index_fault    8,733     56.9     1
bus_error                  1,613     13.6     1
Total                      291,756   1,558.7  96
=========================  ========  =======  ===========

vec_addr_wrap, commit_traffic and part_axi_ids_even are in the list for
their cover points. An earlier make cover-cluster-runs of the same list,
at a load average of 4 to 30, took 17.4 minutes and 1,325 CPU seconds, so
the CPU time of the runs varies by about a fifth with the load of the
machine.

The unit testbenches were built with coverage and run one at a time with
JOBS=2. The costs are listed in the following table. Only the router mesh
was also built without coverage.

========  ====================  ====================  ============
Unit      Build wall time       Build CPU time        Run CPU time
========  ====================  ====================  ============
nk_lhm    38 s                  73 s                  1.2 s
nk_smem   40 s                  67 s                  0.5 s
nk_ni     38 s                  63 s                  1.3 s
nk_axi    47 s                  76 s                  1.1 s
nk_part   49 s                  74 s                  0.1 s
nk_core   96 s                  150 s                 38 s
lane      209 s                 357 s                 47 s
nk_rtr    941 s                 1,665 s               26 s
========  ====================  ====================  ============

The router mesh testbench was also built without coverage in a separate
folder (make build-rtr COVER=0 BUILD=build/nocov, with CCACHE_RECACHE) in
626 s of wall time and 809 s of CPU time, so coverage adds about 860 CPU
seconds to the builds of make test through that testbench alone. Its
instrumented build found no entry of its own in the compiler cache. The
other unit builds were not measured without coverage.

The simulation cost was measured on four programs with their make test-top
seeds, run on the shared build and then on the instrumented one, each pair
at a load average of 7 to 8. The CPU seconds are listed in the following
table.

===================  ========  ============  =============
Program              Cycles    No coverage   Instrumented
===================  ========  ============  =============
part_lrsc_home       8,575     29.1          42.8
commit_traffic       16,329    56.0          85.3
vec_arith            18,679    57.8          88.0
vec_fixed            36,764    120.8         162.4
===================  ========  ============  =============

The instrumented runs therefore take 1.3 to 1.5 times as long. The CPU
time of one run also varies with the load of the machine, by up to a factor
of 1.8 (commit_traffic took 65 s to 118 s in four instrumented runs).
Expression coverage (``--coverage-expr``) adds about 60,000 points
per tile, and its build on an earlier RTL was stopped after gcc had spent 54
minutes on one file, so it is not collected.

6.5 Results
-----------

The figures of the last make cover-cluster run are listed in the following
table. It merged 81 data files: 16 from the runs of dv/cover/ci_programs.txt,
all of which passed, and 65 from the unit testbenches, which make test-rtr,
test-ni, test-smem, test-axi, test-part, test-core, test-lane and test-lhm
wrote when they were run before it, one at a time, with coverage. Each of
those suites passed. make cover-all and a whole make test with
cover-cluster have not been run.

===========  ==================  ==================  =======
Unit         Lines               Branches            Verdict
===========  ==================  ==================  =======
nk_core      1,139 of 1,199      547 of 571          Pass
             (95.0%)             (95.8%)
nk_vseq      1,563 of 1,576      636 of 645          Pass
             (99.2%)             (98.6%)
nk_lane      1,178 of 1,196      596 of 606          Pass
             (98.5%)             (98.3%)
nk_xlane     558 of 562          245 of 249          Pass
             (99.3%)             (98.4%)
nk_vlsu      986 of 997          396 of 401          Pass
             (98.9%)             (98.8%)
nk_smem      600 of 620          251 of 251          Pass
             (96.8%)             (100.0%)
nk_ni        494 of 494          246 of 246          Pass
             (100.0%)            (100.0%)
nk_rtr       169 of 169          65 of 65            Pass
             (100.0%)            (100.0%)
nk_axi       534 of 534          229 of 229          Pass
             (100.0%)            (100.0%)
nk_part      556 of 561          300 of 313          Pass
             (99.1%)             (95.8%)
nk_lhm       984 of 995          435 of 445          Pass
             (98.9%)             (97.8%)
top          26 of 26 (100.0%)   8 of 8 (100.0%)     Pass
common       77 of 77 (100.0%)   25 of 25 (100.0%)   Pass
All RTL      8,864 of 9,006      3,979 of 4,054      Pass
             (98.4%)             (98.1%)
===========  ==================  ==================  =======

Every cover point of Subsection 6.2 was reached. nk_lhm is now counted from
its own testbench as well, which passes with coverage since its processes
no longer depend on their order of evaluation, and the instrumented cluster
passes the fence_kernel scenario since the spare copy starts from a clean
micro-operation.

The list was chosen from the data files of its runs. Its first version, of
17 programs and the scenario, gave nk_vseq 93.8% of lines and 90.9% of
branches, mostly for decode arms of forms that only vec_arith and vec_fixed
execute, and six of its programs reached no point that the others missed.
Four programs were then written from the specification and the report's
list of uncovered points, and run on the model, against QEMU and on the
cluster with every check of make test-top. Three of them are listed in the
following table.

================  ================================================================  ===========
Program           Content                                                           Result
================  ================================================================  ===========
vec_sub_corners   vsext.vf8, vzext.vf4 and vsext.vf2, vwmulu, vmorn, vmv.s.x at     Pass
                  four SEW and at vl 0, vmv.x.s at vl 0, vfirst.m
                  without a set bit, v0 read as vs1 data, vs1 in the top of a
                  widening destination and a mask result onto vs1; the reserved
                  overlaps of extensions, widening vs1, vadc, vsbc and vmerge onto
                  v0, and two reserved unary codes, which trap
vec_sub_mask_vs1  Mask results onto the lowest register of vs1, and onto a higher   Pass
                  one, which RVV 1.0 reserves and must trap
vec_csr_write     vstart written with 0x1ff, 0x205 and bit 63 set, and by set and   Pass
                  clear; vxrm, vxsat and vcsr written and read back
================  ================================================================  ===========

vec_sub_mask_vs1 failed every check while the model executed vmseq.vv v27,
v16, v26 at e16, m2, where the cluster and QEMU raise an illegal-instruction
exception. vec_csr_write failed on the cluster while it read 0x205 written
to vstart back as 0x1ff, where the model and QEMU keep the low nine bits
(5). Interface Sections 10.8 and 10.2 now give both rules, the model and
nk_vseq follow them, and both programs pass every check of make test-top. vec_elem_block was written for the branch
of nk_vlsu that handles an element request blocked by the tile port. It
opens a page of the address-map hole and one of the cluster control region
in the partition windows and passes the model, ordered, cosim and cluster
checks (it is not compared with QEMU), but its faults are reported without
that branch, so it is not in the list.

The points that stay uncovered in nk_vseq, nk_vlsu and nk_xlane are listed
in the following table. None of them is excluded, because none is shown to
be unreachable.

=============================  ==============================================================
Point                          Reached by
=============================  ==============================================================
vstart write above 511         vec_csr_write, which passes since the rule of interface
                               Section 10.2; make cover-cluster was not run again
Mask result in vs1 above its   vec_sub_mask_vs1 and vec_sub_group_rules, which pass;
                               make cover-cluster was not run again
lowest register (legality)
CSR write to another address   No program. A write of vl, vtype or vlenb is an illegal
                               instruction in the core (interface Section 10.2)
Element request blocked by     No program (the faults of vec_elem_block do not reach it)
the tile port (four branches)
Six arms of the decode, head   No program of the list; their source lines are in
and issue stages of nk_vseq    build/cover/cover-cluster/report/uncovered.txt
One arm of the local port      No program of the list
handshake of nk_vlsu
Three states of the spare      No program of the list
takeover and one of the copy
(nk_xlane)
=============================  ==============================================================
