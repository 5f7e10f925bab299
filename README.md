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
`nk_cluster`. The test that exercises each one is named beside it. The
cluster runs part of the test programs on the RTL (`make test-cluster`, see
the known issues).

| Unit | What is built | Test |
|---|---|---|
| nk_rtr | Five ports, XY routing with the edge nodes, two virtual networks of two VCs, four-flit buffers with credits, two-stage pipeline with parallel VC and speculative switch allocation by saturating age | `make test-rtr` (4x4 mesh, random traffic, scoreboard), `make formal-rtr` (arbiter) |
| nk_ni | 16-entry tracker, response reservation, injection in issue order, per-partition token buckets, home queues, weighted response injection, error reports | `make test-ni` (two-NI loopback) |
| nk_smem | Tile port with window and address-map checks and a token bucket, eight banks with read-modify-write pipelines, same-word hold, LR/SC reservations, weighted multi-bank arbitration | `make test-smem` (independent reference model) |
| nk_axi | Four mesh ports, per-partition queues, 64-ID pool with quotas, weighted issue, same-block hold, interleaved read reassembly, SLVERR/DECERR | `make test-axi` (random AXI slave) |
| nk_part | AXI4-Lite port, partition tables with shadow commit and quiesce, timers, IPIs, barriers, boot control, interrupt routing, error log, mesh endpoint | `make test-part` |
| nk_core | RV64IMA_Zicsr, M and U modes, PMP, 16 KiB instruction cache, branch history table, four outstanding loads, precise traps, vector dispatch | `make test-core` (harness with a tile-port model) |
| nk_lane, nk_xlane | VRF slice, SIMD ALU with fixed point, three-stage MAC, divider, reduction tree, slide network, lane map; per lane a test register, input multiplexer, idle counter, test clock selector and compare; whole-slice copy; fence, copy and map switch of a spare takeover (nk_xlane_spare) | `make test-lane` (independent C model over DPI) |
| nk_vseq, nk_vlsu | Decode and legality, vtype/vl, queue, chaining in elements, EEW record and reshuffle, unit-stride/mask/whole-register accesses, element check and vstart restart | `make test-cluster` (vector programs on the RTL) |
| nk_lhm | Pattern repository, per-lane schedule with adaptive interval and depth, clock step and temperature handshakes, visit sequencer with nominal retest, lane maps and fence requests, 256-entry history drained to a ring over its own mesh endpoint; placed on the east port of row 1 with the clock step and temperature ports at the top level | `make test-lhm` (unit testbench with an independent model) |

The C reference model (`dv/model`), 55 written test programs and 20 random
streams on fixed seeds (`dv/tests/cases`) and the cluster testbench (`dv/tb`)
are in place. `make test-top` runs every program on the model, with bank
reordering and co-simulation checks, and compares single-hart programs with
QEMU. `make fir-model` and `make svc-model` check the FIR kernel and the
partition service programs on the model; their figures are measured only on
the RTL. `make svc` has measured the partition figures there (below), and
`make fir` has not run yet. `make lhm-top` runs the monitor scenarios on the
cluster, with testbench models of the clock controller, the temperature
sensor and lane wear-out (dv/tb/README.rst, Section 7).

## Build and test

The test command is:

```
make lint test elab mutants
```

`make lint` runs Verilator `-Wall` and slang on every shipped build
(`rtl/nk_*.f`), `make test` runs every unit and top-level test, `make elab`
elaborates the design in Yosys and fails on a latch other than the clock
gate's, a combinational loop, or an undriven or multiply driven net, and
`make mutants` plants the faults of `dv/mutants/mutants.tsv` in copies of the
RTL and checks that their tests catch them. `make model` runs the Murphi
protocol models with rumur (outside CI).

The tools are those of the rtl-flow machine: Verilator 5.052, slang, Yosys
with read_slang, rumur, gcc-riscv64-unknown-elf and QEMU. `.ci/run` installs
the Debian packages it needs. Spike is not served by the package registries
here, so single-hart programs are checked against QEMU (qemu-system-misc and
qemu-user, one instruction per translation block with its execution log),
the nearest instruction-set simulator that is served.

## Measured results

The figures below were measured by the make targets named. Of the
requirements' targets, partition fairness and victim latency have been
measured on the cluster, and FIR throughput and the FIR rate lost to the
monitor on a build without the bound checker nk_tile_fence_chk (see the
known issues).

| Figure | Result | Target |
|---|---|---|
| Router hop, unloaded | 3 cycles per router on every path of the mesh | `make test-rtr` |
| One VC stream on a link | 1 flit per cycle | `make test-rtr` |
| Widening int16 multiply-accumulate chain in the lanes | 128 micro-operations in 130 cycles | `make test-lane` |
| nk_axi issue shares, weights 1:2:3:4, 4,096-cycle window | 0.100, 0.200, 0.300, 0.400 | `make test-axi` |
| NI bucket at 0.5 flit per cycle | 0.49 to 0.50 flits per cycle charged | `make test-ni` |
| NI response shares, weights 2:4 | 0.667 to the heavier partition | `make test-ni` |
| Core: CPI of ALU code, local load to the third instruction, branch costs | As specified (1, no stall, 1 and 2 bubbles) | `make test-core` |
| Mesh protocol model | 2,155,674 states, no error | `make model` |
| Bank pipeline model | 4,184,870 states, no error | `make model` |
| nk_lhm, ASAP7 cells and slow-corner setup slack before placement (area mapping) | 14,935 cells, +1,025 ps | `make synth-lhm` |
| Partition shares per 4,096-cycle window, bank scenario (target within 5%) | Worst deviation 6.7% (p3 0.095 to 0.107) | `make svc` |
| Partition shares per 4,096-cycle window, AXI scenario (target within 5%) | Worst deviation 10.3% (p0 0.369 to 0.374, p3 0.109 to 0.110) | `make svc` |
| Victim worst 64-byte read latency, loaded against unloaded (target at most 2) | Bank 99/91 cycles (1.09), DRAM 138/138 (1.00) | `make svc` |
| FIR kernel MAC rate, monitor off (target 80% of 256) | 170.0 MAC/cycle, 66.4% | `make lhm-fir` |
| FIR MAC rate lost to nk_lhm at its shortest interval (target at most 1%) | 4.53% (162.3 MAC/cycle) | `make lhm-fir` |

## Known issues

The following are not built, not measured, or built and failing.

- `make test-cluster` builds the cluster testbench and runs every program
  on the RTL against the model; it is not part of `make test` yet. The
  scalar ALU, branch, load/store, multiply/divide, CSR, PMP, DRAM and
  two-partition IPI programs pass there; atomics, barriers, remote tile
  memory, interrupts and most vector programs do not yet, and a random
  power-up state of the reset synchronizer can stop a run at its first clock
  edge in a bound reset check.
- Every cluster run of the present build stops at its second cycle after
  reset in the bound checker nk_tile_fence_chk, so `make test-top`,
  `make lhm-top`, `make lhm-equiv`, `make lhm-fir` and `make svc` fail on
  it. The monitor scenarios of `make lhm-top` pass on a build without that
  checker.
- nk_lhm does not fence a lane whose nominal retest is aborted in the same
  visit (it is logged as an unconfirmed fail), skips a lane that is never
  idle with only a count, and does not check that the repository's patterns
  match PAT_COUNT.
- The cluster checks of the programs in dv/tests/cases/known_issues.txt fail
  for the reasons given there (strided and indexed accesses, the masked-off
  element check), and the co-simulation check drops bank events when sixteen
  harts issue vector loads at once (fir, svc_share_bank, svc_latency).
- Strided and indexed vector accesses are not built and raise an
  illegal-instruction exception.
- An instruction whose destination overlaps a source recorded at another EEW
  (for example `vnsrl.wi v12, v12, 1` with v12 at EEW 32 and vl below VLMAX)
  leaves its undisturbed elements in the old layout.
- A register written as a mask and then read as data, or the reverse, is not
  converted between the two layouts.
- The vector element check treats masked-off elements like active ones, so a
  masked-off element at a forbidden address faults.
- nk_vlsu ignores the tile port's fault answer and relies on its own element
  check, which a bound assertion watches.
- Timing at 2.5 ns is not met. Slow-corner setup slack before placement,
  from `make synth-<unit>` with the area mapping script (pessimistic): nk_smem
  -1,371 ps (vlreq_addr_i into the tile-port regulator), nk_vseq -4,304 ps
  (issue scoreboard). nk_axi +816, nk_rtr +481, nk_ni +653 (run with a raised
  memory limit, see below), nk_core +188, nk_vlsu +478, nk_xlane +193 ps. One
  lane (+457 ps) has 2,903 untimed endpoints, its ALU and MAC, because its
  clock selector is tied to the functional clock in the unit build. nk_part does not
  map (ABC failed): its commit copy uses variable part-selects over the
  2,216-bit table.
- nk_ni holds an 8,192-bit array outside the RAM wrappers, which the flow
  refuses at the 4,096-bit limit.
- Area is over the layout figure of 40,000 cells per unit and 250,000 per
  tile (`make synth-<unit>`): nk_axi 198,741, nk_rtr 78,558, nk_ni 92,682,
  nk_smem 87,303, nk_core 109,735, nk_vseq 47,066, nk_vlsu 88,493, nk_xlane
  56,700 and one lane 97,317 cells, about 1.05 million per tile. One lane is
  over its budget of 70,000: its VRF banks keep a load multiplexer on every
  stored bit because the flop RAM wrapper has no clock gates, and its four
  17x17 multipliers are a large share of the rest.
- `make pnr` has laid out only the clock selector wrapper (no unrouted net,
  no DRC, positive setup and hold at both corners); no unit has been laid
  out. `make synth` (the full cluster) has not been run.
- The FIR throughput target has not been measured.
- The partition share target is missed in both scenarios of `make svc`
  (worst deviation 6.7% in the bank scenario, 10.3% in the AXI scenario,
  where every partition is served below its programmed rate, the fastest
  most). The victim latency target is met.
- The FIR kernel reaches 66.4% of the 256 MAC per cycle peak (target 80%)
  and loses 4.53% of it with nk_lhm at its shortest interval (target 1%).
- The testbench's wear-out model forces the answer of a worn lane, not its
  result, so the lane's own compare is not exercised at the top level; the
  specification names no point inside nk_lane for it.
- The arbiter proof (`make formal-rtr`) covers the router arbiter alone; no
  starvation bound is proved for the router or the bank arbiter as a whole.
- Partitions that share a VC level can stall each other at nk_axi's ejection
  buffers and at a home NI's intake.
- nk_part grants error reports by fixed priority, so a high-numbered reporter
  can wait while lower ones report without pause.
- The reference models of the nk_smem and nk_ni tests were written by the
  designers of those units, not independently of them.
- The planted faults of nk_vseq and nk_vlsu name `make test-top`, which does
  not run the RTL yet, so they are not run in CI.
