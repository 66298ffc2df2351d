#!/usr/bin/env python3
import argparse
import random
import re
import sys

SEEDS = [1, 2, 3, 17, 42, 1234]

TCM_REGION = 0xC000
TCM_STRIDE = 0x400
L2_REGION = 0x1000_2000
L2_STRIDE = 0x100
# one L2 line per thread that no other access touches
L2_TOUCH = 0x1000_8000
L2_LINE = 0x40
DATA_BYTES = 256

ALU3 = ["add", "sub", "and", "or", "xor", "andn", "sll", "srl", "sra", "min",
        "max", "minu", "maxu"]
ALU2 = ["tfr", "sxtb", "sxth", "zxtb", "zxth"]
CMP = ["cmp.eq", "cmp.gt", "cmp.gtu"]
CMPI = [("cmpi.eq", True), ("cmpi.gt", True), ("cmpi.gtu", False)]
LOADS = [("memb", 1), ("memub", 1), ("memh", 2), ("memuh", 2), ("memw", 4), ("memd", 8)]
STORES = [("memb", 1), ("memh", 2), ("memw", 4), ("memd", 8)]
DATA_REGS = list(range(3, 16))
PAIR_REGS = [4, 6, 8, 10, 12, 14]

# registers of the optional shapes, never written by the packets above
CIRC_TCM = 16
CIRC_L2 = 18
SCRATCH = 20
INDEX = 21
COUNT_INNER = 17
COUNT_OUTER = 19
HANDLER_CAUSE = 22
HANDLER_COUNT = 23

# registers of the later shapes, never written by the packets above either
DUPLEX_POINTER = 0
SHARED_OPERAND = 24
SHARED_POINTER = 25
BREV_POINTER = 26
CALL_TARGET = 27
MODIFIER_SAVE = 28
STACK = 29
LINK_SAVE = 30
LINK = 31

CODE_STRIDE = 0x800
WIDE_CODE_STRIDE = 0x2000
# vector base of each thread near the end of its code space, 128-byte aligned
VECTOR_OFFSET = 0x1F00
IRQ_VECTOR = 0x60
IRQ_LINES = 32
SHAPES = ("memops", "vector", "loops", "addressing", "irq", "shared", "duplex", "brev", "calls",
          "traffic", "stream")
PACKET_SHAPES = ("memops", "vector", "loops", "addressing", "shared", "duplex", "brev", "calls",
                 "stream")

# words that the memops of every thread share, one op class per word so that the final value
# does not depend on the order of the threads
SHARED_REGION = 0xD000
SHARED_SLOTS = 16
SHARED_KINDS = ["add", "add", "add", "or", "and"]
MEMOP_NAMES = {1: "memb", 2: "memh", 4: "memw"}

# the crowd option: every memop of every thread goes to one or two TCM banks, the shared ones
# in loops of 4 to 12 passes, and the memop shapes are drawn more often
BANK_BYTES = 8
BANKS = 8
CROWD_SHAPES = ("memops", "shared")

# bit-reversed buffers at the 64 KB-aligned bases that bitrev needs, one block per thread
BREV_TCM = 0x0000_0000
BREV_L2 = 0x1000_0000
BREV_STRIDE = 0x1_0000

# link words of the subroutines, beyond the reach of the memops through R16
STACK_OFFSET = 0x200
CALL_LEVELS = 3

# the traffic shape: a reserved thread that branches, calls and returns under its own lines,
# beside threads that park on new L2 lines, trap, branch and take their lines
TRAFFIC_COUNT = 17
PARK_POINTER = 26
TRAP_COUNT = 28
TRAP_VECTOR = 0x50
# one 64 KB block of L2 lines per thread, walked a line at a time so that each access misses
PARK_REGION = 0x1004_0000
PARK_STRIDE = 0x1_0000
PARK_LINES = 1000
LEAVES = 3
# shapes whose registers or loops the traffic shape would disturb
TRAFFIC_EXCLUDES = ("loops", "irq", "shared", "brev", "calls", "stream")

# the stream shape: a counted loop that loads through one post-incremented pointer and stores
# through another, with compares, mux, combine and predicate logic between them
STREAM_LOAD = DUPLEX_POINTER
STREAM_STORE = SCRATCH
STREAM_PASSES = 6
STREAM_UNITS = 8
PRED_LOGIC = ["and.p", "or.p", "xor.p"]

# destinations that a three-bit duplex register field can name
DUPLEX_NARROW = [reg for reg in DATA_REGS if reg < 8]

MEMOP_SIZES = [("memb", 1), ("memh", 2), ("memw", 4)]
MEMOP_OPS = ["add", "sub", "and", "or"]
MEMOP_RE = re.compile(r"\bmem[bhw]\.(?:add|sub|and|or) ")
LANES = ["b", "h", "w", "d"]
XU_LANE_OPS = ["vadd", "vsub", "vmax", "vmin", "vmaxu", "vminu"]
XU_SHIFTS = ["vasl", "vasr", "vlsr"]
XU_LOGIC = ["and64", "or64", "xor64"]
XU_COMPARES = ["vcmp.eq", "vcmp.gt", "vcmp.gtu"]
# operand kinds (p pair, r single) and the flags each operation takes
XU_PLAIN = {
    "vdmpy": ("ppp", ["acc", "frac"]),
    "vfir": ("ppr", ["acc", "frac", "sat"]),
    "vmpyh": ("ppp", ["frac", "rnd", "sat"]),
    "vmpywh": ("ppr", ["frac", "rnd", "sat"]),
    "mpy": ("prr", ["acc", "u"]),
    "mpyi": ("rrr", []),
    "cmpy": ("rrr", ["conj"]),
    "lmsmac": ("rrr", []),
    "vrsad": ("ppp", ["acc"]),
}


class Generator:
    def __init__(self, seed, shapes=(), touch=False, lock_wait=False, crowd=False):
        self.rng = random.Random(seed)
        self.label_count = 0
        self.shapes = set(shapes)
        self.touch = touch
        self.lock_wait = lock_wait
        self.crowd = crowd
        self.crowd_banks = []
        self.shared_words = []
        self.shared_operand = {}
        self.subroutines = {}
        self.reserved = None

    def label(self, tid):
        self.label_count += 1
        return f"t{tid}_l{self.label_count}"

    def pick_regs(self, count):
        return self.rng.sample(DATA_REGS, count)

    def alu(self, dest):
        rng = self.rng
        source, other = rng.choice(DATA_REGS), rng.choice(DATA_REGS)
        kind = rng.random()
        if kind < 0.5:
            return f"{rng.choice(ALU3)} r{dest}, r{source}, r{other}"
        if kind < 0.65:
            return f"{rng.choice(ALU2)} r{dest}, r{source}"
        if kind < 0.8:
            op = rng.choice(["addi", "andi", "ori"])
            return f"{op} r{dest}, r{source}, {rng.randint(-2048, 2047)}"
        if kind < 0.9:
            op = rng.choice(["slli", "srli", "srai"])
            return f"{op} r{dest}, r{source}, {rng.randint(0, 31)}"
        return f"movi r{dest}, {rng.randint(-32768, 32767)}"

    def compare(self, pred):
        rng = self.rng
        source = rng.choice(DATA_REGS)
        if rng.random() < 0.5:
            return f"{rng.choice(CMP)} p{pred}, r{source}, r{rng.choice(DATA_REGS)}"
        op, signed = rng.choice(CMPI)
        value = rng.randint(-2048, 2047) if signed else rng.randint(0, 4095)
        return f"{op} p{pred}, r{source}, {value}"

    def condition(self, pred, new):
        negate = "!" if self.rng.random() < 0.5 else ""
        return f"if {negate}p{pred}{'.new' if new else ''}"

    # a predicate writer may only be conditional on a predicate from before the packet
    def producer(self, pred):
        rng = self.rng
        if rng.random() < 0.3:
            source, other = rng.choice(DATA_REGS), rng.choice(DATA_REGS)
            guard = rng.choice([item for item in range(4) if item != pred])
            return (f"{self.condition(guard, False)} {rng.choice(CMP)} p{pred}, r{source}, "
                    f"r{other}")
        return self.compare(pred)

    def access(self, dest, store, base):
        rng = self.rng
        name, size = rng.choice(STORES if store else LOADS)
        offset = rng.randrange(0, DATA_BYTES - 8, size)
        if store:
            return f"{name} [r{base}+{offset}], r{dest}"
        return f"{name} r{dest}, [r{base}+{offset}]"

    def alu_packet(self):
        count = self.rng.randint(1, 4)
        dests = self.pick_regs(count)
        return "{ " + " ; ".join(self.alu(dest) for dest in dests) + " }"

    def predicated_packet(self):
        rng = self.rng
        pred = rng.randint(0, 3)
        items = [self.producer(pred)]
        dests = self.pick_regs(2)
        items.append(f"{self.condition(pred, True)} {rng.choice(ALU3)} r{dests[0]}, "
                      f"r{rng.choice(DATA_REGS)}, r{rng.choice(DATA_REGS)}")
        if rng.random() < 0.5:
            other = (pred + 1) % 4
            items.append(f"{self.condition(other, False)} tfr r{dests[1]}, "
                         f"r{rng.choice(DATA_REGS)}")
        return "{ " + " ; ".join(items) + " }"

    def memory_packet(self):
        rng = self.rng
        base = 1 if rng.random() < 0.85 else 2
        if rng.random() < 0.3:
            pred = rng.randint(0, 3)
            dest = rng.choice(DATA_REGS)
            offset = rng.randrange(0, DATA_BYTES, 4)
            return (f"{{ {self.producer(pred)} ; {self.condition(pred, True)} "
                    f"memw r{dest}, [r{base}+{min(offset, 124)}] }}")
        dests = rng.sample(PAIR_REGS, rng.randint(1, 2))
        items = [self.access(dest, rng.random() < 0.45, base) for dest in dests]
        return "{ " + " ; ".join(items) + " }"

    def free_pair(self, written):
        choices = [reg for reg in PAIR_REGS if reg not in written and reg + 1 not in written]
        reg = self.rng.choice(choices)
        written.update((reg, reg + 1))
        return reg

    def free_single(self, written):
        reg = self.rng.choice([reg for reg in DATA_REGS if reg not in written])
        written.add(reg)
        return reg

    def flags(self, names):
        chosen = [name for name in names if self.rng.random() < 0.4]
        return "".join(f" :{name}" for name in chosen)

    # one XU instruction whose destinations are not in written
    def xu_op(self, written):
        rng = self.rng
        kind = rng.random()
        if kind < 0.25:
            op = rng.choice(XU_LANE_OPS)
            sat = " :sat" if op in ("vadd", "vsub") and rng.random() < 0.4 else ""
            dest = self.free_pair(written)
            return (f"{op}.{rng.choice(LANES)} r{dest}, r{rng.choice(PAIR_REGS)}, "
                    f"r{rng.choice(PAIR_REGS)}{sat}")
        if kind < 0.35:
            dest = self.free_pair(written)
            return (f"{rng.choice(XU_SHIFTS)}.{rng.choice(LANES)} r{dest}, "
                    f"r{rng.choice(PAIR_REGS)}, r{rng.choice(DATA_REGS)}")
        if kind < 0.45:
            dest = self.free_pair(written)
            return (f"{rng.choice(XU_LOGIC)} r{dest}, r{rng.choice(PAIR_REGS)}, "
                    f"r{rng.choice(PAIR_REGS)}")
        if kind < 0.55:
            free = [pred for pred in range(4) if f"p{pred}" not in written]
            if free:
                pred = rng.choice(free)
                written.add(f"p{pred}")
                return (f"{rng.choice(XU_COMPARES)}.{rng.choice(LANES)} p{pred}, "
                        f"r{rng.choice(PAIR_REGS)}, r{rng.choice(PAIR_REGS)}")
        if kind < 0.6 and "hist" not in written:
            written.add("hist")
            dest = self.free_single(written)
            return (f"vacs r{dest}, r{rng.choice(DATA_REGS)}, r{rng.choice(DATA_REGS)}"
                    f"{self.flags(['sat'])}")
        name = rng.choice(sorted(XU_PLAIN))
        kinds, flags = XU_PLAIN[name]
        operands = []
        for index, kind in enumerate(kinds):
            if index == 0:
                reg = self.free_pair(written) if kind == "p" else self.free_single(written)
            else:
                reg = rng.choice(PAIR_REGS if kind == "p" else DATA_REGS)
            operands.append(f"r{reg}")
        return f"{name} {', '.join(operands)}{self.flags(flags)}"

    def xu_packet(self):
        rng = self.rng
        written = set()
        items = [self.xu_op(written) for _ in range(rng.randint(1, 2))]
        if rng.random() < 0.4:
            items.append(self.alu(self.free_single(written)))
        if rng.random() < 0.3:
            dest = self.free_pair(written)
            items.append(self.access(dest, rng.random() < 0.45, 1 if rng.random() < 0.85 else 2))
        rng.shuffle(items)
        return "{ " + " ; ".join(items) + " }"

    # a memop on the thread's own TCM, alone among the memory accesses of its packet
    def memop_packet(self):
        rng = self.rng
        name, size = rng.choice(MEMOP_SIZES)
        offset = rng.randrange(0, min(DATA_BYTES, 64 * size), size)
        if self.crowd_banks:
            row = offset // (BANK_BYTES * BANKS) * BANK_BYTES * BANKS
            offset = row + BANK_BYTES * rng.choice(self.crowd_banks) + offset % BANK_BYTES
        base = CIRC_TCM if "addressing" in self.shapes and rng.random() < 0.3 else 1
        if rng.random() < 0.6:
            operand = f"r{rng.choice(DATA_REGS)}"
        else:
            operand = str(rng.randint(0, 31))
        items = [f"{name}.{rng.choice(MEMOP_OPS)} [r{base}+{offset}], {operand}"]
        written = set()
        if rng.random() < 0.4:
            items.append(self.alu(self.free_single(written)))
        if "vector" in self.shapes and rng.random() < 0.3:
            items.append(self.xu_op(written))
        rng.shuffle(items)
        return "{ " + " ; ".join(items) + " }"

    # circular post-increment over the thread's own TCM and L2 bytes, and register offsets
    def addressing_packet(self):
        rng = self.rng
        written = set()
        items = []
        pointers = [(CIRC_TCM, 0), (CIRC_L2, 1)]
        for pointer, modifier in rng.sample(pointers, rng.randint(1, 2)):
            dest = self.free_pair(written)
            store = rng.random() < 0.45
            name, size = rng.choice(STORES if store else LOADS)
            address = f"[r{pointer}++m{modifier}:circ]"
            items.append(f"{name} {address}, r{dest}" if store else f"{name} r{dest}, {address}")
        if len(items) == 1 and rng.random() < 0.5:
            dest = self.free_pair(written)
            store = rng.random() < 0.45
            name, size = rng.choice(STORES if store else LOADS)
            address = f"[r1+r{INDEX}]"
            items.append(f"{name} {address}, r{dest}" if store else f"{name} r{dest}, {address}")
        if rng.random() < 0.4:
            items.append(self.alu(self.free_single(written)))
        rng.shuffle(items)
        return "{ " + " ; ".join(items) + " }"

    # memops of every thread on the shared words, whose final values the model keeps
    def pick_shared(self):
        rng = self.rng
        slots = sorted(rng.sample(range(SHARED_SLOTS), rng.randint(3, 6)))
        if self.crowd_banks:
            per_bank = BANK_BYTES // 4
            slots = [per_bank * bank + index for bank in sorted(self.crowd_banks)
                     for index in range(per_bank)]
        return [{"address": SHARED_REGION + 4 * slot, "size": rng.choice([1, 2, 4]),
                 "kind": rng.choice(SHARED_KINDS), "value": 0} for slot in slots]

    def shared_packet(self, tid, times):
        rng = self.rng
        word = rng.choice(self.shared_words)
        size = word["size"]
        address = word["address"] + rng.randrange(0, 4, size)
        op = rng.choice(["add", "sub"]) if word["kind"] == "add" else word["kind"]
        if rng.random() < 0.5:
            operand, value = f"r{SHARED_OPERAND}", self.shared_operand[tid]
        else:
            value = rng.randint(0, 31)
            operand = str(value)

        shift = 8 * (address - word["address"])
        mask = (1 << 8 * size) - 1
        lane = (word["value"] >> shift) & mask
        for _ in range(times):
            lane = {"add": lane + value, "sub": lane - value, "and": lane & value,
                    "or": lane | value}[op] & mask
        word["value"] = word["value"] & ~(mask << shift) | lane << shift

        items = [f"{MEMOP_NAMES[size]}.{op} [r{SHARED_POINTER}+{address - SHARED_REGION}], "
                 f"{operand}"]
        if rng.random() < 0.4:
            items.append(self.alu(rng.choice(DATA_REGS)))
        rng.shuffle(items)
        return "{ " + " ; ".join(items) + " }"

    # only at the top level of a thread, where the generator knows how often a packet runs
    def shared_block(self, tid, lines):
        rng = self.rng
        if self.crowd and rng.random() < 0.7:
            times = rng.randint(4, 12)
        elif rng.random() < 0.3:
            times = rng.randint(2, 4)
        else:
            times = 1
        if times > 1:
            body = self.label(tid)
            lines.append(f"  loop0 {body}, {times}")
            lines.append(f"{body}:")
            for _ in range(rng.randint(1, 2)):
                lines.append("  " + self.shared_packet(tid, times))
            lines[-1] += " :endloop0"
            return 3
        lines.append("  " + self.shared_packet(tid, 1))
        return 1

    # one duplex subinstruction whose destination is not in written
    def duplex_half(self, written):
        rng = self.rng
        kind = rng.choice(["load", "store", "byte", "addi", "tfr", "movi"])
        base = 1 if rng.random() < 0.8 else 2
        narrow = [reg for reg in DUPLEX_NARROW if reg not in written]
        if kind in ("load", "byte", "addi") and narrow:
            dest = rng.choice(narrow)
            written.add(dest)
            if kind == "load":
                return f"memw r{dest}, [r{base}+{rng.randrange(0, 128, 4)}]"
            if kind == "byte":
                return f"memub r{dest}, [r{base}+{rng.randrange(0, 32)}]"
            return f"addi r{dest}, r{dest}, {rng.randint(-128, 127)}"
        if kind == "store":
            return f"memw [r{base}+{rng.randrange(0, 128, 4)}], r{rng.randrange(0, 8)}"
        dest = self.free_single(written)
        if kind == "tfr":
            return f"tfr r{dest}, r{rng.randrange(0, 16)}"
        return f"movi r{dest}, {rng.randint(-64, 63)}"

    def duplex_extras(self, written):
        rng = self.rng
        items = []
        for _ in range(rng.choice([0, 0, 1, 2])):
            if "vector" in self.shapes and rng.random() < 0.4:
                items.append(self.xu_op(written))
            else:
                items.append(self.alu(self.free_single(written)))
        return items

    def duplex_packet(self):
        written = set()
        halves = [self.duplex_half(written), self.duplex_half(written)]
        items = self.duplex_extras(written) + [f"dx({halves[0]} | {halves[1]})"]
        return "{ " + " ; ".join(items) + " }" if len(items) > 1 else items[0]

    # doubleword post-increments through R0, which the block sets first so that it stays in
    # the thread's own bytes
    def duplex_block(self, tid, lines, level=0):
        rng = self.rng
        region = (TCM_REGION + tid * TCM_STRIDE if rng.random() < 0.7
                  else L2_REGION + tid * L2_STRIDE)
        position = rng.randrange(0, DATA_BYTES - 7, 8)
        lines.append(f"  li r{DUPLEX_POINTER}, {region + position:#x}")
        count = rng.randint(1, 3)
        for _ in range(count):
            written = {DUPLEX_POINTER}
            steps = [step for step in range(-16, 16) if 0 <= position + 8 * step <= DATA_BYTES - 8]
            step = rng.choice(steps)
            position += 8 * step
            address = f"[r{DUPLEX_POINTER}++{8 * step}]"
            if rng.random() < 0.45:
                pair = rng.randrange(0, 16, 2)
                access = f"memd {address}, r{pair}"
            else:
                pair = self.free_pair(written)
                access = f"memd r{pair}, {address}"
            halves = [access, self.duplex_half(written)]
            rng.shuffle(halves)
            items = self.duplex_extras(written) + [f"dx({halves[0]} | {halves[1]})"]
            lines.append("  { " + " ; ".join(items) + " }")
        return count + 2

    # bit-reversed order over 2^n elements of 2^k bytes at the thread's own 64 KB block, with
    # the modifier saved around the block where the circular shape uses it
    def brev_block(self, tid, lines, level=0, top=False):
        rng = self.rng
        shift_k = rng.randint(0, 3)
        element = 1 << shift_k
        shift_n = rng.randint(2, 8 - shift_k)
        elements = 1 << shift_n
        step = 1 << (16 - shift_n - shift_k)
        modifier = rng.randint(0, 1)
        base = (BREV_L2 if rng.random() < 0.3 else BREV_TCM) + tid * BREV_STRIDE
        count = rng.randint(1, min(elements, 6))
        start = rng.randrange(0, elements - count + 1)
        saved = "addressing" in self.shapes
        emitted = 3
        if saved:
            lines.append(f"  tfrrc r{MODIFIER_SAVE}, m{modifier}")
            emitted += 1
        lines.append(f"  li r{BREV_POINTER}, {base | start * step:#x}")
        lines.append(f"  movi r{SCRATCH}, {step}")
        lines.append(f"  tfrcr m{modifier}, r{SCRATCH}")

        def packet():
            written = {BREV_POINTER}
            store = rng.random() < 0.45
            sizes = [(name, size) for name, size in (STORES if store else LOADS)
                     if size <= element or size == 8]
            name, _ = rng.choice(sizes)
            address = f"[r{BREV_POINTER}++m{modifier}:brev]"
            if store:
                items = [f"{name} {address}, r{rng.choice(PAIR_REGS)}"]
            else:
                items = [f"{name} r{self.free_pair(written)}, {address}"]
            if rng.random() < 0.3:
                items.append(self.access(self.free_pair(written), rng.random() < 0.45,
                                         1 if rng.random() < 0.85 else 2))
            if rng.random() < 0.4:
                items.append(self.alu(self.free_single(written)))
            rng.shuffle(items)
            return "{ " + " ; ".join(items) + " }"

        if top and count > 1 and rng.random() < 0.5:
            body = self.label(tid)
            lines.append(f"  loop0 {body}, {count}")
            lines.append(f"{body}:")
            lines.append(f"  {packet()} :endloop0")
            emitted += 2
        else:
            for _ in range(count):
                lines.append("  " + packet())
            emitted += count
        if saved:
            lines.append(f"  tfrcr m{modifier}, r{MODIFIER_SAVE}")
        return emitted

    # start and step of a pointer whose accesses of span bytes stay in the thread's 256 bytes
    # over every pass
    def stream_walk(self, size, span, passes):
        rng = self.rng
        room = DATA_BYTES - span
        units = min(STREAM_UNITS, room // (size * max(1, passes - 1)))
        step = size * rng.randint(-units, units)
        low = max(0, -step * (passes - 1))
        high = room - max(0, step * (passes - 1))
        return rng.randrange(low, high + 1, size), step

    def stream_source(self, written, pair):
        reg = self.free_pair(written) if pair else self.free_single(written)
        return reg + self.rng.randint(0, 1) if pair else reg

    # a pass holds a load packet, a select packet and a store packet, and the block sets both
    # pointers first
    def stream_block(self, tid, lines):
        rng = self.rng
        regions = [TCM_REGION + tid * TCM_STRIDE, L2_REGION + tid * L2_STRIDE]
        passes = rng.randint(1, STREAM_PASSES)
        load_name, load_size = rng.choice(LOADS)
        store_name, store_size = rng.choice(STORES)
        guarded_name, guarded_size = rng.choice(STORES[:3])
        lowest = -(-store_size // guarded_size)
        guarded_offset = guarded_size * rng.randint(lowest, min(31, 32 // guarded_size))
        load_start, load_step = self.stream_walk(load_size, load_size, passes)
        store_start, store_step = self.stream_walk(max(store_size, guarded_size),
                                                   guarded_offset + guarded_size, passes)
        modifier = None
        if "addressing" not in self.shapes and rng.random() < 0.4:
            modifier = rng.randint(0, 1)
            lines.append(f"  movi r{STREAM_STORE}, {load_step}")
            lines.append(f"  tfrcr m{modifier}, r{STREAM_STORE}")
        lines.append(f"  li r{STREAM_LOAD}, {rng.choice(regions) + load_start:#x}")
        lines.append(f"  li r{STREAM_STORE}, {rng.choice(regions) + store_start:#x}")
        top = self.label(tid)
        lines.append(f"  loop0 {top}, {passes}")
        lines.append(f"{top}:")

        written = set()
        increment = f"m{modifier}" if modifier is not None else str(load_step)
        loaded = self.stream_source(written, load_size == 8)
        items = [f"{load_name} r{loaded - loaded % 2 if load_size == 8 else loaded}, "
                 f"[r{STREAM_LOAD}++{increment}]"]
        if rng.random() < 0.5:
            name, size = rng.choice(LOADS)
            dest = self.free_pair(written) if size == 8 else self.free_single(written)
            items.append(f"{self.condition(rng.randint(0, 3), False)} {name} r{dest}, "
                         f"[r1+{size * rng.randrange(0, 32)}]")
        if rng.random() < 0.3:
            items.append(self.alu(self.free_single(written)))
        rng.shuffle(items)
        body = ["{ " + " ; ".join(items) + " }"]

        written = set()
        compared = rng.randint(0, 3)
        written.add(f"p{compared}")
        items = [f"{rng.choice(CMP)} p{compared}, r{loaded}, r{rng.choice(DATA_REGS)}"]
        selected = self.free_single(written)
        negate = "!" if rng.random() < 0.5 else ""
        if rng.random() < 0.7:
            choice = f"{negate}p{compared}.new"
        else:
            choice = f"{negate}p{rng.randint(0, 3)}"
        items.append(f"mux r{selected}, {choice}, r{loaded}, r{rng.choice(DATA_REGS)}")
        if rng.random() < 0.5:
            items.append(f"combine r{self.free_pair(written)}, r{rng.choice([loaded, selected])}, "
                         f"r{rng.choice(DATA_REGS)}")
        logic = None
        if rng.random() < 0.7:
            logic = rng.choice([pred for pred in range(4) if pred != compared])
            guard = ""
            if rng.random() < 0.3:
                guard = self.condition(rng.randint(0, 3), False) + " "
            if rng.random() < 0.25:
                items.append(f"{guard}not.p p{logic}, p{rng.randint(0, 3)}")
            else:
                items.append(f"{guard}{rng.choice(PRED_LOGIC)} p{logic}, p{rng.randint(0, 3)}, "
                             f"p{rng.randint(0, 3)}")
        rng.shuffle(items)
        body.append("{ " + " ; ".join(items) + " }")

        if rng.random() < 0.3:
            body.append(self.body_packet())

        items = [f"{store_name} [r{STREAM_STORE}++{store_step}], "
                 f"r{selected if store_size < 8 else rng.choice(PAIR_REGS)}"]
        guarded_source = rng.choice([selected, loaded, rng.choice(DATA_REGS)])
        if logic is not None and rng.random() < 0.6:
            condition = self.condition(logic, False)
        else:
            tested = rng.randint(0, 3)
            items.append(self.producer(tested))
            condition = self.condition(tested, True)
        items.append(f"{condition} {guarded_name} [r{STREAM_STORE}+{guarded_offset}], "
                     f"r{guarded_source}")
        rng.shuffle(items)
        body.append("{ " + " ; ".join(items) + " }")

        lines.extend("  " + packet for packet in body)
        lines[-1] += " :endloop0"
        return len(body) + 3

    # subroutines of levels 1 to 3, each calling only deeper ones
    def plan_calls(self, tid):
        rng = self.rng
        self.subroutines[tid] = [(level, f"thread{tid}_level{level}_{index}")
                                 for level in range(1, CALL_LEVELS + 1)
                                 for index in range(2 if level == 1 else rng.randint(1, 2))]

    def callees(self, tid, level):
        return [name for depth, name in self.subroutines.get(tid, []) if depth > level]

    def call_site(self, tid, lines, level=0, target=None, plain=False):
        rng = self.rng
        if target is None:
            target = rng.choice(self.callees(tid, level))
        emitted = 1
        if rng.random() < 0.3:
            lines.append(f"  li r{CALL_TARGET}, {target}")
            flow = f"callr r{CALL_TARGET}"
            emitted += 2
        else:
            flow = f"call {target}"
        kind = 0.0 if plain else rng.random()
        if kind < 0.5:
            items = [flow]
            if rng.random() < 0.4:
                items.append(self.alu(rng.choice(DATA_REGS)))
        elif kind < 0.8:
            pred = rng.randint(0, 3)
            items = [self.producer(pred), f"{self.condition(pred, True)} {flow}"]
        else:
            items = [f"{self.condition(rng.randint(0, 3), False)} {flow}"]
        rng.shuffle(items)
        lines.append("  { " + " ; ".join(items) + " }")
        return emitted

    def subroutine(self, tid, level, name, lines):
        rng = self.rng
        deeper = self.callees(tid, level)
        lines.append(f"{name}:")
        if deeper:
            if level == 1 and rng.random() < 0.5:
                save, restore = f"tfr r{LINK_SAVE}, r{LINK}", f"tfr r{LINK}, r{LINK_SAVE}"
            else:
                slot = f"[r{STACK}+{4 * level}]"
                save, restore = f"memw {slot}, r{LINK}", f"memw r{LINK}, {slot}"
            items = [save]
            if rng.random() < 0.4:
                items.append(self.alu(rng.choice(DATA_REGS)))
            lines.append("  { " + " ; ".join(items) + " }")
        for _ in range(rng.randint(0 if deeper else 1, 2)):
            self.body_item(tid, lines, level)
        if deeper:
            nearest = [callee for depth, callee in self.subroutines[tid] if depth == level + 1]
            self.call_site(tid, lines, level, rng.choice(nearest), plain=True)
            for _ in range(rng.randint(0, 2)):
                self.body_item(tid, lines, level)
            lines.append(f"  {restore}")
        if rng.random() < 0.3:
            pred = rng.randint(0, 3)
            lines.append(f"  {{ {self.producer(pred)} ; {self.condition(pred, True)} "
                         f"jumpr r{LINK} }}")
            self.body_item(tid, lines, CALL_LEVELS)
        items = [f"jumpr r{LINK}"]
        if rng.random() < 0.4:
            items.append(self.alu(rng.choice(DATA_REGS)))
        rng.shuffle(items)
        lines.append("  { " + " ; ".join(items) + " }")

    # a packet or, with the block shapes, a short block that may stand in a loop body or a
    # subroutine of the given call level
    def body_item(self, tid, lines, level=0):
        rng = self.rng
        blocks = []
        if "duplex" in self.shapes:
            blocks.append(self.duplex_block)
        if "brev" in self.shapes:
            blocks.append(self.brev_block)
        if "calls" in self.shapes and self.callees(tid, level):
            blocks.append(self.call_site)
        if blocks and rng.random() < 0.25:
            rng.choice(blocks)(tid, lines, level)
            return
        lines.append("  " + self.body_packet())

    def body_packet(self):
        kinds = [self.alu_packet, self.predicated_packet, self.memory_packet]
        if "vector" in self.shapes:
            kinds.append(self.xu_packet)
        if "memops" in self.shapes:
            kinds.append(self.memop_packet)
        if "addressing" in self.shapes:
            kinds.append(self.addressing_packet)
        if "duplex" in self.shapes:
            kinds.append(self.duplex_packet)
        return self.rng.choice(kinds)()

    def loop_count(self, reg, lines):
        rng = self.rng
        if rng.random() < 0.5:
            return str(rng.randint(0, 4))
        lines.append(f"  movi r{reg}, {rng.randint(0, 4)}")
        return f"r{reg}"

    def body(self, tid, lines, mark):
        for _ in range(self.rng.randint(1, 3)):
            self.body_item(tid, lines)
        lines[-1] += f" :{mark}"

    # a loop counted from a register, or loop 0 inside loop 1
    def loop_block(self, tid, lines):
        rng = self.rng
        inner = self.label(tid)
        if rng.random() < 0.4:
            lines.append(f"  loop0 {inner}, {self.loop_count(COUNT_INNER, lines)}")
            lines.append(f"{inner}:")
            self.body(tid, lines, "endloop0")
            return 3
        outer = self.label(tid)
        lines.append(f"  loop1 {outer}, {self.loop_count(COUNT_OUTER, lines)}")
        lines.append(f"{outer}:")
        count = self.loop_count(COUNT_INNER, lines)
        if rng.random() < 0.5:
            lines.append(f"  {{ loop0 {inner}, {count} ; {self.alu(rng.choice(DATA_REGS))} }}")
        else:
            lines.append(f"  loop0 {inner}, {count}")
        lines.append(f"{inner}:")
        if rng.random() < 0.4:
            self.body(tid, lines, "endloop01")
        else:
            self.body(tid, lines, "endloop0")
            self.body(tid, lines, "endloop1")
        return 6

    def shaped(self, tid, lines):
        rng = self.rng
        crowded = sorted(self.shapes & set(CROWD_SHAPES))
        if self.crowd and crowded and rng.random() < 0.6:
            shape = rng.choice(crowded)
        else:
            shape = rng.choice(sorted(self.shapes & set(PACKET_SHAPES)))
        if shape == "loops":
            return self.loop_block(tid, lines)
        if shape == "shared":
            return self.shared_block(tid, lines)
        if shape == "brev":
            return self.brev_block(tid, lines, top=True)
        if shape == "calls":
            return self.call_site(tid, lines)
        if shape == "stream":
            return self.stream_block(tid, lines)
        if shape == "duplex" and rng.random() < 0.4:
            return self.duplex_block(tid, lines)
        packet = {"memops": self.memop_packet, "vector": self.xu_packet,
                  "addressing": self.addressing_packet, "duplex": self.duplex_packet}[shape]
        lines.append("  " + packet())
        return 1

    def addressing_setup(self, tid, lines):
        rng = self.rng
        for pointer, base, modifier in ((CIRC_TCM, 1, 0), (CIRC_L2, 2, 1)):
            step = rng.choice([8, 16, 24, 40, 120, 248, -8, -16, -40, -248])
            region = TCM_REGION + tid * TCM_STRIDE if pointer == CIRC_TCM else L2_REGION + tid * L2_STRIDE
            lines.append(f"  li r{pointer}, {region + rng.randrange(0, DATA_BYTES, 8):#x}")
            lines.append(f"  tfrcr cs{modifier}, r{base}")
            lines.append(f"  li r{SCRATCH}, {((step << 16) | DATA_BYTES) & 0xFFFFFFFF:#x}")
            lines.append(f"  tfrcr m{modifier}, r{SCRATCH}")
        lines.append(f"  movi r{INDEX}, {rng.randrange(0, DATA_BYTES // 8)}")

    def thread(self, tid, packets):
        rng = self.rng
        if "traffic" in self.shapes:
            return self.traffic_thread(tid)
        stride = WIDE_CODE_STRIDE if self.shapes else CODE_STRIDE
        lines = [f".org {0x200 + tid * stride:#x}", f"thread{tid}:",
                 f"  li r1, {TCM_REGION + tid * TCM_STRIDE:#x}",
                 f"  li r2, {L2_REGION + tid * L2_STRIDE:#x}"]
        if "irq" in self.shapes:
            lines.append(f"  li r{HANDLER_CAUSE}, thread{tid}_vectors")
            lines.append(f"  tfrcr evb, r{HANDLER_CAUSE}")
            lines.append(f"  movi r{HANDLER_CAUSE}, 1")
            lines.append(f"  tfrcr status, r{HANDLER_CAUSE}")
        for reg in DATA_REGS:
            lines.append(f"  movi r{reg}, {rng.randint(-32768, 32767)}")
        if "addressing" in self.shapes:
            self.addressing_setup(tid, lines)
        emitted = 0
        if "shared" in self.shapes:
            self.shared_operand[tid] = rng.getrandbits(32)
            lines.append(f"  li r{SHARED_OPERAND}, {self.shared_operand[tid]:#x}")
            lines.append(f"  li r{SHARED_POINTER}, {SHARED_REGION:#x}")
        if "calls" in self.shapes:
            self.plan_calls(tid)
            lines.append(f"  li r{STACK}, {TCM_REGION + tid * TCM_STRIDE + STACK_OFFSET:#x}")
            emitted += self.call_site(tid, lines, target=self.subroutines[tid][0][1], plain=True)
        while emitted < packets:
            if self.shapes & set(PACKET_SHAPES) and rng.random() < (0.5 if self.crowd else 0.35):
                emitted += self.shaped(tid, lines)
                continue
            choice = rng.random()
            if choice < 0.35:
                lines.append("  " + self.alu_packet())
                emitted += 1
            elif choice < 0.55:
                lines.append("  " + self.predicated_packet())
                emitted += 1
            elif choice < 0.8:
                lines.append("  " + self.memory_packet())
                emitted += 1
            elif choice < 0.9:
                target = self.label(tid)
                pred = rng.randint(0, 3)
                lines.append(f"  {{ {self.producer(pred)} ; {self.condition(pred, True)} jump {target} }}")
                for _ in range(rng.randint(1, 2)):
                    lines.append("  " + self.alu_packet())
                lines.append(f"{target}:")
                emitted += 3
            else:
                body = self.label(tid)
                lines.append(f"  loop0 {body}, {rng.randint(1, 4)}")
                lines.append(f"{body}:")
                for index in range(rng.randint(1, 2)):
                    lines.append("  " + self.alu_packet())
                lines[-1] += " :endloop0"
                emitted += 3
        if self.touch:
            lines.append(f"  li r{SCRATCH}, {L2_TOUCH + tid * L2_LINE:#x}")
            lines.append(f"  memw r3, [r{SCRATCH}+0]")
        if "irq" not in self.shapes:
            lines.append("  wait")
            self.subroutines_of(tid, lines)
            return lines

        # an interrupt at the final wait returns to it
        lines.append(f"thread{tid}_done:")
        lines.append("  wait")
        lines.append(f"  jump thread{tid}_done")
        self.subroutines_of(tid, lines)
        vectors = 0x200 + tid * WIDE_CODE_STRIDE + VECTOR_OFFSET
        lines.append(f".org {vectors:#x}")
        lines.append(f"thread{tid}_vectors:")
        lines.append(f".org {vectors + IRQ_VECTOR:#x}")
        lines.append(f"  {{ tfrrc r{HANDLER_CAUSE}, cause ; addi r{HANDLER_COUNT}, r{HANDLER_COUNT}, 1 }}")
        if rng.random() < 0.5:
            lines.append(f"  memw.add [r1+{rng.randrange(0, DATA_BYTES, 4)}], r{HANDLER_CAUSE}")
        lines.append("  rte")
        return lines

    # a counted loop of one or two packets that branches back while its count is above 1
    def back_loop(self, tid, lines, inner=None):
        rng = self.rng
        top = self.label(tid)
        lines.append(f"  movi r{TRAFFIC_COUNT}, {rng.randint(2, 6)}")
        lines.append(f"{top}:")
        if inner is not None and rng.random() < 0.5:
            inner(tid, lines)
        pred = rng.randint(0, 3)
        items = [f"cmpi.gt p{pred}, r{TRAFFIC_COUNT}, 1",
                 f"addi r{TRAFFIC_COUNT}, r{TRAFFIC_COUNT}, -1",
                 f"if p{pred}.new jump {top}"]
        rng.shuffle(items)
        lines.append("  { " + " ; ".join(items) + " }")

    # a forward branch over one or two packets, taken unless it is a random compare
    def forward_branch(self, tid, lines):
        rng = self.rng
        target = self.label(tid)
        pred = rng.randint(0, 3)
        source = rng.choice(DATA_REGS)
        kind = rng.random()
        if kind < 0.35:
            items = [f"jump {target}"]
            if rng.random() < 0.5:
                items.append(self.alu(rng.choice(DATA_REGS)))
            rng.shuffle(items)
            lines.append("  { " + " ; ".join(items) + " }")
        elif kind < 0.6:
            lines.append(f"  {{ cmp.eq p{pred}, r{source}, r{source} ; if p{pred}.new jump {target} }}")
        elif kind < 0.8:
            lines.append(f"  cmpjump.eq p{pred}, r{source}, r{source}, {target}")
        else:
            lines.append(f"  {{ {self.producer(pred)} ; {self.condition(pred, True)} jump {target} }}")
        for _ in range(rng.randint(1, 2)):
            lines.append("  " + self.alu_packet())
        lines.append(f"{target}:")

    # a call of a leaf, directly or through R27, sometimes on a predicate that is always true
    def leaf_call(self, tid, lines):
        rng = self.rng
        kind = rng.random()
        if kind < 0.4:
            flow = f"call thread{tid}_leaf{rng.randrange(LEAVES)}"
        else:
            flow = f"callr r{CALL_TARGET}"
        if rng.random() < 0.3:
            pred = rng.randint(0, 3)
            source = rng.choice(DATA_REGS)
            lines.append(f"  {{ cmp.eq p{pred}, r{source}, r{source} ; if p{pred}.new {flow} }}")
            return
        items = [flow]
        if rng.random() < 0.4:
            items.append(self.alu(rng.choice(DATA_REGS)))
        rng.shuffle(items)
        lines.append("  { " + " ; ".join(items) + " }")

    def reserved_item(self, tid, lines):
        rng = self.rng
        kind = rng.random()
        if kind < 0.3:
            self.back_loop(tid, lines, self.leaf_call)
        elif kind < 0.55:
            self.leaf_call(tid, lines)
        elif kind < 0.85:
            self.forward_branch(tid, lines)
        else:
            lines.append("  " + self.body_packet())
        return 0

    # a load or store that misses on the next L2 line of the thread and parks, sometimes with a
    # taken jump right behind it
    def park(self, tid, lines):
        rng = self.rng
        reg = rng.choice(DATA_REGS)
        if rng.random() < 0.6:
            access = f"memw r{reg}, [r{PARK_POINTER}++{L2_LINE}]"
        else:
            access = f"memw [r{PARK_POINTER}++{L2_LINE}], r{reg}"
        items = [access]
        if rng.random() < 0.3:
            items.append(self.alu(rng.choice([item for item in DATA_REGS if item != reg])))
        rng.shuffle(items)
        lines.append("  { " + " ; ".join(items) + " }")
        if rng.random() < 0.5:
            target = self.label(tid)
            lines.append(f"  {{ jump {target} ; {self.access(rng.choice(PAIR_REGS), False, 1)} }}")
            lines.append("  " + self.alu_packet())
            lines.append(f"{target}:")

    def traffic_item(self, tid, lines):
        rng = self.rng
        kind = rng.random()
        if kind < 0.3:
            self.park(tid, lines)
            return 1
        if kind < 0.45:
            items = [f"trap {rng.randint(0, 255)}"]
            if rng.random() < 0.4:
                items.append(self.alu(rng.choice(DATA_REGS)))
            rng.shuffle(items)
            lines.append("  { " + " ; ".join(items) + " }")
        elif kind < 0.65:
            self.back_loop(tid, lines, lambda tid, lines: lines.append("  " + self.alu_packet()))
        elif kind < 0.85:
            self.forward_branch(tid, lines)
        else:
            lines.append("  " + self.body_packet())
        return 0

    # one loop over a body of branches, calls and returns for the reserved thread, or of parks,
    # traps and branches for the others, with IE set throughout but in the handlers
    def traffic_thread(self, tid):
        rng = self.rng
        base = 0x200 + tid * WIDE_CODE_STRIDE
        lines = [f".org {base:#x}", f"thread{tid}:",
                 f"  li r1, {TCM_REGION + tid * TCM_STRIDE:#x}",
                 f"  li r2, {L2_REGION + tid * L2_STRIDE:#x}",
                 f"  li r{HANDLER_CAUSE}, thread{tid}_vectors",
                 f"  tfrcr evb, r{HANDLER_CAUSE}"]
        for reg in DATA_REGS:
            lines.append(f"  movi r{reg}, {rng.randint(-32768, 32767)}")
        if "addressing" in self.shapes:
            self.addressing_setup(tid, lines)
        lines.append(f"  li r{PARK_POINTER}, {PARK_REGION + tid * PARK_STRIDE:#x}")
        lines.append(f"  li r{CALL_TARGET}, thread{tid}_leaf{rng.randrange(LEAVES)}")
        lines.append(f"  movi r{HANDLER_CAUSE}, 1")
        lines.append(f"  tfrcr status, r{HANDLER_CAUSE}")

        body = []
        parks = 0
        item = self.reserved_item if tid == self.reserved else self.traffic_item
        for _ in range(rng.randint(4, 8)):
            parks += item(tid, body)

        # the reset in mid-traffic waits for a fill and the reset on a lock for a memop, so a
        # body that drew neither gets one, and the draws of every other body are kept
        if tid != self.reserved and not parks:
            self.park(tid, body)
            parks = 1
        if "memops" in self.shapes and not any(MEMOP_RE.search(line) for line in body):
            body.append("  " + self.memop_packet())
        passes = rng.randint(30, 80)
        if parks:
            passes = min(passes, PARK_LINES // parks)
        top = self.label(tid)
        lines.append(f"  loop1 {top}, {passes}")
        lines.append(f"{top}:")
        lines.extend(body)
        lines.append(f"  {self.body_packet()} :endloop1")

        if self.touch:
            lines.append(f"  li r{SCRATCH}, {L2_TOUCH + tid * L2_LINE:#x}")
            lines.append(f"  memw r3, [r{SCRATCH}+0]")
        lines.append(f"thread{tid}_done:")
        lines.append("  wait")
        lines.append(f"  jump thread{tid}_done")

        for index in range(LEAVES):
            lines.append(f"thread{tid}_leaf{index}:")
            kind = rng.random()
            if kind < 0.4:
                lines.append(f"  jumpr r{LINK}")
            elif kind < 0.7:
                lines.append(f"  {{ {self.alu(rng.choice(DATA_REGS))} ; jumpr r{LINK} }}")
            else:
                pred = rng.randint(0, 3)
                source = rng.choice(DATA_REGS)
                lines.append("  " + self.alu_packet())
                lines.append(f"  {{ cmp.eq p{pred}, r{source}, r{source} ; if p{pred}.new jumpr r{LINK} }}")
                lines.append(f"  jumpr r{LINK}")

        vectors = base + VECTOR_OFFSET
        lines.append(f".org {vectors:#x}")
        lines.append(f"thread{tid}_vectors:")
        lines.append(f".org {vectors + TRAP_VECTOR:#x}")
        lines.append(f"  {{ addi r{TRAP_COUNT}, r{TRAP_COUNT}, 1 ; rte }}")
        lines.append(f".org {vectors + IRQ_VECTOR:#x}")
        lines.append(f"  {{ tfrrc r{HANDLER_CAUSE}, cause ; addi r{HANDLER_COUNT}, r{HANDLER_COUNT}, 1 }}")
        if rng.random() < 0.5:
            lines.append(f"  memw.add [r1+{rng.randrange(0, DATA_BYTES, 4)}], r{HANDLER_CAUSE}")
        lines.append("  rte")
        return lines

    # two dense pulse trains for the reserved thread and one or two sparser ones for each other
    def traffic_irq_config(self, tids):
        rng = self.rng
        lines = rng.sample(range(IRQ_LINES), 2 * len(tids))
        items = []
        for tid in tids:
            reserved = tid == self.reserved
            for _ in range(2 if reserved else rng.randint(1, 2)):
                if reserved:
                    width = rng.randint(1, 12)
                    period = rng.randint(max(width + 12, 30), 90)
                    start, count = rng.randint(40, 300), rng.randint(20, 100)
                else:
                    width = rng.randint(1, 20)
                    period = rng.randint(width + 10, 150)
                    start, count = rng.randint(0, 400), rng.randint(10, 60)
                items.append(f"{lines.pop()}:{tid}:{rng.randint(0, 15)}:{start}:{count}:{period}:"
                             f"{width}")
        return ",".join(items)

    def subroutines_of(self, tid, lines):
        for level, name in self.subroutines.get(tid, []):
            self.subroutine(tid, level, name, lines)

    # one or two pulse trains per thread, on distinct lines
    def irq_config(self, tids):
        rng = self.rng
        lines = rng.sample(range(IRQ_LINES), 2 * len(tids))
        items = []
        for tid in tids:
            for _ in range(rng.randint(1, 2)):
                width = rng.randint(1, 30)
                items.append(f"{lines.pop()}:{tid}:{rng.randint(0, 15)}:{rng.randint(0, 800)}:"
                             f"{rng.randint(1, 8)}:{rng.randint(width + 10, 300)}:{width}")
        return ",".join(items)

    def program(self, seed, packets, threads=4):
        rng = self.rng
        lines = [f"// random legal program, seed {seed}: ALU32, loads and stores, predicates, branches and loops"]
        if self.shapes or threads != 4:
            lines[0] += f", with {', '.join(sorted(self.shapes)) or 'no other shapes'} on {threads} threads"
        tids = list(range(4)) if threads == 4 else sorted(rng.sample(range(4), threads))
        if self.crowd:
            self.crowd_banks = rng.sample(range(BANKS), rng.randint(1, 2))
        for tid in tids:
            lines.append(f".thread {tid}, thread{tid}")
        lines.append(".config max_cycles=200000")
        # no thread is reserved, so every other thread's holds count, and a load or store
        # that shares the bank leaves the new holds unbounded
        if self.lock_wait:
            lines.append(f".config lock_wait=*:{threads - 1}")
        if "irq" in self.shapes:
            lines.append(f".config irq={self.irq_config(tids)}")
        if "traffic" in self.shapes:
            self.reserved = rng.choice(tids)
            lines.append(f".config resv={self.reserved}")
            lines.append(f".config irq={self.traffic_irq_config(tids)}")
        config_end = len(lines)
        lines.append("")
        lines.append(".data")
        for tid in range(4):
            for base in (TCM_REGION + tid * TCM_STRIDE, L2_REGION + tid * L2_STRIDE):
                self.data_words(base, DATA_BYTES, lines)
        if "shared" in self.shapes:
            self.shared_words = self.pick_shared()
            values = self.data_words(SHARED_REGION, 4 * SHARED_SLOTS, lines)
            for word in self.shared_words:
                word["value"] = values[(word["address"] - SHARED_REGION) // 4]
        if "brev" in self.shapes:
            for tid in tids:
                for base in (BREV_TCM, BREV_L2):
                    self.data_words(base + tid * BREV_STRIDE, DATA_BYTES, lines)
        lines.append("")
        lines.append(".text")
        for tid in tids:
            lines.extend(self.thread(tid, packets))
            lines.append("")
        if self.shared_words:
            addresses = [f"{word['address']:#x}" for word in self.shared_words]
            finals = [f"{word['address']:#x}:{word['value']:#010x}" for word in self.shared_words]
            lines[config_end:config_end] = [f".config mask_store={','.join(addresses)}",
                                            f".config expect_word={','.join(finals)}"]
        return "\n".join(lines) + "\n"

    def data_words(self, base, size, lines):
        values = [self.rng.getrandbits(32) for _ in range(size // 4)]
        lines.append(f".org {base:#x}")
        for start in range(0, len(values), 8):
            lines.append("  .word " + ", ".join(f"{value:#010x}" for value in values[start:start + 8]))
        return values


def main():
    parser = argparse.ArgumentParser(description="random Eelpout-DSP test programs")
    parser.add_argument("--seed", type=int)
    parser.add_argument("--packets", type=int, default=60)
    parser.add_argument("--threads", type=int, default=4, choices=range(1, 5))
    parser.add_argument("--l2-touch", action="store_true")
    parser.add_argument("--lock-wait", action="store_true",
                        help="bound the holds that a wait for a locked bank meets")
    parser.add_argument("--crowd", action="store_true",
                        help="memops on one or two banks, drawn more often")
    for shape in SHAPES:
        parser.add_argument(f"--{shape}", action="store_true")
    parser.add_argument("-o", "--output")
    parser.add_argument("--list-seeds", action="store_true")
    args = parser.parse_args()
    if args.list_seeds:
        print(" ".join(str(seed) for seed in SEEDS))
        return 0
    if args.seed is None:
        parser.error("--seed is required")
    shapes = [shape for shape in SHAPES if getattr(args, shape)]
    if "traffic" in shapes and set(shapes) & set(TRAFFIC_EXCLUDES):
        parser.error(f"--traffic takes none of --{', --'.join(TRAFFIC_EXCLUDES)}")
    # an interrupt entry gives up a retried access, and the wait with it
    if args.lock_wait and set(shapes) & {"irq", "traffic"}:
        parser.error("--lock-wait takes neither --irq nor --traffic")
    if args.crowd and not set(shapes) & set(CROWD_SHAPES):
        parser.error("--crowd needs --memops or --shared")
    text = Generator(args.seed, shapes, args.l2_touch, args.lock_wait, args.crowd).program(
        args.seed, args.packets, args.threads)
    if args.output:
        with open(args.output, "w") as handle:
            handle.write(text)
    else:
        sys.stdout.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
