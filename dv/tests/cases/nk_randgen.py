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
# never overlap, so every operation below is legal at LMUL 1, 2 and 4. Every
# result is stored with vs8r.v into its own slot of a DRAM area that s11
# walks, where the final memory comparison checks it.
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
    lines += ["        la      s11, results"]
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
                  "        vs8r.v  v8, (s11)",
                  "        addi    s11, s11, 512"]
    lines += ["        ld      ra, 0(sp)", "        addi    sp, sp, 16", "        li      a0, 0",
              "        ret", "",
              "        .bss", "        .balign 64", "results:", f"        .zero   {512 * length}",
              "        .data", "        .balign 64", "rbuf:"]
    for _ in range(3 * 64 + 8):
        lines.append(f"        .dword  {rng.getrandbits(64):#x}")
    return "\n".join(lines) + "\n"


# ---------------------------------------------------------------- extended vector streams
# Destination group v8 (up to LMUL 8), sources v16 and v24, mask v0 and a
# second mask register v1. Mask results go to v1 and are stored with vsm.v,
# so that no mask register is read as data.
VEXT_VX_ONLY = ["vmulhu", "vmulh", "vmulhsu", "vdivu", "vdiv", "vremu", "vrem", "vaaddu",
                "vaadd", "vasubu", "vasub", "vsmul"]
VEXT_CMP_VX = ["vmseq", "vmsne", "vmsltu", "vmslt", "vmsleu", "vmsle", "vmsgtu", "vmsgt"]
VEXT_CMP_VI = ["vmseq", "vmsne", "vmsleu", "vmsle", "vmsgtu", "vmsgt"]
VEXT_WRED = ["vwredsumu", "vwredsum"]
VEXT_WIDE_W = ["vwaddu", "vwadd", "vwsubu", "vwsub"]
VEXT_MASK_LOGIC = ["vmand", "vmnand", "vmandn", "vmxor", "vmor", "vmnor", "vmorn", "vmxnor"]
VEXT_MASK_SCAN = ["vmsbf", "vmsif", "vmsof"]
MUL_HIGH = ("vmulhu", "vmulh", "vmulhsu", "vsmul")


def vext_op(rng, sew, lmul):
    """Returns (text, result, honours_vstart); result is 'group', 'mask' or 'scalar'."""
    mask = ", v0.t" if rng.random() < 0.3 else ""
    wide_ok = sew < 64 and lmul < 8
    roll = rng.random()
    if roll < 0.20:
        op = rng.choice(VEC_SAME)
        if sew == 64 and op in MUL_HIGH:
            op = "vmul"
        form = rng.choice(["vv", "vx"])
        second = "v24" if form == "vv" else "x5"
        return f"{op}.{form} v8, v16, {second}{mask}", "group", True
    if roll < 0.26:
        op = rng.choice(VEXT_VX_ONLY)
        if sew == 64 and op in MUL_HIGH:
            op = "vdiv"
        return f"{op}.vx v8, v16, x5{mask}", "group", True
    if roll < 0.31:
        op = rng.choice(VEC_VI)
        imm = rng.randrange(0, 32) if op in UNSIGNED_IMM else rng.randrange(-16, 16)
        return f"{op}.vi v8, v16, {imm}{mask}", "group", True
    if roll < 0.35:
        op = rng.choice(VEC_ACC)
        if rng.random() < 0.5:
            return f"{op}.vv v8, v24, v16{mask}", "group", True
        return f"{op}.vx v8, x5, v16{mask}", "group", True
    if roll < 0.41:
        form = rng.choice(["vv", "vx", "vi"])
        if form == "vv":
            return f"{rng.choice(VEC_CMP)}.vv v1, v16, v24{mask}", "mask", True
        if form == "vx":
            return f"{rng.choice(VEXT_CMP_VX)}.vx v1, v16, x5{mask}", "mask", True
        return f"{rng.choice(VEXT_CMP_VI)}.vi v1, v16, {rng.randrange(-16, 16)}{mask}", "mask", True
    if roll < 0.46:
        if wide_ok and rng.random() < 0.3:
            return f"{rng.choice(VEXT_WRED)}.vs v8, v16, v24{mask}", "group", False
        return f"{rng.choice(VEC_RED)}.vs v8, v16, v24{mask}", "group", False
    if roll < 0.50:
        form = rng.choice(["vvm v8, v16, v24, v0", "vxm v8, v16, x5, v0",
                           f"vim v8, v16, {rng.randrange(-16, 16)}, v0"])
        return f"vmerge.{form}", "group", True
    if roll < 0.53:
        return rng.choice(["vmv.v.v v8, v24", "vmv.v.x v8, x5", f"vmv.v.i v8, {rng.randrange(-16, 16)}",
                           "vmv.s.x v8, x5"]), "group", True
    if roll < 0.56:
        form = rng.choice(["vadc.vvm v8, v16, v24, v0", "vadc.vxm v8, v16, x5, v0",
                           "vsbc.vvm v8, v16, v24, v0", "vsbc.vxm v8, v16, x5, v0"])
        return form, "group", True
    if roll < 0.59:
        form = rng.choice(["vmadc.vvm v1, v16, v24, v0", "vmadc.vv v1, v16, v24",
                           "vmadc.vi v1, v16, 7", "vmsbc.vxm v1, v16, x5, v0", "vmsbc.vv v1, v16, v24"])
        return form, "mask", True
    if roll < 0.66:
        kind = rng.randrange(6)
        if kind == 0:
            return f"vslideup.vx v8, v16, x6{mask}", "group", True
        if kind == 1:
            return f"vslideup.vi v8, v16, {rng.randrange(0, 32)}{mask}", "group", True
        if kind == 2:
            return f"vslidedown.vx v8, v16, x6{mask}", "group", True
        if kind == 3:
            return f"vslidedown.vi v8, v16, {rng.randrange(0, 32)}{mask}", "group", True
        if kind == 4:
            return f"vslide1up.vx v8, v16, x5{mask}", "group", True
        return f"vslide1down.vx v8, v16, x5{mask}", "group", True
    if wide_ok and roll < 0.73:
        if rng.random() < 0.3:
            return f"{rng.choice(VEXT_WIDE_W)}.w{rng.choice(['v v8, v16, v24', 'x v8, v16, x5'])}{mask}", "group", True
        if rng.random() < 0.6:
            return f"{rng.choice(VEC_WIDE)}.vv v8, v16, v24{mask}", "group", True
        return f"{rng.choice(VEC_WIDE_ACC + ['vwmaccus'])}.vx v8, x5, v16{mask}", "group", True
    if wide_ok and roll < 0.78:
        op = rng.choice(VEC_NARROW)
        form = rng.choice([f"wv v8, v16, v24", "wx v8, v16, x6", f"wi v8, v16, {rng.randrange(0, 32)}"])
        return f"{op}.{form}{mask}", "group", True
    if roll < 0.81:
        factors = [f for f in (2, 4, 8) if sew // f >= 8]
        if factors:
            factor = rng.choice(factors)
            return f"{rng.choice(['vzext', 'vsext'])}.vf{factor} v8, v16{mask}", "group", True
    if roll < 0.84:
        return f"{rng.choice(VEXT_MASK_LOGIC)}.mm v1, v1, v0", "mask", True
    if roll < 0.87:
        return rng.choice([f"vcpop.m x7, v1{mask}", f"vfirst.m x7, v1{mask}",
                           "vmv.x.s x7, v16"]), "scalar", False
    if roll < 0.90:
        return f"{rng.choice(VEXT_MASK_SCAN)}.m v1, v0", "mask", False
    if roll < 0.93:
        return rng.choice([f"viota.m v8, v1{mask}", f"vid.v v8{mask}"]), "group", False
    if roll < 0.96:
        regs = rng.choice([1, 2, 4, 8])
        return f"vmv{regs}r.v v8, v{rng.choice([16, 24])}", "group", False
    return f"vsaddu.vv v8, v16, v24{mask}", "group", True


def generate_vext(name, seed, length, kind="vext"):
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
             "        addi    a2, a2, 512",
             "        vsetvli t0, x0, e8, m8, tu, mu",
             "        vlm.v   v0, (a2)",
             "        addi    a2, a2, 64",
             "        vlm.v   v1, (a2)",
             "        la      s11, results"]
    sew, lmul = 8, 1
    for step in range(length):
        if step % 5 == 0:
            sew = rng.choice([8, 16, 32, 64])
            lmul = rng.choice([1, 2, 4, 8])
            avl = rng.randrange(0, (512 // sew) * lmul + 8)
            # vpol streams take every tail and mask policy
            policy = "tu, mu"
            if kind == "vpol":
                policy = f"{rng.choice(['tu', 'ta'])}, {rng.choice(['mu', 'ma'])}"
            lines += [f"        li      t0, {avl}",
                      f"        vsetvli s4, t0, e{sew}, m{lmul}, {policy}",
                      f"        li      x5, {rng.getrandbits(64):#x}",
                      f"        li      x6, {rng.choice([0, 1, 3, 7, 15, 31, 64, 100, 255, 511, -1])}",
                      f"        csrwi   vxrm, {rng.randrange(0, 4)}"]
        text, result, honours = vext_op(rng, sew, lmul)
        if honours and rng.random() < (0.35 if kind == "vpol" else 0.15):
            lines += [f"        li      t2, {rng.randrange(0, (512 // sew) * lmul)}",
                      "        csrw    vstart, t2"]
        lines.append(f"        {text}")
        lines.append("        csrr    t2, vxsat")
        if result == "group":
            lines += ["        vs8r.v  v8, (s11)",
                      "        addi    s11, s11, 512"]
        elif result == "mask":
            lines += ["        vsetvli t3, x0, e8, m8, tu, mu",
                      "        vsm.v   v1, (s11)",
                      "        addi    s11, s11, 64",
                      f"        vsetvli zero, s4, e{sew}, m{lmul}, {policy}"]
        # a mask result sometimes becomes the next mask operand
        if result == "mask" and rng.random() < 0.2:
            lines.append(f"        vmor.mm v0, v1, v1")
    lines += ["        ld      ra, 0(sp)", "        addi    sp, sp, 16", "        li      a0, 0",
              "        ret", "",
              "        .bss", "        .balign 64", "results:", f"        .zero   {512 * length}",
              "        .data", "        .balign 64", "rbuf:"]
    for _ in range(3 * 64 + 16):
        lines.append(f"        .dword  {rng.getrandbits(64):#x}")
    return "\n".join(lines) + "\n"


# ---------------------------------------------------------------- vector memory streams
# Unit-stride, strided, indexed, fault-only-first, mask and whole-register
# accesses at random EEW, vtype, masks and start index into an 8 KiB
# buffer: DRAM for kind vmem, local and remote tile memory for vtile. Loads
# land in v8 and stores take v16. A vtile stream reads every loaded group
# and every stored span back into scalar registers. A vmem stream copies
# them into its own result slots instead, which the final memory comparison
# checks, because scalar loads from DRAM would take most of its run.
VMEM_BYTES = 8192


def emul8(lmul, eew, sew):
    return lmul * 8 * eew // sew


def vmem_access(rng, sew, lmul, vl, bases, labels):
    """Returns (lines, shown span or None, group register count for loads)."""
    mask = ", v0.t" if rng.random() < 0.3 else ""
    base = rng.choice(bases)
    eews = [e for e in (8, 16, 32, 64) if 1 <= emul8(lmul, e, sew) <= 64]
    roll = rng.random()
    out = []
    if roll < 0.45:
        # unit-stride or strided, load or store
        eew = rng.choice(eews)
        regs = max(1, emul8(lmul, eew, sew) // 8)
        eb = eew // 8
        strided = rng.random() < 0.5
        stride = rng.choice([0, eb, -eb, 2 * eb, 3 * eb, -5 * eb, 8, 24, -40, 64]) if strided else eb
        stride = stride // eb * eb if stride else 0
        span = max(1, vl) * max(abs(stride), eb)
        if span > 2048:
            stride, span = eb, max(1, vl) * eb
            strided = False
        low = span if stride < 0 else 0
        start = rng.randrange(low, VMEM_BYTES - (0 if stride < 0 else span) - eb + 1)
        start = start // eb * eb
        out.append(f"        li      t3, {start}")
        out.append(f"        add     t3, t3, {base}")
        store = rng.random() < 0.45
        if strided:
            out.append(f"        li      t4, {stride}")
            op = f"vsse{eew}.v v16, (t3), t4{mask}" if store else f"vlse{eew}.v v8, (t3), t4{mask}"
        elif not store and not mask and rng.random() < 0.2:
            op = f"vle{eew}ff.v v8, (t3)"
        else:
            op = f"vse{eew}.v v16, (t3){mask}" if store else f"vle{eew}.v v8, (t3){mask}"
        lo = start - (span - eb if stride < 0 else 0)
        hi = start + (eb if stride < 0 else span)
        return out, op, (base, lo, hi) if store else None, regs
    if roll < 0.75:
        # indexed: distinct offsets, so an unordered store has one outcome
        eb = sew // 8
        count = max(1, vl)
        ieews = [e for e in (8, 16, 32, 64) if 1 <= emul8(lmul, e, sew) <= 32 and
                 min(VMEM_BYTES, 1 << e) // eb >= count]
        if not ieews:
            return vmem_access(rng, sew, lmul, vl, bases, labels)
        ieew = rng.choice(ieews)
        iemul8 = emul8(lmul, ieew, sew)
        limit = min(VMEM_BYTES, 1 << ieew) // eb
        slots = rng.sample(range(0, limit), count)
        offsets = [s * eb for s in slots]
        label = f"idx_{len(labels)}"
        directive = {8: ".byte", 16: ".hword", 32: ".word", 64: ".dword"}[ieew]
        labels.append((label, directive, offsets))
        out += [f"        vsetvli zero, t1, e{ieew}, m{max(1, iemul8 // 8)}, tu, mu",
                f"        la      t3, {label}",
                f"        vle{ieew}.v v4, (t3)",
                f"        vsetvli zero, t1, e{sew}, m{lmul}, tu, mu"]
        store = rng.random() < 0.45
        order = rng.choice(["ux", "ox"])
        if store:
            op = f"vs{order}ei{ieew}.v v16, ({base}), v4{mask}"
        else:
            op = f"vl{order}ei{ieew}.v v8, ({base}), v4{mask}"
        regs = max(1, lmul)
        return out, op, (base, 0, max(offsets) + eb) if store else None, regs
    if roll < 0.85:
        regs = rng.choice([1, 2, 4, 8])
        eew = rng.choice([8, 16, 32, 64])
        start = rng.randrange(0, (VMEM_BYTES - 64 * regs) // 64) * 64
        out += [f"        li      t3, {start}", f"        add     t3, t3, {base}"]
        if rng.random() < 0.5:
            return out, f"vs{regs}r.v v16, (t3)", (base, start, start + 64 * regs), 8
        return out, f"vl{regs}re{eew}.v v8, (t3)", None, regs
    start = rng.randrange(0, VMEM_BYTES - 64)
    out += [f"        li      t3, {start}", f"        add     t3, t3, {base}"]
    if rng.random() < 0.5:
        return out, "vsm.v v1, (t3)", (base, start, start + (vl + 7) // 8), 8
    return out, "vlm.v v1, (t3)", None, 8


def generate_vmem(name, seed, kind, length):
    rng = random.Random(seed)
    tile = kind == "vtile"
    lines = [f"/* {name}: seed {seed}, kind {kind}, {length} accesses */",
             '#include "nk_test.h"', "", "        .text", "        .globl main", "main:",
             "        NK_VECTOR_INIT",
             "        addi    sp, sp, -16", "        sd      ra, 0(sp)"]
    if tile:
        remote = rng.randrange(1, 16)
        lines += ["        li      s2, NK_SMEM_BASE + 0x4000",
                  f"        li      s3, NK_SMEM_BASE + {remote} * NK_SMEM_TILE_SIZE + 0x6000"]
        bases = ["s2", "s3"]
    else:
        lines += ["        la      s2, vbuf"]
        bases = ["s2"]
    # the buffers start from the random table, copied by whole registers
    lines += ["        la      a2, rbuf",
              "        vsetvli t0, x0, e64, m8, tu, mu",
              "        vle64.v v16, (a2)",
              "        addi    a2, a2, 512",
              "        vle64.v v24, (a2)",
              "        vsetvli t0, x0, e8, m8, tu, mu",
              "        addi    a2, a2, 512",
              "        vlm.v   v0, (a2)",
              "        addi    a2, a2, 64",
              "        vlm.v   v1, (a2)",
              "        vsetvli t0, x0, e64, m8, tu, mu"]
    for base in bases:
        lines += [f"        mv      t3, {base}", "        la      a2, rbuf", "        li      t4, 16",
                  "1:      vl8re64.v v8, (a2)", "        vs8r.v  v8, (t3)", "        addi    a2, a2, 64",
                  "        addi    t3, t3, 512", "        addi    t4, t4, -1", "        bnez    t4, 1b"]
    labels = []
    sew, lmul = 8, 1
    vl = 0
    kept = 0
    if not tile:
        lines.append("        la      s11, results")
    for step in range(length):
        if step % 4 == 0:
            sew = rng.choice([8, 16, 32, 64])
            lmul = rng.choice([1, 2, 4, 8])
            vlmax = (512 // sew) * lmul
            vl = min(rng.randrange(1, vlmax + 8), vlmax)
            lines += [f"        li      t0, {vl}",
                      f"        vsetvli t1, t0, e{sew}, m{lmul}, tu, mu"]
            if rng.random() < 0.5:
                lines.append(f"        vadd.vx v16, v24, t1")
        setup, op, span, regs = vmem_access(rng, sew, lmul, vl, bases, labels)
        lines += setup
        # whole-register and mask accesses are left out, because QEMU aborts
        # when vstart reaches their element count
        if rng.random() < 0.12 and vl > 1 and not op.startswith(("vl1", "vl2", "vl4", "vl8", "vs1",
                                                                  "vs2", "vs4", "vs8", "vlm", "vsm")) \
                and "ff" not in op:
            lines += [f"        li      t2, {rng.randrange(0, vl)}", "        csrw    vstart, t2"]
        lines.append(f"        {op}")
        if "ff" in op:
            lines += ["        csrr    t2, vl", f"        vsetvli zero, t1, e{sew}, m{lmul}, tu, mu"]
        if span:
            base, lo, hi = span
            lo &= ~31
            hi = (hi + 31) & ~31
            lines += [f"        li      a0, {lo}", f"        add     a0, a0, {base}",
                      f"        li      a1, {hi - lo}"]
            if tile:
                lines.append("        call    show_bytes")
            else:
                lines += ["        call    keep_span",
                          f"        vsetvli zero, t1, e{sew}, m{lmul}, tu, mu"]
                kept += hi - lo
        elif op.startswith("vlm"):
            if tile:
                lines += ["        vsetvli t3, x0, e8, m8, tu, mu", "        la      a0, vdump",
                          "        vsm.v   v1, (a0)", "        li      a1, 64", "        call    show_bytes",
                          f"        vsetvli zero, t1, e{sew}, m{lmul}, tu, mu"]
            else:
                lines += ["        vsetvli t3, x0, e8, m8, tu, mu", "        vsm.v   v1, (s11)",
                          "        addi    s11, s11, 64", f"        vsetvli zero, t1, e{sew}, m{lmul}, tu, mu"]
                kept += 64
        elif tile:
            lines += ["        la      a0, vdump", f"        vs{regs}r.v  v8, (a0)", f"        li      a1, {64 * regs}",
                      "        call    show_bytes"]
        else:
            lines += [f"        vs{regs}r.v  v8, (s11)", f"        addi    s11, s11, {64 * regs}"]
            kept += 64 * regs
    lines += ["        ld      ra, 0(sp)", "        addi    sp, sp, 16", "        li      a0, 0",
              "        ret", ""]
    if tile:
        lines += ["show_bytes:",
                  "        ld      t3, 0(a0)",
                  "        ld      t4, 8(a0)",
                  "        ld      t5, 16(a0)",
                  "        ld      t6, 24(a0)",
                  "        addi    a0, a0, 32",
                  "        addi    a1, a1, -32",
                  "        bgtz    a1, show_bytes",
                  "        ret", "",
                  "        .data", "        .balign 64", "vdump:", "        .zero   512"]
    else:
        # The copy goes through v8, whose old contents only the tail and
        # inactive elements of a later load can show. The result area starts
        # filled with 0xa5, so a lost store is seen even where the kept value
        # is zero.
        lines += ["keep_span:",
                  "        vsetvli t2, a1, e8, m8, tu, mu",
                  "        vle8.v  v8, (a0)",
                  "        vse8.v  v8, (s11)",
                  "        add     a0, a0, t2",
                  "        add     s11, s11, t2",
                  "        sub     a1, a1, t2",
                  "        bnez    a1, keep_span",
                  "        ret", "",
                  "        .data", "        .balign 64", "results:", f"        .fill   {kept}, 1, 0xa5", ""]
    for label, directive, offsets in labels:
        lines += ["        .balign 64", f"{label}:"]
        for first in range(0, len(offsets), 8):
            lines.append(f"        {directive} " + ", ".join(str(o) for o in offsets[first:first + 8]))
    lines += ["        .balign 64", "rbuf:"]
    for _ in range(200):
        lines.append(f"        .dword  {rng.getrandbits(64):#x}")
    if not tile:
        lines += ["        .balign 4096", "vbuf:", f"        .zero   {VMEM_BYTES}"]
    return "\n".join(lines) + "\n"


# ---------------------------------------------------------------- vector fault streams
# Unit-stride, strided and indexed loads and stores, each run in U mode
# against a guard page that PMP closes, with the element at a random index
# the first to reach it (or, under a mask, the first active one after it).
# The handler reads mcause, mtval and vstart into registers, opens the page
# and returns, so the access resumes from vstart. Loads share one guard page
# between pages of random data, and each loaded group is kept in the result
# area. Every store has its own three zeroed pages, which the final memory
# comparison checks.
PAGE = 4096
VFAULT_SPAN = 1024
PMP_NAPOT, PMP_R, PMP_W, PMP_X = 0x18, 0x01, 0x02, 0x04
PMP_CLOSED = ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 8) | PMP_NAPOT
PMP_OPEN = PMP_CLOSED | PMP_R | PMP_W


def vfault_access(rng, guard, store, labels):
    """Returns (setup lines, access, data group register count)."""
    sew = rng.choice([8, 16, 32, 64])
    lmul = rng.choice([1, 2, 4, 8])
    vlmax = (512 // sew) * lmul
    mask = ", v0.t" if rng.random() < 0.3 else ""
    data = "v24" if store else "v8"
    roll = rng.random()
    out = []
    if roll < 0.65:
        eew = rng.choice([e for e in (8, 16, 32, 64) if 8 <= emul8(lmul, e, sew) <= 64])
        eb = eew // 8
        regs = emul8(lmul, eew, sew) // 8
        strided = roll >= 0.3
        stride = eb * rng.choice([1, 2, 3, 4, -1, -2, -4]) if strided else eb
        vl = rng.randrange(1, min(vlmax, VFAULT_SPAN // abs(stride)) + 1)
        first = rng.randrange(0, vl)
        offset = rng.randrange(0, abs(stride) // eb) * eb
        if stride > 0:
            base = f"{guard} + {offset - first * stride}"
        else:
            base = f"{guard} + {PAGE - eb - offset + first * -stride}"
        out += [f"        li      t0, {vl}",
                f"        vsetvli zero, t0, e{sew}, m{lmul}, tu, mu",
                f"        la      a2, {base}"]
        if strided:
            out.append(f"        li      a3, {stride}")
            op = "vss" if store else "vls"
            return out, f"{op}e{eew}.v {data}, (a2), a3{mask}", regs
        op = "vs" if store else "vl"
        return out, f"{op}e{eew}.v {data}, (a2){mask}", regs

    # indexed: distinct offsets below the guard before the faulting element
    eb = sew // 8
    ieew = rng.choice([e for e in (8, 16, 32, 64) if 8 <= emul8(lmul, e, sew) <= 64])
    half = 128 if ieew == 8 else VFAULT_SPAN
    low = list(range(0, half, eb))
    vl = rng.randrange(1, min(vlmax, len(low)) + 1)
    first = rng.randrange(0, vl)
    offsets = rng.sample(low, first)
    offsets.append(half + rng.randrange(0, half // eb) * eb)
    rest = [o for o in range(0, 2 * half, eb) if o not in offsets]
    offsets += rng.sample(rest, vl - first - 1)
    label = f"idx_{len(labels)}"
    labels.append((label, {8: ".byte", 16: ".hword", 32: ".word", 64: ".dword"}[ieew], offsets))
    out += [f"        li      t0, {vl}",
            f"        vsetvli zero, t0, e{ieew}, m{emul8(lmul, ieew, sew) // 8}, tu, mu",
            f"        la      t1, {label}",
            f"        vle{ieew}.v v16, (t1)",
            f"        vsetvli zero, t0, e{sew}, m{lmul}, tu, mu",
            f"        la      a2, {guard} - {half}"]
    order = rng.choice(["ux", "ox"])
    op = "vs" if store else "vl"
    return out, f"{op}{order}ei{ieew}.v {data}, (a2), v16{mask}", lmul


def generate_vfault(name, seed, length):
    rng = random.Random(seed)
    lines = [f"/* {name}: seed {seed}, kind vfault, {length} accesses */",
             '#include "nk_test.h"', "", "        .text", "        .globl main", "main:",
             "        NK_VECTOR_INIT",
             "        addi    sp, sp, -16", "        sd      ra, 0(sp)",
             "        la      t0, handler", "        csrw    mtvec, t0",
             "        li      t0, -1", "        csrw    pmpaddr1, t0",
             "        la      s11, results",
             f"        li      s1, {rng.getrandbits(64):#x}",
             "        vsetvli t0, x0, e64, m8, tu, mu",
             "        vid.v   v24",
             f"        li      t0, {rng.getrandbits(64):#x}",
             "        vmul.vx v24, v24, t0",
             f"        li      t0, {rng.getrandbits(64):#x}",
             "        vxor.vx v24, v24, t0"]
    labels = []
    stores = 0
    loads = 0
    for step in range(length):
        store = rng.random() < 0.5
        guard = f"spages + {(3 * stores + 1) * PAGE}" if store else f"lpages + {PAGE}"
        setup, op, regs = vfault_access(rng, guard, store, labels)
        lines += [f"        /* access {step} */",
                  "        vsetvli t0, x0, e64, m8, tu, mu",
                  "        vmv.v.x v8, s1",
                  "        vsetvli t0, x0, e8, m8, tu, mu",
                  f"        la      t0, masks + {64 * rng.randrange(4)}",
                  "        vlm.v   v0, (t0)"]
        lines += setup
        lines += [f"        la      t0, {guard}",
                  "        srli    t0, t0, 2",
                  "        ori     t0, t0, 0x1ff",
                  "        csrw    pmpaddr0, t0",
                  f"        li      t0, {PMP_CLOSED:#x}",
                  "        csrw    pmpcfg0, t0",
                  "        li      t0, MSTATUS_MPP",
                  "        csrc    mstatus, t0",
                  f"        la      t0, user_{step}",
                  "        csrw    mepc, t0",
                  "        mret",
                  f"user_{step}:",
                  f"        {op}",
                  "        ecall",
                  "        csrr    a7, vstart"]
        if store:
            stores += 1
        else:
            loads += 1
            lines += ["        vs8r.v  v8, (s11)", "        addi    s11, s11, 512"]
    lines += ["        ld      ra, 0(sp)", "        addi    sp, sp, 16", "        li      a0, 0",
              "        ret", "",
              "/* a fault opens the page and returns to the access; ecall returns to M mode */",
              "        .balign 4",
              "handler:",
              "        csrr    a4, mcause",
              "        li      t6, 8",
              "        beq     a4, t6, 2f",
              "        andi    t6, a4, -3",
              "        li      t5, 5",
              "        bne     t6, t5, 1f",
              "        csrr    a5, mtval",
              "        csrr    a6, vstart",
              f"        li      t6, {PMP_OPEN:#x}",
              "        csrw    pmpcfg0, t6",
              "        mret",
              "1:      NK_FAIL 9",
              "2:      li      t6, MSTATUS_MPP",
              "        csrs    mstatus, t6",
              "        csrr    t6, mepc",
              "        addi    t6, t6, 4",
              "        csrw    mepc, t6",
              "        mret", "",
              "        .data", "        .balign 64", "masks:"]
    for _ in range(4 * 8):
        lines.append(f"        .dword  {rng.getrandbits(64):#x}")
    for label, directive, offsets in labels:
        lines += ["        .balign 64", f"{label}:"]
        for first in range(0, len(offsets), 8):
            lines.append(f"        {directive} " + ", ".join(str(o) for o in offsets[first:first + 8]))
    lines += ["        .balign 4096", "lpages:"]
    for _ in range(3 * PAGE // 8):
        lines.append(f"        .dword  {rng.getrandbits(64):#x}")
    lines += ["        .bss", "        .balign 4096", "spages:", f"        .zero   {max(1, 3 * stores) * PAGE}",
              "        .balign 64", "results:", f"        .zero   {max(1, loads) * 512}"]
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

# ---------------------------------------------------------------- vector ordering streams
# One hart's pairs of accesses to the same bytes, the younger right behind
# the older: scalar loads, stores, LR/SC and AMOs against vector loads and
# stores on every path (unit-stride on the local or remote port, strided,
# indexed and deferred accesses in the element engine), and vector against
# vector. Each pair lies in one 64-byte window of a 2 KiB buffer in the
# hart's own tile, a remote tile or DRAM, or across the end of tile 0.
# Partition 0 gets tile-port and NI buckets at rates drawn from the seed,
# and a vector store to the pair's home empties them before some pairs.
# Loaded groups go to result slots in DRAM and scalar results to a
# signature, which the final memory comparison checks.
VORD_WINDOW = 64
VORD_BYTES = 2048
VORD_DEST = ["a1", "a2", "a3", "a4", "a5", "a6", "a7", "s5", "s6", "s7", "s8", "s9", "s10"]
VORD_AMO = ["amoadd.d", "amoswap.d", "amoxor.d", "amoor.d", "amoand.d", "amominu.d", "amomax.d",
            "amoadd.w", "amoswap.w", "amoxor.w"]
VORD_HOMES = ["s2", "s3", "s4", "edge"]


def vord_vector(rng, sew, vl, mask_bits, labels, index_reg, stride_reg):
    """Returns (setup lines, access format with {op}, {data} and {base}, footprint, base offset)."""
    eb = sew // 8
    count = VORD_WINDOW // eb
    masked = rng.random() < 0.2
    form = rng.choice(["unit", "unit", "stride", "index"])
    setup = []
    if form == "unit":
        start = rng.randrange(0, VORD_WINDOW - vl * eb + 1) // eb * eb
        offsets = [start + i * eb for i in range(vl)]
        access = "{op}e%d.v {data}, ({base})" % sew
        base = start
    elif form == "stride":
        stride = rng.choice([eb, -eb, 2 * eb, -2 * eb])
        if abs(stride) * (vl - 1) + eb > VORD_WINDOW:
            stride = eb if stride > 0 else -eb
        base = 0 if stride > 0 else VORD_WINDOW - eb
        offsets = [base + i * stride for i in range(vl)]
        setup.append(f"        li      {stride_reg}, {stride}")
        access = "{op}se%d.v {data}, ({base}), %s" % (sew, stride_reg)
    else:
        offsets = [s * eb for s in rng.sample(range(count), vl)]
        label = f"vord_idx_{len(labels)}"
        labels.append((label, {8: ".byte", 16: ".hword", 32: ".word", 64: ".dword"}[sew], offsets))
        setup += [f"        la      t0, {label}", f"        vle{sew}.v {index_reg}, (t0)"]
        order = rng.choice(["ux", "ox"])
        access = "{op}%sei%d.v {data}, ({base}), %s" % (order, sew, index_reg)
        base = 0
    if masked:
        access += ", v0.t"
    footprint = set()
    for i, offset in enumerate(offsets):
        if not masked or (mask_bits >> i) & 1:
            footprint.update(range(offset, offset + eb))
    return setup, access, footprint, base


def generate_vord(name, seed, length):
    rng = random.Random(seed)
    remote = rng.randrange(1, 16)
    port_rate = rng.choice([0x10, 0x40, 0x100])
    mesh_rate = rng.choice([0x40, 0x100, None])
    mask_bits = rng.getrandbits(64)
    lines = [f"/* {name}: seed {seed}, kind vord, {length} pairs */",
             '#include "nk_test.h"', "",
             f"        NK_CONFIG NK_CR_PART_0 + 0x8c, {0x80000000 | port_rate:#x}",
             "        NK_CONFIG NK_CR_PART_0 + 0x90, 1"]
    if mesh_rate:
        lines += [f"        NK_CONFIG NK_CR_PART_0 + 0x84, {0x80000000 | mesh_rate:#x}",
                  "        NK_CONFIG NK_CR_PART_0 + 0x88, 2"]
    lines += ["        NK_CONFIG NK_CR_COMMIT, 1", "",
              "        .text", "        .globl main", "main:",
              "        NK_VECTOR_INIT",
              "        addi    sp, sp, -16", "        sd      ra, 0(sp)",
              "        li      s2, NK_SMEM_BASE + 0x4000",
              f"        li      s3, NK_SMEM_BASE + {remote} * NK_SMEM_TILE_SIZE + 0x6000",
              "        la      s4, vbuf",
              f"        li      s1, {rng.getrandbits(64):#x}",
              "        la      s11, results"]
    for r in VORD_DEST:
        lines.append(f"        li      {r}, {rng.getrandbits(64):#x}")

    # each buffer and its drain block start from the random table
    lines.append("        vsetvli t0, x0, e64, m8, tu, mu")
    for base in ("s2", "s3", "s4"):
        lines += [f"        mv      t3, {base}", "        la      t4, rbuf", "        li      t5, 4",
                  "1:      vl8re64.v v8, (t4)", "        vs8r.v  v8, (t3)", "        addi    t4, t4, 512",
                  "        addi    t3, t3, 512", "        addi    t5, t5, -1", "        bnez    t5, 1b",
                  "        vsetivli zero, 8, e64, m1, tu, mu", "        vle64.v v8, (t4)",
                  "        vse64.v v8, (t3)", "        vsetvli t0, x0, e64, m8, tu, mu"]
    lines += ["        li      t3, NK_SMEM_BASE + NK_SMEM_TILE_SIZE - 64",
              "        la      t4, rbuf",
              "        vsetivli zero, 16, e64, m2, tu, mu",
              "        vle64.v v8, (t4)",
              "        vse64.v v8, (t3)",
              "        la      t0, rbuf + 256",
              "        vsetivli zero, 8, e64, m1, tu, mu",
              "        vle64.v v16, (t0)",
              "        vle64.v v24, (t0)",
              "        la      t0, vord_mask",
              "        vsetivli zero, 8, e8, m1, tu, mu",
              "        vle8.v  v0, (t0)"]

    labels = []
    kept = 0
    for step in range(length):
        home = rng.choice(VORD_HOMES)
        tile = home in ("s2", "s3", "edge")
        if home == "edge":
            window = "t2"
            lines.append("        li      t2, NK_SMEM_BASE + NK_SMEM_TILE_SIZE - 32")
            drain = "s2" if rng.random() < 0.5 else "s3"
        else:
            window = "t2"
            lines.append(f"        addi    t2, {home}, {rng.randrange(0, VORD_BYTES // VORD_WINDOW) * VORD_WINDOW}")
            drain = home
        if rng.random() < 0.4:
            lines += ["        vsetivli zero, 8, e64, m1, tu, mu",
                      f"        li      t0, {VORD_BYTES}",
                      f"        add     t0, t0, {drain}",
                      "        vse64.v v24, (t0)"]
        sew = rng.choice([8, 16, 32, 64])
        eb = sew // 8
        vl = rng.randrange(1, VORD_WINDOW // eb + 1)
        pair = rng.random()
        older_vector = pair < 0.45
        younger_vector = pair >= 0.25
        first = vord_vector(rng, sew, vl, mask_bits, labels, "v4", "t5") if older_vector else None
        second = vord_vector(rng, sew, vl, mask_bits, labels, "v5", "a0") if younger_vector else None
        if (first and not first[2]) or (second and not second[2]):
            continue
        if first and second and not first[2] & second[2]:
            continue
        body = []
        setup = (first[0] if first else []) + (second[0] if second else [])
        setup.insert(0, f"        li      t0, {vl}")
        setup.insert(1, f"        vsetvli zero, t0, e{sew}, m1, tu, mu")
        for _ in range(rng.randrange(0, 4)):
            setup.append("        addi    t6, t6, 1")
        loads = []

        def scalar(footprint, atomic_ok):
            byte = rng.choice(sorted(footprint))
            kinds = ["load", "load", "store"] + (["amo", "lr"] if atomic_ok else [])
            kind = rng.choice(kinds)
            if kind in ("amo", "lr"):
                op = rng.choice(VORD_AMO) if kind == "amo" else rng.choice(["lr.d", "lr.w"])
                size = 8 if op.endswith(".d") else 4
            elif kind == "load":
                op = rng.choice(list(LOADS))
                size = LOADS[op]
            else:
                op = rng.choice(list(STORES))
                size = STORES[op]
            offset = byte // size * size
            pre = [f"        addi    t3, {window}, {offset}"]
            dest = rng.choice(VORD_DEST)
            if kind == "load":
                text = [f"        {op:<7} {dest}, 0(t3)"]
            elif kind == "store":
                text = [f"        {op:<7} s1, 0(t3)"]
            elif kind == "amo":
                text = [f"        {op:<9} {dest}, s1, (t3)"]
            else:
                text = [f"        {op:<7} {dest}, (t3)"]
            after = []
            if kind == "lr":
                sc = "sc.d" if op == "lr.d" else "sc.w"
                after = [f"        {sc:<7} {rng.choice(VORD_DEST)}, s1, (t3)"]
            return pre, text, after

        def vector_line(access, store, data, base):
            op = "vs" if store else "vl"
            return "        " + access[1].format(op=op, data=data, base=base)

        if first and second:
            stores = (rng.random() < 0.5, rng.random() < 0.5)
            if not stores[0] and not stores[1]:
                stores = (True, False)
            setup += [f"        addi    t4, {window}, {first[3]}", f"        addi    t1, {window}, {second[3]}"]
            data = "v17" if stores[1] else "v9"
            if stores[1]:
                setup.insert(2, "        vadd.vx v17, v16, s1")
            body.append(vector_line(first, stores[0], "v16" if stores[0] else "v8", "t4"))
            body.append(vector_line(second, stores[1], data, "t1"))
            loads = [r for r, st in (("v8", stores[0]), ("v9", stores[1])) if not st]
            after = []
        elif first:
            store = rng.random() < 0.5
            pre, text, after = scalar(first[2], tile)
            setup += pre + [f"        addi    t4, {window}, {first[3]}"]
            body.append(vector_line(first, store, "v16" if store else "v8", "t4"))
            body += text
            loads = [] if store else ["v8"]
        else:
            store = rng.random() < 0.5
            pre, text, after = scalar(second[2], tile)
            setup += pre + [f"        addi    t4, {window}, {second[3]}"]
            body += text
            body.append(vector_line(second, store, "v16" if store else "v8", "t4"))
            loads = [] if store else ["v8"]
        lines += setup + body + after
        for reg in loads:
            lines += [f"        vs1r.v  {reg}, (s11)", "        addi    s11, s11, 64"]
            kept += 64
        if rng.random() < 0.2:
            lines.append("        vadd.vx v16, v16, s1")

    lines += ["        fence", "        la      t0, signature"]
    for k, r in enumerate(VORD_DEST):
        lines.append(f"        sd      {r}, {8 * k}(t0)")
    lines += ["        ld      ra, 0(sp)", "        addi    sp, sp, 16", "        li      a0, 0",
              "        ret", "",
              "        .data", "        .balign 64", "results:", f"        .fill   {max(kept, 64)}, 1, 0xa5",
              "        .balign 64", "signature:", f"        .zero   {8 * len(VORD_DEST)}",
              "        .balign 64", "vord_mask:", f"        .dword  {mask_bits:#x}"]
    for label, directive, offsets in labels:
        lines += ["        .balign 64", f"{label}:"]
        for first_index in range(0, len(offsets), 8):
            lines.append(f"        {directive} " + ", ".join(str(o) for o in offsets[first_index:first_index + 8]))
    lines += ["        .balign 64", "rbuf:"]
    for _ in range(VORD_BYTES // 8 + 8):
        lines.append(f"        .dword  {rng.getrandbits(64):#x}")
    lines += ["        .balign 4096", "vbuf:", f"        .zero   {VORD_BYTES + 64}"]
    return "\n".join(lines) + "\n"


# ---------------------------------------------------------------- sequencer hazard streams
# Every instruction of the subset on random register groups at LMUL 1 to 8,
# with no store between them, so that dependent instructions meet in the
# sequencer: reductions whose vd and vs1 lie in vs2 or in v0, masked
# results into v0, widening and narrowing onto their own sources, slides,
# whole-register moves, vector loads and stores to a DRAM buffer, and vtype
# changes (vl 0 and the agnostic policies included) between them. Sources
# lean on the last few destinations. Kind vhaz keeps to what RVV 1.0 allows.
# Kind vhazx adds the overlaps that RVV 1.0 reserves and the specification
# defines, vtype ratio changes that keep vl, and illegal encodings whose
# traps a handler records. Every register, vl, vtype, vstart, vxsat and
# vxrm go to a signature at the end.
VHAZ_SCALARS = ["a3", "a4", "a5", "a6", "a7", "s2", "s3", "s4", "s5", "s6", "s7", "s8"]
VHAZ_BUFFER = 4096
VHAZ_SLIDE = ["vslideup.vx", "vslideup.vi", "vslide1up.vx",
              "vslidedown.vx", "vslidedown.vi", "vslide1down.vx"]
VHAZ_ILLEGAL = ["vrgather.vv", "vrgather.vx", "vrgather.vi", "vrgatherei16.vv", "vcompress.vm"]


def overlaps(a, an, b, bn):
    return a < b + bn and b < a + an


class HazardState:
    def __init__(self, rng, reserved):
        self.rng = rng
        self.reserved = reserved
        self.sew = 64
        self.lmul = 8
        self.vl = 64
        self.policy = "tu, mu"
        self.recent = [0, 8, 16, 24]
        self.scalar = 0

    def vlmax(self):
        return 512 // self.sew * self.lmul

    def wrote(self, reg):
        self.recent = ([reg] + [r for r in self.recent if r != reg])[:6]

    def pick(self, regs, bad=lambda r: False, hot=0.55):
        """An aligned group base of regs registers, often one just written."""
        rng = self.rng
        if rng.random() < 0.12:
            candidates = [0]
        elif rng.random() < hot:
            candidates = [r // regs * regs for r in self.recent]
        else:
            candidates = list(range(0, 32, regs))
        candidates = [r for r in candidates if r + regs <= 32 and not bad(r)]
        if not candidates:
            candidates = [r for r in range(0, 32, regs) if not bad(r)]
        return rng.choice(candidates)

    def next_scalar(self):
        reg = VHAZ_SCALARS[self.scalar % len(VHAZ_SCALARS)]
        self.scalar += 1
        return reg


def vhaz_op(state, masked, roll):
    """Returns (text, destination base or None, honours vstart)."""
    rng = state.rng
    sew, lmul = state.sew, state.lmul
    mask = ", v0.t" if masked else ""
    # A masked instruction reads v0 as data only in vhazx, and only in the
    # single-width and merge forms, where v0 is converted through the scratch
    # words. Elsewhere that read meets another overlap that is not converted.
    free = lambda r, n: not masked or not overlaps(r, n, 0, 1)
    data = lambda r, n: free(r, n) or state.reserved and rng.random() < 0.3
    wide = sew < 64 and lmul < 8

    if roll < 0.20:
        vd = state.pick(lmul, lambda r: masked and r == 0, hot=0.3)
        vs2 = state.pick(lmul, lambda r: not data(r, lmul))
        vs1 = state.pick(lmul, lambda r: not data(r, lmul))
        form = rng.random()
        if form < 0.45:
            op = rng.choice(VEC_SAME)
            if sew == 64 and op in MUL_HIGH:
                op = "vmul"
            return f"{op}.vv v{vd}, v{vs2}, v{vs1}{mask}", vd, True
        if form < 0.65:
            op = rng.choice(VEC_SAME + VEXT_VX_ONLY)
            if sew == 64 and op in MUL_HIGH:
                op = "vdivu"
            return f"{op}.vx v{vd}, v{vs2}, x5{mask}", vd, True
        if form < 0.80:
            op = rng.choice(VEC_VI)
            imm = rng.randrange(0, 32) if op in UNSIGNED_IMM else rng.randrange(-16, 16)
            return f"{op}.vi v{vd}, v{vs2}, {imm}{mask}", vd, True
        op = rng.choice(VEC_ACC)
        if rng.random() < 0.5:
            return f"{op}.vv v{vd}, v{vs1}, v{vs2}{mask}", vd, True
        return f"{op}.vx v{vd}, x5, v{vs2}{mask}", vd, True

    if roll < 0.33:
        # mask results, v0 included as destination under a mask or carry
        vs2 = state.pick(lmul, lambda r: not free(r, lmul))
        vs1 = state.pick(lmul, lambda r: not free(r, lmul))
        low = lambda r: lmul > 1 and (overlaps(r, 1, vs2, lmul) and r != vs2 or
                                      overlaps(r, 1, vs1, lmul) and r != vs1)
        vd = state.pick(1, low, hot=0.4)
        form = rng.random()
        if form < 0.35:
            return f"{rng.choice(VEC_CMP)}.vv v{vd}, v{vs2}, v{vs1}{mask}", vd, True
        if form < 0.55:
            return f"{rng.choice(VEXT_CMP_VX)}.vx v{vd}, v{vs2}, x5{mask}", vd, True
        if form < 0.70:
            return f"{rng.choice(VEXT_CMP_VI)}.vi v{vd}, v{vs2}, {rng.randrange(-16, 16)}{mask}", vd, True
        if form < 0.85:
            if masked:
                carry = rng.choice([f"vmadc.vvm v{vd}, v{vs2}, v{vs1}, v0", f"vmadc.vxm v{vd}, v{vs2}, x5, v0",
                                    f"vmadc.vim v{vd}, v{vs2}, {rng.randrange(-16, 16)}, v0",
                                    f"vmsbc.vvm v{vd}, v{vs2}, v{vs1}, v0", f"vmsbc.vxm v{vd}, v{vs2}, x5, v0"])
                return carry, vd, True
            return rng.choice([f"vmadc.vv v{vd}, v{vs2}, v{vs1}", f"vmadc.vx v{vd}, v{vs2}, x5",
                               f"vmsbc.vv v{vd}, v{vs2}, v{vs1}"]), vd, True
        a, b = state.pick(1), state.pick(1)
        vd = state.pick(1, hot=0.4)
        return f"{rng.choice(VEXT_MASK_LOGIC)}.mm v{vd}, v{a}, v{b}", vd, True

    if roll < 0.48:
        # reductions, single-width and widening, into any register of the file
        vs2 = state.pick(lmul, lambda r: not free(r, lmul), hot=0.6)
        widening = sew < 64 and rng.random() < 0.4
        if widening and not state.reserved:
            # vs1 is read at twice SEW, so it stays out of the vs2 group
            vs1 = state.pick(1, lambda r: overlaps(r, 1, vs2, lmul) or not free(r, 1))
        elif widening:
            # vs1 inside vs2 is converted for the seed only while vd is outside
            vs1 = state.pick(1, lambda r: r == vs2 or not free(r, 1))
        else:
            vs1 = state.pick(1, lambda r: not free(r, 1))
        inside = widening and overlaps(vs1, 1, vs2, lmul)
        vd = state.pick(1, lambda r: inside and overlaps(r, 1, vs2, lmul), hot=0.7)
        if masked and rng.random() < 0.35 and not (inside and vs2 == 0):
            vd = 0
        op = rng.choice(VEXT_WRED) if widening else rng.choice(VEC_RED)
        return f"{op}.vs v{vd}, v{vs2}, v{vs1}{mask}", vd, False

    if wide and roll < 0.58:
        # widening: a narrow source may sit in the upper half of vd
        vd = state.pick(2 * lmul, lambda r: masked and r == 0, hot=0.3)
        upper = vd + lmul
        narrow = lambda r: overlaps(r, lmul, vd, 2 * lmul) and r != upper or not free(r, lmul)
        form = rng.random()
        if form < 0.45:
            vs2, vs1 = state.pick(lmul, narrow), state.pick(lmul, narrow)
            return f"{rng.choice(VEC_WIDE)}.vv v{vd}, v{vs2}, v{vs1}{mask}", vd, True
        if form < 0.60:
            vs2 = state.pick(lmul, narrow)
            return f"{rng.choice(VEC_WIDE)}.vx v{vd}, v{vs2}, x5{mask}", vd, True
        if form < 0.80:
            vs2 = state.pick(2 * lmul, lambda r: not free(r, 2 * lmul))
            if rng.random() < 0.5:
                return f"{rng.choice(VEXT_WIDE_W)}.wx v{vd}, v{vs2}, x5{mask}", vd, True
            vs1 = state.pick(lmul, lambda r: narrow(r) or overlaps(r, lmul, vs2, 2 * lmul))
            return f"{rng.choice(VEXT_WIDE_W)}.wv v{vd}, v{vs2}, v{vs1}{mask}", vd, True
        # the accumulator is read at twice SEW, so no narrow source touches it
        apart = lambda r: overlaps(r, lmul, vd, 2 * lmul) or not free(r, lmul)
        vs2 = state.pick(lmul, apart)
        if rng.random() < 0.5:
            vs1 = state.pick(lmul, apart)
            return f"{rng.choice(VEC_WIDE_ACC)}.vv v{vd}, v{vs1}, v{vs2}{mask}", vd, True
        return f"{rng.choice(VEC_WIDE_ACC + ['vwmaccus'])}.vx v{vd}, x5, v{vs2}{mask}", vd, True

    if wide and roll < 0.64:
        # narrowing: vd may be the low part of vs2
        vs2 = state.pick(2 * lmul, lambda r: not free(r, 2 * lmul), hot=0.6)
        vd = state.pick(lmul, lambda r: overlaps(r, lmul, vs2, 2 * lmul) and r != vs2 or masked and r == 0)
        if rng.random() < 0.3 and not (masked and vs2 == 0):
            vd = vs2
        op = rng.choice(VEC_NARROW)
        form = rng.random()
        if form < 0.4:
            vs1 = state.pick(lmul, lambda r: overlaps(r, lmul, vs2, 2 * lmul) or not free(r, lmul))
            return f"{op}.wv v{vd}, v{vs2}, v{vs1}{mask}", vd, True
        if form < 0.7:
            return f"{op}.wx v{vd}, v{vs2}, x6{mask}", vd, True
        return f"{op}.wi v{vd}, v{vs2}, {rng.randrange(0, 32)}{mask}", vd, True

    if roll < 0.68:
        factors = [f for f in (2, 4, 8) if sew // f >= 8]
        if factors:
            factor = rng.choice(factors)
            vd = state.pick(lmul, lambda r: masked and r == 0)
            if lmul >= factor:
                sregs = lmul // factor
                top = vd + lmul - sregs
                vs2 = state.pick(sregs, lambda r: overlaps(r, sregs, vd, lmul) and r != top or
                                 not free(r, sregs))
            else:
                vs2 = state.pick(1, lambda r: overlaps(r, 1, vd, lmul) or not free(r, 1))
            return f"{rng.choice(['vzext', 'vsext'])}.vf{factor} v{vd}, v{vs2}{mask}", vd, True

    if roll < 0.77:
        op = rng.choice(VHAZ_SLIDE)
        vs2 = state.pick(lmul, lambda r: not free(r, lmul), hot=0.6)
        up = "up" in op
        vd = state.pick(lmul, lambda r: up and overlaps(r, lmul, vs2, lmul) or masked and r == 0)
        if op.endswith(".vi"):
            return f"{op} v{vd}, v{vs2}, {rng.randrange(0, 32)}{mask}", vd, True
        scalar = "x5" if "slide1" in op else "x6"
        return f"{op} v{vd}, v{vs2}, {scalar}{mask}", vd, True

    if roll < 0.83:
        form = rng.random()
        if form < 0.3:
            vd = state.pick(lmul, hot=0.3)
            return rng.choice([f"vmv.v.v v{vd}, v{state.pick(lmul)}", f"vmv.v.x v{vd}, x5",
                               f"vmv.v.i v{vd}, {rng.randrange(-16, 16)}"]), vd, True
        if form < 0.45:
            vd = state.pick(1, hot=0.4)
            return f"vmv.s.x v{vd}, x5", vd, True
        carry = lambda r: r == 0
        vd = state.pick(lmul, carry, hot=0.3)
        masked = True
        vs2 = state.pick(lmul, lambda r: not data(r, lmul))
        vs1 = state.pick(lmul, lambda r: not data(r, lmul))
        return rng.choice([f"vmerge.vvm v{vd}, v{vs2}, v{vs1}, v0", f"vmerge.vxm v{vd}, v{vs2}, x5, v0",
                           f"vmerge.vim v{vd}, v{vs2}, {rng.randrange(-16, 16)}, v0",
                           f"vadc.vvm v{vd}, v{vs2}, v{vs1}, v0", f"vsbc.vxm v{vd}, v{vs2}, x5, v0"]), vd, True

    if roll < 0.87:
        regs = rng.choice([1, 2, 4, 8])
        vd = state.pick(regs, hot=0.3)
        return f"vmv{regs}r.v v{vd}, v{state.pick(regs)}", vd, False

    if roll < 0.91:
        rd = state.next_scalar()
        form = rng.random()
        if form < 0.4:
            return f"vmv.x.s {rd}, v{state.pick(1)}", None, False
        return f"{rng.choice(['vcpop.m', 'vfirst.m'])} {rd}, v{state.pick(1)}{mask}", None, False

    if roll < 0.95:
        form = rng.random()
        if form < 0.3:
            vd = state.pick(lmul, lambda r: masked and r == 0)
            return f"vid.v v{vd}{mask}", vd, True
        vs2 = state.pick(1)
        if form < 0.6:
            vd = state.pick(lmul, lambda r: overlaps(r, lmul, vs2, 1) or masked and r == 0)
            return f"viota.m v{vd}, v{vs2}{mask}", vd, False
        vd = state.pick(1, lambda r: r == vs2 or masked and r == 0)
        return f"{rng.choice(VEXT_MASK_SCAN)}.m v{vd}, v{vs2}{mask}", vd, False

    # loads and stores at EEW SEW, so their groups follow LMUL
    # Strides reach at most twice the group's bytes, and a negative one starts
    # a group above the base, so every element stays in the buffer.
    eb = sew // 8
    offset = rng.randrange(0, (VHAZ_BUFFER - 256 * lmul) // eb) * eb
    stride = rng.choice([eb, 2 * eb, -eb, -2 * eb])
    if stride < 0:
        offset += 128 * lmul
    prefix = f"li      t3, {offset}\n        add     t3, t3, s10\n        "
    if rng.random() < 0.5:
        vs3 = state.pick(lmul, lambda r: not free(r, lmul), hot=0.7)
        if rng.random() < 0.3:
            return prefix + f"li      t4, {stride}\n        vsse{sew}.v v{vs3}, (t3), t4{mask}", None, True
        return prefix + f"vse{sew}.v v{vs3}, (t3){mask}", None, True
    if rng.random() < 0.3:
        vd = state.pick(lmul, lambda r: masked and r == 0, hot=0.4)
        return prefix + f"li      t4, {stride}\n        vlse{sew}.v v{vd}, (t3), t4{mask}", vd, True
    vd = state.pick(lmul, lambda r: masked and r == 0, hot=0.4)
    return prefix + f"vle{sew}.v v{vd}, (t3){mask}", vd, True


def vhaz_vtype(state):
    """A vtype change of one of the four forms."""
    rng = state.rng
    old_ratio = state.sew // state.lmul
    sew = rng.choice([8, 16, 32, 64])
    lmul = rng.choice([1, 2, 4, 8])
    policy = f"{rng.choice(['tu', 'ta'])}, {rng.choice(['mu', 'ma'])}"
    form = rng.random()
    if form < 0.2 and state.vl > 0:
        # vsetvli x0, x0 keeps vl; vhaz keeps the ratio, which RVV 1.0 asks for
        if not state.reserved:
            pairs = [(s, l) for s in (8, 16, 32, 64) for l in (1, 2, 4, 8) if s // l == old_ratio]
            if pairs:
                sew, lmul = rng.choice(pairs)
        state.sew, state.lmul, state.policy = sew, lmul, policy
        state.vl = min(state.vl, state.vlmax())
        return [f"        vsetvli x0, x0, e{sew}, m{lmul}, {policy}"]
    state.sew, state.lmul, state.policy = sew, lmul, policy
    vlmax = state.vlmax()
    avl = rng.choice([0, 1, rng.randrange(1, vlmax + 1), vlmax, vlmax + rng.randrange(1, 9),
                      rng.randrange(1, vlmax + 1)])
    if form < 0.4 and avl < 32:
        state.vl = avl
        return [f"        vsetivli t1, {avl}, e{sew}, m{lmul}, {policy}"]
    state.vl = min(avl, vlmax)
    if form < 0.55:
        vtype = {8: 0, 16: 1, 32: 2, 64: 3}[sew] << 3 | {1: 0, 2: 1, 4: 2, 8: 3}[lmul]
        vtype |= (0x40 if "ta" in policy else 0) | (0x80 if "ma" in policy else 0)
        return [f"        li      t0, {avl}", f"        li      t2, {vtype:#x}", "        vsetvl  t1, t0, t2"]
    return [f"        li      t0, {avl}", f"        vsetvli t1, t0, e{sew}, m{lmul}, {policy}"]


def generate_vhaz(name, seed, length, kind):
    rng = random.Random(seed)
    reserved = kind == "vhazx"
    state = HazardState(rng, reserved)
    lines = [f"/* {name}: seed {seed}, kind {kind}, {length} instructions */",
             '#include "nk_test.h"', "", "        .text", "        .globl main", "main:",
             "        NK_VECTOR_INIT",
             "        addi    sp, sp, -16", "        sd      ra, 0(sp)",
             "        la      a2, rbuf",
             "        vsetvli t0, x0, e64, m8, tu, mu"]
    for group in (0, 8, 16, 24):
        lines += [f"        vle64.v v{group}, (a2)", "        addi    a2, a2, 512"]
    lines += ["        la      s10, vbuf",
              f"        li      x5, {rng.getrandbits(64):#x}",
              f"        li      x6, {rng.choice([0, 1, 5, 17, 64])}",
              f"        csrwi   vxrm, {rng.randrange(0, 4)}"]
    for reg in VHAZ_SCALARS:
        lines.append(f"        li      {reg}, 0")
    lines += vhaz_vtype(state)
    step = 0
    while step < length:
        roll = rng.random()
        if roll < 0.08:
            lines += vhaz_vtype(state)
            step += 1
            continue
        if roll < 0.11:
            lines += [f"        li      x5, {rng.getrandbits(64):#x}",
                      f"        li      x6, {rng.choice([0, 1, 2, 3, 7, 8, 15, 31, 33, 64, 100, 511, -1])}"]
            if rng.random() < 0.3:
                lines.append(f"        csrwi   vxrm, {rng.randrange(0, 4)}")
            continue
        if roll < 0.12:
            lines.append("        csrr    t5, vxsat")
            continue
        if reserved and roll < 0.14:
            lines += vhaz_illegal(state)
            step += 1
            continue
        # bursts of one group put several instructions of one unit in flight
        draw = rng.random()
        for _ in range(rng.choice([1, 1, 1, 2, 3, 4])):
            text, vd, honours = vhaz_op(state, rng.random() < 0.35, draw)
            if honours and state.vl > 1 and rng.random() < 0.08:
                lines += [f"        li      t2, {rng.randrange(1, state.vl + 2)}", "        csrw    vstart, t2"]
            lines.append(f"        {text}")
            if vd is not None:
                state.wrote(vd)
            step += 1

    lines += ["        la      t0, signature",
              "        csrr    t1, vl", "        sd      t1, 0(t0)",
              "        csrr    t1, vtype", "        sd      t1, 8(t0)",
              "        csrr    t1, vstart", "        sd      t1, 16(t0)",
              "        csrr    t1, vxsat", "        sd      t1, 24(t0)",
              "        csrr    t1, vxrm", "        sd      t1, 32(t0)"]
    for k, reg in enumerate(VHAZ_SCALARS):
        lines.append(f"        sd      {reg}, {40 + 8 * k}(t0)")
    lines.append("        la      t0, vsig")
    for group in (0, 8, 16, 24):
        lines += [f"        vs8r.v  v{group}, (t0)", "        addi    t0, t0, 512"]
    lines += ["        ld      ra, 0(sp)", "        addi    sp, sp, 16", "        li      a0, 0",
              "        ret", ""]
    if reserved:
        # Illegal instructions are skipped and each trap's cause and word are
        # logged. The log wraps after 64 entries, because a vstart left by an
        # illegal reduction can make the next few instructions trap as well.
        lines += ["        .globl  nk_handle_trap",
                  "nk_handle_trap:",
                  "        li      t0, 2",
                  "        bne     a1, t0, 1f",
                  "        la      t0, traps",
                  "        ld      t1, 0(t0)",
                  "        addi    t1, t1, 1",
                  "        sd      t1, 0(t0)",
                  "        andi    t1, t1, 63",
                  "        slli    t1, t1, 4",
                  "        add     t1, t1, t0",
                  "        sd      a1, 16(t1)",
                  "        sd      a3, 24(t1)",
                  "        addi    a0, a2, 4",
                  "        ret",
                  "1:      andi    a0, a1, 0xff",
                  "        addi    a0, a0, 0x100",
                  "        j       nk_exit", ""]
    lines += ["        .data", "        .balign 64", "signature:", f"        .zero   {40 + 8 * len(VHAZ_SCALARS)}",
              "        .balign 64", "traps:", f"        .zero   {16 * 65}",
              "        .balign 64", "vsig:", "        .fill   2048, 1, 0xa5",
              "        .balign 64", "rbuf:"]
    for _ in range(256):
        lines.append(f"        .dword  {rng.getrandbits(64):#x}")
    lines += ["        .balign 64", "vbuf:"]
    for _ in range(VHAZ_BUFFER // 8):
        lines.append(f"        .dword  {rng.getrandbits(64):#x}")
    return "\n".join(lines) + "\n"


def vhaz_illegal(state):
    """One encoding that the specification makes illegal, with its vtype intact."""
    rng = state.rng
    lmul = state.lmul
    roll = rng.random()
    if roll < 0.35:
        op = rng.choice(VHAZ_ILLEGAL)
        vd = state.pick(lmul, lambda r: r == 0)
        vs2 = state.pick(lmul, lambda r: overlaps(r, lmul, vd, lmul))
        vs1 = state.pick(lmul, lambda r: overlaps(r, lmul, vd, lmul))
        text = {"vrgather.vv": f"vrgather.vv v{vd}, v{vs2}, v{vs1}",
                "vrgather.vx": f"vrgather.vx v{vd}, v{vs2}, x6",
                "vrgather.vi": f"vrgather.vi v{vd}, v{vs2}, 3",
                "vrgatherei16.vv": f"vrgatherei16.vv v{vd}, v{vs2}, v{vs1}",
                "vcompress.vm": f"vcompress.vm v{vd}, v{vs2}, v{state.pick(1, lambda r: overlaps(r, 1, vd, lmul))}"}[op]
        return [f"        {text}"]
    if roll < 0.55 and lmul > 1:
        vd = state.pick(1, lambda r: r % lmul == 0)
        return [f"        vadd.vv v{vd}, v{state.pick(lmul)}, v{state.pick(lmul)}"]
    if roll < 0.70:
        return [f"        vadd.vv v0, v{state.pick(lmul)}, v{state.pick(lmul)}, v0.t"]
    if roll < 0.85 and state.vl > 1:
        # a reduction with vstart set traps, and vstart stays for the next instruction
        return ["        csrwi   vstart, 1", f"        vredsum.vs v{state.pick(1)}, v{state.pick(lmul)}, v{state.pick(1)}"]
    # a fractional LMUL sets vill, so the next arithmetic traps and a whole-register move runs
    old = [f"        li      t0, {state.vl}",
           f"        vsetvli t1, t0, e{state.sew}, m{state.lmul}, {state.policy}"]
    return ["        vsetvli t1, x0, e32, mf2, ta, ma",
            f"        vadd.vv v{state.pick(1)}, v{state.pick(1)}, v{state.pick(1)}",
            f"        vmv1r.v v{state.pick(1)}, v{state.pick(1)}"] + old


def main():
    seeds_file, name, output = sys.argv[1:4]
    with open(seeds_file) as table:
        for line in table:
            fields = line.split()
            if not fields or fields[0].startswith("#") or fields[0] != name:
                continue
            if fields[2] in ("vec", "vcmp"):
                text = generate_vector(name, int(fields[1], 0), int(fields[3]), fields[2])
            elif fields[2] in ("vext", "vpol"):
                text = generate_vext(name, int(fields[1], 0), int(fields[3]), fields[2])
            elif fields[2] == "vfault":
                text = generate_vfault(name, int(fields[1], 0), int(fields[3]))
            elif fields[2] in ("vmem", "vtile"):
                text = generate_vmem(name, int(fields[1], 0), fields[2], int(fields[3]))
            elif fields[2] == "vord":
                text = generate_vord(name, int(fields[1], 0), int(fields[3]))
            elif fields[2] in ("vhaz", "vhazx"):
                text = generate_vhaz(name, int(fields[1], 0), int(fields[3]), fields[2])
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
