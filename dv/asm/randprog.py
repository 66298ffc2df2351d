#!/usr/bin/env python3
import argparse
import random
import sys

SEEDS = [1, 2, 3, 17, 42, 1234]

TCM_REGION = 0xC000
TCM_STRIDE = 0x400
L2_REGION = 0x1000_2000
L2_STRIDE = 0x100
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


class Generator:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.label_count = 0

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

    def thread(self, tid, packets):
        rng = self.rng
        lines = [f".org {0x200 + tid * 0x800:#x}", f"thread{tid}:",
                 f"  li r1, {TCM_REGION + tid * TCM_STRIDE:#x}",
                 f"  li r2, {L2_REGION + tid * L2_STRIDE:#x}"]
        for reg in DATA_REGS:
            lines.append(f"  movi r{reg}, {rng.randint(-32768, 32767)}")
        emitted = 0
        while emitted < packets:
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
        lines.append("  wait")
        return lines

    def program(self, seed, packets):
        rng = self.rng
        lines = [f"// random legal program, seed {seed}: ALU32, loads and stores, predicates, branches and loops"]
        for tid in range(4):
            lines.append(f".thread {tid}, thread{tid}")
        lines.append(".config max_cycles=200000")
        lines.append("")
        lines.append(".data")
        for tid in range(4):
            for base in (TCM_REGION + tid * TCM_STRIDE, L2_REGION + tid * L2_STRIDE):
                lines.append(f".org {base:#x}")
                words = [f"{rng.getrandbits(32):#010x}" for _ in range(DATA_BYTES // 4)]
                for start in range(0, len(words), 8):
                    lines.append("  .word " + ", ".join(words[start:start + 8]))
        lines.append("")
        lines.append(".text")
        for tid in range(4):
            lines.extend(self.thread(tid, packets))
            lines.append("")
        return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="random Eelpout-DSP test programs")
    parser.add_argument("--seed", type=int)
    parser.add_argument("--packets", type=int, default=60)
    parser.add_argument("-o", "--output")
    parser.add_argument("--list-seeds", action="store_true")
    args = parser.parse_args()
    if args.list_seeds:
        print(" ".join(str(seed) for seed in SEEDS))
        return 0
    if args.seed is None:
        parser.error("--seed is required")
    text = Generator(args.seed).program(args.seed, args.packets)
    if args.output:
        with open(args.output, "w") as handle:
            handle.write(text)
    else:
        sys.stdout.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
