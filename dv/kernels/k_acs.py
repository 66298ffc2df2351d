import numpy as np

from common import Memory, compare, data_block, header, hi16, lo16, pack16, s16

STATES = 16
HALF = STATES // 2
STAGES = 32
POLYS = (0o23, 0o35)
AMPLITUDE = 64
BASE = 0x16000
SYM_OFFSET = 0x000
PM_INIT_OFFSET = 0x100
HIST_OFFSET = 0x200
PM_OFFSET = 0x300

# registers that hold the four branch metrics, by the signs of the two symbols
BM_REGS = {(1, 1): "r22", (1, -1): "r23", (-1, -1): "r20", (-1, 1): "r21"}


def parity(value):
    return bin(value).count("1") & 1


def branch_signs(state, bit):
    register = (state << 1) | bit
    return tuple(1 - 2 * parity(register & poly) for poly in POLYS)


def encode(bits):
    state, symbols = 0, []
    for bit in bits:
        symbols.append(branch_signs(state, bit))
        state = ((state << 1) | bit) & (STATES - 1)
    return symbols, state


def model(symbols, metrics):
    # metrics in state order, symbols as (s0, s1) pairs
    metrics = [int(value) for value in metrics]
    history, history_words = 0, []
    for s0, s1 in symbols:
        new = [0] * STATES
        for m in range(HALF):
            sign0, sign1 = branch_signs(m, 0)
            bm = s16(sign0 * s0 + sign1 * s1)
            a0 = s16(metrics[m] + bm)
            b0 = s16(metrics[m + HALF] - bm)
            a1 = s16(metrics[m] - bm)
            b1 = s16(metrics[m + HALF] + bm)
            new[2 * m] = max(a0, b0)
            new[2 * m + 1] = max(a1, b1)
            history = ((history << 2) | (int(b1 > a1) << 1) | int(b0 > a0)) & 0xFFFFFFFF
        metrics = new
        history_words.append(history)
    return history_words, metrics


def interleave(metrics):
    return [pack16(metrics[m], metrics[m + HALF]) for m in range(HALF)]


def deinterleave(words):
    metrics = [0] * STATES
    for m, word in enumerate(words):
        metrics[m] = lo16(word)
        metrics[m + HALF] = hi16(word)
    return metrics


def generate(seed):
    rng = np.random.default_rng(seed)
    bits = list(rng.integers(0, 2, STAGES - 4)) + [0] * 4
    signs, final_state = encode(bits)
    symbols = [tuple(int(np.clip(AMPLITUDE * sign + rng.normal(0, 24), -127, 127)) for sign in pair)
               for pair in signs]
    metrics = [0] + [-1000] * (STATES - 1)
    _, final_metrics = model(symbols, metrics)
    if int(np.argmax(final_metrics)) != final_state:
        raise RuntimeError("noise too strong, the trellis does not end in the encoder state")

    lines = header("k_acs", "viterbi add-compare-select over 16 states, SPXK5 paper, equations 5 and 6, hist read each stage")
    lines += [".config check=k_acs", f".config seed={seed}", ".thread 0, start", "", ".data"]
    lines += data_block("symbols", BASE + SYM_OFFSET, ".word", [pack16(s0, s1) for s0, s1 in symbols])
    lines += data_block("metrics_init", BASE + PM_INIT_OFFSET, ".word", interleave(metrics))
    lines += ["", ".text", ".org 0x100", "start:"]
    lines += [
        f"  li r29, {BASE:#x}",
        "  li r25, 0xffff",
        "  movi r26, 0",
        "  tfrcr hist, r26",
        "",
        "  // word m holds pm(m) low and pm(m + 8) high",
        f"  {{ memd r0, [r29+{PM_INIT_OFFSET}] ; memd r2, [r29+{PM_INIT_OFFSET + 8}] }}",
        f"  {{ memd r4, [r29+{PM_INIT_OFFSET + 16}] ; memd r6, [r29+{PM_INIT_OFFSET + 24}] }}",
        f"  addi r27, r29, {SYM_OFFSET}",
        f"  addi r28, r29, {HIST_OFFSET}",
        "",
        f"  loop0 stage, {STAGES}",
        "stage:",
        "  // branch metrics",
        "  memw r24, [r27++4]",
        "  { sxth r20, r24 ; srai r21, r24, 16 }",
        "  { add r22, r20, r21 ; sub r23, r20, r21 }",
        "  { sub r20, r26, r22 ; sub r21, r26, r23 }",
        "",
        "  // one vacs per packet because each writes hist",
    ]
    for m in range(HALF):
        lines.append(f"  vacs r{8 + m}, r{m}, {BM_REGS[branch_signs(m, 0)]}")
    lines += ["", "  // regroup states 2m and 2m + 1 into the pm(m), pm(m + 8) layout"]
    extras = {0: " ; tfrrc r30, hist", 1: " ; memw [r28++4], r30"}
    for j in range(HALF // 2):
        low, high = 8 + j, 12 + j
        lines.append(f"  {{ zxth r16, r{low} ; slli r17, r{high}, 16 ; srli r18, r{low}, 16 ; andn r19, r{high}, r25 }}")
        end = " :endloop0" if j == HALF // 2 - 1 else ""
        lines.append(f"  {{ or r{2 * j}, r16, r17 ; or r{2 * j + 1}, r18, r19{extras.get(j, '')} }}{end}")
    lines += [
        "",
        f"  {{ memd [r29+{PM_OFFSET}], r0 ; memd [r29+{PM_OFFSET + 8}], r2 }}",
        f"  {{ memd [r29+{PM_OFFSET + 16}], r4 ; memd [r29+{PM_OFFSET + 24}], r6 }}",
        "  wait",
    ]
    return "\n".join(lines) + "\n"


def check(initial: Memory, final: Memory, config):
    words = initial.words(BASE + SYM_OFFSET, STAGES)
    symbols = [(lo16(word), hi16(word)) for word in words]
    metrics = deinterleave(initial.words(BASE + PM_INIT_OFFSET, HALF))
    history, final_metrics = model(symbols, metrics)
    mismatches = []
    compare("acs hist", history, final.words(BASE + HIST_OFFSET, STAGES), mismatches)
    compare("acs pm", interleave(final_metrics), final.words(BASE + PM_OFFSET, HALF), mismatches)
    return mismatches
