#!/usr/bin/env python3
# ============================================================================
# nk_randgen.py : random instruction streams on named, fixed seeds
# ============================================================================
"""Usage: nk_randgen.py SEEDS_FILE NAME OUTPUT.S"""
import random
import sys

ALU_R = ["add", "sub", "sll", "slt", "sltu", "xor", "srl", "sra", "or", "and",
         "addw", "subw", "sllw", "srlw", "sraw",
         "mul", "mulh", "mulhsu", "mulhu", "div", "divu", "rem", "remu",
         "mulw", "divw", "divuw", "remw", "remuw"]
ALU_I = ["addi", "slti", "sltiu", "xori", "ori", "andi", "addiw"]
SHIFT_I = {"slli": 63, "srli": 63, "srai": 63, "slliw": 31, "srliw": 31, "sraiw": 31}
LOADS = {"lb": 1, "lh": 2, "lw": 4, "ld": 8, "lbu": 1, "lhu": 2, "lwu": 4}
STORES = {"sb": 1, "sh": 2, "sw": 4, "sd": 8}
BRANCHES = ["beq", "bne", "blt", "bge", "bltu", "bgeu"]

# x26 and x27 hold buffer bases and are never destinations
WORK = [r for r in range(5, 32) if r not in (26, 27)]


def reg(rng):
    return f"x{rng.choice(WORK)}"


def source(rng):
    return f"x{rng.choice([0] + WORK)}"


# A scalar stream ends by storing every register to a signature area, which
# the final memory comparison covers.
def generate(name, seed, kind, length):
    rng = random.Random(seed)
    lines = ['#include "nk_test.h"', "", "        .text", "        .globl main", "main:"]

    if kind == "tile":
        lines += ["        li      x27, NK_SMEM_BASE",
                  f"        li      x26, NK_SMEM_BASE + {rng.randrange(1, 16)} * NK_SMEM_TILE_SIZE"]
    else:
        lines += ["        la      x27, rbuf", "        la      x26, rbuf + 2048"]
    for r in WORK:
        lines.append(f"        li      x{r}, {rng.getrandbits(64):#x}")

    # tile memory is not loaded from the ELF, so the stream fills it first
    if kind == "tile":
        for base in ("x27", "x26"):
            for offset in range(0, 2048, 8):
                lines.append(f"        sd      x{rng.choice(WORK)}, {offset}({base})")

    label = 0
    pending_labels = []
    for step in range(length):
        for target in [t for t in pending_labels if t[1] == step]:
            lines.append(f"{target[0]}:")
        pending_labels = [t for t in pending_labels if t[1] != step]
        roll = rng.random()
        memory = kind in ("mem", "tile")
        if memory and roll < 0.25:
            op = rng.choice(list(LOADS))
            size = LOADS[op]
            offset = rng.randrange(0, 2048 // size) * size
            base = rng.choice(["x27", "x26"])
            lines.append(f"        {op:<7} {reg(rng)}, {offset}({base})")
        elif memory and roll < 0.45:
            op = rng.choice(list(STORES))
            size = STORES[op]
            offset = rng.randrange(0, 2048 // size) * size
            base = rng.choice(["x27", "x26"])
            lines.append(f"        {op:<7} {source(rng)}, {offset}({base})")
        elif roll < 0.70:
            lines.append(f"        {rng.choice(ALU_R):<7} {reg(rng)}, {source(rng)}, {source(rng)}")
        elif roll < 0.82:
            lines.append(f"        {rng.choice(ALU_I):<7} {reg(rng)}, {source(rng)}, {rng.randrange(-2048, 2048)}")
        elif roll < 0.90:
            op = rng.choice(list(SHIFT_I))
            lines.append(f"        {op:<7} {reg(rng)}, {source(rng)}, {rng.randrange(0, SHIFT_I[op] + 1)}")
        elif roll < 0.94:
            op = rng.choice(["lui", "auipc"])
            lines.append(f"        {op:<7} {reg(rng)}, {rng.randrange(0, 1 << 20)}")
        elif step + 4 < length:
            target = (f"skip_{label}", step + rng.randrange(1, 4))
            label += 1
            pending_labels.append(target)
            lines.append(f"        {rng.choice(BRANCHES):<7} {source(rng)}, {source(rng)}, {target[0]}")
        else:
            lines.append(f"        add     {reg(rng)}, {source(rng)}, {source(rng)}")
    for target in pending_labels:
        lines.append(f"{target[0]}:")

    lines.append("        la      x27, signature")
    for r in WORK:
        lines.append(f"        sd      x{r}, {8 * r}(x27)")
    lines += ["        fence", "        li      a0, 0", "        ret", "",
              "        .data", "        .balign 64", "rbuf:"]
    for _ in range(512):
        lines.append(f"        .dword  {rng.getrandbits(64):#x}")
    lines += ["        .balign 64", "signature:", "        .zero   256", ""]
    return f"/* {name}: seed {seed}, kind {kind}, {length} instructions */\n" + "\n".join(lines)


# ---------------------------------------------------------------- vector streams
# Destination group v8, sources v16 (vs2) and v24 (vs1), mask v0. The groups
# never overlap, so every operation below is legal at LMUL 1, 2 and 4.
VEC_SAME = ["vadd", "vsub", "vand", "vor", "vxor", "vsll", "vsrl", "vsra", "vminu", "vmin",
            "vmaxu", "vmax", "vmul", "vdivu", "vdiv", "vremu", "vrem", "vsaddu", "vsadd",
            "vssubu", "vssub", "vaaddu", "vaadd", "vasubu", "vasub", "vssrl", "vssra"]
VEC_ACC = ["vmacc", "vnmsac", "vmadd", "vnmsub"]
VEC_VI = ["vadd", "vand", "vor", "vxor", "vsll", "vsrl", "vsra", "vsaddu", "vsadd", "vssrl",
          "vssra", "vrsub"]
VEC_CMP = ["vmseq", "vmsne", "vmsltu", "vmslt", "vmsleu", "vmsle"]
VEC_RED = ["vredsum", "vredand", "vredor", "vredxor", "vredminu", "vredmin", "vredmaxu", "vredmax"]
VEC_WIDE = ["vwaddu", "vwadd", "vwsubu", "vwsub", "vwmulu", "vwmul", "vwmulsu"]
VEC_WIDE_ACC = ["vwmaccu", "vwmacc", "vwmaccsu"]
VEC_NARROW = ["vnsrl", "vnsra", "vnclipu", "vnclip"]
UNSIGNED_IMM = ("vsll", "vsrl", "vsra", "vssrl", "vssra")


def vector_op(rng, sew, lmul):
    mask = ", v0.t" if rng.random() < 0.3 else ""
    roll = rng.random()
    if roll < 0.35:
        op = rng.choice(VEC_SAME)
        form = rng.choice(["vv", "vx"])
        second = "v24" if form == "vv" else "x5"
        return f"{op}.{form} v8, v16, {second}{mask}", 8
    if roll < 0.45:
        op = rng.choice(VEC_VI)
        imm = rng.randrange(0, 32) if op in UNSIGNED_IMM else rng.randrange(-16, 16)
        return f"{op}.vi v8, v16, {imm}{mask}", 8
    if roll < 0.52:
        return f"{rng.choice(VEC_ACC)}.vv v8, v24, v16{mask}", 8
    if roll < 0.58:
        return f"{rng.choice(VEC_CMP)}.vv v8, v16, v24{mask}", 8
    if roll < 0.63:
        return f"{rng.choice(VEC_RED)}.vs v8, v16, v24{mask}", 8
    if roll < 0.68:
        return f"vmerge.vvm v8, v16, v24, v0", 8
    if roll < 0.74:
        op = rng.choice(["vslideup.vx", "vslidedown.vx", "vslide1up.vx", "vslide1down.vx"])
        return f"{op} v8, v16, x6{mask}", 8
    if sew < 64 and lmul < 8 and roll < 0.84:
        if rng.random() < 0.6:
            return f"{rng.choice(VEC_WIDE)}.vv v8, v16, v24{mask}", 8
        return f"{rng.choice(VEC_WIDE_ACC)}.vx v8, x5, v16{mask}", 8
    if sew < 64 and lmul < 8 and roll < 0.92:
        op = rng.choice(VEC_NARROW)
        return f"{op}.wv v8, v16, v24{mask}", 8
    if sew < 64 and roll < 0.96:
        return f"vsmul.vv v8, v16, v24{mask}", 8
    return f"vmulhu.vv v8, v16, v24{mask}" if sew < 64 else f"vmul.vx v8, v16, x5{mask}", 8


def generate_vector(name, seed, length, kind="vec"):
    rng = random.Random(seed)
    lines = [f"/* {name}: seed {seed}, kind {kind}, {length} instructions */",
             '#include "nk_test.h"', "", "        .text", "        .globl main", "main:",
             "        NK_VECTOR_INIT",
             "        addi    sp, sp, -16", "        sd      ra, 0(sp)",
             "        la      a2, rbuf",
             "        vsetvli t0, x0, e64, m8, tu, mu",
             "        vle64.v v8, (a2)",
             "        addi    a2, a2, 512",
             "        vle64.v v16, (a2)",
             "        addi    a2, a2, 512",
             "        vle64.v v24, (a2)",
             "        vsetvli t0, x0, e64, m1, tu, mu",
             "        addi    a2, a2, 512"]
    if kind == "vcmp":
        # the mask is written by a compare, from bit 0 of each random byte
        lines += ["        vle64.v v4, (a2)",
                  "        vsetvli t0, x0, e8, m1, tu, mu",
                  "        vand.vi v4, v4, 1",
                  "        vmsne.vi v0, v4, 0"]
    else:
        lines += ["        vle64.v v0, (a2)"]
    sew, lmul = 8, 1
    for step in range(length):
        if step % 6 == 0:
            sew = rng.choice([8, 16, 32, 64])
            lmul = rng.choice([1, 2, 4])
            avl = rng.randrange(0, (512 // sew) * lmul + 8)
            lines += [f"        li      t0, {avl}",
                      f"        vsetvli t1, t0, e{sew}, m{lmul}, tu, mu",
                      f"        li      x5, {rng.getrandbits(64):#x}",
                      f"        li      x6, {rng.randrange(0, 40)}",
                      f"        csrwi   vxrm, {rng.randrange(0, 4)}"]
        text, _ = vector_op(rng, sew, lmul)
        lines += [f"        {text}",
                  "        csrr    t2, vxsat",
                  "        la      a0, vdump",
                  "        vs8r.v  v8, (a0)",
                  "        li      a1, 512",
                  "        call    show_bytes"]
    lines += ["        ld      ra, 0(sp)", "        addi    sp, sp, 16", "        li      a0, 0",
              "        ret", "",
              "show_bytes:",
              "        ld      t3, 0(a0)",
              "        ld      t4, 8(a0)",
              "        ld      t5, 16(a0)",
              "        ld      t6, 24(a0)",
              "        addi    a0, a0, 32",
              "        addi    a1, a1, -32",
              "        bnez    a1, show_bytes",
              "        ret", "",
              "        .data", "        .balign 64", "vdump:", "        .zero   512", "rbuf:"]
    for _ in range(3 * 64 + 8):
        lines.append(f"        .dword  {rng.getrandbits(64):#x}")
    return "\n".join(lines) + "\n"


# ---------------------------------------------------------------- shared streams
# Four harts race on sixteen words in tile 5 and sixteen in tile 0 with loads,
# stores, AMOs and LR/SC. The outcome depends on the banks' order, which the
# model follows, so every hart's registers end up in a signature per hart.
SHARE_AMO = ["amoadd.d", "amoswap.d", "amoxor.d", "amoor.d", "amoand.d", "amomin.d",
             "amomaxu.d", "amoadd.w", "amoswap.w"]


def generate_shared(name, seed, length):
    rng = random.Random(seed)
    lines = [f"/* {name}: seed {seed}, kind share, {length} instructions per hart */",
             '#include "nk_test.h"', "",
             "        NK_CONFIG NK_CR_BARRIER_MASK_0, 0xf",
             "        NK_CONFIG NK_CR_FETCH_EN, 0xf", "",
             "        .macro  BARRIER",
             "        fence",
             "        li      t0, NK_CTRL_BASE + NK_HR_ARRIVE_OFFSET",
             "        sw      zero, 0(t0)",
             "        li      t1, MIP_BARRIER",
             "        csrs    mie, t1",
             "1:      wfi",
             "        csrr    t0, mip",
             "        and     t0, t0, t1",
             "        beqz    t0, 1b",
             "        csrc    mip, t1",
             "        .endm", "",
             "        .text", "        .globl main", "main:",
             "        mv      s0, a0",
             "        li      x27, NK_SMEM_BASE + 0x5000",
             "        li      x26, NK_SMEM_BASE + 5 * NK_SMEM_TILE_SIZE + 0x5000",
             "        bnez    s0, 2f"]
    for base in ("x27", "x26"):
        for offset in range(0, 128, 8):
            lines.append(f"        sd      zero, {offset}({base})")
    lines += ["2:      BARRIER"]
    for hart in range(4):
        lines.append(f"        li      t0, {hart}")
        lines.append(f"        beq     s0, t0, hart_{hart}")
    lines.append("        j       finish")
    work = [r for r in WORK if r not in (5, 6, 8)]
    for hart in range(4):
        lines.append(f"hart_{hart}:")
        for r in work:
            lines.append(f"        li      x{r}, {rng.getrandbits(64):#x}")
        for _ in range(length):
            roll = rng.random()
            base = rng.choice(["x27", "x26"])
            if roll < 0.25:
                op = rng.choice(list(LOADS))
                size = LOADS[op]
                offset = rng.randrange(0, 128 // size) * size
                lines.append(f"        {op:<7} x{rng.choice(work)}, {offset}({base})")
            elif roll < 0.45:
                op = rng.choice(list(STORES))
                size = STORES[op]
                offset = rng.randrange(0, 128 // size) * size
                lines.append(f"        {op:<7} x{rng.choice(work)}, {offset}({base})")
            elif roll < 0.70:
                op = rng.choice(SHARE_AMO)
                size = 8 if op.endswith(".d") else 4
                offset = rng.randrange(0, 128 // size) * size
                lines.append(f"        addi    t1, {base}, {offset}")
                lines.append(f"        {op:<9} x{rng.choice(work)}, x{rng.choice(work)}, (t1)")
            elif roll < 0.85:
                offset = rng.randrange(0, 16) * 8
                lines.append(f"        addi    t1, {base}, {offset}")
                lines.append(f"        lr.d    x{rng.choice(work)}, (t1)")
                lines.append(f"        add     x{rng.choice(work)}, x{rng.choice(work)}, x{rng.choice(work)}")
                lines.append(f"        sc.d    x{rng.choice(work)}, x{rng.choice(work)}, (t1)")
            else:
                lines.append(f"        {rng.choice(ALU_R[:10]):<7} x{rng.choice(work)}, x{rng.choice(work)}, x{rng.choice(work)}")
        lines.append("        j       finish")
    lines += ["finish:",
              "        la      t0, signature",
              "        slli    t1, s0, 8",
              "        add     t0, t0, t1"]
    for r in work:
        lines.append(f"        sd      x{r}, {8 * r}(t0)")
    lines += ["        BARRIER",
              "        li      a0, 0",
              "        ret", "",
              "        .data", "        .balign 64", "signature:", "        .zero   1024", ""]
    return "\n".join(lines)


def main():
    seeds_file, name, output = sys.argv[1:4]
    with open(seeds_file) as table:
        for line in table:
            fields = line.split()
            if not fields or fields[0].startswith("#") or fields[0] != name:
                continue
            if fields[2] in ("vec", "vcmp"):
                text = generate_vector(name, int(fields[1], 0), int(fields[3]), fields[2])
            elif fields[2] == "share":
                text = generate_shared(name, int(fields[1], 0), int(fields[3]))
            else:
                text = generate(name, int(fields[1], 0), fields[2], int(fields[3]))
            with open(output, "w") as out:
                out.write(text)
            return
    sys.exit(f"nk_randgen: no stream named {name} in {seeds_file}")


if __name__ == "__main__":
    main()
