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
QEMU_REG = re.compile(r"x(\d+)/\w+\s+([0-9a-f]{16})")


# QEMU runs one instruction per translation block with '-d cpu', so it logs
# the machine state before every instruction.
def qemu_states(path, entry):
    states, state = [], None
    with open(path) as log:
        for line in log:
            fields = line.split()
            if len(fields) == 2 and fields[0] in ("pc", "mcause", "mtval"):
                if fields[0] == "pc":
                    state = {"pc": int(fields[1], 16), "x": [0] * 32}
                    states.append(state)
                else:
                    state[fields[0]] = int(fields[1], 16)
            elif state is not None:
                for reg, value in QEMU_REG.findall(line):
                    state["x"][int(reg)] = int(value, 16)
    start = next((i for i, s in enumerate(states) if s["pc"] == entry), None)
    if start is None:
        sys.exit(f"qemu_compare: QEMU never reached 0x{entry:x}")
    return states[start:]


def main():
    model_log, qemu_log, entry = sys.argv[1], sys.argv[2], int(sys.argv[3], 0)
    states = qemu_states(qemu_log, entry)
    regs = list(states[0]["x"])
    errors = 0
    steps = 0
    skipped = 0
    with open(model_log) as log:
        for line_number, line in enumerate(log):
            match = MODEL_LINE.match(line)
            if not match:
                sys.exit(f"qemu_compare: unparsed model line {line_number + 1}: {line.strip()}")
            pc = int(match.group(1), 16)
            number = line_number - skipped
            # QEMU faults an instruction fetch while translating, so it logs no
            # state for the faulting PC; the handler's state follows directly.
            if match.group(3) and int(match.group(3), 16) == 1:
                skipped += 1
                state = states[number] if number < len(states) else {}
                for name, group in (("mcause", 3), ("mtval", 4)):
                    if state.get(name) != int(match.group(group), 16):
                        print(f"step {number}: fetch fault {name} differs from QEMU")
                        errors += 1
                steps += 1
                continue
            if number >= len(states):
                print(f"step {number}: QEMU log ends before the model at pc 0x{pc:x}")
                errors += 1
                break
            if states[number]["pc"] != pc:
                print(f"step {number}: pc model 0x{pc:x}, QEMU 0x{states[number]['pc']:x}")
                errors += 1
                break
            if match.group(5) and match.group(6):
                regs[int(match.group(5))] = int(match.group(6), 16)
            steps += 1
            if number + 1 >= len(states):
                continue
            after = states[number + 1]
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
            if errors > 10:
                break
    if steps == 0:
        sys.exit("qemu_compare: empty model log")
    print(f"qemu_compare: {steps} instructions, {errors} differences")
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
