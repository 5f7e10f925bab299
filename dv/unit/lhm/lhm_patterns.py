#!/usr/bin/env python3
# ============================================================================
# lhm_patterns.py : lane test patterns chosen by stuck-at fault simulation
# ============================================================================

import argparse
import ctypes
import hashlib
import json
import os
import random
import re
import subprocess
import sys
import time

# The image modes need neither numpy nor kyupy, so they are imported only
# for the fault simulation.
np = bench = LogicSim = None


def import_simulator():
    global np, bench, LogicSim
    try:
        import numpy
        from kyupy import bench as kyupy_bench
        from kyupy.logic_sim import LogicSim as kyupy_sim
    except ImportError as missing:
        raise SystemExit(f"lhm_patterns: fault simulation needs numpy and kyupy ({missing})")
    np, bench, LogicSim = numpy, kyupy_bench, kyupy_sim

REPO_WORDS = 512
BATCH = 256
MAC_OPS = 16

# ALU codes a pattern may carry: every code but the divides
ALU_OPS = [op for op in range(56)] + [op for op in range(64, 72)] + [op for op in range(80, 90)]
REDUCTIONS = range(80, 90)
V0_DATA = (3, 4, 5, 6, 17)
WIDENED = set(range(28, 36)) | {42, 43, 54, 55, 88, 89}
MASK_LOGIC = range(64, 72)
MAC_WIDE = range(8, 15)
MAC_NARROW_ONLY = (1, 2, 3, 15)
HAS_BITS = (12, 13, 14, 15, 16, 21)
HAS_F = 21
SEED_LSB = 48
MASK64 = (1 << 64) - 1

# Position word of a pattern that names none: word 0 of lane 0, the whole
# body and every element enabled
DEFAULT_POSITION = 0xFF | 64 << 25

# Cycles simulated until the fault-free push is known: the ALU takes three
# stages, the MAC up to four passes and three stages
ALU_CYCLES = 8
MAC_CYCLES = 12

# The fastest test clock that the capture limit is counted at, as a
# multiple of clk_i's frequency
TEST_CLOCK_RATIO = 2

# Fault sites of make lhm-coverage, drawn apart from those of the generator
COVERAGE_SEED = "lane-coverage-sample"

UNITS = {
    "alu": {
        "top": "nk_lane_alu",
        "sources": ["nk_lane_alu", "nk_lane_alu_prep", "nk_lane_alu_result", "nk_lane_stage", "nk_lane_add",
                    "nk_lane_shift", "nk_lane_div"],
        "outputs": ["wq_push_o", "wq_data_o", "wq_sat_o"],
    },
    "mac": {
        "top": "nk_lane_mac",
        "sources": ["nk_lane_mac", "nk_lane_mul", "nk_lane_add", "nk_lane_div"],
        "outputs": ["wq_push_o", "wq_data_o", "wq_sat_o"],
    },
}


# ==========================================================================
# Include file fields
# ==========================================================================

def read_localparams(path):
    values = {}
    for line in open(path):
        match = re.match(r"\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);", line)
        if not match:
            continue
        text = match.group(2).strip()
        number = re.fullmatch(r"(?:\d+)?'([bdh])([0-9a-fA-F_]+)", text)
        if number:
            base = {"b": 2, "d": 10, "h": 16}[number.group(1)]
            values[match.group(1)] = int(number.group(2).replace("_", ""), base)
        elif re.fullmatch(r"\d+", text):
            values[match.group(1)] = int(text)
    return values


# ==========================================================================
# Netlist
# ==========================================================================

# The divider is never run by a test (a divide pattern is answered FAIL
# without running), so it stays a black box and its logic is not counted.
# Clock gates stay black boxes too, and each flip-flop behind one becomes
# a flip-flop with the gate's enable.
YOSYS_SCRIPT = """
read_slang -I {inc} {files} --top {top} --blackboxed-module nk_lane_div --blackboxed-module nk_clk_gate
hierarchy -top {top}
proc
flatten
opt
synth -top {top} -run coarse
memory_map
opt -full
techmap
opt -fast
async2sync
dffunmap
abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX
opt_clean
write_json {out}
"""

GATES = {"$_AND_": "AND", "$_NAND_": "NAND", "$_OR_": "OR", "$_NOR_": "NOR",
         "$_XOR_": "XOR", "$_XNOR_": "XNOR", "$_NOT_": "NOT", "$_BUF_": "BUF"}


def synthesize(unit, build):
    spec = UNITS[unit]
    files = " ".join(["rtl/common/nk_clk_gate.v"] + [f"rtl/vec/{name}.v" for name in spec["sources"]])
    out = os.path.join(build, f"{unit}.json")
    script = os.path.join(build, f"{unit}.ys")
    text = YOSYS_SCRIPT.format(inc="rtl/include", files=files, top=spec["top"], out=out)

    # Netlist reuse: the script and every source it reads, include files too
    digest = hashlib.sha1(text.encode())
    for source in files.split() + sorted(os.path.join("rtl/include", name) for name in os.listdir("rtl/include")):
        digest.update(open(source, "rb").read())
    stamp = out + ".sha1"
    if os.path.exists(out) and os.path.exists(stamp) and open(stamp).read() == digest.hexdigest():
        return out
    with open(script, "w") as handle:
        handle.write(text)
    subprocess.run(["yosys", "-q", "-l", os.path.join(build, f"{unit}.yosys.log"), "-s", script],
                   check=True, env=dict(os.environ, TMPDIR="/tmp"))
    with open(stamp, "w") as handle:
        handle.write(digest.hexdigest())
    return out


def to_bench(json_path, unit, start_feedback):
    """Bench text of the synthesized unit, with the names of its ports."""
    design = json.load(open(json_path))
    module = design["modules"][UNITS[unit]["top"]]
    lines = []
    inputs = []
    outputs = []
    net = {}

    def name(bit):
        if bit in ("0", "1"):
            return f"tie{bit}"
        return net.get(bit, f"n{bit}")

    # Ports keep their names, bit by bit
    for port, info in module["ports"].items():
        for index, bit in enumerate(info["bits"]):
            pin = f"{port}_{index}" if len(info["bits"]) > 1 else port
            if info["direction"] == "input":
                net[bit] = pin
                inputs.append(pin)
            else:
                outputs.append((pin, bit))

    # Clock gates: enable of each gated clock net
    gate_enable = {}
    for cell in module["cells"].values():
        if cell["type"] == "nk_clk_gate":
            gate_enable[cell["connections"]["clk_o"][0]] = cell["connections"]["en_i"][0]
        elif cell["type"] == "nk_lane_div":
            # Divider outputs read as zero
            for port, bits in cell["connections"].items():
                if cell["port_directions"][port] == "output":
                    for bit in bits:
                        net[bit] = "tie0"

    clock = module["ports"]["clk_i"]["bits"][0]
    for index, cell in enumerate(module["cells"].values()):
        kind = cell["type"]
        pins = cell["connections"]
        if kind in GATES:
            ins = [name(pins[p][0]) for p in ("A", "B") if p in pins]
            lines.append(f"{name(pins['Y'][0])} = {GATES[kind]}({', '.join(ins)})")
        elif kind == "$_MUX_":
            lines.append(f"{name(pins['Y'][0])} = MUX21({name(pins['A'][0])}, "
                         f"{name(pins['B'][0])}, {name(pins['S'][0])})")
        elif kind == "$_DFF_P_":
            q = name(pins["Q"][0])
            d = name(pins["D"][0])
            c = pins["C"][0]
            if c == clock:
                lines.append(f"{q} = DFF({d})")
            elif c in gate_enable:
                hold = f"hold{index}"
                lines.append(f"{hold} = MUX21({q}, {d}, {name(gate_enable[c])})")
                lines.append(f"{q} = DFF({hold})")
            else:
                raise SystemExit(f"lhm_patterns: flip-flop clocked by net {c} of no clock gate")
        elif kind in ("nk_clk_gate", "nk_lane_div"):
            continue
        else:
            raise SystemExit(f"lhm_patterns: cell {kind} has no bench form")

    # The test drives the MAC's go from its own start and the unit's busy
    if start_feedback:
        busy = name(module["ports"]["busy_o"]["bits"][0])
        inputs[inputs.index("go_i")] = "start_i"
        lines.append(f"go_i = OR(start_i, {busy})")

    # The datapath is what the lane test observes: the result word, the
    # saturation flag and the push that captures them. Logic that reaches
    # none of them (write addresses, status, the divider's operands) is left
    # out, and kyupy also needs that, since it schedules a net only once all
    # its readers are.
    observed = [(pin, bit) for pin, bit in outputs
                if re.sub(r"_\d+$", "", pin) in UNITS[unit]["outputs"]]
    header = [f"INPUT({pin})" for pin in inputs if pin != "clk_i"]
    header += ["INPUT(tie0)", "INPUT(tie1)"]
    for pin, bit in observed:
        if name(bit) != pin:
            lines.append(f"{pin} = BUF({name(bit)})")
        header.append(f"OUTPUT({pin})")

    driver = {}
    for line in lines:
        target, rest = line.split(" = ", 1)
        driver[target] = re.findall(r"[\w-]+", rest.split("(", 1)[1])
    live = set()
    work = [pin for pin, _ in observed]
    while work:
        net_name = work.pop()
        if net_name in live:
            continue
        live.add(net_name)
        work.extend(driver.get(net_name, []))
    kept = [line for line in lines if line.split(" = ", 1)[0] in live]
    dropped = sum(1 for line in lines if line.split(" = ", 1)[0] not in live and
                  not line.split(" = ", 1)[0].startswith("hold"))
    return "\n".join(header + kept) + "\n", dropped


# ==========================================================================
# Reference model
# ==========================================================================

class Model:
    """Expected results of a pattern from the lane model of dv/unit/lane."""

    def __init__(self, build):
        library = os.path.join(build, "lane_ref.so")
        subprocess.run(["cc", "-O2", "-shared", "-fPIC", "-Idv/unit/lane", "-o", library,
                        "dv/unit/lane/lane_ref.c"], check=True)
        self.lib = ctypes.CDLL(library)
        self.lib.ref_test_at.restype = ctypes.c_int
        self.lib.ref_test_at.argtypes = [ctypes.c_uint64, ctypes.c_uint64, ctypes.POINTER(ctypes.c_uint64),
                                         ctypes.POINTER(ctypes.c_uint64)]

    def expect(self, ctrl, position, operands):
        ops = (ctypes.c_uint64 * 4)(*operands)
        result = (ctypes.c_uint64 * 2)()
        sat = self.lib.ref_test_at(ctrl, position or 0, ops, result)
        return result[0], result[1], sat


# ==========================================================================
# Candidates
# ==========================================================================

def corner(rng, width):
    top = 1 << (width - 1)
    mask = (1 << width) - 1
    return rng.choice([0, 1, mask, top, top - 1, top + 1, (top - 2) & mask,
                       0x5555555555555555 & mask, 0xAAAAAAAAAAAAAAAA & mask, 2])


def operand(rng):
    word = rng.getrandbits(64)
    if rng.random() < 0.5:
        width = 8 << rng.randrange(4)
        for k in range(64 // width):
            if rng.random() < 0.5:
                field = ((1 << width) - 1) << (k * width)
                word = (word & ~field) | ((corner(rng, width) << (k * width)) & field)
    return word


def issued(ctrl):
    """Whether nk_vseq issues the pattern's unit, operation, element width
    and part, as the image check requires."""
    op, sew, part = ctrl & 0x7F, (ctrl >> 8) & 3, (ctrl >> 18) & 7
    if (ctrl >> 7) & 1:
        if op == 0 or 4 <= op <= 7:
            return part == 0
        return op <= 15 and part == 0 and sew < 3
    if op <= 27 or 44 <= op <= 53 or op in MASK_LOGIC or 80 <= op <= 87:
        return part == 0
    if op in WIDENED:
        return part <= 1 and sew < 3
    if op in (36, 39):
        return part <= 1 and sew >= 1
    if op in (37, 40):
        return part <= 3 and sew >= 2
    if op in (38, 41):
        return sew == 3
    return False


def element_count(mac, op, sew):
    """Elements of the word at the width that EN, LO, HI and MIDX count."""
    if not mac and op in MASK_LOGIC:
        return 64
    return 8 >> (sew + (not mac and op in WIDENED))


def position_word(rng, mac, op, sew, mask, midx=None):
    """A position word as nk_vseq would issue the word: a lane, a mask index
    at a word boundary, a body and the enables that follow from them."""
    mask_logic = not mac and op in MASK_LOGIC
    slots = element_count(mac, op, sew)
    lane = rng.randrange(4)
    if midx is None:
        midx = slots * rng.randrange(128 // slots)
    if rng.random() < 0.3:
        low, high = 0, 64
    else:
        low = rng.randrange(min(slots, 64) + 1)
        high = rng.randrange(low, 65) if rng.random() < 0.5 else rng.randrange(low, min(slots, 64) + 1)

    # Mask logical instructions are always unmasked
    vm = 1 if mask_logic else rng.randrange(2)
    body = sum(1 << k for k in range(8) if low <= k < high)
    enables = body if (vm or (not mac and op in V0_DATA)) else body & mask
    return enables | vm << 8 | midx << 9 | lane << 16 | low << 18 | high << 25


def seeded_operands(seed):
    """The operands that nk_lhm generates for a seeded pattern: operand k is
    the (k + 1)th xorshift step from the seed's start word."""
    value = seed << 48 | (seed ^ 0x9E37) << 32 | (~seed & 0xFFFF) << 16 | (seed ^ 0x79B9)
    words = []
    for _ in range(4):
        value ^= (value << 13) & MASK64
        value ^= value >> 7
        value ^= (value << 17) & MASK64
        words.append(value)
    return words


# ALU operations whose logic random candidates reach least often: the
# rounding increment of the shifter and the averaging adds, the narrowing
# half, vid's element index, the compare mask word, the reduction step,
# extension and widening parts. Half of the ALU candidates are drawn from
# these groups, a group at a time.
ALU_FOCUS = [
    (52, 53, 54, 55, 42, 43, 48, 49, 50, 51),
    (19,),
    (20, 21, 22, 23, 24, 25, 26, 27, 5, 6),
    tuple(range(80, 90)),
    tuple(range(36, 42)),
    tuple(range(28, 36)),
]


def candidate(rng, mac):
    sew = rng.randrange(4)
    part = 0
    if mac:
        op = rng.randrange(MAC_OPS)
        if (op in MAC_WIDE or op in MAC_NARROW_ONLY) and sew == 3:
            sew = rng.randrange(3)
    else:
        op = rng.choice(rng.choice(ALU_FOCUS)) if rng.random() < 0.5 else rng.choice(ALU_OPS)
        if op in WIDENED:
            sew = rng.randrange(3)
            part = rng.randrange(2)
        elif 36 <= op <= 41:
            factor = 1 + (op - 36) % 3
            sew = factor + rng.randrange(4 - factor)
            part = rng.randrange(1 << factor)
    return dressed(rng, mac, op, sew, part)


def dressed(rng, mac, op, sew, part):
    """A candidate of the given operation, element width and part, with
    random rounding mode, mask, position word and operands."""
    mask = rng.getrandbits(8)
    ctrl = op | (mac << 7) | (sew << 8) | (rng.randrange(4) << 10) | (part << 18) | (mask << 24)
    position = None
    if rng.random() < 0.6:
        position = position_word(rng, mac, op, sew, mask)
        ctrl |= 1 << HAS_F
    operands = [operand(rng) for _ in range(4)]

    # Seeded candidates store only the operands they name
    if rng.random() < 0.7:
        seed = 1 + rng.randrange(0xFFFF)
        ctrl |= seed << SEED_LSB
        generated = seeded_operands(seed)
        for k in range(4):
            if rng.random() < 0.15:
                ctrl |= 1 << (12 + k)
            else:
                operands[k] = generated[k]
    if not issued(ctrl):
        raise SystemExit(f"lhm_patterns: candidate {ctrl:#x} names an operation nk_vseq never issues")
    return ctrl, operands, position


def pattern_words(ctrl, operands, expected, position):
    """The repository words of one pattern, in the format of the specification."""
    e0, e1, sat = expected
    is_wide = wide(ctrl)
    seeded = (ctrl >> SEED_LSB) != 0
    words = []
    for k, value in enumerate(operands):
        if (ctrl >> (12 + k)) & 1 if seeded else value != 0:
            ctrl |= 1 << (12 + k)
            words.append(value)
    if is_wide:
        ctrl |= 1 << 16
    ctrl |= sat << 17
    return [ctrl] + words + [e0] + ([e1] if is_wide else []) + ([position] if position is not None else [])


# ==========================================================================
# Fault simulation
# ==========================================================================

class Unit:
    """One unit's netlist under kyupy, driven as the lane test drives it."""

    def __init__(self, name, bench_text, fields):
        self.name = name
        self.mac = name == "mac"
        self.bench_text = bench_text
        self.circuit = bench.parse(bench_text, name)
        self.fields = fields
        self.cycles = MAC_CYCLES if self.mac else ALU_CYCLES
        self.index = {node.name: i for i, node in enumerate(self.circuit.s_nodes)}
        self.outputs = UNITS[name]["outputs"]

        # Fault sites: every line, except those of the tie inputs and of the
        # unit's reset, which the test never drives
        skip = {"tie0", "tie1", "rst_ni"}
        self.sites = [line.index for line in self.circuit.lines
                      if line.driver.name not in skip and not line.driver.name.startswith("tie")]

    def bus(self, port):
        if port in self.index:
            return [self.index[port]]
        bits = []
        k = 0
        while f"{port}_{k}" in self.index:
            bits.append(self.index[f"{port}_{k}"])
            k += 1
        if not bits:
            raise SystemExit(f"lhm_patterns: no port {port} in {self.name}")
        return bits

    def inputs(self, sims, patterns, rst, step):
        """Packed input values of one cycle, one row per input bit. Step 0 is
        the start cycle, step 1 the next, in which a reduction fires its
        second word, and step 2 every later cycle."""
        count = len(patterns)
        values = {}

        def put(port, per_pattern):
            for k, slot in enumerate(self.bus(port)):
                values[slot] = [(v >> k) & 1 for v in per_pattern]

        f = self.fields
        put("tie0", [0] * count)
        put("tie1", [1] * count)
        put("rst_ni", [rst] * count)
        ctrls = [p[0] for p in patterns]
        ops = [p[1] for p in patterns]
        positions = [p[3] if p[3] is not None else DEFAULT_POSITION for p in patterns]
        op = [(c >> f["NK_PAT_OP"]) & 0x7F for c in ctrls]
        sew = [(c >> f["NK_PAT_SEW"]) & 3 for c in ctrls]
        vxrm = [(c >> f["NK_PAT_VXRM"]) & 3 for c in ctrls]
        enables = [(w >> f["NK_PAT_F_EN"]) & 0xFF for w in positions]
        start = 1 if (rst and step == 0) else 0

        # Operands as nk_lane_test presents them: A to the unit's b_i, B to a_i
        if self.mac:
            put("start_i", [start] * count)
            put("op_i", op)
            put("sew_i", sew)
            put("vxrm_i", vxrm)
            put("vd_i", [0] * count)
            put("en_i", enables)
            put("a_i", [o[1] for o in ops])
            put("b_i", [o[0] for o in ops])
            put("c_i", [o[2] for o in ops])
            put("d_i", [o[3] for o in ops])
        else:
            entry = []
            fire = []
            for c, w in zip(ctrls, positions):
                code = (c >> f["NK_PAT_OP"]) & 0x7F
                reduction = code in REDUCTIONS
                e = code << f["NK_LN_A_OP"]
                e |= ((c >> f["NK_PAT_SEW"]) & 3) << f["NK_LN_A_SEW"]
                e |= ((c >> f["NK_PAT_VXRM"]) & 3) << f["NK_LN_A_VXRM"]
                e |= ((w >> f["NK_PAT_F_VM"]) & 1) << f["NK_LN_A_VM"]
                e |= ((c >> f["NK_PAT_PART"]) & 7) << f["NK_LN_A_PART"]
                e |= (1 if step == 0 else 0) << f["NK_LN_A_FIRST"]
                e |= (0 if reduction else 1) << f["NK_LN_A_LAST"]
                e |= ((w >> f["NK_PAT_F_MIDX"]) & 0x7F) << f["NK_LN_A_MIDX"]
                e |= ((w >> f["NK_PAT_F_EN"]) & 0xFF) << f["NK_LN_A_EN"]
                e |= ((c >> f["NK_PAT_MASK"]) & 0xFF) << f["NK_LN_A_V0"]
                e |= ((w >> f["NK_PAT_F_LO"]) & 0x7F) << (f["NK_LN_A_RANGE"] + f["NK_LN_R_LO"])
                e |= ((w >> f["NK_PAT_F_HI"]) & 0x7F) << (f["NK_LN_A_RANGE"] + f["NK_LN_R_HI"])
                entry.append(e)
                fire.append(1 if rst and (step == 0 or (step == 1 and reduction)) else 0)
            put("test_i", [1] * count)
            put("fire_i", fire)
            put("entry_i", entry)
            put("a_i", [o[1] for o in ops])
            put("b_i", [o[0] for o in ops])
            put("c_i", [o[2] for o in ops])
            put("lane_idx_i", [(w >> f["NK_PAT_F_LANE"]) & 3 for w in positions])
            put("red_ready_i", [1] * count)

        slots = sorted(values)
        rows = np.zeros((len(slots), sims), dtype=np.uint8)
        for i, slot in enumerate(slots):
            rows[i, :count] = values[slot]
        return np.array(slots), np.packbits(rows, axis=1, bitorder="little")

    def prepare(self, sim, patterns):
        """Inputs of the reset cycle and of the cycles from the start."""
        self.count = len(patterns)
        self.cycles = MAC_CYCLES if self.mac else ALU_CYCLES
        self.stimulus = [self.inputs(sim.sims, patterns, 0, 0)] + \
            [self.inputs(sim.sims, patterns, 1, step) for step in range(3)]
        self.out_slots = np.array([slot for port in self.outputs for slot in self.bus(port)])

        # A reduction is captured at its second push. The lane compares the
        # upper result word only for a widening multiply, which names E1.
        self.needed = np.array([2 if (not self.mac and (p[0] & 0x7F) in REDUCTIONS) else 1
                                for p in patterns])
        width = len(self.out_slots) - 2
        self.compared = np.ones((self.count, width + 1), dtype=bool)
        for k, p in enumerate(patterns):
            if self.mac and not wide(p[0]):
                self.compared[k, 64:width] = False

    def run(self, sim, fault_line=-1, fault_model=2, states=None):
        """Output bits of every cycle after a reset cycle, under one fault or
        none, up to the cycle in which every pattern has made the push that
        the lane captures. With states, the packed flip-flop inputs of every
        cycle are appended to it."""
        trace = []
        pushes = np.zeros(self.count, dtype=int)
        sim.s[0, :, 0, :] = 0
        for cycle in range(-1, self.cycles):
            if (pushes >= self.needed).all():
                break
            slots, packed = self.stimulus[min(cycle + 1, 3)]
            sim.s[0, slots, 0, :] = packed
            sim.s_to_c()
            sim.c_prop(fault_line=fault_line, fault_model=fault_model)
            sim.c_to_s()
            if states is not None:
                states.append(sim.s[1, :, 0, :].copy())
            if cycle >= 0:
                trace.append(np.unpackbits(sim.s[1, self.out_slots, 0, :], axis=1,
                                           bitorder="little")[:, :self.count])
                pushes += trace[-1][0]
            sim.s_ppo_to_ppi()
        return np.array(trace)

    def capture_cycles(self, trace):
        """Per pattern: the cycle of the push that the lane captures, -1 if none."""
        counts = np.cumsum(trace[:, 0, :], axis=0)
        reached = counts >= self.needed[np.newaxis, :]
        return np.where(reached.any(axis=0), reached.argmax(axis=0), -1)

    def fit_cycles(self, trace):
        """Lets later runs go on up to the lane's capture limit (interface
        Section 13.8), counted in edges of the unit's clock at the fastest
        test clock. The limit is NK_LN_CAPTURE_WAIT cycles of clk_i from the
        start, and a capture made by the end of cycle NK_LN_CAPTURE_WAIT - 1
        is still seen through the lane's two-flop synchronizer in time. The
        unit takes the pattern two cycles of clk_i and two edges of the test
        clock after the start at the earliest. Cycle 0 ends with the edge
        that takes the pattern, and a push in cycle c is captured at edge c."""
        limit = self.fields["NK_LN_CAPTURE_WAIT"]
        self.cycles = (limit - 3) * TEST_CLOCK_RATIO - 1
        return trace

    def answers(self, trace):
        """Per pattern: whether it pushed a result, and the bits it captured."""
        at = self.capture_cycles(trace)
        pushed = at >= 0
        captured = trace[np.maximum(at, 0), 1:, np.arange(trace.shape[2])] & self.compared
        return pushed, captured

    def detected(self, good, faulty):
        """Per pattern: the lane answers FAIL under the fault, because the
        push that it captures has another result or flag, or because that
        push does not come within the capture limit of fit_cycles. A push
        that comes late, but within the limit, with the good result and flag
        is not detected."""
        pushed, captured = good
        f_pushed, f_captured = faulty
        return (pushed != f_pushed) | (pushed & (captured != f_captured).any(axis=1))

    def compare_fails(self, good, faulty):
        """Per pattern: both answers push and the captured bits differ, so
        the lane's compare fails. A push that does not come within the
        capture limit makes the lane answer FAIL without a compare."""
        pushed, captured = good
        f_pushed, f_captured = faulty
        return pushed & f_pushed & (captured != f_captured).any(axis=1)

    def values(self, good):
        """The good answers as (result, flag) pairs, None where no push came."""
        pushed, captured = good
        result = []
        for k in range(len(pushed)):
            if not pushed[k]:
                result.append(None)
                continue
            bits = captured[k]
            value = int.from_bytes(np.packbits(bits[:-1], bitorder="little").tobytes(), "little")
            result.append((value, int(bits[-1])))
        return result


def wide(ctrl):
    return ((ctrl >> 7) & 1) == 1 and 8 <= (ctrl & 0x7F) <= 14


def expected_answer(ctrl, expected):
    e0, e1, sat = expected
    return ((e1 << 64) | e0 if wide(ctrl) else e0, sat)


def fault_simulate(unit, sim, good, sites):
    """Detection matrix: one row per fault site and model, one column per pattern."""
    rows = []
    for site in sites:
        for model in (0, 1):
            rows.append(unit.detected(good, unit.answers(unit.run(sim, site, model))))
    return np.array(rows, dtype=bool)


# ==========================================================================
# Structural untestability
# ==========================================================================

# Entry fields that a pattern sets, each free in the analysis below
PATTERN_FIELDS = (("NK_LN_A_OP", 7), ("NK_LN_A_SEW", 2), ("NK_LN_A_VXRM", 2), ("NK_LN_A_VM", 1),
                  ("NK_LN_A_PART", 3), ("NK_LN_A_LAST", 1), ("NK_LN_A_MIDX", 7), ("NK_LN_A_EN", 8),
                  ("NK_LN_A_V0", 8))


def open_drive(unit, frame):
    """Inputs of one cycle of the lane test with every pattern field
    unknown (None): only what the test itself fixes is a constant. Frame
    -1 is the reset cycle, as in Unit.inputs."""
    f = unit.fields
    rst = 0 if frame < 0 else 1
    step = 0 if frame <= 0 else min(frame, 2)
    values = {"tie0": 0, "tie1": 1, "rst_ni": rst}

    def put(port, value):
        for slot in unit.bus(port):
            values[unit.circuit.s_nodes[slot].name] = value

    if unit.mac:
        values["start_i"] = 1 if rst and step == 0 else 0
        put("vd_i", 0)
        return values
    entry = {k: 0 for k in range(f["NK_LN_AQ_W"])}
    for field, width in PATTERN_FIELDS:
        for k in range(width):
            entry[f[field] + k] = None
    for bound in ("NK_LN_R_LO", "NK_LN_R_HI"):
        for k in range(7):
            entry[f["NK_LN_A_RANGE"] + f[bound] + k] = None
    entry[f["NK_LN_A_FIRST"]] = 1 if step == 0 else 0
    for k, value in entry.items():
        values[f"entry_i_{k}"] = value
    values["test_i"] = 1
    values["red_ready_i"] = 1
    values["fire_i"] = None if rst and step == 1 else (1 if rst and step == 0 else 0)
    return values


def three_valued(kind, ins):
    kind = kind.upper()
    if kind.startswith(("AND", "NAND")):
        value = 0 if 0 in ins else (1 if all(v == 1 for v in ins) else None)
        return value if kind.startswith("AND") or value is None else 1 - value
    if kind.startswith(("OR", "NOR")):
        value = 1 if 1 in ins else (0 if all(v == 0 for v in ins) else None)
        return value if kind.startswith("OR") or value is None else 1 - value
    if kind.startswith(("XOR", "XNOR")):
        if None in ins:
            return None
        value = sum(ins) & 1
        return value if kind.startswith("XOR") else 1 - value
    if kind in ("NOT", "INV", "INV1"):
        return None if ins[0] is None else 1 - ins[0]
    if kind.startswith("MUX21"):
        low, high, select = ins
        if select is not None:
            return high if select else low
        return low if low == high else None
    return ins[0]


def constant_lines(unit):
    """Lines that hold one value in every cycle of every lane test, from a
    three-valued simulation with the pattern's fields and operands unknown
    and the flip-flops at zero, as the test starts."""
    circuit = unit.circuit
    nodes = [node for node in circuit.nodes if node is not None]
    pending = {}
    ready = []
    for node in nodes:
        ins = [line for line in node.ins if line is not None]
        if node.kind == "DFF" or not ins:
            ready.append(node)
        else:
            pending[node.index] = len(ins)
    order = []
    while ready:
        node = ready.pop()
        order.append(node)
        for line in node.outs:
            if line is None or line.reader.kind == "DFF" or line.reader.index not in pending:
                continue
            pending[line.reader.index] -= 1
            if pending[line.reader.index] == 0:
                del pending[line.reader.index]
                ready.append(line.reader)

    constant = {}
    state = {}
    for frame in range(-1, MAC_CYCLES if unit.mac else ALU_CYCLES):
        drive = open_drive(unit, frame)
        value = {}
        for node in order:
            ins = [line for line in node.ins if line is not None]
            if node.kind == "DFF":
                out = state.get(node.index, 0)
            elif not ins:
                out = drive.get(node.name)
            else:
                out = three_valued(node.kind, [value[line.index] for line in ins])
            for line in node.outs:
                if line is not None:
                    value[line.index] = out
        for index, bit in value.items():
            if frame < 0:
                constant[index] = bit
            elif constant.get(index) != bit:
                constant[index] = None
        state = {node.index: value[node.ins[0].index] for node in order if node.kind == "DFF"}
    return {index: bit for index, bit in constant.items() if bit is not None}


def observable_lines(unit, constant):
    """Lines from which some path reaches the observed outputs without
    meeting a gate input held at its controlling value, or a multiplexer
    input that a constant select never chooses."""
    circuit = unit.circuit
    seen_nodes = set()
    seen = set()
    work = [node for node in circuit.io_nodes if node is not None and
            re.sub(r"_\d+$", "", node.name) in unit.outputs]
    seen_nodes.update(node.index for node in work)
    while work:
        node = work.pop()
        ins = [line for line in node.ins if line is not None]
        kind = node.kind.upper()
        for pin, line in enumerate(ins):
            others = [constant.get(other.index) for other in ins if other is not line]
            if kind.startswith(("AND", "NAND")) and 0 in others:
                continue
            if kind.startswith(("OR", "NOR")) and 1 in others:
                continue
            if kind.startswith("MUX21"):
                select = constant.get(ins[2].index)
                if (pin == 0 and select == 1) or (pin == 1 and select == 0):
                    continue
                if pin == 2 and constant.get(ins[0].index) is not None and \
                        constant.get(ins[0].index) == constant.get(ins[1].index):
                    continue
            if line.index in seen:
                continue
            seen.add(line.index)
            if line.driver.index not in seen_nodes:
                seen_nodes.add(line.driver.index)
                work.append(line.driver)
    return seen


def structural_verdicts(unit):
    """Faults that no lane test can detect, found without a solver: a line
    held at one value in every test cannot show that value stuck, and a
    line that is blocked from the outputs cannot show either fault. The
    hold multiplexer feedback of a clock-gated register is listed apart,
    because it is untestable by the timing of the test (every stage is read
    in the cycle after it is loaded), which this check does not see."""
    constant = constant_lines(unit)
    observable = observable_lines(unit, constant)
    verdicts = {}
    for site in unit.sites:
        line = unit.circuit.lines[site]
        for stuck in (0, 1):
            if site not in observable:
                verdicts[(site, stuck)] = "unobservable"
            elif constant.get(site) == stuck:
                verdicts[(site, stuck)] = "constant"
            elif fault_kind(line) == "hold feedback":
                verdicts[(site, stuck)] = "hold feedback"
    return verdicts


# ==========================================================================
# Focused candidates
# ==========================================================================

# Candidates kept per missed fault as seeds of its focused candidates
CARRIERS_KEPT = 48


def simulated(unit, patterns):
    """Fault-free answers of a batch, with the packed flip-flop inputs of
    every cycle."""
    sim = LogicSim(unit.circuit, sims=len(patterns), m=2)
    unit.prepare(sim, patterns)
    unit.fit_cycles(unit.run(sim))
    states = []
    good = unit.answers(unit.run(sim, states=states))
    return sim, good, states


def spread(unit, sim, good, good_states, fault):
    """One faulty run: the patterns that detect the fault, and those that
    carry its effect into a flip-flop or an output in some cycle."""
    states = []
    seen = unit.detected(good, unit.answers(unit.run(sim, fault[0], fault[1], states)))
    differ = np.zeros(good_states[0].shape[1], dtype=np.uint8)
    for clean, faulty in zip(good_states, states):
        differ |= np.bitwise_or.reduce(clean ^ faulty, axis=0)
    return seen, np.unpackbits(differ, bitorder="little")[:unit.count].astype(bool)


def mutated(rng, mac, parent):
    """A candidate near parent: the same operation, element width and part
    with fresh fields, a new seed, another rounding mode, or one operand
    changed in a few bits or replaced."""
    ctrl, operands, _, position = parent
    op, sew, part = ctrl & 0x7F, (ctrl >> 8) & 3, (ctrl >> 18) & 7
    draw = rng.random()
    if draw < 0.35:
        return dressed(rng, mac, op, sew, part)
    operands = list(operands)
    seeded = (ctrl >> SEED_LSB) != 0
    if draw < 0.55 and seeded:
        seed = 1 + rng.randrange(0xFFFF)
        ctrl = (ctrl & ~(0xFFFF << SEED_LSB)) | seed << SEED_LSB
        generated = seeded_operands(seed)
        for k in range(4):
            if not (ctrl >> (12 + k)) & 1:
                operands[k] = generated[k]
        return ctrl, operands, position
    if draw < 0.7:
        ctrl = (ctrl & ~(3 << 10)) | rng.randrange(4) << 10
        return ctrl, operands, position

    # The ALU reads no D, so a stored D would only take a word
    k = rng.randrange(4 if mac else 3)
    if rng.random() < 0.5:
        for _ in range(rng.randint(1, 3)):
            operands[k] ^= 1 << rng.randrange(64)
    else:
        operands[k] = operand(rng)
    if seeded:
        ctrl |= 1 << (12 + k)
    return ctrl, operands, position


def focus(task):
    """Focused candidates for one unit's sampled faults that the random
    candidates miss. A candidate that carries a missed fault's effect into
    some flip-flop reaches its logic, so each round mutates such candidates,
    a seed for every missed fault in turn, and fault-simulates the round on
    the faults still missed. Candidates of a round that carry a fault join
    its seeds."""
    name, pool, union = task
    unit, model, args = WORK["units"][name], WORK["model"], WORK["args"]
    sites = generation_sites(unit, args)
    row = {(site, fault): 2 * k + fault for k, site in enumerate(sites) for fault in (0, 1)}
    missed = [fault for fault, at in row.items() if not union[at]]
    rng = random.Random(f"{args.seed}-{name}-focus")
    started = time.time()

    def keep(fault, batch, carried):
        seeds = carriers.setdefault(fault, [])
        seeds += [batch[j] for j in np.flatnonzero(carried)]
        if len(seeds) > CARRIERS_KEPT:
            seeds[:] = rng.sample(seeds, CARRIERS_KEPT)

    # Seeds from the random candidates
    carriers = {}
    for start in range(0, len(pool), BATCH):
        batch = pool[start:start + BATCH]
        sim, good, states = simulated(unit, batch)
        for fault in missed:
            keep(fault, batch, spread(unit, sim, good, states, fault)[1])
    print(f"{name}: {sum(1 for f in missed if carriers.get(f))} of {len(missed)} missed faults carried into a "
          f"flip-flop by some candidate ({time.time() - started:.0f} s)", flush=True)

    found = []
    blocks = []
    for turn in range(args.focus_rounds):
        aimed = [fault for fault in missed if carriers.get(fault)]
        if not aimed:
            break
        rng.shuffle(aimed)
        batch = []
        while len(batch) < BATCH:
            for fault in aimed[:BATCH - len(batch)]:
                ctrl, operands, position = mutated(rng, unit.mac, rng.choice(carriers[fault]))
                if not issued(ctrl):
                    raise SystemExit(f"lhm_patterns: focused candidate {ctrl:#x} names an operation nk_vseq "
                                     f"never issues")
                batch.append((ctrl, operands, model.expect(ctrl, position, operands), position))
        sim, good, states = simulated(unit, batch)
        if check_good(unit, batch, good):
            raise SystemExit(f"lhm_patterns: {name} netlist disagrees with the model on focused candidates")
        block = np.zeros((len(row), BATCH), dtype=bool)
        still = []
        for fault in missed:
            seen, carried = spread(unit, sim, good, states, fault)
            block[row[fault]] = seen
            if seen.any():
                continue
            still.append(fault)
            keep(fault, batch, carried)
        print(f"{name} focus round {turn}: {len(missed) - len(still)} of {len(missed)} missed faults detected "
              f"({time.time() - started:.0f} s)", flush=True)
        missed = still
        found += batch
        blocks.append(block)
    matrix = np.concatenate(blocks, axis=1) if blocks else np.zeros((len(row), 0), dtype=bool)
    return name, found, matrix, {fault: carriers.get(fault, [])[:4] for fault in missed}


# ==========================================================================
# Proofs and targeted patterns
# ==========================================================================

# Verdicts on a fault that the patterns miss, from a SAT solver on the unit
# unrolled over the lane test (lhm_sat.py):
#   untestable           no pattern that the image check accepts detects it
#   untestable-position  only a position word that no micro-operation has
#                        would detect it
#   testable             a pattern was found that detects it in kyupy
#   undecided            no answer within the time limit
#   unconfirmed          neither proven untestable nor detected by a pattern
#                        that the solver found
UNTESTABLE = "untestable"
RULED_OUT = "untestable-position"
TESTABLE = "testable"
UNDECIDED = "undecided"
UNCONFIRMED = "unconfirmed"
PROVEN = (UNTESTABLE, RULED_OUT)
VERDICTS = (UNTESTABLE, RULED_OUT, TESTABLE, UNDECIDED, UNCONFIRMED)

RULES = {"issued": issued, "element_count": element_count, "reductions": REDUCTIONS,
         "wide": MAC_WIDE, "v0_data": V0_DATA, "mask_logic": MASK_LOGIC}

# Seconds that yices-sat gets before a proof goes to ABC
QUICK_SOLVE = 20

# Operands a unit reads
UNIT_OPERANDS = {"alu": ("A", "B", "C"), "mac": ("A", "B", "C", "D")}


def test_path(unit):
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    import lhm_sat
    path = lhm_sat.TestPath(unit, RULES, MAC_CYCLES if unit.mac else ALU_CYCLES)
    path.accepted_lit = path.accepted()
    path.positioned_lit = path.positioned()
    return path


def verify_path(path, unit, model):
    """The unrolled netlist must answer as kyupy does: the same outputs in
    every cycle for random candidates, and every fault that kyupy sees with
    one of them must make the miter true under that candidate."""
    rng = random.Random(f"lane-path-check-{unit.name}")
    patterns = []
    for _ in range(6):
        ctrl, operands, position = candidate(rng, unit.mac)
        patterns.append((ctrl, operands, model.expect(ctrl, position, operands), position))
    sim = LogicSim(unit.circuit, sims=len(patterns), m=2)
    unit.prepare(sim, patterns)
    trace = unit.run(sim)
    good = unit.answers(trace)
    assignments = [path.assignment(p[0], p[1], p[3], DEFAULT_POSITION) for p in patterns]
    for k, values in enumerate(assignments):
        rule = path.aig.conj(path.accepted_lit, path.positioned_lit)
        if patterns[k][0] >> SEED_LSB:
            stored = tuple(name for j, name in enumerate("ABCD") if (patterns[k][0] >> (12 + j)) & 1)
            rule = path.aig.conj(rule, path.operands(stored))
        if not path.aig.value(rule, values):
            raise SystemExit(f"lhm_patterns: the solver's rules refuse candidate {patterns[k][0]:#x}")
    rows, inputs, base = path.trace(assignments)
    for k in range(len(patterns)):
        for cycle in range(min(len(rows[k]), trace.shape[0])):
            bits = trace[cycle, :, k]
            data = sum(int(b) << j for j, b in enumerate(bits[1:-1]))
            if rows[k][cycle] != (int(bits[0]), data, int(bits[-1])):
                raise SystemExit(f"lhm_patterns: the unrolled {unit.name} netlist differs from kyupy in cycle "
                                 f"{cycle} of pattern {patterns[k][0]:#x}")
    checked = 0
    width = len(patterns)
    for site in rng.sample(list(unit.sites), 40):
        for stuck in (0, 1):
            seen = unit.detected(good, unit.answers(unit.run(sim, site, stuck)))
            mark = path.aig.mark()
            wide, exact = path.miter(site, stuck), path.miter(site, stuck, exact=True)
            values = path.aig.simulate(inputs, width, base)
            wide, exact = path.aig.bits(wide, values, width), path.aig.bits(exact, values, width)
            del base[mark:]
            path.aig.release(mark)
            for k in range(width):
                if (exact >> k) & 1 != int(seen[k]) or (seen[k] and not (wide >> k) & 1):
                    raise SystemExit(f"lhm_patterns: kyupy and the miters of {unit.name} fault {site}/{stuck} "
                                     f"disagree on pattern {patterns[k][0]:#x}")
            checked += int(seen.any())
    return checked


def one_pattern(unit, model, ctrl, operands, position):
    """One pattern on the unit, over every cycle of the test, so that a
    fault it detects is detected whatever window a batch gives it."""
    pattern = (ctrl, operands, model.expect(ctrl, position, operands), position)
    sim = LogicSim(unit.circuit, sims=1, m=2)
    unit.prepare(sim, [pattern])
    good = unit.answers(unit.run(sim))
    return pattern, sim, good


def decide(aig, root, timeout):
    """Whether root can be true: yices-sat first, which answers most miters
    within seconds, then ABC's iprove for the rest, which proves the hard
    ones about twice as fast."""
    answer = aig.solve(root, min(QUICK_SOLVE, timeout))
    if answer == "undecided" and timeout > QUICK_SOLVE:
        answer = aig.prove(root, timeout)
    return answer


def search(path, model, site, stuck, timeout, targeted):
    """Verdict on one fault. The proofs use the miter that any capture of
    the result would see, and the pattern comes from the exact capture of
    make lhm-coverage. With targeted, the pattern is the cheapest that the
    solver finds, with fewer stored operands and no position word first."""
    aig, unit = path.aig, path.unit
    mark = aig.mark()
    try:
        wide = path.miter(site, stuck)
        loose = decide(aig, aig.conj(wide, path.accepted_lit), timeout)
        if loose is None:
            return UNTESTABLE, None
        if loose == "undecided":
            return UNDECIDED, None
        exact = path.miter(site, stuck, exact=True)
        every = UNIT_OPERANDS[unit.name]
        tries = [((), path.field["has_f"][0] ^ 1), ((), 1)] if targeted else []
        if targeted:
            tries += [((name,), 1) for name in every]
        tries.append((every, 1))
        answer = None
        undecided = False
        for stored, extra in tries:
            values = aig.solve(aig.all([exact, path.accepted_lit, path.positioned_lit,
                                        path.operands(stored), extra]), timeout)
            undecided |= values == "undecided"
            if isinstance(values, dict):
                answer = path.pattern(values, stored)
                break
        if answer is None:
            ruled = [path.accepted_lit, path.positioned_lit, path.operands(every)]
            strict = decide(aig, aig.all([wide] + ruled), timeout)
            if strict is None:
                return RULED_OUT, None
            return (UNDECIDED if undecided or strict == "undecided" else UNCONFIRMED), None
        pattern = detects(unit, model, site, stuck, *answer)
        if pattern is None:
            return UNCONFIRMED, None
        if targeted and stored == every:
            # Operands that do not matter are dropped: the pattern is then
            # unseeded, and a zero operand takes no word.
            ctrl, operands, position = answer
            ctrl &= ~(0xFFFF << SEED_LSB | 0xF << 12)
            operands = list(operands)
            for k in range(4):
                trial = operands[:k] + [0] + operands[k + 1:]
                if operands[k] and detects(unit, model, site, stuck, ctrl, trial, position) is not None:
                    operands = trial
            pattern = detects(unit, model, site, stuck, ctrl, operands, position) or pattern
        return TESTABLE, pattern
    finally:
        aig.release(mark)


def detects(unit, model, site, stuck, ctrl, operands, position):
    """The pattern, with its expected result, when the fault-free netlist
    agrees with the model on it and it detects the fault."""
    pattern, sim, good = one_pattern(unit, model, ctrl, operands, position)
    if check_good(unit, [pattern], good):
        print(f"{unit.name}: the netlist disagrees with the model on pattern {ctrl:#x} for fault "
              f"{site}/{stuck}", file=sys.stderr)
        return None
    if not unit.detected(good, unit.answers(unit.run(sim, site, stuck))).any():
        return None
    return pattern


def generation_sites(unit, args):
    sites = list(unit.sites)
    if args.sample:
        sites = random.Random(args.seed + unit.name).sample(sites, min(args.sample, len(sites)))
    return sites


def proof_cache(build, unit):
    path = os.path.join(build, f"{unit.name}.proofs.json")
    digest = hashlib.sha1(unit.bench_text.encode()).hexdigest()
    if os.path.exists(path):
        stored = json.load(open(path))
        if stored.get("netlist") == digest:
            return path, stored
    return path, {"netlist": digest, "verdicts": {}}


def classify(task):
    """Verdicts on one unit's missed faults, cached per netlist in the build
    folder. An undecided verdict is not cached."""
    name, faults = task
    unit, model, args = WORK["units"][name], WORK["model"], WORK["args"]
    cache_path, cache = proof_cache(args.build, unit)
    verdicts = {}
    todo = [fault for fault in faults if f"{fault[0]}:{fault[1]}" not in cache["verdicts"]]
    path = test_path(unit) if todo else None
    if path:
        print(f"{name}: unrolled netlist agrees with kyupy on 6 patterns and 80 faults, "
              f"{verify_path(path, unit, model)} of them detected", flush=True)
    started = time.time()
    for count, (site, stuck) in enumerate(faults):
        key = f"{site}:{stuck}"
        if key not in cache["verdicts"]:
            verdict, _ = search(path, model, site, stuck, args.proof_timeout, False)
            if verdict != UNDECIDED:
                cache["verdicts"][key] = verdict
            verdicts[(site, stuck)] = verdict
            if count % 20 == 19:
                json.dump(cache, open(cache_path, "w"))
                print(f"{name}: {count + 1} of {len(faults)} missed faults judged "
                      f"({time.time() - started:.0f} s)", flush=True)
        else:
            verdicts[(site, stuck)] = cache["verdicts"][key]
    json.dump(cache, open(cache_path, "w"))
    return name, verdicts


# Unrolled paths kept at once, each fixed to one operation, element width
# and part; an unrolled ALU takes tens of megabytes
PATHS_KEPT = 3


def fixed_path(unit, paths, lead):
    """The unit unrolled with the lead's operation, element width and part
    fixed, from the last few built."""
    ctrl = lead[0]
    key = (ctrl & 0x7F, (ctrl >> 8) & 3, (ctrl >> 18) & 7)
    if key not in paths:
        sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
        import lhm_sat
        if len(paths) >= PATHS_KEPT:
            del paths[next(iter(paths))]
        path = lhm_sat.TestPath(unit, RULES, MAC_CYCLES if unit.mac else ALU_CYCLES,
                                fixed={"op": key[0], "sew": key[1], "part": key[2]})
        path.accepted_lit = path.accepted()
        path.positioned_lit = path.positioned()
        paths[key] = path
    return paths[key]


def aim(unit, model, paths, site, stuck, leads, timeout):
    """A pattern for one fault from the solver, on the unit fixed to the
    operation of a candidate that carries the fault into a flip-flop, with
    every operand free. Operands that the fault does not need are then
    dropped, so the pattern is unseeded and a zero operand takes no word.
    Without a pattern, the answer is UNDECIDED when a call ran out of time
    and UNCONFIRMED when no fixed operation detects the fault."""
    every = UNIT_OPERANDS[unit.name]
    late = False
    tried = set()
    for lead in leads:
        key = (lead[0] & 0x7F, (lead[0] >> 8) & 3, (lead[0] >> 18) & 7)
        if key in tried:
            continue
        tried.add(key)
        path = fixed_path(unit, paths, lead)
        aig = path.aig
        mark = aig.mark()
        try:
            exact = path.miter(site, stuck, exact=True)
            values = aig.solve(aig.all([exact, path.accepted_lit, path.positioned_lit, path.operands(every)]),
                               timeout)
            if not isinstance(values, dict):
                late |= values == "undecided"
                continue
            ctrl, operands, position = path.pattern(values, every)
        finally:
            aig.release(mark)
        ctrl &= ~(0xFFFF << SEED_LSB | 0xF << 12)
        operands = list(operands)
        pattern = detects(unit, model, site, stuck, ctrl, operands, position)
        if pattern is None:
            continue
        for k in range(4):
            trial = operands[:k] + [0] + operands[k + 1:]
            if operands[k] and detects(unit, model, site, stuck, ctrl, trial, position) is not None:
                operands = trial
        return detects(unit, model, site, stuck, ctrl, operands, position) or pattern
    return UNDECIDED if late else UNCONFIRMED


def target(task):
    """Targeted patterns for one unit's sampled faults that no candidate
    detects. Only faults that some candidate carries into a flip-flop are
    aimed at, each solver call is cut at --target-timeout seconds and the
    unit's search at --target-budget seconds. A fault that an earlier
    targeted pattern detects gets none of its own."""
    name, faults, leads = task
    unit, model, args = WORK["units"][name], WORK["model"], WORK["args"]
    patterns = []
    verdicts = {}
    paths = {}
    remaining = [fault for fault in faults if leads.get(fault)]
    skipped = len(faults) - len(remaining)
    started = time.time()
    while remaining:
        if time.time() - started > args.target_budget:
            print(f"{name}: targeted search stopped after {args.target_budget} s with {len(remaining)} faults "
                  f"left", flush=True)
            break
        site, stuck = remaining.pop(0)
        pattern = aim(unit, model, paths, site, stuck, leads[(site, stuck)][:2], args.target_timeout)
        if pattern in VERDICTS:
            verdicts[(site, stuck)] = pattern
            continue
        verdicts[(site, stuck)] = TESTABLE
        patterns.append(pattern)
        _, sim, good = one_pattern(unit, model, pattern[0], pattern[1], pattern[3])
        kept = []
        for other in remaining:
            if unit.detected(good, unit.answers(unit.run(sim, *other))).any():
                verdicts[other] = TESTABLE
            else:
                kept.append(other)
        remaining = kept
    found = sum(1 for verdict in verdicts.values() if verdict == TESTABLE)
    print(f"{name}: {len(patterns)} targeted patterns detect {found} of {len(faults)} missed faults, "
          f"{sum(1 for v in verdicts.values() if v == UNCONFIRMED)} undetectable with the carriers' operations, "
          f"{sum(1 for v in verdicts.values() if v == UNDECIDED)} out of time, {skipped} carried "
          f"by no candidate and not aimed at, {len(remaining)} left at the budget "
          f"({time.time() - started:.0f} s)", flush=True)
    if not patterns:
        return name, patterns, verdicts, None
    sim = LogicSim(unit.circuit, sims=len(patterns), m=2)
    unit.prepare(sim, patterns)
    good = unit.answers(unit.fit_cycles(unit.run(sim)))
    if check_good(unit, patterns, good):
        raise SystemExit(f"lhm_patterns: {name} netlist disagrees with the model on targeted patterns")
    return name, patterns, verdicts, fault_simulate(unit, sim, good, generation_sites(unit, args))


# ==========================================================================
# Image
# ==========================================================================

def stamp_image(words, count):
    """Writes each pattern's index and the image's count into its control word."""
    words = list(words)
    at = 0
    for index in range(count):
        ctrl = words[at] & ~(0xFFFF << 32)
        words[at] = ctrl | index << 32 | count << 40
        at += 2 + sum((ctrl >> bit) & 1 for bit in HAS_BITS)
    if at != len(words):
        raise SystemExit(f"lhm_patterns: {count} patterns take {at} words, the image {len(words)}")
    return words


def write_header(path, words, count, coverage_note):
    words = stamp_image(words, count)
    with open(path, "w") as out:
        out.write("/* ==========================================================================\n")
        out.write(" * nk_lhm_patterns.h : lane test pattern repository image\n")
        out.write(" * ========================================================================== */\n\n")
        out.write("/* Generated by dv/unit/lhm/lhm_patterns.py (make lhm-patterns), do not edit.\n")
        out.write(f" * {coverage_note}. */\n\n")
        out.write("#ifndef NK_LHM_PATTERNS_H\n#define NK_LHM_PATTERNS_H\n\n#include <stdint.h>\n\n")
        out.write(f"#define NK_LHM_PAT_COUNT {count}\n")
        out.write(f"#define NK_LHM_PAT_WORDS {len(words)}\n\n")
        out.write("static const uint64_t nk_lhm_patterns[NK_LHM_PAT_WORDS] = {\n")
        for k in range(0, len(words), 3):
            out.write("    " + ", ".join(f"0x{w:016x}ull" for w in words[k:k + 3]) + ",\n")
        out.write("};\n\n#endif\n")


def read_note(path):
    return re.search(r"\* (.*)\. \*/", open(path).read()).group(1)


def read_header(path):
    text = open(path).read()
    words = [int(w, 16) for w in re.findall(r"0x([0-9a-f]{16})ull", text)]
    count = int(re.search(r"NK_LHM_PAT_COUNT (\d+)", text).group(1))
    patterns = []
    at = 0
    for _ in range(count):
        ctrl = words[at]
        seed = ctrl >> SEED_LSB
        generated = seeded_operands(seed) if seed else [0] * 4
        operands = []
        at += 1
        for k in range(4):
            if (ctrl >> (12 + k)) & 1:
                operands.append(words[at])
                at += 1
            else:
                operands.append(generated[k])
        e0 = words[at]
        at += 1
        e1 = 0
        if (ctrl >> 16) & 1:
            e1 = words[at]
            at += 1
        position = None
        if (ctrl >> HAS_F) & 1:
            position = words[at]
            at += 1
        patterns.append((ctrl, operands, (e0, e1, (ctrl >> 17) & 1), position))
    if at != len(words):
        raise SystemExit(f"lhm_patterns: {path} holds {len(words)} words, its patterns {at}")
    return patterns


# ==========================================================================
# Main
# ==========================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=["generate", "coverage", "undetected", "untestable", "stamp", "subset"])
    parser.add_argument("--build", default="build/lhm/patterns")
    parser.add_argument("--image", default="sw/include/nk_lhm_patterns.h")
    parser.add_argument("--seed", default="lane-patterns-one")
    parser.add_argument("--batches", type=int, default=4, help="batches of ALU candidates")
    parser.add_argument("--mac-batches", type=int, default=4, help="batches of MAC candidates")
    parser.add_argument("--jobs", type=int, default=2, help="simulations run at once")
    parser.add_argument("--sample", type=int, default=None,
                        help="fault sites per unit (0 for all); 1200 to generate, 1000 for coverage")
    parser.add_argument("--no-proofs", dest="proofs", action="store_false",
                        help="leave the missed faults unjudged and generate without targeted patterns")
    parser.add_argument("--proof-timeout", type=int, default=300, help="seconds per solver call")
    parser.add_argument("--focus-rounds", type=int, default=8,
                        help="rounds of focused candidates on the faults that random candidates miss")
    parser.add_argument("--target-timeout", type=int, default=20, help="seconds per targeted solver call")
    parser.add_argument("--target-budget", type=int, default=600,
                        help="seconds of targeted search per unit")
    parser.add_argument("--count", type=int, default=None, help="patterns of a subset image")
    parser.add_argument("--out", default=None, help="file of a subset image")
    parser.add_argument("--top", type=int, default=25, help="signal groups listed per unit")
    args = parser.parse_args()

    # Image modes: restamp the image, or write its first patterns as an image
    if args.mode in ("stamp", "subset"):
        patterns = read_header(args.image)
        count = len(patterns) if args.mode == "stamp" else args.count
        if count is None or not 0 < count <= len(patterns):
            raise SystemExit("lhm_patterns: subset needs --count between 1 and the image's count")
        words = [int(w, 16) for w in re.findall(r"0x([0-9a-f]{16})ull", open(args.image).read())]
        at = 0
        for ctrl, _, _, _ in patterns[:count]:
            at += 2 + sum((ctrl >> bit) & 1 for bit in HAS_BITS)
        words = words[:at]
        note = read_note(args.image)
        if args.mode == "subset":
            note = f"The first {count} patterns of {os.path.basename(args.image)} ({note})"
        write_header(args.out or args.image, words, count, note)
        return 0

    import_simulator()

    os.makedirs(args.build, exist_ok=True)
    fields = read_localparams("rtl/include/nk_lane.vh")
    model = Model(args.build)
    units = {}
    for name in UNITS:
        text, dropped = to_bench(synthesize(name, args.build), name, name == "mac")
        with open(os.path.join(args.build, f"{name}.bench"), "w") as handle:
            handle.write(text)
        units[name] = Unit(name, text, fields)
        print(f"{name}: {len(units[name].circuit.lines)} lines and {2 * len(units[name].sites)} "
              f"faults in the datapath, {dropped} gates outside it", flush=True)

    if args.mode == "coverage":
        return report(units, model, read_header(args.image), args)
    if args.mode == "undetected":
        return undetected(units, model, read_header(args.image), args)
    if args.mode == "untestable":
        return untestable(units, model, read_header(args.image), args)
    if args.sample is None:
        args.sample = 1200
    return generate(units, model, args)


def check_good(unit, patterns, good):
    """The fault-free netlist must answer as the model expects."""
    wrong = 0
    for k, answer in enumerate(unit.values(good)):
        if answer != expected_answer(patterns[k][0], patterns[k][2]):
            wrong += 1
            if wrong <= 5:
                print(f"{unit.name}: pattern ctrl {patterns[k][0]:#x} answers {answer}, model "
                      f"{expected_answer(patterns[k][0], patterns[k][2])}", file=sys.stderr)
    return wrong


def coverage_sites(unit, sample, seed):
    sites = list(unit.sites)
    if sample:
        sites = random.Random(seed + unit.name).sample(sites, min(sample, len(sites)))
    return sites


def unit_coverage(name):
    """One unit's share of report: its sampled faults, how many of them the
    image detects, and those it misses."""
    unit, patterns, sample, seed = WORK["units"][name], WORK["patterns"], WORK["sample"], WORK["seed"]
    mine = [p for p in patterns if ((p[0] >> 7) & 1) == unit.mac]
    if not mine:
        return name, 0, 0, 0, 0, [], [f"{name}: no patterns in the image"]
    notes = []
    sim = LogicSim(unit.circuit, sims=len(mine), m=2)
    unit.prepare(sim, mine)
    good = unit.answers(unit.fit_cycles(unit.run(sim)))
    if check_good(unit, mine, good):
        notes.append(f"{name}: the fault-free netlist disagrees with the image")
    sites = coverage_sites(unit, sample, seed)
    started = time.time()
    found = 0
    push_only = 0
    missed = []
    for site in sites:
        for fault in (0, 1):
            faulty = unit.answers(unit.run(sim, site, fault))
            if unit.detected(good, faulty).any():
                found += 1
                push_only += int(not unit.compare_fails(good, faulty).any())
            else:
                missed.append((site, fault))
    faults = 2 * len(unit.sites)
    tried = 2 * len(sites)
    notes.append(f"{name}: {len(mine)} patterns, {found} of {tried} simulated stuck-at faults detected "
                 f"({100.0 * found / tried:.2f}%), {faults} faults in the datapath "
                 f"({time.time() - started:.0f} s)")
    notes.append(f"{name}: {push_only} of the {found} detected only by a push that does not come within the "
                 f"capture limit, with no compare failing")
    return name, len(mine), faults, tried, found, missed, notes


def judge(units, missed, args):
    """Verdicts on every missed fault of the sample, one unit per job."""
    tasks = [(name, faults) for name, faults in missed.items() if faults]
    if args.jobs > 1 and len(tasks) > 1:
        import multiprocessing
        with multiprocessing.get_context("fork").Pool(min(args.jobs, len(tasks))) as workers:
            results = workers.map(classify, tasks, chunksize=1)
    else:
        results = [classify(task) for task in tasks]
    return dict(results)


def combine(parts):
    """Estimate over the units, each a (faults, tried, found) share, with
    the half width of its 95% confidence interval."""
    total = sum(faults for faults, _, _ in parts)
    estimate = 0.0
    variance = 0.0
    for faults, tried, found in parts:
        share = found / tried if tried else 0.0
        estimate += faults * share
        if 1 < tried < faults:
            variance += faults * faults * share * (1.0 - share) / tried * (faults - tried) / (faults - 1)
    return 100.0 * estimate / total, 100.0 * 1.96 * variance ** 0.5 / total


def report(units, model, patterns, args):
    """Stuck-at coverage of the image, on every fault or on a random sample
    of fault sites per unit with its 95% confidence interval. With proofs,
    the missed faults are judged, and the test coverage over the faults not
    proven untestable is printed beside the stuck-at coverage."""
    status = 0
    sample = 1000 if args.sample is None else args.sample
    for index, pattern in enumerate(patterns):
        if not issued(pattern[0]):
            print(f"pattern {index}: control word {pattern[0]:#x} names an operation nk_vseq never issues")
            status = 1
    WORK.update(units=units, model=model, patterns=patterns, sample=sample, seed=COVERAGE_SEED, args=args)
    if args.jobs > 1:
        import multiprocessing
        with multiprocessing.get_context("fork").Pool(min(args.jobs, len(units))) as workers:
            results = workers.map(unit_coverage, list(units))
    else:
        results = [unit_coverage(name) for name in units]
    parts = []
    missed = {}
    for name, count, faults, tried, found, misses, notes in results:
        for note in notes:
            print(note)
        if not count or any("disagrees" in note for note in notes):
            status = 1
        if not count:
            continue
        parts.append((name, faults, tried, found))
        missed[name] = misses
    if not parts:
        return 1
    coverage, margin = combine([part[1:] for part in parts])
    print(f"lane datapath stuck-at coverage: {coverage:.2f}% +/- {margin:.2f}% "
          f"(95% confidence), target 95%")
    if coverage < 95.0:
        status = 1
    if not args.proofs:
        print("missed faults not judged (--no-proofs), so no test coverage is given")
        return status

    verdicts = judge(units, missed, args)
    testable = []
    for name, faults, tried, found in parts:
        mine = verdicts.get(name, {})
        tally = {v: sum(1 for x in mine.values() if x == v) for v in VERDICTS}
        proven = tally[UNTESTABLE] + tally[RULED_OUT]
        print(f"{name}: {len(missed[name])} missed faults: " + ", ".join(f"{tally[v]} {v}" for v in VERDICTS))
        if tally[UNDECIDED] or tally[UNCONFIRMED]:
            print(f"{name}: {tally[UNDECIDED] + tally[UNCONFIRMED]} missed faults are neither proven untestable "
                  f"nor detected by a solver pattern, and stay in the test coverage's faults")
            status = 1
        testable.append((faults * (tried - proven) // tried, tried - proven, found))
        print(f"{name}: test coverage {100.0 * found / (tried - proven):.2f}% of the {tried - proven} "
              f"sampled faults not proven untestable")
    coverage, margin = combine(testable)
    print(f"lane datapath test coverage (faults proven untestable left out, a different figure from the "
          f"stuck-at coverage): {coverage:.2f}% +/- {margin:.2f}% (95% confidence)")
    return status


def signal_names(json_path, unit):
    """Bench net names of the unit's named RTL signals, bit by bit."""
    module = json.load(open(json_path))["modules"][UNITS[unit]["top"]]
    names = {}
    for signal, info in sorted(module["netnames"].items(), key=lambda item: (item[0].count("."), item[0])):
        if info["hide_name"]:
            continue
        for index, bit in enumerate(info["bits"]):
            if isinstance(bit, int):
                names.setdefault(f"n{bit}", f"{signal}[{index}]")
    return names


def fault_label(line, names):
    """The named signal a fault line lies on, or the first register or
    output that it reaches."""
    node = line.driver
    if node.name in names:
        return names[node.name]
    seen = set()
    work = [line.reader]
    while work:
        node = work.pop(0)
        if node.index in seen:
            continue
        seen.add(node.index)
        if node.kind == "DFF":
            return "D of " + names.get(node.name, node.name)
        if node.kind == "__fork__" and node.name in names:
            return "cone of " + names[node.name]
        if not node.outs and node.name:
            return "cone of " + node.name
        work.extend(out.reader for out in node.outs if out is not None)
    return "unreached"


def fault_kind(line):
    """Where a fault line lies: on a hold multiplexer of a clock-gated
    register (its fed-back output, the enable or the new value), at a
    register output, or in other logic."""
    reader, driver = line.reader, line.driver
    if reader.name.startswith("hold") and reader.kind.upper().startswith("MUX"):
        pin = [k for k, other in enumerate(reader.ins) if other is line][0]
        return ("hold feedback", "hold data", "hold enable")[pin]
    if driver.name.startswith("hold") or driver.kind == "DFF":
        return "register output" if driver.kind == "DFF" else "register input"
    return "logic"


def undetected(units, model, patterns, args):
    """Lists the missed faults of the coverage sample by kind and by the
    signal they lie on, each with its verdicts."""
    sample = 1000 if args.sample is None else args.sample
    WORK.update(units=units, model=model, patterns=patterns, sample=sample, seed=COVERAGE_SEED, args=args)
    if args.jobs > 1:
        import multiprocessing
        with multiprocessing.get_context("fork").Pool(min(args.jobs, len(units))) as workers:
            results = workers.map(unit_coverage, list(units))
    else:
        results = [unit_coverage(name) for name in units]
    missed = {result[0]: result[5] for result in results}
    verdicts = judge(units, missed, args) if args.proofs else {}
    structural = {name: structural_verdicts(unit) for name, unit in units.items()}
    short = {UNTESTABLE: "untst", RULED_OUT: "untpos", TESTABLE: "test", UNDECIDED: "undec", UNCONFIRMED: "uncnf"}
    for name, count, faults, tried, found, misses, notes in results:
        for note in notes:
            print(note)
        unit = units[name]
        names = signal_names(os.path.join(args.build, f"{name}.json"), name)
        mine = verdicts.get(name, {})
        kinds = {}
        groups = {}
        for site, fault in misses:
            line = unit.circuit.lines[site]
            kind = fault_kind(line)
            label = re.sub(r"\[\d+\]", "", fault_label(line, names))
            verdict = mine.get((site, fault), "not judged")
            reason = structural[name].get((site, fault))
            for table, key in ((kinds, kind), (groups, (label, kind))):
                entry = table.setdefault(key, {"sa0": 0, "sa1": 0})
                entry[f"sa{fault}"] += 1
                entry[verdict] = entry.get(verdict, 0) + 1
                if reason in ("constant", "unobservable"):
                    entry["structural"] = entry.get("structural", 0) + 1
        print(f"{name}: {len(misses)} of {tried} sampled faults undetected")
        header = "  ".join(f"{short[v]:>6}" for v in VERDICTS) + f"  {'struct':>6}"
        print(f"  {'faults':>6}  {'sa0':>5}  {'sa1':>5}  {header}  kind")
        for kind, entry in sorted(kinds.items(), key=lambda item: -item[1]["sa0"] - item[1]["sa1"]):
            counts = "  ".join(f"{entry.get(v, 0):6d}" for v in VERDICTS + ("structural",))
            print(f"  {entry['sa0'] + entry['sa1']:6d}  {entry['sa0']:5d}  {entry['sa1']:5d}  {counts}  {kind}")
        print(f"  {'faults':>6}  {'sa0':>5}  {'sa1':>5}  {header}  signal (kind)")
        for (label, kind), entry in sorted(groups.items(), key=lambda item: -item[1]["sa0"] - item[1]["sa1"]):
            counts = "  ".join(f"{entry.get(v, 0):6d}" for v in VERDICTS + ("structural",))
            print(f"  {entry['sa0'] + entry['sa1']:6d}  {entry['sa0']:5d}  {entry['sa1']:5d}  {counts}  "
                  f"{label} ({kind})")
    return 0


def untestable(units, model, patterns, args):
    """Counts over every fault of each unit of the faults that the
    structural check finds untestable, by reason and by signal. Every such
    fault counts against the stuck-at coverage. As a check of the analysis,
    the image is fault-simulated on every fault it calls untestable, and
    one that the image detects fails the run."""
    parts = []
    status = 0
    for name, unit in units.items():
        verdicts = structural_verdicts(unit)
        claimed = [fault for fault, reason in verdicts.items() if reason in ("constant", "unobservable")]
        mine = [p for p in patterns if ((p[0] >> 7) & 1) == unit.mac]
        if mine and claimed:
            sim = LogicSim(unit.circuit, sims=len(mine), m=2)
            unit.prepare(sim, mine)
            good = unit.answers(unit.fit_cycles(unit.run(sim)))
            if check_good(unit, mine, good):
                print(f"{name}: the fault-free netlist disagrees with the image")
                status = 1
            caught = [fault for fault in claimed if unit.detected(good, unit.answers(unit.run(sim, *fault))).any()]
            print(f"{name}: {len(caught)} of the {len(claimed)} faults untestable by structure detected by the "
                  f"image's {len(mine)} patterns")
            if caught:
                status = 1
        faults = 2 * len(unit.sites)
        names = signal_names(os.path.join(args.build, f"{name}.json"), name)
        reasons = {}
        groups = {}
        for (site, stuck), reason in verdicts.items():
            reasons[reason] = reasons.get(reason, 0) + 1
            label = re.sub(r"\[\d+\]", "", fault_label(unit.circuit.lines[site], names))
            groups[(label, reason)] = groups.get((label, reason), 0) + 1
        proven = reasons.get("constant", 0) + reasons.get("unobservable", 0)
        print(f"{name}: {faults} faults, {proven} ({100.0 * proven / faults:.2f}%) untestable by structure, "
              + ", ".join(f"{count} {reason}" for reason, count in sorted(reasons.items())))
        for (label, reason), count in sorted(groups.items(), key=lambda item: -item[1])[:args.top]:
            print(f"  {count:6d}  {reason:>13}  {label}")
        parts.append((faults, proven, reasons.get("hold feedback", 0)))
    total = sum(part[0] for part in parts)
    proven = sum(part[1] for part in parts)
    held = sum(part[2] for part in parts)
    print(f"lane datapath: {proven} of {total} faults ({100.0 * proven / total:.2f}%) untestable by structure, "
          f"{held} more ({100.0 * held / total:.2f}%) on hold multiplexer feedback")
    return status


def simulate_candidates(task):
    """A share of generate: batches of one unit's candidates, fault-simulated
    on the unit's own sample of fault sites. Each batch draws from a seed of
    its own, so the candidates do not depend on how the batches are shared
    out."""
    name, batches = task
    unit, model, args = WORK["units"][name], WORK["model"], WORK["args"]
    sites = generation_sites(unit, args)
    pool = []
    matrices = []
    for batch in batches:
        rng = random.Random(f"{args.seed}-{name}-{batch}")
        candidates = []
        for _ in range(BATCH):
            ctrl, operands, position = candidate(rng, unit.mac)
            candidates.append((ctrl, operands, model.expect(ctrl, position, operands), position))
        sim = LogicSim(unit.circuit, sims=BATCH, m=2)
        unit.prepare(sim, candidates)
        good = unit.answers(unit.fit_cycles(unit.run(sim)))
        if check_good(unit, candidates, good):
            raise SystemExit(f"lhm_patterns: {name} netlist disagrees with the model")
        started = time.time()
        matrix = fault_simulate(unit, sim, good, sites)
        pool += candidates
        matrices.append(matrix)
        print(f"{name} batch {batch}: {int(matrix.any(axis=1).sum())} of {matrix.shape[0]} sampled faults "
              f"detected by one of its candidates ({time.time() - started:.0f} s)", flush=True)
    return name, len(unit.sites) / len(sites), pool, np.concatenate(matrices, axis=1)


def last_window(pattern):
    """1 for a position word at the last v0 window of a register, 2 for one
    at the second word of a mask logical operation, 0 otherwise."""
    ctrl, _, _, position = pattern
    if position is None:
        return 0
    n = element_count((ctrl >> 7) & 1, ctrl & 0x7F, (ctrl >> 8) & 3)
    midx = (position >> 9) & 0x7F
    if n < 64 and midx + n == 128:
        return 1
    return 2 if n == 64 and midx == 64 else 0


WORK = {}


def select(matrix, weights, sizes, windows):
    """Fills the repository greedily with the candidate that detects the
    most weighted faults not yet detected per word, after the best at the
    last v0 window of a register and the best at the second word of a mask
    logical operation. Patterns whose faults the others also detect are
    then dropped and the words refilled, until nothing changes. Returns the
    indices of the chosen candidates."""
    detects = matrix.astype(np.float32)
    chosen = []
    for kind in (1, 2):
        gains = weights @ detects / sizes
        gains[windows != kind] = -1.0
        best = int(np.argmax(gains))
        if gains[best] < 0.0:
            raise SystemExit(f"lhm_patterns: no candidate of window kind {kind}")
        chosen.append(best)
    required = set(chosen)

    def fill():
        spent = int(sizes[chosen].sum())
        covered = matrix[:, chosen].any(axis=1)
        while True:
            gains = ((weights * ~covered) @ detects) / sizes
            gains[chosen] = 0.0
            gains[sizes + spent > REPO_WORDS] = 0.0
            best = int(np.argmax(gains))
            if gains[best] <= 0.0:
                return
            chosen.append(best)
            spent += int(sizes[best])
            covered |= matrix[:, best]

    fill()
    while True:
        hits = matrix[:, chosen].sum(axis=1, dtype=np.int32)
        dropped = False
        for k in reversed(range(len(chosen))):
            index = chosen[k]
            if index in required:
                continue
            if not (matrix[:, index] & (hits == 1)).any():
                hits -= matrix[:, index]
                del chosen[k]
                dropped = True
        if not dropped:
            break
        before = len(chosen)
        fill()
        if len(chosen) == before:
            break

    # Words left over go to the candidates that detect the most faults
    # found only once, so that the image detects each fault twice where the
    # words allow, which also reaches unsampled faults of the same logic.
    spent = int(sizes[chosen].sum())
    hits = matrix[:, chosen].sum(axis=1, dtype=np.int32)
    while True:
        gains = ((weights * (hits == 1)) @ detects) / sizes
        gains[chosen] = 0.0
        gains[sizes + spent > REPO_WORDS] = 0.0
        best = int(np.argmax(gains))
        if gains[best] <= 0.0:
            return chosen
        chosen.append(best)
        spent += int(sizes[best])
        hits += matrix[:, best]


def generate(units, model, args):
    """Fault-simulates batches of random candidates on a sample of fault
    sites per unit, and adds a targeted pattern for each sampled fault that
    no candidate detects and that the solver finds detectable. The image is
    then filled by select, each sampled fault weighted by the share of its
    unit's faults it stands for."""
    WORK.update(units=units, model=model, args=args)
    tasks = []
    for name, unit in sorted(units.items(), key=lambda item: not item[1].mac):
        batches = list(range(args.mac_batches if unit.mac else args.batches))
        shares = max(1, min(args.jobs, len(batches)))
        tasks += [(name, batches[k::shares]) for k in range(shares)]
    if args.jobs > 1:
        import multiprocessing
        with multiprocessing.get_context("fork").Pool(args.jobs) as workers:
            results = workers.map(simulate_candidates, tasks, chunksize=1)
    else:
        results = [simulate_candidates(task) for task in tasks]

    # Candidates and their detection columns, per unit
    found = {}
    for name, weight, candidates, matrix in results:
        entry = found.setdefault(name, {"weight": weight, "pool": [], "matrices": []})
        entry["pool"] += candidates
        entry["matrices"].append(matrix)
    for name, entry in found.items():
        entry["matrix"] = np.concatenate(entry["matrices"], axis=1)
        union = entry["matrix"].any(axis=1)
        print(f"{name}: {int(union.sum())} of {len(union)} sampled faults detected by some candidate")

    # Focused candidates for the faults that every candidate misses
    leads = {name: {} for name in found}
    if args.focus_rounds:
        tasks = [(name, entry["pool"], entry["matrix"].any(axis=1)) for name, entry in sorted(found.items())]
        if args.jobs > 1:
            import multiprocessing
            with multiprocessing.get_context("fork").Pool(min(args.jobs, len(tasks))) as workers:
                focused = workers.map(focus, tasks, chunksize=1)
        else:
            focused = [focus(task) for task in tasks]
        for name, extra, matrix, carried in focused:
            entry = found[name]
            entry["pool"] += extra
            entry["matrix"] = np.concatenate([entry["matrix"], matrix], axis=1)
            leads[name] = carried
            union = entry["matrix"].any(axis=1)
            print(f"{name}: {int(union.sum())} of {len(union)} sampled faults detected by some random or "
                  f"focused candidate")

    # Targeted patterns for the faults that every candidate misses
    if args.proofs:
        targets = []
        for name, entry in sorted(found.items(), key=lambda item: item[0]):
            sites = generation_sites(units[name], args)
            union = entry["matrix"].any(axis=1)
            faults = [(site, fault) for k, site in enumerate(sites) for fault in (0, 1) if not union[2 * k + fault]]
            targets.append((name, faults, leads[name]))
        if args.jobs > 1:
            import multiprocessing
            with multiprocessing.get_context("fork").Pool(min(args.jobs, len(targets))) as workers:
                aimed = workers.map(target, targets, chunksize=1)
        else:
            aimed = [target(task) for task in targets]
        for name, patterns, verdicts, matrix in aimed:
            if patterns:
                entry = found[name]
                entry["pool"] += patterns
                entry["matrix"] = np.concatenate([entry["matrix"], matrix], axis=1)
                union = entry["matrix"].any(axis=1)
                print(f"{name}: {int(union.sum())} of {len(union)} sampled faults detected by some candidate "
                      f"or targeted pattern")

    # One matrix over both units: rows are sampled faults, columns candidates
    names = sorted(found)
    rows = sum(found[name]["matrix"].shape[0] for name in names)
    pool = []
    blocks = []
    weights = np.zeros(rows, dtype=np.float32)
    at = 0
    for name in names:
        entry = found[name]
        height = entry["matrix"].shape[0]
        block = np.zeros((rows, len(entry["pool"])), dtype=bool)
        block[at:at + height] = entry["matrix"]
        blocks.append(block)
        weights[at:at + height] = entry["weight"]
        entry["rows"] = (at, at + height)
        at += height
        pool += entry["pool"]
    matrix = np.concatenate(blocks, axis=1)
    sizes = np.array([len(pattern_words(*c)) for c in pool], dtype=np.float32)
    windows = np.array([last_window(c) for c in pool])
    picked = select(matrix, weights, sizes, windows)
    chosen = [pool[k] for k in picked]
    covered = matrix[:, picked].any(axis=1)
    for name in names:
        low, high = found[name]["rows"]
        print(f"{name}: {int(covered[low:high].sum())} of {high - low} sampled faults detected by the image")

    words = []
    for chosen_pattern in chosen:
        words += pattern_words(*chosen_pattern)
    note = (f"{len(chosen)} patterns in {len(words)} of {REPO_WORDS} words, from seed "
            f"{args.seed}, {args.batches} ALU and {args.mac_batches} MAC batches and {args.focus_rounds} focused "
            f"rounds on {args.sample} sites per unit, "
            + ("with targeted patterns" if args.proofs else "without targeted patterns (--no-proofs)"))
    write_header(args.image, words, len(chosen), note)
    print(f"{args.image}: {len(chosen)} patterns, {len(words)} words")
    return 0


if __name__ == "__main__":
    sys.exit(main())
