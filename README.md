# Nootka-MC

Nootka-MC is a 16-tile RISC-V many-core perception cluster for an automotive
central-compute SoC, written in Verilog-2005 for ASAP7 at 400 MHz. Tiles sit
on a 4x4 mesh; each holds an RV64IMA core, a vector unit with four 64-bit
lanes and a spare, 128 KiB of tile memory, a network interface and a router.
nk_axi connects the mesh to DRAM over AXI4, and nk_part holds the partition
tables, timers, barriers and the AXI4-Lite configuration port.

```
            x=0        x=1         x=2         x=3         x=4        x=5
          +-------+  +--------+  +--------+  +--------+  +--------+
   y=0    |       |--| tile 0 |--| tile 1 |--| tile 2 |--| tile 3 |--  nk_part
          |       |  +--------+  +--------+  +--------+  +--------+
   y=1    |       |--| tile 4 |--| tile 5 |--| tile 6 |--| tile 7 |--  (nk_lhm)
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
| sw/include/nk_regs.h | Register header for software |

## Features

This list holds only what is built and tested. It grows unit by unit.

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

None yet.

## Known issues

The following are not built, or built and failing.

- nk_lhm, the lane health monitor, is specified (doc/interface.rst Section 13)
  and not built. The east port of row 1 has no node.
