import numpy as np

from common import Memory, compare, data_block, header, s32, sat

SECTIONS = 2
SAMPLES = 64
COEF_SHIFT = 14
BASE = 0x17000
X_OFFSET = 0x000
COEF_OFFSET = 0x100
COEF_STRIDE = 16
Y_OFFSETS = (0x200, 0x300)


def design(radius, angle):
    a1 = -2 * radius * np.cos(angle)
    a2 = radius * radius
    gain = (1 + a1 + a2) / 4
    scale = 1 << COEF_SHIFT
    return [int(round(value * scale)) for value in (gain, 2 * gain, gain, a1, a2)]


def section(coefs, samples):
    b0, b1, b2, a1, a2 = (int(value) for value in coefs)
    x1 = x2 = y1 = y2 = 0
    outputs = []
    for x in samples:
        x = int(x)
        acc = b0 * x + b1 * x1 + b2 * x2 - a1 * y1 - a2 * y2
        y = sat(s32((acc + (1 << (COEF_SHIFT - 1))) >> COEF_SHIFT), 16)
        outputs.append(y)
        x1, x2, y1, y2 = x, x1, y, y1
    return outputs


def model(coef_sets, samples):
    outputs = []
    for coefs in coef_sets:
        samples = section(coefs, samples)
        outputs.append(samples)
    return outputs


def coef_words(coefs):
    b0, b1, b2, a1, a2 = coefs
    halves = [b1, b2, -a1, -a2]
    return [b0 & 0xFFFFFFFF, 0] + [(halves[i] & 0xFFFF) | ((halves[i + 1] & 0xFFFF) << 16) for i in (0, 2)]


def biquad(xin, acc, dot, state, coefs, b0, out, first):
    # the rounding constant rides in the accumulator before mpy :acc
    lines = []
    if first:
        lines.append(f"  {{ memh {xin}, [r24++2] ; combine {acc}, r11, r10 }}")
    lines += [
        f"  {{ mpy {acc}, {xin}, {b0} :acc ; vdmpy {dot}, {state}, {coefs} }}",
        f"  vadd.d {acc}, {acc}, {dot}",
        f"  vasr.d {acc}, {acc}, r12",
        f"  min {acc}, {acc}, r14",
        f"  max {acc}, {acc}, r15",
        "",
        "  // shift x and y into the state",
        f"  {{ zxth r23, {acc} ; zxth r22, {xin} ; vasl.w {state}, {state}, r13 ; memh [{out}++2], {acc} }}",
    ]
    return lines


def generate(seed):
    rng = np.random.default_rng(seed)
    coef_sets = [design(0.9, 0.3), design(0.8, 0.2)]
    t = np.arange(SAMPLES)
    samples = np.round(16000 * np.sin(2 * np.pi * t / 40) + 12000 * np.sign(np.sin(2 * np.pi * t / 23))
                       + rng.normal(0, 2000, SAMPLES))
    samples = np.clip(samples, -32768, 32767)

    lines = header("k_iir", "cascade of two biquads, five q14 coefficients each")
    lines += [".config check=k_iir", f".config seed={seed}", ".thread 0, start", "", ".data"]
    lines += data_block("samples", BASE + X_OFFSET, ".half", samples)
    for index, coefs in enumerate(coef_sets):
        lines += data_block(f"coefs{index}", BASE + COEF_OFFSET + COEF_STRIDE * index, ".word", coef_words(coefs))
    lines += ["", ".text", ".org 0x100", "start:"]
    lines += [
        f"  li r31, {BASE:#x}",
        f"  {{ memw r8, [r31+{COEF_OFFSET}] ; memd r4, [r31+{COEF_OFFSET + 8}] }}",
        f"  {{ memw r9, [r31+{COEF_OFFSET + COEF_STRIDE}] ; memd r6, [r31+{COEF_OFFSET + COEF_STRIDE + 8}] }}",
        f"  {{ movi r10, {1 << (COEF_SHIFT - 1)} ; movi r11, 0 ; movi r12, {COEF_SHIFT} ; movi r13, 16 }}",
        "  movi r14, 32767",
        "  { movi r15, -32768 ; combine r0, r11, r11 ; combine r2, r11, r11 }",
        f"  addi r24, r31, {X_OFFSET}",
        f"  addi r25, r31, {Y_OFFSETS[0]}",
        f"  addi r30, r31, {Y_OFFSETS[1]}",
        "",
        "  // state pairs hold x(n-1), x(n-2), y(n-1), y(n-2)",
        f"  loop0 sample, {SAMPLES}",
        "sample:",
    ]
    lines += biquad("r16", "r18", "r20", "r0", "r4", "r8", "r25", True)
    lines.append("  { or64 r0, r0, r22 ; combine r26, r11, r10 }")
    lines.append("")
    lines += biquad("r18", "r26", "r28", "r2", "r6", "r9", "r30", False)
    lines.append("  or64 r2, r2, r22 :endloop0")
    lines.append("  wait")
    return "\n".join(lines) + "\n"


def read_coefs(memory, index):
    address = BASE + COEF_OFFSET + COEF_STRIDE * index
    b0 = int(memory.words(address, 1, signed=True)[0])
    b1, b2, neg_a1, neg_a2 = (int(value) for value in memory.halves(address + 8, 4))
    return [b0, b1, b2, -neg_a1, -neg_a2]


def check(initial: Memory, final: Memory, config):
    samples = initial.halves(BASE + X_OFFSET, SAMPLES)
    outputs = model([read_coefs(initial, index) for index in range(SECTIONS)], samples)
    mismatches = []
    for index, expected in enumerate(outputs):
        compare(f"iir section {index} y", expected, final.halves(BASE + Y_OFFSETS[index], SAMPLES), mismatches, bits=16)
    return mismatches
