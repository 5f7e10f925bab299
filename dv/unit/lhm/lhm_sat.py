# ============================================================================
# lhm_sat.py : stuck-at miters of the lane test, solved by SAT
# ============================================================================

import heapq
import os
import subprocess
import tempfile

MASK64 = (1 << 64) - 1


# ==========================================================================
# And-inverter graph
# ==========================================================================

class Aig:
    """Structurally hashed and-inverter graph. A literal is twice the node
    number, plus one when inverted; literal 0 is false and 1 is true."""

    def __init__(self):
        self.fanin = [None]
        self.table = {}
        self.names = {}

    def mark(self):
        return len(self.fanin)

    def release(self, mark):
        """Drops every node made since mark."""
        for node in range(mark, len(self.fanin)):
            if self.fanin[node] is not None:
                del self.table[self.fanin[node]]
            else:
                self.names.pop(node, None)
        del self.fanin[mark:]

    def input(self, name=None):
        self.fanin.append(None)
        node = len(self.fanin) - 1
        if name is not None:
            self.names[node] = name
        return 2 * node

    def inputs(self, width, name):
        return [self.input(f"{name}[{k}]") for k in range(width)]

    def conj(self, a, b):
        if a > b:
            a, b = b, a
        if a == 0 or a == b ^ 1:
            return 0
        if a == 1 or a == b:
            return b
        key = (a, b)
        found = self.table.get(key)
        if found is None:
            self.fanin.append(key)
            found = 2 * (len(self.fanin) - 1)
            self.table[key] = found
        return found

    def disj(self, a, b):
        return self.conj(a ^ 1, b ^ 1) ^ 1

    def xor(self, a, b):
        if a > b:
            a, b = b, a
        if a < 2:
            return b ^ a
        if a == b:
            return 0
        if a == b ^ 1:
            return 1
        return self.disj(self.conj(a, b ^ 1), self.conj(a ^ 1, b))

    def mux(self, select, high, low):
        if high == low:
            return high
        return self.disj(self.conj(select, high), self.conj(select ^ 1, low))

    def all(self, lits):
        result = 1
        for lit in lits:
            result = self.conj(result, lit)
        return result

    def any(self, lits):
        result = 0
        for lit in lits:
            result = self.disj(result, lit)
        return result

    def equal(self, bits, value):
        return self.all(bit ^ (0 if (value >> k) & 1 else 1) for k, bit in enumerate(bits))

    def less_equal(self, bits, value):
        """Unsigned bits <= the constant value."""
        result = 1
        for k, bit in enumerate(bits):
            if (value >> k) & 1:
                result = self.disj(bit ^ 1, result)
            else:
                result = self.conj(bit ^ 1, result)
        return result

    def less(self, left, right):
        """Unsigned left < right, both lists of literals."""
        result = 0
        for a, b in zip(left, right):
            result = self.mux(self.xor(a, b), b, result)
        return result

    # ----------------------------------------------------------------- SAT
    def solve(self, root, timeout, solver="yices-sat"):
        """None when root can never be true, the values of the named inputs
        when it can, and "undecided" when the solver gives no answer in time."""
        if root == 0:
            return None
        order = self.cone(root)
        number = {node: k + 1 for k, node in enumerate(order)}

        def dimacs(lit):
            return -number[lit >> 1] if lit & 1 else number[lit >> 1]

        clauses = [f"{dimacs(root)} 0"]
        for node in order:
            pair = self.fanin[node]
            if pair is None:
                continue
            out = number[node]
            a, b = dimacs(pair[0]), dimacs(pair[1])
            clauses.append(f"-{out} {a} 0")
            clauses.append(f"-{out} {b} 0")
            clauses.append(f"{out} {-a} {-b} 0")
        with tempfile.NamedTemporaryFile("w", suffix=".cnf", delete=False, dir=os.environ.get("TMPDIR", "/tmp")) as handle:
            handle.write(f"p cnf {len(order)} {len(clauses)}\n")
            handle.write("\n".join(clauses))
            handle.write("\n")
            path = handle.name
        try:
            run = subprocess.run([solver, "--model", path], capture_output=True, text=True, timeout=timeout)
        except subprocess.TimeoutExpired:
            return "undecided"
        finally:
            os.unlink(path)
        lines = run.stdout.split()
        if not lines or lines[0] not in ("sat", "unsat"):
            return "undecided"
        if lines[0] == "unsat":
            return None
        true = set(int(value) for value in lines[1:] if value not in ("0",) and value.lstrip("-").isdigit())
        values = {}
        for node, name in self.names.items():
            values[name] = 1 if number.get(node) in true else 0
        return values

    def simulate(self, inputs, width, values=None):
        """Bit-parallel values of every node, extending values where it
        holds those of older nodes. inputs maps an input node to an integer
        of width bits, one bit per assignment."""
        ones = (1 << width) - 1
        values = [0] if values is None else values
        fanin = self.fanin
        for node in range(len(values), len(fanin)):
            pair = fanin[node]
            if pair is None:
                values.append(inputs.get(node, 0))
                continue
            a, b = pair
            left = values[a >> 1] ^ (ones if a & 1 else 0)
            right = values[b >> 1] ^ (ones if b & 1 else 0)
            values.append(left & right)
        return values

    def bits(self, lit, values, width):
        return values[lit >> 1] ^ (((1 << width) - 1) if lit & 1 else 0)

    def cone(self, root):
        """Nodes that root depends on, in creation order."""
        seen = set()
        work = [root >> 1]
        while work:
            node = work.pop()
            if node in seen or node == 0:
                continue
            seen.add(node)
            if self.fanin[node] is not None:
                work.extend(lit >> 1 for lit in self.fanin[node])
        return sorted(seen)

    def prove(self, root, timeout):
        """None when root can never be true, True when it can, and
        "undecided" otherwise, from ABC's iprove, which sweeps equivalent
        nodes before it calls SAT and so proves a miter of two similar
        netlists faster than a plain solver."""
        if root == 0:
            return None
        nodes = self.cone(root)
        inputs = [node for node in nodes if self.fanin[node] is None]
        gates = [node for node in nodes if self.fanin[node] is not None]
        number = {node: k + 1 for k, node in enumerate(inputs + gates)}

        def lit(value):
            return 2 * number[value >> 1] + (value & 1) if value >> 1 else value

        def varint(value):
            out = bytearray()
            while value > 0x7F:
                out.append(value & 0x7F | 0x80)
                value >>= 7
            out.append(value)
            return out

        body = bytearray(f"aig {len(nodes)} {len(inputs)} 0 1 {len(gates)}\n{lit(root)}\n".encode())
        for node in gates:
            a, b = sorted((lit(self.fanin[node][0]), lit(self.fanin[node][1])), reverse=True)
            body += varint(2 * number[node] - a) + varint(a - b)
        with tempfile.NamedTemporaryFile("wb", suffix=".aig", delete=False, dir=os.environ.get("TMPDIR", "/tmp")) as handle:
            handle.write(body)
            path = handle.name
        try:
            run = subprocess.run(["yosys-abc", "-c", f"read_aiger {path}; strash; iprove"], capture_output=True,
                                 text=True, timeout=timeout, env=dict(os.environ, TERM="xterm"))
        except subprocess.TimeoutExpired:
            return "undecided"
        finally:
            os.unlink(path)
        if "UNSATISFIABLE" in run.stdout:
            return None
        if "SATISFIABLE" in run.stdout:
            return True
        return "undecided"

    def value(self, lit, assignment, values=None):
        """Value of lit under the input values of assignment (node to bit).
        values keeps the node values found, for later calls."""
        if values is None:
            values = {0: 0}
        work = [lit >> 1]
        order = []
        while work:
            node = work[-1]
            if node in values:
                work.pop()
                continue
            pair = self.fanin[node]
            if pair is None:
                values[node] = assignment.get(node, 0)
                work.pop()
                continue
            pending = [p >> 1 for p in pair if (p >> 1) not in values]
            if pending:
                work.extend(pending)
                continue
            a = values[pair[0] >> 1] ^ (pair[0] & 1)
            b = values[pair[1] >> 1] ^ (pair[1] & 1)
            values[node] = a & b
            work.pop()
        return values[lit >> 1] ^ (lit & 1)


# ==========================================================================
# Seeded operands
# ==========================================================================

def seeded_bits():
    """Operands A to D of a seeded pattern as affine functions of the 16
    seed bits: per operand and bit, a mask of seed bits and a constant."""
    word = []
    for bit in range(64):
        k = bit % 16
        constant = {3: 0, 2: (0x9E37 >> k) & 1, 1: 1, 0: (0x79B9 >> k) & 1}[bit // 16]
        word.append((1 << k, constant))

    def shifted(x, amount):
        if amount > 0:
            return [x[j - amount] if j >= amount else (0, 0) for j in range(64)]
        return [x[j - amount] if j - amount < 64 else (0, 0) for j in range(64)]

    def combine(x, y):
        return [(a[0] ^ b[0], a[1] ^ b[1]) for a, b in zip(x, y)]

    operands = []
    for _ in range(4):
        word = combine(word, shifted(word, 13))
        word = combine(word, shifted(word, -7))
        word = combine(word, shifted(word, 17))
        operands.append(word)
    return operands


def seeded_value(functions, seed):
    value = 0
    for bit, (mask, constant) in enumerate(functions):
        value |= ((bin(mask & seed).count("1") & 1) ^ constant) << bit
    return value


# ==========================================================================
# Lane test of one unit, unrolled
# ==========================================================================

class TestPath:
    """The unit's netlist unrolled over the cycles of one lane test, from
    the reset cycle on, with the pattern's fields as free inputs. The
    drive follows Unit.inputs of lhm_patterns.py: operands A, B, C and D,
    the control and position fields held, FIRST only in the start cycle,
    and the second fire of a reduction in the next cycle."""

    WIDTHS = {"op": 7, "sew": 2, "vxrm": 2, "part": 3, "mask": 8, "en": 8, "vm": 1, "midx": 7, "lane": 2,
              "lo": 7, "hi": 7, "has_f": 1, "seed": 16, "A": 64, "B": 64, "C": 64, "D": 64}

    def __init__(self, unit, rules, frames, fixed=None):
        self.unit = unit
        self.rules = rules
        self.mac = unit.mac
        self.frames = frames
        self.circuit = unit.circuit
        aig = self.aig = Aig()

        # A fixed field is a constant, so the unrolled netlist shrinks to
        # the logic that its values can reach.
        self.fixed = dict(fixed or {})
        f = self.field = {}
        for name, width in self.WIDTHS.items():
            if name in self.fixed:
                f[name] = [(self.fixed[name] >> k) & 1 for k in range(width)]
            else:
                f[name] = aig.inputs(width, name)
        self.op_is = {code: aig.equal(f["op"], code) for code in range(128)}
        self.reduction = aig.any(self.op_is[code] for code in rules["reductions"]) if not self.mac else 0
        self.compared_high = aig.any(self.op_is[code] for code in rules["wide"]) if self.mac else 0
        self.order = self.topological()
        self.flop_of = {node.ins[0].index: node.index for node in self.order if node.kind == "DFF"}
        self.port_in = {node.name: node.ins[0] for node in self.circuit.io_nodes
                        if node is not None and [line for line in node.ins if line is not None]}
        self.data_in = []
        while f"wq_data_o_{len(self.data_in)}" in self.port_in:
            self.data_in.append(self.port_in[f"wq_data_o_{len(self.data_in)}"])
        self.good = []
        self.unroll()

    # ----------------------------------------------------------------- netlist order
    def topological(self):
        """Nodes of one cycle in evaluation order: flip-flops and inputs
        first, then every other node after its drivers."""
        nodes = [node for node in self.circuit.nodes if node is not None]
        pending = {}
        ready = []
        for node in nodes:
            if node.kind == "DFF" or not [line for line in node.ins if line is not None]:
                ready.append(node)
            else:
                pending[node.index] = len([line for line in node.ins if line is not None])
        order = []
        while ready:
            node = ready.pop()
            order.append(node)
            for line in node.outs:
                if line is None:
                    continue
                reader = line.reader
                if reader.kind == "DFF" or reader.index not in pending:
                    continue
                pending[reader.index] -= 1
                if pending[reader.index] == 0:
                    del pending[reader.index]
                    ready.append(reader)
        if pending:
            raise SystemExit(f"lhm_sat: {len(pending)} nodes of {self.unit.name} lie on a combinational loop")
        self.rank = {node.index: k for k, node in enumerate(order)}
        return order

    # ----------------------------------------------------------------- drive
    def drive(self, frame):
        """Input literals by port bit name in one cycle (frame -1 is the
        reset cycle)."""
        aig, f, fields = self.aig, self.field, self.unit.fields
        rst = 0 if frame < 0 else 1
        step = 0 if frame <= 0 else min(frame, 2)
        values = {"tie0": 0, "tie1": 1, "rst_ni": rst}

        def put(port, bits):
            for k, bit in enumerate(bits):
                values[f"{port}_{k}"] = bit

        if self.mac:
            values["start_i"] = rst if step == 0 else 0
            put("op_i", f["op"])
            put("sew_i", f["sew"])
            put("vxrm_i", f["vxrm"])
            put("en_i", f["en"])
            put("a_i", f["B"])
            put("b_i", f["A"])
            put("c_i", f["C"])
            put("d_i", f["D"])
        else:
            entry = {}

            def place(lsb, bits):
                for k, bit in enumerate(bits):
                    entry[lsb + k] = bit

            place(fields["NK_LN_A_OP"], f["op"])
            place(fields["NK_LN_A_SEW"], f["sew"])
            place(fields["NK_LN_A_VXRM"], f["vxrm"])
            place(fields["NK_LN_A_VM"], f["vm"])
            place(fields["NK_LN_A_PART"], f["part"])
            place(fields["NK_LN_A_FIRST"], [1 if step == 0 else 0])
            place(fields["NK_LN_A_LAST"], [self.reduction ^ 1])
            place(fields["NK_LN_A_MIDX"], f["midx"])
            place(fields["NK_LN_A_EN"], f["en"])
            place(fields["NK_LN_A_V0"], f["mask"])
            place(fields["NK_LN_A_RANGE"] + fields["NK_LN_R_LO"], f["lo"])
            place(fields["NK_LN_A_RANGE"] + fields["NK_LN_R_HI"], f["hi"])
            for k in range(fields["NK_LN_AQ_W"]):
                values[f"entry_i_{k}"] = entry.get(k, 0)
            values["test_i"] = 1
            values["red_ready_i"] = 1
            fire = 1 if step == 0 else self.reduction if step == 1 else 0
            values["fire_i"] = aig.conj(rst, fire)
            put("a_i", f["B"])
            put("b_i", f["A"])
            put("c_i", f["C"])
            put("lane_idx_i", f["lane"])
        return values

    # ----------------------------------------------------------------- evaluation
    def evaluate(self, node, ins):
        aig = self.aig
        kind = node.kind.upper()
        if kind.startswith("NAND"):
            return aig.all(ins) ^ 1
        if kind.startswith("AND"):
            return aig.all(ins)
        if kind.startswith("NOR"):
            return aig.any(ins) ^ 1
        if kind.startswith("OR"):
            return aig.any(ins)
        if kind.startswith("XNOR") or kind.startswith("XOR"):
            result = 0
            for lit in ins:
                result = aig.xor(result, lit)
            return result ^ (1 if kind.startswith("XNOR") else 0)
        if kind in ("NOT", "INV", "INV1"):
            return ins[0] ^ 1
        if kind.startswith("BUF") or kind == "__FORK__":
            return ins[0]
        if kind.startswith("MUX21"):
            return aig.mux(ins[2], ins[1], ins[0])
        raise SystemExit(f"lhm_sat: node kind {node.kind} has no AIG form")

    def frame_values(self, frame, state):
        """Line literals of the fault-free netlist in one cycle. state maps
        each flip-flop to its output."""
        drive = self.drive(frame)
        values = [0] * len(self.circuit.lines)
        for node in self.order:
            if node.kind == "DFF":
                out = state.get(node.index, 0)
            elif not [line for line in node.ins if line is not None]:
                out = drive.get(node.name, 0)
            else:
                out = self.evaluate(node, [values[line.index] for line in node.ins if line is not None])
            for line in node.outs:
                if line is not None:
                    values[line.index] = out
        return values

    def faulty_values(self, fault, state, good):
        """Lines of the faulty netlist whose literal differs from good in
        one cycle. Nodes are evaluated in order from the fault and from the
        flip-flops whose state differs, and only while a difference
        spreads."""
        line_index, stuck = fault
        line = self.circuit.lines[line_index]
        changed = {}
        queue = [(self.rank[line.driver.index], line.driver.index)]
        queue += [(self.rank[index], index) for index in state]
        heapq.heapify(queue)
        queued = set(index for _, index in queue)
        nodes = self.circuit.nodes
        while queue:
            _, index = heapq.heappop(queue)
            node = nodes[index]
            ins = [other for other in node.ins if other is not None]
            if node.kind == "DFF":
                out = state.get(index)
            elif ins and any(other.index in changed for other in ins):
                out = self.evaluate(node, [changed.get(other.index, good[other.index]) for other in ins])
            else:
                out = None
            for other in node.outs:
                if other is None:
                    continue
                value = good[other.index] if out is None else out
                if other.index == line_index:
                    value = stuck
                if value == good[other.index]:
                    continue
                changed[other.index] = value
                reader = other.reader
                if reader.kind != "DFF" and reader.index not in queued:
                    queued.add(reader.index)
                    heapq.heappush(queue, (self.rank[reader.index], reader.index))
        return changed

    def unroll(self):
        state = {}
        for frame in range(-1, self.frames):
            values = self.frame_values(frame, state)
            self.good.append(values)
            state = {node.index: values[node.ins[0].index] for node in self.order if node.kind == "DFF"}

    def outputs(self, frame_lines):
        """Push, data bits and flag of one cycle, read from the lines into
        the output ports."""
        push = frame_lines(self.port_in["wq_push_o"])
        data = [frame_lines(line) for line in self.data_in]
        flag = frame_lines(self.port_in["wq_sat_o"])
        return push, data, flag

    # ----------------------------------------------------------------- miter
    def miter(self, line_index, stuck, exact=False):
        """Literal that is true for the inputs under which the lane test
        can see the fault. By default that is a push in another cycle, or
        another result word or flag with a push, which covers every way of
        capturing the result. With exact, it is the capture of make
        lhm-coverage over all cycles: the second push of a reduction and
        the first push otherwise, missing or with another result."""
        aig = self.aig
        fault = (line_index, stuck)
        state = {}
        terms = []
        cycles = []
        for frame in range(-1, self.frames):
            good = self.good[frame + 1]
            changed = self.faulty_values(fault, state, good)
            state = {self.flop_of[index]: value for index, value in changed.items() if index in self.flop_of}
            if frame < 0:
                continue
            pair = (self.outputs(lambda line: good[line.index]),
                    self.outputs(lambda line: changed.get(line.index, good[line.index])))
            if exact:
                cycles.append(pair)
                continue
            if not changed:
                continue
            (good_push, good_data, good_flag), (bad_push, bad_data, bad_flag) = pair
            terms.append(aig.xor(good_push, bad_push))
            terms.append(aig.conj(good_push, self.differ(good_data + [good_flag], bad_data + [bad_flag])))
        if not exact:
            return aig.any(terms)

        captured = []
        for side in (0, 1):
            seen_one = seen_two = 0
            pushed = 0
            value = None
            for pair in cycles:
                push, data, flag = pair[side]
                first = aig.conj(push, seen_one ^ 1)
                second = aig.conj(aig.conj(push, seen_one), seen_two ^ 1)
                seen_two = aig.disj(seen_two, aig.conj(push, seen_one))
                seen_one = aig.disj(seen_one, push)
                at = aig.mux(self.reduction, second, first)
                pushed = aig.disj(pushed, at)
                bits = data + [flag]
                value = [aig.conj(at, bit) for bit in bits] if value is None else \
                    [aig.disj(old, aig.conj(at, bit)) for old, bit in zip(value, bits)]
            captured.append((pushed, value))
        (good_pushed, good_value), (bad_pushed, bad_value) = captured
        return aig.disj(aig.xor(good_pushed, bad_pushed),
                        aig.conj(good_pushed, self.differ(good_value, bad_value)))

    def differ(self, good_bits, bad_bits):
        """Any compared bit differs: the flag last, and the upper result word
        of the MAC only for a widening multiply."""
        aig = self.aig
        terms = []
        for k, (a, b) in enumerate(zip(good_bits, bad_bits)):
            bit = aig.xor(a, b)
            if self.mac and 64 <= k < len(good_bits) - 1:
                bit = aig.conj(bit, self.compared_high)
            terms.append(bit)
        return aig.any(terms)

    # ----------------------------------------------------------------- pattern rules
    def accepted(self):
        """The pattern names a unit operation, element width and part that
        the image check accepts."""
        aig, f, rules = self.aig, self.field, self.rules
        terms = []
        for code in range(128):
            pairs = [(sew, part) for sew in range(4) for part in range(8)
                     if rules["issued"](code | self.mac << 7 | sew << 8 | part << 18)]
            if pairs:
                terms.append(aig.conj(self.op_is[code], aig.any(
                    aig.conj(aig.equal(f["sew"], sew), aig.equal(f["part"], part)) for sew, part in pairs)))
        return aig.any(terms)

    def positioned(self):
        """The position word is one that nk_lane_issue forms (interface
        Section 13.3), or the pattern has none and runs at the default."""
        aig, f, rules = self.aig, self.field, self.rules
        has_f = f["has_f"][0]
        default = aig.all([aig.equal(f["en"], 0xFF), aig.equal(f["vm"], 0), aig.equal(f["midx"], 0),
                           aig.equal(f["lane"], 0), aig.equal(f["lo"], 0), aig.equal(f["hi"], 64)])

        # Mask index: a multiple of n, at most 128 - n
        placed = []
        for code in range(128):
            for sew in range(4):
                n = rules["element_count"](self.mac, code, sew)
                if n == 0:
                    continue
                allowed = aig.any(aig.equal(f["midx"], m) for m in range(0, 128 - n + 1, n))
                placed.append(aig.conj(aig.conj(self.op_is[code], aig.equal(f["sew"], sew)), allowed))
        midx_ok = aig.any(placed)

        # Body, enables and vm
        lo, hi = f["lo"], f["hi"]
        bound_ok = aig.all([aig.less_equal(hi, 64), aig.less(hi, lo) ^ 1])
        constant = lambda value: [(value >> k) & 1 for k in range(7)]
        body = [aig.conj(aig.less(constant(k), lo) ^ 1, aig.less(constant(k), hi)) for k in range(8)]
        v0_data = 0 if self.mac else aig.any(self.op_is[code] for code in rules["v0_data"])
        unmasked = aig.disj(f["vm"][0], v0_data)
        enables = [aig.mux(unmasked, body[k], aig.conj(body[k], f["mask"][k])) for k in range(8)]
        en_ok = aig.all(aig.xor(enables[k], f["en"][k]) ^ 1 for k in range(8))
        mask_logic = 0 if self.mac else aig.any(self.op_is[code] for code in rules["mask_logic"])
        vm_ok = aig.disj(mask_logic ^ 1, f["vm"][0])
        rules_ok = aig.all([midx_ok, bound_ok, en_ok, vm_ok])
        return aig.mux(has_f, rules_ok, default)

    def operands(self, stored):
        """Operands that are not stored are those of the pattern's seed,
        which is not zero."""
        aig, f = self.aig, self.field
        functions = seeded_bits()
        terms = [aig.any(f["seed"])]
        for k, name in enumerate("ABCD"):
            if name in stored:
                continue
            for bit, (mask, constant) in enumerate(functions[k]):
                value = constant
                for s in range(16):
                    if (mask >> s) & 1:
                        value = aig.xor(value, f["seed"][s])
                terms.append(aig.xor(value, f[name][bit]) ^ 1)
        return aig.all(terms)

    def pattern(self, values, stored):
        """Control word, operands and position word of a solution."""
        def number(name, width):
            if name in self.fixed:
                return self.fixed[name]
            return sum(values.get(f"{name}[{k}]", 0) << k for k in range(width))

        seed = number("seed", 16)
        functions = seeded_bits()
        operands = []
        ctrl = number("op", 7) | self.mac << 7 | number("sew", 2) << 8 | number("vxrm", 2) << 10
        ctrl |= number("part", 3) << 18 | number("mask", 8) << 24 | seed << 48
        for k, name in enumerate("ABCD"):
            if name in stored:
                ctrl |= 1 << (12 + k)
                operands.append(number(name, 64))
            else:
                operands.append(seeded_value(functions[k], seed))
        position = None
        default = (number("en", 8) == 0xFF and not number("vm", 1) and not number("midx", 7) and
                   not number("lane", 2) and not number("lo", 7) and number("hi", 7) == 64)
        if number("has_f", 1) or not default:
            ctrl |= 1 << 21
            position = (number("en", 8) | number("vm", 1) << 8 | number("midx", 7) << 9 |
                        number("lane", 2) << 16 | number("lo", 7) << 18 | number("hi", 7) << 25)
        return ctrl, operands, position

    # ----------------------------------------------------------------- concrete checks
    def assignment(self, ctrl, operands, position, default_position):
        """Input values of one pattern, node by node."""
        words = {
            "op": ctrl & 0x7F, "sew": (ctrl >> 8) & 3, "vxrm": (ctrl >> 10) & 3, "part": (ctrl >> 18) & 7,
            "mask": (ctrl >> 24) & 0xFF, "seed": ctrl >> 48, "has_f": int(position is not None),
        }
        word = default_position if position is None else position
        words.update(en=word & 0xFF, vm=(word >> 8) & 1, midx=(word >> 9) & 0x7F, lane=(word >> 16) & 3,
                     lo=(word >> 18) & 0x7F, hi=(word >> 25) & 0x7F)
        for k, name in enumerate("ABCD"):
            words[name] = operands[k]
        values = {}
        for name, bits in self.field.items():
            for k, lit in enumerate(bits):
                if lit > 1:
                    values[lit >> 1] = (words[name] >> k) & 1
        return values

    def trace(self, assignments):
        """Push, result word and flag of every cycle after the reset cycle,
        evaluated on the unrolled netlist, per assignment."""
        width = len(assignments)
        inputs = {}
        for k, assignment in enumerate(assignments):
            for node, bit in assignment.items():
                inputs[node] = inputs.get(node, 0) | bit << k
        values = self.aig.simulate(inputs, width)
        rows = [[] for _ in assignments]
        for frame in range(self.frames):
            good = self.good[frame + 1]
            push, data, flag = self.outputs(lambda line: good[line.index])
            push, flag = self.aig.bits(push, values, width), self.aig.bits(flag, values, width)
            data = [self.aig.bits(bit, values, width) for bit in data]
            for k in range(width):
                word = sum(((bits >> k) & 1) << j for j, bits in enumerate(data))
                rows[k].append(((push >> k) & 1, word, (flag >> k) & 1))
        return rows, inputs, values
