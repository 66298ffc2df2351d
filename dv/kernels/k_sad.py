import numpy as np

from common import Memory, compare, data_block, header

BLOCK = 8
STEPS_X = 8
STEPS_Y = 4
STRIDE = 24
ROWS = BLOCK + STEPS_Y - 1
BASE = 0x15000
CUR_OFFSET = 0x000
REF_OFFSET = 0x100
SAD_OFFSET = 0x300
MIN_OFFSET = SAD_OFFSET + 4 * STEPS_X * STEPS_Y


def model(current, reference):
    sads = []
    for dy in range(STEPS_Y):
        for dx in range(STEPS_X):
            window = reference[dy:dy + BLOCK, dx:dx + BLOCK]
            sads.append(int(np.abs(current - window).sum()))
    return sads, min(sads)


def generate(seed):
    rng = np.random.default_rng(seed)
    reference = rng.integers(0, 256, (ROWS, STRIDE))
    current = np.clip(reference[2:2 + BLOCK, 5:5 + BLOCK] + rng.integers(-6, 7, (BLOCK, BLOCK)), 0, 255)

    lines = header("k_sad", "8x8 sad block matching over 8 x 4 displacements, SPXK5 paper, equation 4")
    lines += [".config check=k_sad", f".config seed={seed}", ".thread 0, start", "", ".data"]
    lines += data_block("current", BASE + CUR_OFFSET, ".byte", current.flatten(), per_line=BLOCK)
    lines += data_block("reference", BASE + REF_OFFSET, ".byte", reference.flatten(), per_line=STRIDE)
    offsets = [STRIDE * row for row in range(BLOCK)]
    lines += ["", ".text", ".org 0x100", "start:"]
    lines += f"""  li r31, {BASE:#x}

  // current block in r0 to r15
  {{ memd r0, [r31+0] ; memd r2, [r31+8] }}
  {{ memd r4, [r31+16] ; memd r6, [r31+24] }}
  {{ memd r8, [r31+32] ; memd r10, [r31+40] }}
  {{ memd r12, [r31+48] ; memd r14, [r31+56] }}
  addi r28, r31, {REF_OFFSET}
  addi r29, r31, {SAD_OFFSET}
  movi r30, -1

  // one displacement per pass, reference rows loaded at byte offsets
  loop1 row, {STEPS_Y}
row:
  loop0 candidate, {STEPS_X}
candidate:
  {{ memd r16, [r28+{offsets[0]}] ; memd r18, [r28+{offsets[1]}] }}
  {{ memd r20, [r28+{offsets[2]}] ; memd r22, [r28+{offsets[3]}] ; vrsad r24, r16, r0 ; vrsad r26, r18, r2 }}
  {{ memd r16, [r28+{offsets[4]}] ; memd r18, [r28+{offsets[5]}] ; vrsad r24, r20, r4 :acc ; vrsad r26, r22, r6 :acc }}
  {{ memd r20, [r28+{offsets[6]}] ; memd r22, [r28+{offsets[7]}] ; vrsad r24, r16, r8 :acc ; vrsad r26, r18, r10 :acc }}
  {{ vrsad r24, r20, r12 :acc ; vrsad r26, r22, r14 :acc ; addi r28, r28, 1 }}
  add r31, r24, r26
  {{ memw [r29++4], r31 ; minu r30, r30, r31 }} :endloop0
  addi r28, r28, {STRIDE - STEPS_X} :endloop1

  memw [r29+0], r30
  wait""".split("\n")
    return "\n".join(lines) + "\n"


def check(initial: Memory, final: Memory, config):
    current = initial.bytes(BASE + CUR_OFFSET, BLOCK * BLOCK).reshape(BLOCK, BLOCK)
    reference = initial.bytes(BASE + REF_OFFSET, ROWS * STRIDE).reshape(ROWS, STRIDE)
    sads, best = model(current, reference)
    mismatches = []
    compare("sad", sads, final.words(BASE + SAD_OFFSET, len(sads)), mismatches)
    compare("sad minimum", [best], final.words(BASE + MIN_OFFSET, 1), mismatches)
    return mismatches
