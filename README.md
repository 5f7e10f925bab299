# Nootka-MC

Nootka-MC is a 16-tile RISC-V many-core perception cluster for an automotive
central-compute SoC, written in Verilog-2005 for ASAP7 at 400 MHz. Tiles sit
on a 4x4 mesh; each holds an RV64IMA core, a vector unit with four 64-bit
lanes and a spare, 128 KiB of tile memory, a network interface and a router.
nk_axi connects the mesh to DRAM over AXI4, nk_part holds the partition
tables, timers, barriers and the AXI4-Lite configuration port, and nk_lhm
tests the lanes while they are idle and replaces a worn lane with its tile's
spare.

```
            x=0        x=1         x=2         x=3         x=4        x=5
          +-------+  +--------+  +--------+  +--------+  +--------+
   y=0    |       |--| tile 0 |--| tile 1 |--| tile 2 |--| tile 3 |--  nk_part
          |       |  +--------+  +--------+  +--------+  +--------+
   y=1    |       |--| tile 4 |--| tile 5 |--| tile 6 |--| tile 7 |--  nk_lhm
          |nk_axi |  +--------+  +--------+  +--------+  +--------+
   y=2    |       |--| tile 8 |--| tile 9 |--|tile 10 |--|tile 11 |
          |       |  +--------+  +--------+  +--------+  +--------+
   y=3    |       |--|tile 12 |--|tile 13 |--|tile 14 |--|tile 15 |
          +---+---+  +--------+  +--------+  +--------+  +--------+
              |
            AXI4 to DRAM          AXI4-Lite configuration into nk_part

   tile:  nk_core -- nk_vseq -- nk_lane x5 + nk_xlane -- nk_vlsu
             \______________________|_______________/
                               nk_smem (tile port, 8 banks)
                                    |
                                  nk_ni -- nk_rtr
```

## Documents

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, address and register maps, packet formats, unit interfaces, ordering, errors, reset |
| doc/design_review.rst | Findings of the plan review, their fixes and the tests that cover them |
| doc/implementation.rst | Synthesis, timing and layout targets, constraints and their reports |
| sw/include/nk_regs.h | Register header for software |

## Features

Every unit below is built in its final microarchitecture and passes `make
lint` and `make elab`, and every unit is wired into `nk_tile` and
`nk_cluster`. The test that exercises each one is named beside it. `make
test` runs every test program on the cluster RTL against the model (`make
test-top`), and the programs that fail there are listed with their causes
in the known issues.

| Unit | What is built | Test |
|---|---|---|
| nk_rtr | Five ports, XY routing with the edge nodes, two virtual networks of two VCs, four-flit buffers with credits, two-stage pipeline with parallel VC and speculative switch allocation by saturating age | `make test-rtr` (4x4 mesh, random traffic, scoreboard), `make formal-rtr` (arbiter, input port, allocator) |
| nk_ni | 16-entry tracker, response reservation, injection in issue order, per-partition token buckets, home queues, weighted response injection, error reports | `make test-ni` (two-NI loopback) |
| nk_smem | Tile port with window and address-map checks and a token bucket, eight banks with read-modify-write pipelines, same-word hold, LR/SC reservations, weighted multi-bank arbitration | `make test-smem` (independent reference model), `make formal-smem` (arbitration bound) |
| nk_axi | Four mesh ports, per-partition queues, 64-ID pool with quotas, weighted issue, block hold where a write is involved with reads behind queued writes, interleaved read reassembly, SLVERR/DECERR | `make test-axi` (random AXI slave) |
| nk_part | AXI4-Lite port, partition tables with shadow commit and quiesce, timers, IPIs, barriers, boot control, interrupt routing, error log, mesh endpoint | `make test-part`, `make formal-part` (commit) |
| nk_core | RV64IMA_Zicsr, M and U modes, PMP, 16 KiB instruction cache, branch history table, four outstanding loads, precise traps, vector dispatch, scalar loads held only where their bytes meet a pending vector access | `make test-core` (harness with a tile-port model) |
| nk_lane, nk_xlane | VRF slice, SIMD ALU with fixed point, three-stage MAC, divider, reduction tree, slide network, lane map; per lane a test register with a position word, input multiplexer, idle counter, test clock selector and compare; whole-slice copy; fence, copy and map switch of a spare takeover (nk_xlane_spare) | `make test-lane` (independent C model over DPI) |
| nk_vseq, nk_vlsu | Decode and legality, vtype/vl, queue, chaining in elements, EEW record and reshuffle, unit-stride/mask/whole-register accesses with read-ahead of remote loads, strided and indexed accesses through an element engine, every byte on the path of its home (own tile local, every other block remote), element addresses modulo 2^64, element check over active elements in element order, tile-port blocks reported precisely, vstart restart, load and store ranges for scalar loads | `make test-top` (vector programs on the cluster) |
| nk_lhm | Pattern repository with an image check and seeded operands, per-lane schedule with adaptive interval and depth, clock step and temperature handshakes, visit sequencer with nominal retest and a pending retest ahead of due lanes, untested-lane report with its interrupt, lane maps and fence requests, 256-entry history drained to a ring over its own mesh endpoint; placed on the east port of row 1 with the clock step and temperature ports at the top level | `make test-lhm` (unit testbench with an independent model), `make lhm-top` (scenarios on the cluster) |

The C reference model (`dv/model`), 137 written test programs and 29 random
streams on fixed seeds (`dv/tests/cases`) and the cluster testbench (`dv/tb`,
with nk_tile as a Verilator hierarchical block) are in place. `make test-top`
runs every program on the model, with bank reordering and co-simulation
checks, compares single-hart programs with QEMU, and runs every program on
the cluster RTL, some of them again with a reset in mid-traffic, a reset
while AXI bursts are outstanding, or heavy AXI backpressure. Each cluster run
prints its counts of the requirements' corner cases, and `make test` fails
when one of them is never reached (`test-cover`). `make fir-model` and `make
svc-model` check the FIR kernel and the partition service programs on the
model, and `make fir` and `make svc` measure their figures on the cluster.
`make lhm-top` runs the monitor scenarios on the cluster with testbench
models of the clock controller, the temperature sensor and lane wear-out,
which forces the capture register of a lane's own compare (dv/tb/README.rst,
Section 7). `make lhm-equiv` runs a listed set of programs with the monitor
at its most aggressive setting, `make lhm-equiv-all` every program, and `make
lhm-fir` measures the FIR rate lost to the monitor.

## Build and test

The test command, which `.ci/run` calls after installing the tools, is:

```
make ci
```

`make ci` builds what several suites share (the cluster testbench, the
programs and the unit testbenches), then runs `make test`, `make mutants`,
`make lint` and `make elab` side by side, and closes with one line that adds
up the results of the tests and the planted faults.
`make lint` runs Verilator `-Wall` and slang on every shipped build
(`rtl/nk_*.f`), and `make elab` elaborates the design in Yosys and fails on a
latch other than the clock gate's, a combinational loop, or an undriven or
multiply driven net. `make test` runs every suite at once, each with its
own log in `build/test`: the unit tests, `make
formal-ci` (the proofs that `dv/formal/proofs.txt` marks for CI), `make
test-top` (every program on the model and against QEMU, on the cluster with
the monitor off, and one reset, one AXI-reset and one AXI-stress rerun),
`make lhm-top` (the monitor scenarios), `make order-seeds` (the order
and cosim checks of the ordering programs and streams on the model with
seeds 1 to 10), `make lhm-equiv` (the programs of
`dv/tests/cases/lhm/equiv_programs.txt` with the monitor at its most
aggressive setting) and `make cover-cluster` (line and branch coverage),
and then sums the corner-case counts of the cluster runs (`test-cover`).
Within `make test`, test-top leaves two groups of cluster checks to other
suites: those of the cover-cluster programs, which run on the instrumented
cluster there, and those of the programs of 60,000 cycles or more listed
in `dv/tests/cases/long_programs.txt`, which only the release run makes
(`make test-top-long`). lhm-top leaves the fence_kernel scenario to
cover-cluster in the same way. `make test-top` on its own runs every
program on the cluster.
The unit testbenches are built with Verilator line coverage. `make
cover-cluster` builds a second, instrumented cluster testbench, runs the 15
programs and the monitor scenario of `dv/cover/ci_programs.txt` on it,
merges their data with that of the unit testbenches and fails when a unit
or the whole RTL is below 90% of its lines or branches, or a corner case of
the test plan, read as a cover point from the merged data, is not reached
(Nootka-MC Verification, Section 6). The shared cluster build of the other
suites and the planted faults is made without coverage. `make mutants` plants the faults of
`dv/mutants/mutants.tsv` in copies of the RTL and checks that their tests
catch them, the nk_vseq and nk_vlsu rows included, each with a cluster build
of its own. Verilator's C++ goes through ccache and is not concatenated
into groups, so the build of a planted fault's copy recompiles only the few
small files that its fault changes (the nk_vseq copy of M07 in 121 CPU
seconds, against about 700 with the C++ in 16 groups). Each simulation and
proof has a limit of CPU time rather than of wall-clock time, so a loaded
machine slows a run without failing it.

A clean-clone `.ci/run` with an empty HOME on the eight-core machine, with
no other job beside it, passed in 2,196 seconds (`make ci` 2,194 seconds,
15,599 CPU seconds, 1,030,714 checks), against the aim of half an hour. `make ci` prints each suite's and each planted fault's wall and CPU
seconds.

The release run is one target:

```
make release
```

It makes the checks that CI does not: the cluster runs of the long programs
(`make test-top-long`), the monitor-equivalence run over every
program (`make lhm-equiv-all`), the reset, AXI-reset and AXI-stress reruns of
every listed program (`make test-top-reruns`), every proof (`make formal`),
and the target measurements `make svc`, `make fir`, `make lhm-fir` and `make
lhm-coverage`, the gate-level boot runs in Icarus (`make gls-all`, which
runs `make gls` and `make gls-rtl`) and the line and branch coverage of
every program and monitor scenario on the instrumented cluster (`make
cover-all`). It ends with one summary of every
step's verdict and figures. `make model` runs the Murphi protocol models
with rumur, and `make vec-sweep` runs the vector sequencer hazard streams
over many seeds on the model and the cluster (Nootka-MC Verification,
Section 2.7), outside both runs.

Synthesis and layout also run outside both, on ASAP7 with
OpenROAD-flow-scripts from one flow configuration (syn/config.mk) and one
constraint file (syn/nk.sdc). `make synth` synthesizes every block and
times the whole 16-tile cluster from them. `make pnr` lays out one tile
with its router unit by unit, each unit whole (nk_rtr, nk_ni, nk_smem,
nk_core, nk_vseq, nk_vlsu, nk_xlane and one nk_lane), and then nk_lhm,
nk_part and nk_axi whole. It goes on past a unit that fails, lists every
unit's verdict and fails if any unit failed (Nootka-MC Implementation,
Section 6).

The tools are those of the rtl-flow machine: Verilator 5.052, slang, Yosys
with read_slang, rumur, gcc-riscv64-unknown-elf, QEMU and ccache. `.ci/run` installs
the Debian packages it needs. Spike is not served by the package registries
here, so single-hart programs are checked against QEMU (qemu-system-misc and
qemu-user, one instruction per translation block with its execution log),
the nearest instruction-set simulator that is served.

## Measured results

The figures below were measured by the make targets named.

| Figure | Result | Target |
|---|---|---|
| Router hop, unloaded | 3 cycles per router on every path of the mesh | `make test-rtr` |
| One VC stream on a link | 1 flit per cycle | `make test-rtr` |
| Widening int16 multiply-accumulate chain in the lanes | 128 micro-operations in 130 cycles | `make test-lane` |
| nk_axi issue shares, weights 1:2:3:4, 4,096-cycle window | 0.100, 0.200, 0.300, 0.400 | `make test-axi` |
| nk_axi write to a block under a read stream of three partitions, longest answer | 134 cycles against the bound of 240 of interface Section 12.3, with up to 47 reads of the block in flight | `make test-axi` |
| Bank arbiter, longest wait of a source that stays one, weights 1, 2, 0, 3 | 98 cycles, against the bound of 1,344 of interface Section 8.9 | `make test-smem` |
| Lane test, start to answer, longest | 40 cycles, a test whose result push never comes, answered FAIL at the capture limit (limit 64) | `make test-lane` |
| Whole-slice copy to the spare, accept to done, longest | 73 cycles | `make test-lane` |
| Lane map request with copy, request to acknowledge, longest (queued micro-operations drained first) | 226 cycles | `make test-lane` |
| Line and branch coverage of the RTL, 15 programs and one monitor scenario on the instrumented cluster with the unit testbenches | 98.4% of lines and 98.1% of branches; lowest units nk_core (95.0% of lines, 95.8% of branches) and nk_part (95.8% of branches); all five corner cases reached as cover points; target 90% of lines and of branches | `make cover-cluster` |
| Stuck-at coverage of one lane's ALU and MAC datapath by the committed pattern image (170 patterns, 512 words), 1,000 random fault sites per unit | 85.6% +/- 1.1% at 95% confidence (ALU 79.3%, MAC 92.6%), target 95%; beside it, not in its place, test coverage over the faults not proven untestable 90.2% +/- 3.0% on the first 100 sites per unit (32 of 400 faults proven untestable, 1 undecided) | `make lhm-coverage` |
| Faults of one lane's ALU and MAC datapath that no lane test can detect by the structure of the netlist, over all 164,858 faults | 1,163 (0.71%) on constant or unobservable lines, all in the ALU; 3,394 more (2.06%) on hold multiplexer feedback | `make lhm-untestable` |
| FIR kernel, 16 tiles, monitor off | 210.3 MACs per cycle, 82.2% of the 256 peak (target 80%) | `make fir` |
| FIR MAC rate lost with the monitor at its shortest interval | 0.00% (210.3 MACs per cycle in both runs, 162 visits), target at most 1% | `make lhm-fir` |
| NI bucket at 0.5 flit per cycle | 0.49 to 0.50 flits per cycle charged | `make test-ni` |
| NI response shares, weights 2:4 | 0.667 to the heavier partition | `make test-ni` |
| Core: CPI of ALU code, local load to the third instruction, branch costs | As in interface Section 10.7 (1, no stall, taken 1 and mispredicted 3 bubbles) | `make test-core` |
| Partition shares of one tile's banks, programmed 0.4/0.3/0.2/0.1, 4,096-cycle windows 2 to 9, bank words | 0.398 to 0.401, 0.299 to 0.302, 0.200 to 0.203, 0.100 (worst 1.5%); target 5% | `make svc` (bank scenario) |
| Partition shares of the AXI port, same programming | 0.388 to 0.397, 0.299 to 0.305, 0.201 to 0.205, 0.102 to 0.103 (worst 3.0%); target 5% | `make svc` (AXI scenario) |
| Byte stores against block reads at one home, flits | 0.500 and 0.500 (0.0%); target 5% | `make svc` |
| Victim's worst remote 64-byte read, loaded against unloaded | Tile memory 95 against 93 cycles (1.02x), DRAM 139 against 142 (0.98x); target at most 2x | `make svc` |
| Reads of a partition not involved in a commit under traffic, worst latency against unloaded | 1.03x | `make svc` (commit scenario) |
| Gate-level boot from unknown state, nk_core, nk_axi, nk_part and nk_lhm as netlists | Program end 205 cycles after the release | `make gls` |
| The same with the RTL of nk_core | Program end 205 cycles after the release | `make gls-rtl` |
| Mesh protocol model | 2,155,674 states, no error | `make model` |
| Bank pipeline model | 4,184,870 states, no error | `make model` |
| SymbiYosys proofs and covers of the bank arbiter, every weight 0 to 255 (Nootka-MC Verification, Section 3.5) | 9 proved or reached, none failed or undecided: four turns of each partition, grants and turn length by induction, the wait bound 192 x (W(0)+W(1)+W(2)+W(3)) cycles (W = 0 read as 1) as per-partition budgets, one AMO grant a cycle with operations free, two bounded lasso searches at depth 12 | `make formal-smem` |
| SymbiYosys proofs of the router allocator (Nootka-MC Verification, Section 3.3) | Proved by k-induction at depth 3, inputs on all five ports (178 s of CPU time) and on three ports for CI (62 s): the VC wait of at most 67 cycles and the picked-run lemma; the switch wait of 655 cycles is composed from proved lemmas with two steps by hand | `make formal-rtr` |
| Proofs run in CI | 17 proved or reached, none failed or undecided, in 1,293 s of wall time beside the other suites of a clean-clone CI run | `make formal-ci` |
| Cells, flip-flops and macros of the cluster, before placement | 12,393,579 cells, 1,934,751 flip-flops and 568 macros; one tile 764,598 cells against 700,000 | `make synth` |
| Setup slack of the cluster before placement | +115.5 ps at the slow corner, inside nk_axi (cfg_weight_q to the queue's hold_q), and +1,362.6 ps at the fast corner; target 0 or more | `make synth` |
| Hold slack of the cluster before placement | +5.3 ps at the slow corner and +6.3 ps at the fast corner, inside nk_lhm (sw_ptr_q to its record macro); target 0 or more | `make synth` |
| Setup slack of the mesh links and of the paths through nk_axi, nk_part and nk_lhm, slow corner | +1,240.6 ps tile to tile; +1,273.1 ps, +1,245.9 ps and +1,247.1 ps | `make synth` |
| Untimed endpoints of the cluster | 0 (124 in the tile's own run, Known issues) | `make synth` |

Synthesis figures follow, in ASAP7 cells and slow-corner setup slack before
placement, from `make synth-<unit>` with the area mapping unless noted. The
slack was measured with the earlier port budget of 30% of the period on
each side of a net between blocks, which let a path between two units spend
1,750 ps in each. The present budgets add up to the period on every such
net, and the units' slack under them is listed in the known issues. The
nk_smem and nk_xlane rows were measured with `make synth-<unit>
SYN_MODULES=0` under the budget table of an earlier `make synth-tile` run,
written while the tile propagated its clocks (Nootka-MC Implementation,
Section 5.3), with the even split in parentheses.

| Unit | Cells | Setup slack | Budget (cells) |
|---|---|---|---|
| nk_rtr | 59,495 with the shortened stage 1 (53,135 before it) | +51.9 ps under the budget table of `make synth`, +109.6 ps under the even split (-5.3 ps before the change) | 60,000 |
| nk_ni | 40,581 (41,414 with the speed mapping) | +436 ps (+466 ps) | 60,000 |
| nk_smem | 64,953 with the two-page check of the vector local port (65,543 with the registered ready of that port before it) | -215.7 ps, dreq_addr_i to dreq_fault_o (-675.6 ps); before the two-page check -68.9 ps, tprsp_src_i to drsp_valid_o (-939.3 ps, vlreq_addr_i to vlreq_fault_o) | 60,000 |
| nk_axi | 93,021 with the gated macro write data (94,730 before it, 91,812 before reads of one block could be in flight together) | +115.5 ps under the even split (+353.5 ps before the gated write data, on the same path from cfg_weight_q to the queue's hold_q, which the gate does not touch; the area mapping changed) | 100,000 |
| nk_part | 52,322 | +1,151 ps | 60,000 |
| nk_core | 59,789 with the store range and its shared compares (60,317 with one set of compares per source, 59,509 before the store range) | +304 ps before the store range; under the even split, -857.5 ps (59,509 cells before: -758.0 ps), both on paths from input to output ports | 60,000 |
| nk_vseq | 39,264 with the second reshuffle of a masked vwredsum into v0 (`make synth-vseq SYN_MODULES=0`; 38,874 before it, after the area rework; 40,846 after the first of the rework's two attempts, 41,224 before it in `make synth-vseq`, listed earlier as 40,953) | Under the even split -1,061.9 ps, vd_insn_i to vd_ready_o (-1,140.0 ps before the second reshuffle, -1,061.7 ps before the rework), on paths from input to output ports; +89 ps on earlier RTL with the earlier budget | 40,000 |
| nk_vlsu | 67,986 with a load completing at its last write (67,671 before it; 67,186 on earlier RTL, 66,915 before the 64-bit fault address, 97,050 before its area rework) | +373 ps on earlier RTL; under the even split, -586.0 ps (67,671 cells before: -710.6 ps), on paths from input to output ports | 60,000 |
| nk_xlane | 58,418 with the registered ALU and MAC ports (58,306 with the registered readies before them) | -69.4 ps, vec_busy_i to lane_pending_o (-501.9 ps, lane_xw_ready_i to lane_xr_data_ready_o); before them -111.7 ps, alu_uop_i to lane_alu_range_o (-982.7 ps) | 60,000 |
| nk_lane (one of five) | 74,698 after its area rework (79,141 before it) | +354 ps (+509 ps) | 60,000 |
| nk_lhm | 16,117 (14,935 before the pending retest, untested report and image check) | +1,057 ps | none given |

`make synth` times the cluster from its blocks (Nootka-MC Implementation,
Section 5). Every tile unit and nk_axi, nk_part and nk_lhm is synthesized
once. The tile links the netlist of nk_smem and reads the other units as
timing models, the cluster reads the sixteen tiles as the tile's model and
links nk_axi, nk_part and nk_lhm as their netlists, and every run keeps its
clocks ideal. The cluster's figures are in the results table above, before
placement with the area mapping. `make -j4 synth` took 11 min 13 s from a
clean tree, every block synthesized again, on the RTL before the last
router change.

The blocks that `make synth` timed are listed in the following table, at
the slow corner under the even split of every port net.

| Block | Cells | Flip-flops | Macros | Setup slack | Untimed endpoints |
|---|---|---|---|---|---|
| nk_rtr | 59,495 | 13,705 | 0 | +109.6 ps | 0 |
| nk_ni | 41,941 | 10,265 | 14 | -80.3 ps | 0 |
| nk_smem | 63,818 | 6,924 | 16 | -667.0 ps | 0 |
| nk_core | 60,007 | 6,413 | 5 | -826.2 ps | 0 |
| nk_vseq | 39,264 | 4,669 | 0 | -1,061.9 ps | 0 |
| nk_xlane | 58,418 | 3,262 | 0 | -501.9 ps | 0 |
| nk_lane | 74,629 | 12,537 | 0 | -44.5 ps | 0 |
| nk_vlsu | 67,986 | 10,857 | 0 | -586.0 ps | 0 |
| nk_axi | 93,021 | 20,752 | 4 | +115.5 ps | 0 |
| nk_part | 49,759 | 8,837 | 0 | +656.3 ps | 0 |
| nk_lhm | 17,225 | 2,664 | 4 | +394.5 ps | 0 |
| nk_tile | 764,598 | 118,906 | 35 | -110.2 ps | 124 |

The tile glue (nk_tile, nk_lane_array and nk_xlane_spare without the units)
maps to 524 cells and the cluster glue (nk_cluster and nk_rst_sync) to 6.

## Known issues

The following are not built, not measured, or built and failing.

- The programs whose cluster check fails are listed, each with its cause,
  in dv/tests/cases/known_issues.txt (`make test-top` reports them as
  known).
- Only the fence_kernel scenario of `make lhm-top` covers a spare copy
  that starts while the cross-lane port holds a stale scratch bit, which
  sent every copied word to the scratch words before nk_xlane_copy built
  the copy micro-operation from zero. No lane testbench case drives it, and
  the issue fields of nk_vseq_port's cross-lane port (issue_scratch_q among
  them) have no reset.
- The overlaps that interface Section 10.8 lists as not converted, all of
  which RVV 1.0 reserves, can give results other than the model's. They are
  vwredsum whose vs1 lies inside its vs2 group, when vs1 equals vs2, vstart
  is above 0 or vd also lies inside vs2, a masked slide or vector store
  that reads v0 as data, a masked instruction that reads v0 as data and has
  another overlap in two layouts, and a masked indexed access whose index
  group includes v0. No program exercises them.
- The fix of DR-33 is text only, and no test failed on it before, because
  the lane model already counted the position word's fields at the widths
  that the specification now gives. A lane test pairs PART and MIDX freely,
  although nk_vseq issues part p of a widening, narrowing or extension
  operation only where MIDX / n is p modulo the number of parts (n as in
  interface Section 13.3). The lane reads the two separately, so the
  expected result is still defined, but such a word is not one that nk_vseq
  issues, and the image check does not read position words.
- While a lane with a pending retest stays busy, no other lane is visited
  (interface Section 13.4).
- The pattern image misses the 95% stuck-at coverage target at 85.6% +/- 1.1% (`make lhm-coverage`), because about 8% of the lane datapath's faults cannot be detected by any lane test, which caps any image near 92% (interface Section 13.12), and the candidates miss most of the ALU's remaining testable faults.
- The committed image was generated with `make lhm-patterns LHM_PAT_ARGS=--no-proofs` before the generator had focused rounds and a bounded targeted search. An image with both (`make lhm-patterns LHM_PAT_ARGS="--sample 600 --focus-rounds 8 --target-budget 300"`, 24 minutes on two cores) reached 85.3% +/- 1.1% (ALU 79.9%, MAC 91.3%, `make lhm-coverage`), no higher, because its focused patterns detect sampled faults that few unsampled faults share, so it is not committed. The generator's default run (1,200 sites per unit) has not been timed with these phases.
- The test coverage over the faults not proven untestable (90.2% +/- 3.0%, ALU 83.6%, MAC 97.3%) was judged on the first 100 sites per unit of the coverage sample only (`make lhm-coverage LHM_PAT_ARGS="--sample 100 --proof-timeout 40"`), and an undecided fault is counted as testable there.
- The reduction test of interface Section 13.8 and the seeded operands of Section 13.3 changed the design and have not been through a plan review.
- kyupy 0.0.5 is used, because 0.0.6 is not served by the registry.
- Interface Section 10.4 gives the orders of a vector access behind an
  older scalar load of the same bytes or an older LR, SC or AMO of the same
  word. The cluster kept them in every run made: the ordering probes of
  Nootka-MC Verification, Section 2.8, each with its make test-top seed
  and two more testbench seeds. That is simulation, not a proof. At a DRAM
  home no second hart's store probes the order of two loads, because the
  model performs the DRAM accesses of two harts in program order. At a
  bank the model reports a vector store or a vector load that comes ahead
  of such an access, but a vector read is reported only where every
  vector load that may have sent it had to wait, because nk_vlsu reads
  whole words and blocks around the elements (Nootka-MC Verification,
  Section 2.8).
- The reference model does not follow an LR or AMO that reaches its bank
  ahead of another hart's vector store to the word when the model has
  already applied that store at its retirement, nor an SC applied at a
  younger vector instruction's retirement whose word another hart writes
  before the SC reaches the bank. vec_ord_loads_paths therefore gives the
  words that it reads with LR and AMO scalar stores only.
- nk_vlsu reports a tile-port block of an element request precisely, but a
  block of a unit-stride group request is not reported: such a request lies
  in a range that the element check passed whole under the same windows, and
  a bound assertion checks that it is never blocked.
- Strided and indexed accesses, and unit-stride accesses whose range is not
  wholly permitted or spans the tile's own memory and another home, hold the
  core at WB until their last element request is answered, and they are
  checked and run in two walks of at most one element a cycle.
- An instruction that reads the destination of a remote or DRAM load leaves
  ID one cycle after the load's response, although the register file already
  passes the late write through in the response cycle: the load table frees
  the register only at the next clock edge.
- Timing at 2.5 ns is not met in nk_smem (`make synth-smem SYN_MODULES=0`
  under the earlier budget table of Nootka-MC Implementation, Section 5.3):
  -215.7 ps from dreq_addr_i through the core's window check
  to dreq_fault_o, and 64,953 cells against 60,000. The two-page check of
  the vector local port moved vlreq_addr_i to vlreq_fault_o from -939.3 to
  -587.5 ps under the even split, but the worst slack under the table went
  from -68.9 ps (tprsp_src_i to drsp_valid_o) to -215.7 ps on a path that it
  does not change, so the area mapping moved that path by about 150 ps. The
  other misses are tile_id_i to vlreq_fault_o (-91.5 ps), a static input
  whose table entry (1,459 ps) follows the tile port's even split, and the
  NI responses passed through to the core, the refill port and nk_vlsu (up
  to -68.9 ps, tprsp_* to drsp_*, irsp_* and vrrsp_*), whose links in the
  tile are positive and which are expected to fail on the unit run's BUFx2
  driver and 10 fF load. Registering the responses would add a
  cycle to every remote answer and was not attempted.
- `make synth-core` without a budget table (even split of every port net)
  fails on paths from input to output ports: -857.5 ps from drsp_id_i to
  trc_late_data_o and -700.4 ps from vm_ld_lo_i to dreq_valid_o, against
  -758.0 ps on the latter before the store range. Register to register the
  worst slack is +315.9 ps (+335.2 ps before), and from registers to
  dreq_valid_o +3.7 ps (+42.5 ps before), because the one set of range
  compares sits behind the multiplexer of the shown request. The figures
  other than the worst slack come from an OpenSTA run of the same netlist
  with reports added.
- The worst setup slack of nk_vseq (`make synth-vseq SYN_MODULES=0`,
  39,264 cells) is on a path from input to output ports that neither the
  area rework nor the second reshuffle of a masked vwredsum into v0
  changed, vd_insn_i through the legality check to vd_ready_o. It is
  -1,061.9 ps under the even split, against -1,140.0 ps before the second
  reshuffle and -1,061.7 ps before the rework (`make synth-vseq`), because
  the area mapping of the whole unit moves that path. Register to register
  the worst slack is +518.3 ps, from the queue head to the scoreboard,
  measured by an OpenSTA run of the same netlist with reports added. The
  unit passes the cluster checks of all 79 vector programs and 23 vector
  streams (`make test-top TOP_KINDS=cluster`); its planted-fault rows,
  whose lines are unchanged, have not been run again.
- One tile adds up to 764,598 cells against its 700,000 (`make synth`),
  with the units over their ceilings below.
- Over their cell ceilings (`make synth-<unit>`): nk_lane 74,698 after two attempts of area rework (79,141
  before them, with the two scratch words and 7-bit VRF addresses inside the
  lane), nk_vlsu 67,986 after three attempts (flip-flops about a
  sixth, the rest mostly the load window and byte shifter, the remote
  gather over the four-block buffer and the element engine's selects) and
  nk_smem 64,953.
- nk_lane stays over its 60,000-cell ceiling after two attempts (74,698
  cells, `make synth-lane SYN_MODULES=0`). The first attempt removed the
  MAC's high half of a 64-bit product, which Zve64x never asks for (301
  cells), decoded the read rows of the flip-flop RAM wrapper (1,103 cells,
  against the 4,500 estimated outside the flow), and gave each entry of the
  accumulator copy one write source, picked the queue heads with decoded
  selects and formed the ALU's adder operands in E2 (3,039 cells together).
  The second attempt, one widening network per ALU operand (75,411 cells)
  and a per-width body check in nk_lane_issue (75,218 cells, setup -68
  ps), each measured on top of the first, mapped to more cells and was not
  kept. A hierarchical run of the
  kept RTL (`make synth-lane`, 78,418 cells) gives VRF 18,383, ALU 17,972,
  MAC 17,407, the eleven read queues with the lane's own glue 13,254,
  accumulator copy 2,504, test register and compare 2,460, load write queue
  2,342, write-back queues 1,466 and 1,264 and nk_lane_issue 1,349. 12,536
  cells are flip-flops, and most of the rest are the bank read rows and the
  queues' bank returns, which the area mapping builds from two- and
  three-input gates (13 to 15 cells per bit of an eight-way select in
  mappings of single modules outside the flow).
- Setup slack of nk_lane under the even split is -146 ps (`make
  synth-lane`; -29 ps before the first attempt's wrapper and queue changes,
  -101 ps with the wrapper change alone), on the
  path from mac_uop_i through the operand needs, a bank request and its
  arbitration and the row decode to a bank read register. With every lane
  port at the earlier 30% budget, applied through a budget table that is
  not in the repository, the same netlist has +354 ps on that path (the
  figure in the synthesis table).
- `make synth` checks hold before placement with ideal clocks, and hold
  through the delay arcs of the tile's model is optimistic, because a model
  arc keeps the delay of its latest path (Nootka-MC Implementation,
  Section 5). The cluster's fast-corner hold slack is +6.3 ps, and the
  margin of a flip-flop that drives a macro's data pins rests on the one
  gate that the RAM wrappers place there.
- `make pnr` has laid out only the clock selector wrapper. The first runs of
  `make pnr-ni` and `make pnr-rtr` stopped at clock tree synthesis: hold
  repair reached the resizer's buffer limit, because the port delays
  counted from the ideal clock at the port while the flip-flops saw 390 to
  480 ps of tree. The port delays now count from a flip-flop's clock. With
  that, and the earlier 30% budgets, nk_rtr passed clock tree synthesis
  (648 hold buffers) and global routing with no setup or hold violation,
  and its detailed routing was stopped by the machine's memory (17.3 GB
  peak while other builds ran). No unit has been routed to the end, and no
  layout has run under the present budgets, under which the placed nk_rtr
  of that run shows -394 ps of setup slack.
- The tile misses 2.5 ns on one path from its ports (`make synth-tile`,
  slow corner before placement): -110.2 ps from tile_id_i into nk_ni, which
  the cluster ties to a constant, with the even split at the port. Every
  link between two units is positive, the links leaving nk_smem included.
  124 tile endpoints are
  untimed, all of them model pins and one data pin of nk_smem that no arc of
  the block behind them times (Nootka-MC Implementation, Section 5.1).
  The units other than nk_rtr were last run under earlier budget tables, written while the
  tile propagated its clocks. Their entries at nk_smem's pins carried the
  late gated clocks of the linked netlist (dgrant_o had an output delay of
  -705 ps), so `make synth-smem` under them was optimistic at those pins and
  the units that receive them pessimistic there. Of the tile units only
  nk_rtr has been run under the table that `make synth` writes now. Only nk_smem and nk_xlane were run
  under the last of the earlier tables. With its ALU and MAC ports
  registered, nk_xlane fails it by -69.4 ps on vec_busy_i to lane_pending_o,
  the flag that keeps the lanes from starting a test. A registered copy of
  that flag moved the worst slack to -81.3 ps (lane_xw_done_i to xl_done_o,
  after a new mapping) and was not kept, because it lets a lane start a
  test in the cycle in which work first appears at the array. The lanes'
  readies and dones passed through nk_xlane to nk_vseq, nk_vlsu and the
  other lanes also miss that table by a few tens of ps. The nets between
  the tiles and nk_axi, nk_part and nk_lhm keep the even split, because the
  cluster run writes no budget table.
- The release of the cluster reset from nk_rst_sync to the blocks' rst_ni
  ports is not timed. Before placement it is one net of about 216 pF, which
  its INVx3 driver takes 459 ns to charge at the slow corner, so `make synth`
  cuts it at the blocks' rst_ni pins. Each block's own reset net is checked
  for recovery and removal in its layout only.
- The gate-level runs use a reduced top level, tile 0 with nk_axi, nk_part
  and nk_lhm from their netlists and nk_core from its netlist (`make gls`)
  or its RTL (`make gls-rtl`), because the full cluster's RTL took 16
  minutes 55 seconds to compile in Icarus. nk_lane netlists cannot be used
  in it.
- `make cover-cluster` measures line and branch coverage from 15 programs
  and one monitor scenario on the instrumented cluster and from the unit
  testbenches, not from every cluster run of `make test`. `make cover-all`
  (every program and scenario) belongs to the release run and has not been
  run. The points left uncovered are listed in
  build/cover/cover-cluster/report/uncovered.txt, and no line of the RTL is
  excluded. The figures and the run costs are in Nootka-MC Verification,
  Section 6. The unit testbenches are built with coverage in CI as well,
  and the router mesh's build took 1,665 CPU seconds with it against 809
  without. Measured alone with JOBS=2 and SIM_JOBS=2, the instrumented
  cluster build took 632 CPU seconds (9.5 minutes) from a cold compiler
  cache and 112 (1.9 minutes) warm, and the runs and report 1,596 CPU
  seconds (23.2 minutes).
- CI misses its aim of half an hour: a clean-clone `.ci/run` passed in
  2,196 seconds (15,599 CPU seconds), within the limit of 60 minutes; the
  cluster runs of test-top alone take about 5,700 CPU seconds.
- The router's switch wait bound (655 cycles) is composed from proved
  lemmas with two steps by hand (Nootka-MC Verification, Section 3.3); the
  VC wait bound (67 cycles) is proved on the allocator. A proof of flit order
  through a whole router did not finish, so order is proved for the input
  port and the allocator separately. Deadlock freedom of the mesh is argued,
  not proved. The bank arbiter's wait bound is proved as per-partition
  budgets that the harness sums, because a direct assertion of the wait
  count against the sum gave no result in 4 to 9 minutes.
- The reference models of the nk_smem and nk_ni tests were written by the
  designers of those units, not independently of them.
- The cluster reference model gives a vector load the first read of each
  of its words at the bank (Nootka-MC Verification, Section 2.10). A word
  that nk_vlsu reads around a unit-stride load's elements, when requested
  after the load retired and after the model stepped it, goes to the next
  load of that word, and a unit-stride store deferred to the element engine
  that writes one word twice is taken for two stores. Where another hart
  writes the word in between, the model would report a difference that the
  design did not make. No run has shown one (Nootka-MC Top-Level
  Verification, Section 6).
- Planted fault M29 (a reset value in the nk_vlsu remote port) survives
  every program of its list and is marked known: by argument neither reset
  value can reach a port, but no equivalence proof has been run. M26 left
  the table when its line was removed, and M08 (the EX operand compare of
  src_check in nk_core) when that function was rewritten to read only its
  arguments. The new lines of src_check and the lines that the lane rework
  changed (nk_lane_shift, nk_lane_div, the read queues) have no rows drawn
  yet.
- part_axi_ids_even reaches 64 outstanding bursts with its make test-top
  seed but only 61 with seed 1, so ID exhaustion at the top depends on the
  seed. part_axi_ids_61 (quotas 61, 1, 1, 1, DR-28) fails with at most 21
  bursts outstanding (`make test-top`), and its data match the model. The
  limit is the specification's. nk_vlsu keeps at most four element reads
  of a strided or indexed access outstanding (interface Sections 8.4 and
  10.9), so each hart of partition 0 holds at most five DRAM reads, its
  four element reads and one instruction refill, and the partition at
  most 20 of its 61 IDs. Four harts that only read can hold at most 36
  bursts under the specification (four core loads, four vector reads and
  one refill each), so the quota of 61 is out of reach for this program,
  which is kept as written.
- One of the 100 sequencer hazard streams of `make vec-sweep` at its
  defaults, seeds 1 to 50, fails its cluster check: random_vhazx_sweep_3
  (listed in dv/tests/cases/known_issues.txt) reaches the watchdog of
  40,000 cycles after 234 retirements with no model mismatch. It passes in
  57,443 cycles under a watchdog of 200,000, of which its three strided
  byte stores to DRAM (vsse8.v of 64 elements, one element request at a
  time, interface Section 10.9) take about 49,000. The other 99 pass on the
  model and the cluster (Nootka-MC Verification, Section 2.7).
- `vsetvli x0, x0` with a new SEW/LMUL ratio keeps vl, clamped to the new
  VLMAX, where RVV 1.0 reserves the case (interface Section 10.8);
  vec_fault_resume relies on it.
- An SC at the address of the last LR that follows an SC to another
  address, which failed in the core, is in neither case in which interface
  Section 14 has the core fail an SC, and Section 8.8 then lets it succeed
  at its bank, although RISC-V requires it to fail. The cluster fails it in
  the core (lrsc_bank_pairs), and the model accepts either outcome
  (Nootka-MC Verification, Section 2.11).
- Interface Section 11.4 does not say whether the instruction that a
  commit drops at WB ends the core's record of its last LR, so the model
  accepts either outcome for the next SC of a held tile. In lrsc_commit the
  cluster sent that SC and it succeeded.
- A fault-only-first load cut short at a closed page leaves the elements
  between the new vl and the old one in another byte layout on the cluster,
  where the model keeps their bytes (vle16ff.v at e32, m8, vl 128 cut to
  26). RVV 1.0 lets such elements change, and interface Section 10 does not
  say what nk_vlsu leaves there, so neither side is shown wrong. Found by a
  mixed memory hazard stream whose generator is not in the tree.
- The model waits for tile memory reads past the new vl of a
  fault-only-first load cut at a closed page in tile memory, which the
  design never makes, so such a load cannot be checked on the cluster.
- One mixed memory hazard stream reached a watchdog of 120,000 cycles
  after 1,444 retirements with no model mismatch; whether the vector unit
  hangs there or only runs long is not decided.
- Two harts streaming vector accesses into each other's tile memory gave
  false reports of a vector load reading a younger store of its hart, on
  the model before its store-word table was enlarged and kept until each
  bank write; those streams were not run again.
- An enabled PMP entry that holds neither end of an access's range sends the
  access element by element (interface Section 10.3), so two 512-byte DRAM
  stores held a U-mode hart about 38,000 cycles against 11 in M mode.
- The cosim check's second model holds at most 256 bank accesses per
  instruction, so a strided load of more elements leaves retirements
  unperformed there.
- The release run (`make release`) has not been run yet, so its checks
  (the monitor-equivalence run over every program, the reruns of every
  listed program, the longest proofs and the target measurements) have no
  results on the present RTL beyond those named in the tables above.
