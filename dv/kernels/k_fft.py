import numpy as np

from common import Memory, compare, data_block, header, hi16, lo16, pack16, s16, sat

POINTS = 256
BITS = 8
STAGES = 8
IN_ADDR = 0x20000
WORK_ADDR = 0x21000
TWIDDLE_ADDR = 0x22000
TWIDDLE_STRIDE = 0x200
UNITY = 0x00007FFF


def twiddle_address(stage):
    return TWIDDLE_ADDR + TWIDDLE_STRIDE * stage


def twiddles(stage):
    half = 1 << stage
    angle = -np.pi * np.arange(half) / half
    real = np.round(np.cos(angle) * 32767).astype(np.int64)
    imag = np.round(np.sin(angle) * 32767).astype(np.int64)
    return [pack16(re, im) for re, im in zip(real, imag)]


def cmpy(x, w):
    a, b, c, d = lo16(x), hi16(x), lo16(w), hi16(w)
    re = s16(sat(((a * c - b * d) << 1) + 0x8000, 32) >> 16)
    im = s16(sat(((a * d + b * c) << 1) + 0x8000, 32) >> 16)
    return re, im


def butterfly(top, bottom, w):
    # vasr.h by one on both inputs, then vadd.h and vsub.h without saturation
    t_re, t_im = cmpy(bottom, w)
    a_re, a_im = lo16(top) >> 1, hi16(top) >> 1
    t_re, t_im = t_re >> 1, t_im >> 1
    return pack16(s16(a_re + t_re), s16(a_im + t_im)), pack16(s16(a_re - t_re), s16(a_im - t_im))


def bitrev(index):
    return int(format(index, f"0{BITS}b")[::-1], 2)


def model(data, tables):
    data = [int(data[bitrev(index)]) for index in range(POINTS)]
    for stage in range(STAGES):
        half = 1 << stage
        table = tables[stage] if stage else [UNITY]
        for start in range(0, POINTS, 2 * half):
            for k in range(half):
                top, bottom = start + k, start + k + half
                data[top], data[bottom] = butterfly(data[top], data[bottom], table[k])
    return data


def to_complex(words):
    return np.array([lo16(word) + 1j * hi16(word) for word in words])


def stage_code(stage):
    half = 1 << stage
    return [
        "",
        f"  // stage {stage}, butterflies {half} apart",
        f"  li r25, {twiddle_address(stage):#x}",
        "  tfr r22, r2",
        f"  {{ addi r23, r2, {4 * half} ; loop1 block{stage}, {POINTS // (2 * half)} }}",
        f"block{stage}:",
        f"  {{ tfr r24, r25 ; loop0 pair{stage}, {half // 2} }}",
        "  memd r8, [r24++8]",
        f"pair{stage}:",
        "  { memd r4, [r22+0] ; memd r6, [r23+0] }",
        "  { cmpy r10, r6, r8 ; cmpy r11, r7, r9 ; memd r8, [r24++8] }",
        "  { vasr.h r4, r4, r29 ; vasr.h r10, r10, r29 }",
        "  { vadd.h r12, r4, r10 ; vsub.h r14, r4, r10 }",
        "  { memd [r22++8], r12 ; memd [r23++8], r14 } :endloop0",
        f"  {{ addi r22, r22, {4 * half} ; addi r23, r23, {4 * half} }} :endloop1",
    ]


def generate(seed):
    rng = np.random.default_rng(seed)
    t = np.arange(POINTS)
    signal = (0.3 * np.exp(2j * np.pi * 5 * t / POINTS) + 0.2 * np.exp(-2j * np.pi * 37.5 * t / POINTS)
              + 0.05 * (rng.normal(size=POINTS) + 1j * rng.normal(size=POINTS)))
    real = np.clip(np.round(signal.real * 32767), -32768, 32767).astype(np.int64)
    imag = np.clip(np.round(signal.imag * 32767), -32768, 32767).astype(np.int64)
    data = [pack16(re, im) for re, im in zip(real, imag)]
    tables = [twiddles(stage) for stage in range(STAGES)]

    result = to_complex(model(data, tables))
    reference = np.fft.fft(to_complex(data)) / POINTS
    if np.max(np.abs(result - reference)) > 16:
        raise RuntimeError("fixed-point fft model is far from the floating-point transform")

    lines = header("k_fft", "256-point radix-2 complex fft, cmpy butterflies scaled by 1/2 per stage, bit-reversed load")
    lines += [".config check=k_fft", f".config seed={seed}", ".thread 0, start", "", ".data"]
    lines += data_block("input", IN_ADDR, ".word", data)
    for stage in range(1, STAGES):
        lines += data_block(f"twiddle{stage}", twiddle_address(stage), ".word", tables[stage])
    lines += ["", ".text", ".org 0x100", "start:"]
    lines += [
        f"  li r1, {IN_ADDR:#x}",
        f"  li r2, {WORK_ADDR:#x}",
        f"  movi r3, {1 << (16 - BITS - 2)}",
        "  tfrcr m0, r3",
        "  movi r29, 1",
        f"  li r30, {UNITY:#x}",
        "",
        "  // bit-reversed copy into the work buffer",
        "  tfr r3, r2",
        "  memw r4, [r1++m0:brev]",
        f"  loop0 copy, {POINTS - 1}",
        "copy:",
        "  { memw r4, [r1++m0:brev] ; memw [r3++4], r4 } :endloop0",
        "  memw [r3++4], r4",
        "",
        "  // stage 0, twiddle is unity, two butterflies per pass",
        "  tfr r3, r2",
        f"  loop0 first, {POINTS // 4}",
        "first:",
        "  { memd r4, [r3+0] ; memd r6, [r3+8] }",
        "  { combine r8, r6, r4 ; combine r10, r7, r5 }",
        "  { cmpy r12, r10, r30 ; cmpy r13, r11, r30 }",
        "  { vasr.h r8, r8, r29 ; vasr.h r12, r12, r29 }",
        "  { vadd.h r14, r8, r12 ; vsub.h r16, r8, r12 }",
        "  { combine r18, r16, r14 ; combine r20, r17, r15 }",
        "  { memd [r3+8], r20 ; memd [r3++16], r18 } :endloop0",
    ]
    for stage in range(1, STAGES):
        lines += stage_code(stage)
    lines += ["  wait"]
    return "\n".join(lines) + "\n"


def check(initial: Memory, final: Memory, config):
    data = initial.words(IN_ADDR, POINTS)
    tables = [None] + [initial.words(twiddle_address(stage), 1 << stage) for stage in range(1, STAGES)]
    expected = model(data, tables)
    mismatches = []
    compare("fft X", expected, final.words(WORK_ADDR, POINTS), mismatches)
    return mismatches
