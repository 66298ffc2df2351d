import numpy as np

from common import Memory, compare, data_block, header, q15, s16, s32, sat

TAPS = 16
SAMPLES = 64
MU = 6554
BASE = 0x14000
X_OFFSET = 0x000
D_OFFSET = 0x200
Y_OFFSET = 0x300
E_OFFSET = 0x400
W_OFFSET = 0x500
W_INIT_OFFSET = 0x600


def round_product(product):
    return sat((product << 1) + 0x8000, 32) >> 16


def model(weights, samples, desired):
    # weights are kept in reverse tap order, so weights[k] multiplies x(i - 15 + k)
    weights = [int(value) for value in weights]
    outputs, errors = [], []
    for i in range(SAMPLES):
        window = [int(value) for value in samples[i:i + TAPS]]
        acc = sum(2 * w * x for w, x in zip(weights, window))
        y = s32(acc >> 16)
        error = s16(s32(s32(int(desired[i]) - y) * MU) >> 15)
        weights = [sat(w + round_product(error * x), 16) for w, x in zip(weights, window)]
        outputs.append(y)
        errors.append(error)
    return outputs, errors, weights


def generate(seed):
    rng = np.random.default_rng(seed)
    history = np.zeros(TAPS - 1, dtype=np.int64)
    samples = np.concatenate([history, q15(rng.uniform(-0.5, 0.5, SAMPLES))])
    unknown = rng.uniform(-0.3, 0.3, TAPS) * np.exp(-np.arange(TAPS) / 4)
    desired = np.convolve(samples / 32768, unknown)[TAPS - 1:TAPS - 1 + SAMPLES]
    desired = q15(desired + rng.normal(0, 0.002, SAMPLES))
    weights = q15(rng.uniform(-0.05, 0.05, TAPS))

    lines = header("k_lms", "16-tap lms adaptive filter, lmsmac coefficient update after the SPXK5 paper, equations 1 to 3")
    lines += [".config check=k_lms", f".config seed={seed}", ".thread 0, start", "", ".data"]
    lines += data_block("samples", BASE + X_OFFSET, ".half", samples)
    lines += data_block("desired", BASE + D_OFFSET, ".half", desired)
    lines += data_block("weights_init", BASE + W_INIT_OFFSET, ".half", weights)
    lines += ["", ".text", ".org 0x100", "start:"]
    lines += f"""  li r23, {BASE:#x}
  li r28, {MU}
  movi r29, 16

  // weights in r0 to r7, last tap first
  {{ memd r0, [r23+{W_INIT_OFFSET}] ; memd r2, [r23+{W_INIT_OFFSET + 8}] }}
  {{ memd r4, [r23+{W_INIT_OFFSET + 16}] ; memd r6, [r23+{W_INIT_OFFSET + 24}] }}
  addi r24, r23, {X_OFFSET}
  addi r25, r23, {D_OFFSET}
  addi r26, r23, {Y_OFFSET}
  addi r27, r23, {E_OFFSET}

  loop0 sample, {SAMPLES}
sample:
  // filter output
  {{ memd r8, [r24+0] ; memd r10, [r24+8] }}
  {{ memd r12, [r24+16] ; memd r14, [r24+24] ; addi r24, r24, 2 }}
  {{ memh r20, [r25++2] ; vdmpy r16, r8, r0 :frac ; vdmpy r18, r10, r2 :frac }}
  {{ vdmpy r16, r12, r4 :acc :frac ; vdmpy r18, r14, r6 :acc :frac }}
  vadd.d r16, r16, r18
  vasr.d r16, r16, r29

  // scaled error
  {{ memw [r26++4], r16 ; sub r20, r20, r16 }}
  mpyi r20, r20, r28
  srai r20, r20, 15

  // coefficient update, two taps per lmsmac
  {{ memh [r27++2], r20 ; lmsmac r0, r20, r8 ; lmsmac r1, r20, r9 }}
  {{ lmsmac r2, r20, r10 ; lmsmac r3, r20, r11 }}
  {{ lmsmac r4, r20, r12 ; lmsmac r5, r20, r13 }}
  {{ lmsmac r6, r20, r14 ; lmsmac r7, r20, r15 }} :endloop0

  {{ memd [r23+{W_OFFSET}], r0 ; memd [r23+{W_OFFSET + 8}], r2 }}
  {{ memd [r23+{W_OFFSET + 16}], r4 ; memd [r23+{W_OFFSET + 24}], r6 }}
  wait""".split("\n")
    return "\n".join(lines) + "\n"


def check(initial: Memory, final: Memory, config):
    samples = initial.halves(BASE + X_OFFSET, SAMPLES + TAPS - 1)
    desired = initial.halves(BASE + D_OFFSET, SAMPLES)
    weights = initial.halves(BASE + W_INIT_OFFSET, TAPS)
    outputs, errors, final_weights = model(weights, samples, desired)
    mismatches = []
    compare("lms y", outputs, final.words(BASE + Y_OFFSET, SAMPLES, signed=True), mismatches)
    compare("lms e", errors, final.halves(BASE + E_OFFSET, SAMPLES), mismatches, bits=16)
    compare("lms w", final_weights, final.halves(BASE + W_OFFSET, TAPS), mismatches, bits=16)
    return mismatches
