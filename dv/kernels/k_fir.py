import numpy as np

from common import Memory, compare, data_block, header, q15, sat

THREADS = 4
TAPS = 32
OUTPUTS = 256
GROUP = 4
PAIRS = TAPS // 2
BASE = 0x10000
THREAD_STRIDE = 0x1000
COEF_OFFSET = 0x000
X_OFFSET = 0x100
Y_OFFSET = 0x400
# the last group preloads the windows of a group that never runs
X_PAD = 8


def thread_base(tid):
    return BASE + THREAD_STRIDE * tid


def model(coefs, samples):
    # vfir :frac :sat, taps taken from the top pair down as the program does
    outputs = []
    for n in range(OUTPUTS):
        acc = 0
        for pair in reversed(range(PAIRS)):
            k = 2 * pair
            products = int(samples[n + k]) * int(coefs[k]) + int(samples[n + k + 1]) * int(coefs[k + 1])
            acc = sat(acc + 2 * products, 32)
        outputs.append(acc)
    return outputs


def lowpass(taps, cutoff):
    index = np.arange(taps) - (taps - 1) / 2
    return np.sinc(2 * cutoff * index) * 2 * cutoff * np.hamming(taps)


def thread_data(rng, tid):
    coefs = q15(lowpass(TAPS, 0.1 + 0.05 * tid) * 0.95)
    count = OUTPUTS + TAPS - 1
    if tid == 3:
        # full-scale square wave drives the sums into saturation
        samples = np.where((np.arange(count) // 24) % 2, -32768, 32767)
        samples = samples + rng.integers(-200, 200, count)
        samples = np.clip(samples, -32768, 32767)
        coefs = q15(lowpass(TAPS, 0.05) * 1.6)
    else:
        samples = q15(rng.uniform(-0.5, 0.5, count))
    return coefs, samples


def mac_packet(pair):
    x0_window, x1_window = ("r20", "r22") if pair % 2 == 0 else ("r22", "r20")
    flags = " :acc :frac :sat" if pair != PAIRS - 1 else " :frac :sat"
    body = [f"vfir r16, {x0_window}, r{pair}{flags}", f"vfir r18, {x1_window}, r{pair}{flags}"]
    if pair >= 2:
        body.append(f"memd {x1_window}, [r24++m0]")
    elif pair == 1:
        body.append(f"memd {x1_window}, [r24++{2 * (TAPS + GROUP)}]")
    else:
        body.append("memd r20, [r24++-8]")
        body.append("memd r22, [r25++8]")
    return "  { " + " ; ".join(body) + " }"


def generate(seed):
    rng = np.random.default_rng(seed)
    lines = header("k_fir", "32-tap fir, four threads on disjoint data, vfir with shared coefficient words")
    lines += [f".config check=k_fir", f".config seed={seed}"]
    lines += [f".thread {tid}, start" for tid in range(THREADS)]

    lines += ["", ".data"]
    for tid in range(THREADS):
        coefs, samples = thread_data(rng, tid)
        base = thread_base(tid)
        padded = np.concatenate([samples, np.zeros(X_PAD - 3, dtype=np.int64)])
        lines += data_block(f"coef{tid}", base + COEF_OFFSET, ".half", coefs)
        lines += data_block(f"samples{tid}", base + X_OFFSET, ".half", padded)

    lines += ["", ".text", ".org 0x100", "start:"]
    lines += [
        "  // thread data block",
        "  tfrrc r27, tid",
        "  slli r27, r27, 12",
        f"  li r28, {BASE:#x}",
        "  add r27, r27, r28",
        "  movi r28, -4",
        "  tfrcr m0, r28",
        "",
        "  // coefficients stay in r0 to r15",
    ]
    for word in range(0, PAIRS, 4):
        lines.append(f"  {{ memd r{word}, [r27+{4 * word}] ; memd r{word + 2}, [r27+{4 * word + 8}] }}")
    lines += [
        "",
        "  // first two sample windows",
        f"  addi r24, r27, {X_OFFSET + 4 * (PAIRS - 2)}",
        f"  addi r25, r27, {X_OFFSET + 4 * (PAIRS - 1) + 8}",
        f"  addi r26, r27, {Y_OFFSET}",
        f"  {{ memd r20, [r27+{X_OFFSET + 4 * PAIRS}] ; memd r22, [r25+-8] }}",
        "",
        "  // four outputs per pass, x0 on n and n+1, x1 on n+2 and n+3",
        f"  loop0 group, {OUTPUTS // GROUP}",
        "group:",
    ]
    lines += [mac_packet(pair) for pair in reversed(range(PAIRS))]
    lines += [
        "  { memd [r26+8], r18 ; memd [r26++16], r16 } :endloop0",
        "  wait",
    ]
    return "\n".join(lines) + "\n"


def check(initial: Memory, final: Memory, config):
    mismatches = []
    for tid in range(THREADS):
        base = thread_base(tid)
        coefs = initial.halves(base + COEF_OFFSET, TAPS)
        samples = initial.halves(base + X_OFFSET, OUTPUTS + TAPS - 1)
        expected = model(coefs, samples)
        actual = final.words(base + Y_OFFSET, OUTPUTS, signed=True)
        compare(f"fir thread {tid} y", expected, actual, mismatches)
    return mismatches
