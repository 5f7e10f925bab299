#!/usr/bin/env python3
# ============================================================================
# qemu_compare.py : model commit log against a QEMU CPU log
# ============================================================================
"""Usage: qemu_compare.py MODEL_LOG QEMU_LOG ENTRY_PC"""
import re
import sys

MODEL_LINE = re.compile(
    r"core +\d+: \d 0x([0-9a-f]+) \(0x([0-9a-f]+)\)"
    r"(?: trap 0x([0-9a-f]+) tval 0x([0-9a-f]+))?(?: x(\d+) +(?:0x([0-9a-f]+)|pending))?")
MODEL_VREG = re.compile(r"core +\d+: \+ v(\d+) ([0-9a-f]+)$")
MODEL_VCSR = re.compile(
    r"core +\d+: \+ vl 0x([0-9a-f]+) vtype 0x([0-9a-f]+) vstart 0x([0-9a-f]+)"
    r" vxsat 0x([0-9a-f]+) vxrm 0x([0-9a-f]+)$")
QEMU_REG = re.compile(r"x(\d+)/\w+\s+([0-9a-f]{16})")
VECTOR_CSRS = ("vl", "vtype", "vstart", "vxsat", "vxrm")


# QEMU runs one instruction per translation block with '-d cpu', so it logs
# the machine state before every instruction. States are read one at a
# time, because a log with '-d vpu' holds 4 KiB of vector registers each.
def qemu_states(path, entry):
    state, started = None, False
    with open(path) as log:
        for line in log:
            fields = line.split()
            if len(fields) == 2 and fields[0] == "pc":
                if state is not None and (started or state["pc"] == entry):
                    started = True
                    yield state
                state = {"pc": int(fields[1], 16), "x": [0] * 32, "v": {}}
            elif state is None:
                continue
            elif len(fields) == 2 and fields[0] in ("mcause", "mtval") + VECTOR_CSRS:
                state[fields[0]] = int(fields[1], 16)
            elif len(fields) == 2 and fields[0][0] == "v" and fields[0][1:].isdigit():
                state["v"][int(fields[0][1:])] = fields[1]
            else:
                for reg, value in QEMU_REG.findall(line):
                    state["x"][int(reg)] = int(value, 16)
    if state is not None and (started or state["pc"] == entry):
        yield state


# One model step: its commit line and the vector state lines after it.
def model_steps(path):
    step = None
    with open(path) as log:
        for line_number, line in enumerate(log, 1):
            match = MODEL_LINE.match(line)
            if match:
                if step is not None:
                    yield step
                step = {"match": match, "vreg": {}, "vcsr": None}
                continue
            vreg = MODEL_VREG.match(line)
            vcsr = MODEL_VCSR.match(line)
            if step is None or not (vreg or vcsr):
                sys.exit(f"qemu_compare: unparsed model line {line_number}: {line.strip()}")
            if vreg:
                step["vreg"][int(vreg.group(1))] = vreg.group(2)
            else:
                step["vcsr"] = [int(group, 16) for group in vcsr.groups()]
    if step is not None:
        yield step


def main():
    model_log, qemu_log, entry = sys.argv[1], sys.argv[2], int(sys.argv[3], 0)
    states = qemu_states(qemu_log, entry)
    current = next(states, None)
    if current is None:
        sys.exit(f"qemu_compare: QEMU never reached 0x{entry:x}")
    after = next(states, None)
    regs = list(current["x"])
    vregs = None
    vcsrs = None
    errors = 0
    steps = 0
    vector_steps = 0
    number = 0

    for step in model_steps(model_log):
        match = step["match"]
        pc = int(match.group(1), 16)

        # QEMU faults an instruction fetch while translating, so it logs no
        # state for the faulting PC; the handler's state follows directly.
        if match.group(3) and int(match.group(3), 16) == 1:
            for name, group in (("mcause", 3), ("mtval", 4)):
                if current.get(name) != int(match.group(group), 16):
                    print(f"step {number}: fetch fault {name} differs from QEMU")
                    errors += 1
            steps += 1
            continue
        if current is None:
            print(f"step {number}: QEMU log ends before the model at pc 0x{pc:x}")
            errors += 1
            break
        if current["pc"] != pc:
            print(f"step {number}: pc model 0x{pc:x}, QEMU 0x{current['pc']:x}")
            errors += 1
            break

        # model state after the step
        if match.group(5) and match.group(6):
            regs[int(match.group(5))] = int(match.group(6), 16)
        if step["vreg"] or step["vcsr"]:
            if vregs is None:
                if len(step["vreg"]) != 32 or step["vcsr"] is None:
                    sys.exit(f"qemu_compare: first vector state at step {number} is not complete")
                vregs, vcsrs = {}, []
            vregs.update(step["vreg"])
            if step["vcsr"] is not None:
                vcsrs = step["vcsr"]
        steps += 1

        if after is not None:
            for reg in range(1, 32):
                if regs[reg] != after["x"][reg]:
                    print(f"step {number}: pc 0x{pc:x} x{reg} model 0x{regs[reg]:016x},"
                          f" QEMU 0x{after['x'][reg]:016x}")
                    errors += 1
            if match.group(3):
                for name, group in (("mcause", 3), ("mtval", 4)):
                    if after.get(name) != int(match.group(group), 16):
                        print(f"step {number}: pc 0x{pc:x} {name} model 0x{int(match.group(group), 16):x},"
                              f" QEMU 0x{after.get(name, 0):x}")
                        errors += 1

            # every vector register and CSR once the model logs them
            if vregs is not None:
                if len(after["v"]) != 32:
                    sys.exit(f"qemu_compare: QEMU state at step {number + 1} has no vector registers"
                             " (run QEMU with -d vpu)")
                for reg in range(32):
                    if vregs[reg] != after["v"][reg]:
                        print(f"step {number}: pc 0x{pc:x} v{reg} model {vregs[reg]},"
                              f" QEMU {after['v'][reg]}")
                        errors += 1
                for name, value in zip(VECTOR_CSRS, vcsrs):
                    if after.get(name) != value:
                        print(f"step {number}: pc 0x{pc:x} {name} model 0x{value:x},"
                              f" QEMU 0x{after.get(name, 0):x}")
                        errors += 1
                vector_steps += 1
        if errors > 10:
            break
        current, after = after, next(states, None)
        number += 1

    if steps == 0:
        sys.exit("qemu_compare: empty model log")
    print(f"qemu_compare: {steps} instructions, {vector_steps} with vector state compared,"
          f" {errors} differences")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
