#!/usr/bin/env python3
# ============================================================================
# lhm_patterns.py : lane test patterns with their expected results
# ============================================================================
"""Usage: lhm_patterns.py SET OUTPUT_DIR

Writes SET.hex (one repository word a line, for the testbench) and SET.inc
(assembler macros that load, reload and check the repository) for the
pattern set SET (main or reload). Expected results are computed here from
the RISC-V vector semantics of each operation, not by the lane model."""
import os
import random
import sys

# ---------------------------------------------------------------- control word
UNIT_ALU = 0
UNIT_MAC = 1
HAS_A = 1 << 12
HAS_B = 1 << 13
HAS_C = 1 << 14
SAT = 1 << 17

# operation codes of nk_lane.vh
ALU = {"add": 0, "sub": 1, "and": 7, "or": 8, "xor": 9, "sll": 10, "srl": 11, "sra": 12,
       "minu": 13, "min": 14, "maxu": 15, "max": 16, "saddu": 44, "aaddu": 48}
MAC = {"mul": 0, "mulhu": 2, "macc": 4, "nmsac": 5, "madd": 6}

REPO_WORDS = 512
CR_PAT_COUNT = 0x8008
CR_REPO = 0x9000


# ---------------------------------------------------------------- element arithmetic
def elements(word, bits):
    mask = (1 << bits) - 1
    return [(word >> (bits * i)) & mask for i in range(64 // bits)]


def packed(values, bits):
    mask = (1 << bits) - 1
    return sum((v & mask) << (bits * i) for i, v in enumerate(values))


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def element_result(op, a, b, c, bits):
    """Result of one element and whether it saturated. a is vs2, b is vs1
    and c the old vd."""
    top = (1 << bits) - 1
    if op == "add":
        return a + b, False
    if op == "sub":
        return a - b, False
    if op == "and":
        return a & b, False
    if op == "or":
        return a | b, False
    if op == "xor":
        return a ^ b, False
    if op == "sll":
        return a << (b % bits), False
    if op == "srl":
        return a >> (b % bits), False
    if op == "sra":
        return signed(a, bits) >> (b % bits), False
    if op == "minu":
        return min(a, b), False
    if op == "min":
        return min(signed(a, bits), signed(b, bits)), False
    if op == "maxu":
        return max(a, b), False
    if op == "max":
        return max(signed(a, bits), signed(b, bits)), False
    if op == "saddu":
        total = a + b
        return (top, True) if total > top else (total, False)
    if op == "aaddu":
        # vxrm 0, round to nearest up: add the bit shifted out
        total = a + b
        return (total >> 1) + (total & 1), False
    if op == "mul":
        return a * b, False
    if op == "mulhu":
        return (a * b) >> bits, False
    if op == "macc":
        return b * a + c, False
    if op == "nmsac":
        return c - b * a, False
    if op == "madd":
        return b * c + a, False
    raise ValueError(op)


# ---------------------------------------------------------------- patterns
def pattern(op, sew, a, b, c=None):
    """Control word, operands and expected result of one pattern. The B
    operand holds one value in every element, so that the result is the
    same whether the lane reads it as a vector word or as a scalar."""
    bits = 8 << sew
    b_word = packed([b] * (64 // bits), bits)
    unit = UNIT_MAC if op in MAC else UNIT_ALU
    code = MAC[op] if unit == UNIT_MAC else ALU[op]
    c_word = 0 if c is None else c
    results = [element_result(op, x, y, z, bits) for x, y, z in
               zip(elements(a, bits), elements(b_word, bits), elements(c_word, bits))]
    expected = packed([value for value, _ in results], bits)
    saturated = any(flag for _, flag in results)
    mask = (1 << (64 // bits)) - 1
    control = code | unit << 7 | sew << 8 | HAS_A | HAS_B | mask << 24
    if c is not None:
        control |= HAS_C
    if saturated:
        control |= SAT
    words = [control, a, b_word] + ([c] if c is not None else []) + [expected]
    return op, sew, words


def main_set(rng):
    def word():
        return rng.getrandbits(64)

    out = []
    for op, sew in [("add", 0), ("add", 1), ("add", 2), ("add", 3), ("sub", 0), ("sub", 3),
                    ("xor", 1), ("and", 2), ("or", 3), ("minu", 0), ("min", 1), ("maxu", 2),
                    ("max", 3), ("aaddu", 2)]:
        out.append(pattern(op, sew, word(), rng.getrandbits(8 << sew)))
    for op, sew in [("sll", 2), ("srl", 1), ("sra", 0)]:
        out.append(pattern(op, sew, word(), rng.randrange(1, 8 << sew)))
    # one word that saturates and one that does not
    out.append(pattern("saddu", 0, 0xf0e0d0c0b0a09080, 0x31))
    out.append(pattern("saddu", 1, 0x1234100023450001, 0x0101))
    for op, sew in [("mul", 1), ("mul", 3), ("mulhu", 2)]:
        out.append(pattern(op, sew, word(), rng.getrandbits(8 << sew)))
    for op, sew in [("macc", 1), ("macc", 2), ("nmsac", 0), ("madd", 3)]:
        out.append(pattern(op, sew, word(), rng.getrandbits(8 << sew), word()))
    return out


def reload_set(rng):
    return [pattern("xor", 3, rng.getrandbits(64), rng.getrandbits(64)),
            pattern("add", 0, rng.getrandbits(64), rng.getrandbits(8)),
            pattern("mul", 1, rng.getrandbits(64), rng.getrandbits(16))]


SETS = {"main": (main_set, "lhm_main"), "reload": (reload_set, "lhm_reload")}


# ---------------------------------------------------------------- output
def write_outputs(name, patterns, folder):
    words = [w for _, _, ws in patterns for w in ws]
    if len(words) > REPO_WORDS or len(patterns) > 255:
        sys.exit(f"lhm_patterns: set {name} does not fit the repository")
    upper = name.upper()
    with open(os.path.join(folder, f"{name}.hex"), "w") as hexfile:
        hexfile.write(f"// lhm_patterns.py set {name}: {len(patterns)} patterns, "
                      f"{len(words)} words\n")
        for w in words:
            hexfile.write(f"{w:016x}\n")
    lines = [f"/* lhm_patterns.py set {name}, generated at build time */",
             f"#define LHM_{upper}_COUNT {len(patterns)}",
             f"#define LHM_{upper}_WORDS {len(words)}", ""]
    lines.append(f"        .macro LHM_{upper}_LOAD")
    for i, w in enumerate(words):
        lines.append(f"        NK_CONFIG 0x{CR_REPO + 8 * i:04x}, 0x{w & 0xffffffff:08x}")
        lines.append(f"        NK_CONFIG 0x{CR_REPO + 8 * i + 4:04x}, 0x{w >> 32:08x}")
    lines += ["        .endm", ""]
    lines.append(f"        .macro LHM_{upper}_RELOAD delay")
    lines.append(f"        NK_CONFIG_RUN \\delay, 0x{CR_PAT_COUNT:04x}, 0")
    for i, w in enumerate(words):
        lines.append(f"        NK_CONFIG_RUN 0, 0x{CR_REPO + 8 * i:04x}, 0x{w & 0xffffffff:08x}")
        lines.append(f"        NK_CONFIG_RUN 0, 0x{CR_REPO + 8 * i + 4:04x}, 0x{w >> 32:08x}")
    lines.append(f"        NK_CONFIG_RUN 0, 0x{CR_PAT_COUNT:04x}, {len(patterns)}")
    lines += ["        .endm", ""]
    lines.append(f"        .macro LHM_{upper}_EXPECT_WORD index")
    for i, w in enumerate(words):
        lines.append(f"        .if \\index == {i}")
        lines.append(f"        NK_LHM_EXPECT 0x{CR_REPO + 8 * i:04x}, 0xffffffff, "
                     f"0x{w & 0xffffffff:08x}, 0x{w & 0xffffffff:08x}")
        lines.append(f"        NK_LHM_EXPECT 0x{CR_REPO + 8 * i + 4:04x}, 0xffffffff, "
                     f"0x{w >> 32:08x}, 0x{w >> 32:08x}")
        lines.append("        .endif")
    lines += ["        .endm", ""]
    with open(os.path.join(folder, f"{name}.inc"), "w") as inc:
        inc.write("\n".join(lines))


def main():
    if len(sys.argv) != 3 or sys.argv[1] not in SETS:
        sys.exit(__doc__)
    name, folder = sys.argv[1:]
    build, seed = SETS[name]
    os.makedirs(folder, exist_ok=True)
    write_outputs(name, build(random.Random(seed)), folder)


if __name__ == "__main__":
    main()
