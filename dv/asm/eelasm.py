#!/usr/bin/env python3
import argparse
import os
import re
import sys

TCM_BASE = 0x0000_0000
TCM_END = 0x0004_0000
L2_BASE = 0x1000_0000
L2_END = 0x1010_0000
IMEM_END = 0x1_0000
DEFAULT_MAX_CYCLES = 200000

CR_NAMES = {
    "sa0": 0, "lc0": 1, "sa1": 2, "lc1": 3, "preds": 4, "p3:0": 4, "m0": 5,
    "m1": 6, "usr": 7, "cs0": 8, "cs1": 9, "hist": 10, "pc": 11, "elr": 12,
    "ssr": 13, "cause": 14, "evb": 15, "status": 16, "sched": 17, "tid": 18,
}

ALU_REG3 = {
    "add": 1, "sub": 2, "and": 3, "or": 4, "xor": 5, "andn": 6, "sll": 7,
    "srl": 8, "sra": 9, "min": 10, "max": 11, "minu": 12, "maxu": 13,
}
ALU_CMP = {"cmp.eq": 14, "cmp.gt": 15, "cmp.gtu": 16}
ALU_PLOGIC = {"and.p": 20, "or.p": 21, "xor.p": 22, "not.p": 23}
ALU_EXT = {"sxtb": 24, "sxth": 25, "zxtb": 26, "zxth": 27}
ALU_IMM = {"addi": 0, "andi": 1, "ori": 2}
ALU_SHIFTI = {"slli": 0, "srli": 1, "srai": 2}
ALU_CMPI = {"cmpi.eq": 4, "cmpi.gt": 5, "cmpi.gtu": 6}

LOAD_TYPES = {"memb": 0, "memub": 1, "memh": 2, "memuh": 3, "memw": 4, "memd": 5}
STORE_TYPES = {"memb": 8, "memh": 9, "memw": 10, "memd": 11}
TYPE_SIZE = {0: 1, 1: 1, 2: 2, 3: 2, 4: 4, 5: 8, 8: 1, 9: 2, 10: 4, 11: 8}
MEMOP_SIZES = {"memb": 0, "memh": 1, "memw": 2}
MEMOP_OPS = {"add": 0, "sub": 1, "and": 2, "or": 3}

FLOW_OPS = {
    "jump": 0, "call": 1, "jumpr": 2, "callr": 3, "cmpjump": 4, "loop": 5,
    "trap": 6, "rte": 7, "wait": 8, "tfrcr": 9, "tfrrc": 10,
}
CMPJ_KINDS = {"eq": 0, "gt": 1, "gtu": 2}

LANES = {"b": 0, "h": 1, "w": 2, "d": 3}
XU_LANED = {
    "vadd": 0, "vsub": 1, "vmax": 2, "vmin": 3, "vmaxu": 4, "vminu": 5,
    "vcmp.eq": 6, "vcmp.gt": 7, "vcmp.gtu": 8, "vasl": 9, "vasr": 10,
    "vlsr": 11,
}
XU_PLAIN = {
    "and64": 12, "or64": 13, "xor64": 14, "vdmpy": 16, "vfir": 17,
    "vmpyh": 18, "vmpywh": 19, "mpy": 20, "mpyi": 21, "cmpy": 22,
    "lmsmac": 23, "vrsad": 24, "vacs": 25,
}
# operand kinds of the XU forms: d, s, t with 'p' for a pair, 'r' for a single
# register and 'q' for a predicate
XU_OPERANDS = {
    0: "ppp", 1: "ppp", 2: "ppp", 3: "ppp", 4: "ppp", 5: "ppp",
    6: "qpp", 7: "qpp", 8: "qpp", 9: "ppr", 10: "ppr", 11: "ppr",
    12: "ppp", 13: "ppp", 14: "ppp", 16: "ppp", 17: "ppr", 18: "ppp",
    19: "ppr", 20: "prr", 21: "rrr", 22: "rrr", 23: "rrr", 24: "ppp",
    25: "rrr",
}
XU_FLAGS = {
    "sat": 4, "acc": 1, "rnd": 1, "conj": 1, "frac": 2, "u": 8,
}
XU_ALLOWED_AUX = {
    0: 0x7, 1: 0x7, 2: 0x3, 3: 0x3, 4: 0x3, 5: 0x3, 6: 0x3, 7: 0x3,
    8: 0x3, 9: 0x3, 10: 0x3, 11: 0x3, 12: 0, 13: 0, 14: 0, 16: 0x3,
    17: 0x7, 18: 0x7, 19: 0x7, 20: 0x9, 21: 0, 22: 0x1, 23: 0, 24: 0x1,
    25: 0x4,
}


class AsmError(Exception):
    pass


class Names(dict):
    def __init__(self, symbols, final):
        super().__init__(symbols)
        self.final = final

    def __missing__(self, key):
        if self.final:
            raise AsmError(f"undefined symbol '{key}'")
        return 0


def lo(value):
    return value & 0xFFFF


def hi(value):
    return (value >> 16) & 0xFFFF


class Context:
    def __init__(self):
        self.symbols = {}
        self.final = False

    def eval(self, text):
        text = text.strip()
        if not text:
            raise AsmError("missing expression")
        if "__" in text or re.search(r"[^\w\s+\-*/%()<>&|^~]", text):
            raise AsmError(f"bad expression '{text}'")
        names = Names(self.symbols, self.final)
        names["lo"] = lo
        names["hi"] = hi
        try:
            value = eval(text, {"__builtins__": {}}, names)
        except AsmError:
            raise
        except Exception as error:
            raise AsmError(f"bad expression '{text}': {error}")
        if not isinstance(value, int):
            raise AsmError(f"expression '{text}' is not an integer")
        return value

    def field(self, value, bits, signed, what):
        if self.final:
            if signed:
                low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
            else:
                low, high = 0, (1 << bits) - 1
            if not low <= value <= high:
                raise AsmError(f"{what} {value} does not fit {bits} bits")
        return value & ((1 << bits) - 1)

    def scaled(self, value, scale, bits, signed, what):
        if self.final and value % scale:
            raise AsmError(f"{what} {value} is not a multiple of {scale}")
        return self.field(value // scale, bits, signed, what)


def split_top(text, separator):
    parts, depth, current = [], 0, ""
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        if char == separator and depth == 0:
            parts.append(current)
            current = ""
        else:
            current += char
    parts.append(current)
    return [part.strip() for part in parts]


def reg(text, limit=31):
    text = text.strip().lower()
    if text == "lr":
        return 31
    match = re.fullmatch(r"r(\d+)", text)
    if not match or int(match.group(1)) > limit:
        raise AsmError(f"expected a register r0..r{limit}, got '{text}'")
    return int(match.group(1))


def pair(text, limit=31, strict=True):
    text = text.strip().lower()
    match = re.fullmatch(r"r(\d+):(\d+)", text)
    if match:
        high, low = int(match.group(1)), int(match.group(2))
        if high != low + 1:
            raise AsmError(f"bad pair '{text}'")
        number = low
    else:
        number = reg(text, limit)
    if strict and number % 2:
        raise AsmError(f"pair register must be even, got '{text}'")
    return number


def pred(text):
    match = re.fullmatch(r"p([0-3])", text.strip().lower())
    if not match:
        raise AsmError(f"expected a predicate p0..p3, got '{text}'")
    return int(match.group(1))


def ctlreg(text):
    text = text.strip().lower()
    if text in CR_NAMES:
        return CR_NAMES[text]
    match = re.fullmatch(r"c(\d+)", text)
    if not match or int(match.group(1)) > 31:
        raise AsmError(f"expected a control register, got '{text}'")
    return int(match.group(1))


def cond_field(text):
    match = re.fullmatch(r"(!?)\s*p([0-3])(\.new)?", text.strip().lower())
    if not match:
        raise AsmError(f"bad condition '{text}'")
    negate = 1 if match.group(1) else 0
    new = 1 if match.group(3) else 0
    return (negate << 3) | (new << 2) | int(match.group(2))


class Insn:
    def __init__(self, cls, word=0, sub=None, raw=False):
        self.cls = cls
        self.word = word
        self.sub = sub
        self.raw = raw


def alu_reg(func, rd, rs, rt, cond):
    return (0 << 26) | (func << 20) | (rd << 15) | (rs << 10) | (rt << 5) | cond


def alu_imm(op, rd, rs, imm12):
    return (1 << 25) | (op << 22) | (rd << 17) | (rs << 12) | imm12


def parse_address(text, ctx):
    match = re.fullmatch(r"\[(.*)\]", text.strip())
    if not match:
        raise AsmError(f"expected a memory operand, got '{text}'")
    body = match.group(1).strip()
    match = re.fullmatch(r"(r\d+|lr)\s*\+\+\s*(m[01])(?::(circ|brev))?", body, re.I)
    if match:
        mode = {None: 1, "circ": 2, "brev": 3}[match.group(3) and match.group(3).lower()]
        return ("B", reg(match.group(1)), mode, int(match.group(2)[1]))
    match = re.fullmatch(r"(r\d+|lr)\s*\+\+(.*)", body, re.I)
    if match:
        return ("post", reg(match.group(1)), ctx.eval(match.group(2)))
    match = re.fullmatch(r"(r\d+|lr)\s*\+\s*(r\d+|lr)", body, re.I)
    if match:
        return ("B", reg(match.group(1)), 0, reg(match.group(2)))
    match = re.fullmatch(r"(r\d+|lr)\s*([+-].*)?", body, re.I)
    if match:
        offset = ctx.eval(match.group(2)) if match.group(2) else 0
        return ("imm", reg(match.group(1)), offset)
    raise AsmError(f"bad memory operand '{text}'")


def encode_mem(type_code, rt, address, cond, ctx):
    size = TYPE_SIZE[type_code]
    base = 1 << 26
    kind = address[0]
    if cond is not None:
        if kind != "imm":
            raise AsmError("a conditional access takes only base plus offset")
        u5 = ctx.scaled(address[2], size, 5, False, "offset")
        return (base | (2 << 24) | (type_code << 20) | (rt << 15)
                | (address[1] << 10) | (cond << 5) | u5)
    if kind == "imm" or kind == "post":
        post = 1 if kind == "post" else 0
        s9 = ctx.scaled(address[2], size, 9, True, "offset")
        return (base | (type_code << 20) | (post << 19) | (rt << 14)
                | (address[1] << 9) | s9)
    _, rs, mode, x = address
    return (base | (1 << 24) | (type_code << 20) | (mode << 18) | (rt << 13)
            | (rs << 8) | (x << 3))


def flags_of(text):
    flags = re.findall(r"\s:(\w+)(?:=(\w+))?", " " + text)
    rest = re.sub(r"\s:\w+(?:=\w+)?", "", " " + text).strip()
    return rest, flags


def parse_insn(text, ctx, pc):
    text = text.strip()
    cond = None
    match = re.match(r"if\s*\(?\s*(!?\s*p[0-3](?:\.new)?)\s*\)?\s+(.*)", text, re.I)
    if match:
        cond = cond_field(match.group(1))
        text = match.group(2)
    text, flags = flags_of(text)
    parts = text.split(None, 1)
    if not parts:
        raise AsmError("empty instruction")
    mnemonic = parts[0].lower()
    operands = split_top(parts[1], ",") if len(parts) > 1 else []

    def need(count):
        if len(operands) != count:
            raise AsmError(f"'{mnemonic}' takes {count} operands")

    def no_cond():
        if cond is not None:
            raise AsmError(f"'{mnemonic}' cannot be conditional")

    if flags and not (mnemonic.split(".")[0] in XU_PLAIN
                      or mnemonic.split(".")[0] in XU_LANED
                      or mnemonic.rsplit(".", 1)[0] in XU_LANED):
        raise AsmError(f"'{mnemonic}' takes no flags")
    cbits = cond | 0x10 if cond is not None else 0

    if mnemonic == "nop":
        no_cond()
        need(0)
        return Insn("nop", 0)
    if mnemonic in ALU_REG3:
        need(3)
        return Insn("alu", alu_reg(ALU_REG3[mnemonic], reg(operands[0]),
                                   reg(operands[1]), reg(operands[2]), cbits))
    if mnemonic in ALU_CMP:
        need(3)
        return Insn("alu", alu_reg(ALU_CMP[mnemonic], pred(operands[0]),
                                   reg(operands[1]), reg(operands[2]), cbits))
    if mnemonic == "mux":
        no_cond()
        need(4)
        return Insn("alu", alu_reg(17, reg(operands[0]), reg(operands[2]),
                                   reg(operands[3]), cond_field(operands[1])))
    if mnemonic == "combine":
        need(3)
        return Insn("alu", alu_reg(18, pair(operands[0]), reg(operands[1]),
                                   reg(operands[2]), cbits))
    if mnemonic == "tfr":
        need(2)
        return Insn("alu", alu_reg(19, reg(operands[0]), reg(operands[1]), 0, cbits))
    if mnemonic in ALU_PLOGIC:
        func = ALU_PLOGIC[mnemonic]
        need(2 if func == 23 else 3)
        second = pred(operands[2]) if func != 23 else 0
        return Insn("alu", alu_reg(func, pred(operands[0]), pred(operands[1]),
                                   second, cbits))
    if mnemonic in ALU_EXT:
        need(2)
        return Insn("alu", alu_reg(ALU_EXT[mnemonic], reg(operands[0]),
                                   reg(operands[1]), 0, cbits))
    if mnemonic in ALU_IMM:
        no_cond()
        need(3)
        imm = ctx.field(ctx.eval(operands[2]), 12, True, "immediate")
        return Insn("alu", alu_imm(ALU_IMM[mnemonic], reg(operands[0]),
                                   reg(operands[1]), imm))
    if mnemonic in ALU_SHIFTI:
        no_cond()
        need(3)
        amount = ctx.field(ctx.eval(operands[2]), 5, False, "shift")
        return Insn("alu", alu_imm(3, reg(operands[0]), reg(operands[1]),
                                   (ALU_SHIFTI[mnemonic] << 5) | amount))
    if mnemonic in ALU_CMPI:
        no_cond()
        need(3)
        op = ALU_CMPI[mnemonic]
        imm = ctx.field(ctx.eval(operands[2]), 12, op != 6, "immediate")
        return Insn("alu", alu_imm(op, pred(operands[0]), reg(operands[1]), imm))
    if mnemonic in ("movi", "movhi"):
        no_cond()
        need(2)
        value = ctx.eval(operands[1])
        if mnemonic == "movi":
            if ctx.final and not -0x8000 <= value <= 0xFFFF:
                raise AsmError(f"movi value {value} does not fit 16 bits")
            value &= 0xFFFF
        else:
            value = ctx.field(value, 16, False, "movhi value")
        hi_bit = 1 if mnemonic == "movhi" else 0
        return Insn("alu", (1 << 25) | (7 << 22) | (reg(operands[0]) << 17)
                    | (hi_bit << 16) | value)

    # memory
    match = re.fullmatch(r"(memb|memh|memw)\.(add|sub|and|or)", mnemonic)
    if match:
        no_cond()
        need(2)
        address = parse_address(operands[0], ctx)
        if address[0] != "imm":
            raise AsmError("a memop takes base plus offset")
        size_code = MEMOP_SIZES[match.group(1)]
        u6 = ctx.scaled(address[2], 1 << size_code, 6, False, "offset")
        if re.fullmatch(r"r\d+|lr", operands[1].strip(), re.I):
            imm_bit, operand = 0, reg(operands[1])
        else:
            imm_bit = 1
            operand = ctx.field(ctx.eval(operands[1]), 5, False, "memop immediate")
        return Insn("mem", (1 << 26) | (3 << 24) | (MEMOP_OPS[match.group(2)] << 22)
                    | (size_code << 20) | (imm_bit << 19) | (address[1] << 14)
                    | (u6 << 8) | (operand << 3))
    if mnemonic in LOAD_TYPES or mnemonic in STORE_TYPES:
        need(2)
        if operands[0].strip().startswith("["):
            if mnemonic not in STORE_TYPES:
                raise AsmError(f"no store form of '{mnemonic}'")
            type_code = STORE_TYPES[mnemonic]
            address, data = operands[0], operands[1]
        else:
            type_code = LOAD_TYPES[mnemonic]
            address, data = operands[1], operands[0]
        rt = pair(data) if TYPE_SIZE[type_code] == 8 else reg(data)
        word = encode_mem(type_code, rt, parse_address(address, ctx),
                          cbits if cond is not None else None, ctx)
        return Insn("mem", word)

    # flow
    if mnemonic in ("jump", "call"):
        need(1)
        offset = ctx.scaled(ctx.eval(operands[0]) - pc, 4, 17, True, "jump offset")
        return Insn("flow", (2 << 26) | (FLOW_OPS[mnemonic] << 22) | (cbits << 17) | offset)
    if mnemonic in ("jumpr", "callr"):
        need(1)
        return Insn("flow", (2 << 26) | (FLOW_OPS[mnemonic] << 22) | (cbits << 17)
                    | (reg(operands[0]) << 12))
    match = re.fullmatch(r"cmpjump\.(eq|gtu|gt)", mnemonic)
    if match:
        no_cond()
        need(4)
        offset = ctx.scaled(ctx.eval(operands[3]) - pc, 4, 8, True, "cmpjump offset")
        return Insn("flow", (2 << 26) | (4 << 22) | (CMPJ_KINDS[match.group(1)] << 20)
                    | (pred(operands[0]) << 18) | (reg(operands[1]) << 13)
                    | (reg(operands[2]) << 8) | offset)
    match = re.fullmatch(r"loop([01])", mnemonic)
    if match:
        no_cond()
        need(2)
        offset = ctx.scaled(ctx.eval(operands[0]) - pc, 4, 10, True, "loop offset")
        if re.fullmatch(r"r\d+|lr", operands[1].strip(), re.I):
            regcount, count = 1, reg(operands[1])
        else:
            regcount, count = 0, ctx.field(ctx.eval(operands[1]), 10, False, "loop count")
        return Insn("flow", (2 << 26) | (5 << 22) | (int(match.group(1)) << 21)
                    | (regcount << 20) | (offset << 10) | count)
    if mnemonic == "trap":
        no_cond()
        need(1)
        number = ctx.field(ctx.eval(operands[0]), 8, False, "trap number")
        return Insn("flow", (2 << 26) | (6 << 22) | number)
    if mnemonic in ("rte", "wait"):
        no_cond()
        need(0)
        return Insn("flow", (2 << 26) | (FLOW_OPS[mnemonic] << 22))
    if mnemonic == "tfrcr":
        no_cond()
        need(2)
        return Insn("flow", (2 << 26) | (9 << 22) | (ctlreg(operands[0]) << 17)
                    | (reg(operands[1]) << 12))
    if mnemonic == "tfrrc":
        no_cond()
        need(2)
        return Insn("flow", (2 << 26) | (10 << 22) | (reg(operands[0]) << 17)
                    | (ctlreg(operands[1]) << 12))

    # xu
    base, lane = mnemonic, None
    match = re.fullmatch(r"(.*)\.([bhwd])", mnemonic)
    if match and match.group(1) in XU_LANED:
        base, lane = match.group(1), LANES[match.group(2)]
    if base in XU_LANED or base in XU_PLAIN:
        no_cond()
        need(3)
        op = XU_LANED.get(base, XU_PLAIN.get(base))
        if base in XU_LANED and lane is None:
            raise AsmError(f"'{mnemonic}' needs a lane size suffix")
        aux = lane or 0
        raw_aux = None
        for name, value in flags:
            if name == "aux":
                raw_aux = ctx.eval(value)
            elif name in XU_FLAGS:
                aux |= XU_FLAGS[name]
            else:
                raise AsmError(f"unknown flag ':{name}'")
        if raw_aux is not None:
            aux = ctx.field(raw_aux, 5, False, "aux")
        elif aux & ~XU_ALLOWED_AUX[op]:
            raise AsmError(f"flag not allowed on '{base}'")
        kinds = XU_OPERANDS[op]
        fields = []
        for kind, operand in zip(kinds, operands):
            if kind == "p":
                fields.append(pair(operand))
            elif kind == "r":
                fields.append(reg(operand))
            else:
                fields.append(pred(operand))
        return Insn("xu", (3 << 26) | (op << 20) | (fields[0] << 15)
                    | (fields[1] << 10) | (fields[2] << 5) | aux)
    raise AsmError(f"unknown instruction '{mnemonic}'")


def parse_sub(text, ctx):
    text = text.strip()
    match = re.fullmatch(r"\.half\s+(.*)", text, re.I)
    if match:
        return ctx.field(ctx.eval(match.group(1)), 14, False, "subinstruction")
    parts = text.split(None, 1)
    mnemonic = parts[0].lower()
    operands = split_top(parts[1], ",") if len(parts) > 1 else []
    if len(operands) == 2 and mnemonic in ("memw", "memd", "memub"):
        store = operands[0].startswith("[")
        data, address = (operands[1], operands[0]) if store else operands
        kind = parse_address(address, ctx)
        if mnemonic in ("memw", "memub") and kind[0] == "imm":
            rs = kind[1]
            if rs > 7:
                raise AsmError("duplex base must be r0..r7")
            if mnemonic == "memw":
                u5 = ctx.scaled(kind[2], 4, 5, False, "offset")
                return ((1 if store else 0) << 11) | (reg(data, 7) << 8) | (rs << 5) | u5
            if not store:
                u5 = ctx.field(kind[2], 5, False, "offset")
                return (7 << 11) | (reg(data, 7) << 8) | (rs << 5) | u5
        if mnemonic == "memd" and kind[0] == "post":
            if kind[1] > 7:
                raise AsmError("duplex base must be r0..r7")
            s5 = ctx.scaled(kind[2], 8, 5, True, "increment")
            rtt = pair(data, 15)
            return ((3 if store else 2) << 11) | ((rtt // 2) << 8) | (kind[1] << 5) | s5
    if mnemonic == "addi" and len(operands) == 3:
        rd = reg(operands[0], 7)
        if reg(operands[1]) != rd:
            raise AsmError("duplex addi needs rd equal to rs")
        return (4 << 11) | (rd << 8) | ctx.field(ctx.eval(operands[2]), 8, True, "immediate")
    if mnemonic == "tfr" and len(operands) == 2:
        return (5 << 11) | (reg(operands[0], 15) << 4) | reg(operands[1], 15)
    if mnemonic == "movi" and len(operands) == 2:
        return (6 << 11) | (reg(operands[0], 15) << 7) | ctx.field(
            ctx.eval(operands[1]), 7, True, "immediate")
    raise AsmError(f"'{text}' is not a subinstruction")


def parse_item(text, ctx, pc):
    text = text.strip()
    match = re.fullmatch(r"\.word\s+(.*)", text, re.I)
    if match:
        return Insn("raw", ctx.eval(match.group(1)) & 0xFFFFFFFF, raw=True)
    match = re.fullmatch(r"dx\s*\((.*)\)", text, re.I | re.S)
    if match:
        halves = split_top(match.group(1), "|")
        if len(halves) != 2:
            raise AsmError("dx takes two subinstructions separated by '|'")
        return Insn("duplex", sub=(parse_sub(halves[0], ctx), parse_sub(halves[1], ctx)))
    return parse_insn(text, ctx, pc)


def chained_new(item):
    word = item.word
    if item.cls != "alu" or (word >> 25) & 1:
        return False
    func = (word >> 20) & 31
    writes_pred = func in ALU_CMP.values() or func in ALU_PLOGIC.values()
    return writes_pred and (word & 0x10) != 0 and (word & 0x4) != 0


def build_packet(items, marks, illegal):
    if not items:
        items = [Insn("nop", 0)]
    if not illegal:
        if any(chained_new(item) for item in items):
            raise AsmError("a compare or predicate-logic instruction cannot be conditional on "
                           "a .new predicate (an illegal packet, write it inside .illegal)")
        duplex = [item for item in items if item.cls == "duplex"]
        xu = [item for item in items if item.cls == "xu"]
        mem = [item for item in items if item.cls == "mem"]
        other = [item for item in items if item.cls in ("alu", "flow", "nop", "raw")]
        if len(duplex) > 1:
            raise AsmError("more than one duplex in a packet")
        if duplex and mem:
            raise AsmError("a memory instruction cannot share a packet with a duplex")
        if len(xu) > 2 or len(mem) > 2:
            raise AsmError("more than two XU or memory instructions")
        order = xu + other + mem
        slots = len(order) + 2 * len(duplex)
        while xu and slots < len(xu) + 2:
            order.insert(len(xu), Insn("nop", 0))
            slots += 1
        if slots > 4:
            raise AsmError("packet needs more than four slots")
        items = order + duplex
    words = []
    for index, item in enumerate(items):
        last = index == len(items) - 1
        if item.raw:
            words.append(item.word)
            continue
        if item.cls == "duplex":
            low, high = item.sub
            word = (high << 16) | low
            if last:
                word |= marks << 14
            words.append(word)
            continue
        parse = 2 if last else 1
        word = (parse << 30) | (item.word & 0x0FFFFFFF)
        if last:
            word |= marks << 28
        words.append(word)
    return words


class Assembler:
    def __init__(self):
        self.ctx = Context()
        self.code = {}
        self.data = {}
        self.threads = {}
        self.config = {}
        self.li_sizes = {}

    def statements(self, lines):
        pending, start = None, 0
        for number, line in enumerate(lines, 1):
            line = re.sub(r"//.*", "", line).strip()
            if pending is not None:
                pending += " " + line
                if pending.count("{") <= pending.count("}"):
                    yield start, pending
                    pending = None
                continue
            if not line:
                continue
            if line.count("{") > line.count("}"):
                pending, start = line, number
                continue
            yield number, line
        if pending is not None:
            raise AsmError(f"line {start}: unterminated '{{'")

    def run(self, lines):
        for final in (False, True):
            self.ctx.final = final
            self.code, self.data = {}, {}
            self.threads, self.config = {}, {}
            self.section = "text"
            self.location = {"text": 0, "data": TCM_BASE}
            for number, statement in self.statements(lines):
                try:
                    self.statement(statement, number)
                except AsmError as error:
                    raise AsmError(f"line {number}: {error}")

    def statement(self, text, number):
        match = re.match(r"([A-Za-z_]\w*):(?:\s+|$)(.*)", text)
        if match:
            self.label(match.group(1))
            text = match.group(2).strip()
            if not text:
                return
        if text.startswith("."):
            self.directive(text, number)
            return
        if re.match(r"li\s", text, re.I):
            self.load_immediate(text, number)
            return
        self.packet(text, False)

    def label(self, name):
        address = self.location[self.section]
        if not self.ctx.final:
            if name in self.first_pass_labels:
                raise AsmError(f"label '{name}' defined twice")
            self.first_pass_labels.add(name)
        self.ctx.symbols[name] = address

    def directive(self, text, number):
        parts = text.split(None, 1)
        name = parts[0].lower()
        rest = parts[1] if len(parts) > 1 else ""
        if name in (".text", ".data"):
            self.section = name[1:]
            return
        if name == ".org":
            self.location[self.section] = self.ctx.eval(rest)
            return
        if name == ".align":
            step = self.ctx.eval(rest)
            here = self.location[self.section]
            self.location[self.section] = (here + step - 1) // step * step
            return
        if name == ".equ":
            symbol, value = split_top(rest, ",")
            self.ctx.symbols[symbol] = self.ctx.eval(value)
            return
        if name == ".thread":
            tid, start = split_top(rest, ",")
            tid = self.ctx.eval(tid)
            if not 0 <= tid <= 3:
                raise AsmError("thread number must be 0..3")
            if tid in self.threads:
                raise AsmError(f"thread {tid} declared twice")
            self.threads[tid] = self.ctx.eval(start)
            return
        if name == ".config":
            key, _, value = rest.partition("=")
            if not key.strip() or not value.strip():
                raise AsmError(".config takes key=value")
            self.config[key.strip()] = value.strip()
            return
        if name == ".illegal":
            self.packet(rest, True)
            return
        if name in (".word", ".half", ".byte"):
            width = {".word": 4, ".half": 2, ".byte": 1}[name]
            for value in split_top(rest, ","):
                self.emit(self.ctx.eval(value), width)
            return
        if name == ".space":
            self.location[self.section] += self.ctx.eval(rest)
            return
        raise AsmError(f"unknown directive '{name}'")

    def emit(self, value, width):
        address = self.location[self.section]
        if self.section == "text":
            if width != 4 or address % 4:
                raise AsmError("code holds aligned words only")
            self.put_code(address, value & 0xFFFFFFFF)
        else:
            if address % width:
                raise AsmError(f"data at {address:#x} is not aligned")
            self.check_data(address, width)
            for index in range(width):
                self.data[address + index] = (value >> (8 * index)) & 0xFF
        self.location[self.section] = address + width

    def check_data(self, address, width):
        if not (TCM_BASE <= address and address + width <= TCM_END
                or L2_BASE <= address and address + width <= L2_END):
            raise AsmError(f"data address {address:#x} is outside TCM and L2")

    def put_code(self, address, word):
        if address >= IMEM_END:
            raise AsmError(f"code address {address:#x} is beyond the instruction memory")
        if self.ctx.final and address in self.code:
            raise AsmError(f"code overlaps at {address:#x}")
        self.code[address] = word

    def packet(self, text, illegal):
        if self.section != "text":
            raise AsmError("packet outside .text")
        marks = 0
        for mark in re.findall(r"\s:endloop(01|0|1)\b", " " + text):
            marks |= {"0": 1, "1": 2, "01": 3}[mark]
        text = re.sub(r"\s:endloop(01|0|1)\b", "", " " + text).strip()
        match = re.fullmatch(r"\{(.*)\}", text, re.S)
        if match:
            text = match.group(1)
        pc = self.location["text"]
        if pc % 4:
            raise AsmError("packet address is not word aligned")
        items = [parse_item(item, self.ctx, pc) for item in split_top(text, ";") if item]
        words = build_packet(items, marks, illegal)
        for index, word in enumerate(words):
            self.put_code(pc + 4 * index, word)
        self.location["text"] = pc + 4 * len(words)

    def load_immediate(self, text, number):
        operands = split_top(text.split(None, 1)[1], ",")
        if len(operands) != 2:
            raise AsmError("li takes a register and a value")
        try:
            value = self.ctx.eval(operands[1])
            known = True
        except AsmError:
            value, known = 0, False
        if not self.ctx.final:
            short = known and -0x8000 <= value <= 0x7FFF and not re.search(
                r"[A-Za-z_]", operands[1])
            self.li_sizes[number] = 1 if short else 2
        value &= 0xFFFFFFFF
        self.packet(f"movi {operands[0]}, {value & 0xFFFF}", False)
        if self.li_sizes[number] == 2:
            self.packet(f"movhi {operands[0]}, {value >> 16}", False)

    def assemble(self, lines):
        self.first_pass_labels = set()
        self.run(lines)
        if not self.threads:
            raise AsmError("no .thread declared")

    def write(self, outdir):
        os.makedirs(outdir, exist_ok=True)
        top = max(self.code) + 4 if self.code else 4
        with open(os.path.join(outdir, "imem.hex"), "w") as handle:
            for address in range(0, top, 4):
                handle.write(f"{self.code.get(address, 0):08x}\n")
        words = {}
        for address, byte in self.data.items():
            word_address = address & ~3
            words[word_address] = words.get(word_address, 0) | (byte << (8 * (address & 3)))
        with open(os.path.join(outdir, "dmem.txt"), "w") as handle:
            for address in sorted(words):
                handle.write(f"{address:08x} {words[address]:08x}\n")
        with open(os.path.join(outdir, "threads.txt"), "w") as handle:
            for tid in sorted(self.threads):
                handle.write(f"{tid} {self.threads[tid]:08x}\n")
        config = dict(self.config)
        config.setdefault("max_cycles", str(DEFAULT_MAX_CYCLES))
        with open(os.path.join(outdir, "config.txt"), "w") as handle:
            for key in config:
                handle.write(f"{key}={config[key]}\n")


def main():
    parser = argparse.ArgumentParser(description="Eelpout-DSP assembler")
    parser.add_argument("source")
    parser.add_argument("-o", "--outdir", required=True)
    args = parser.parse_args()
    try:
        with open(args.source) as handle:
            lines = handle.read().splitlines()
        assembler = Assembler()
        assembler.assemble(lines)
        assembler.write(args.outdir)
    except (AsmError, OSError) as error:
        print(f"eelasm: {args.source}: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
