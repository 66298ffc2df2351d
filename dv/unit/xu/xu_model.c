#include <stdint.h>

typedef __int128 wide_t;

enum {
  VADD = 0, VSUB, VMAX, VMIN, VMAXU, VMINU, VCMPEQ, VCMPGT, VCMPGTU, VASL, VASR, VLSR,
  AND64, OR64, XOR64, VDMPY = 16, VFIR, VMPYH, VMPYWH, MPY, MPYI, CMPY, LMSMAC, VRSAD, VACS
};

enum {
  ADD = 1, SUB, AND, OR, XOR, ANDN, SLL, SRL, SRA, MIN, MAX, MINU, MAXU, CMPEQ, CMPGT, CMPGTU,
  MUX, COMBINE, TFR, PAND, POR, PXOR, PNOT, SXTB, SXTH, ZXTB, ZXTH, MOVI, MOVHI
};

static int64_t signed_field(uint64_t value, int lsb, int bits) {
  uint64_t field = (value >> lsb) & ((bits == 64) ? ~0ull : ((1ull << bits) - 1));
  if (bits < 64 && (field >> (bits - 1)) & 1) field |= ~0ull << bits;
  return (int64_t)field;
}

static uint64_t unsigned_field(uint64_t value, int lsb, int bits) {
  return (value >> lsb) & ((bits == 64) ? ~0ull : ((1ull << bits) - 1));
}

static uint64_t place(uint64_t word, int lsb, int bits, uint64_t value) {
  uint64_t mask = (bits == 64) ? ~0ull : ((1ull << bits) - 1);
  return (word & ~(mask << lsb)) | ((value & mask) << lsb);
}

static wide_t saturate(wide_t value, int bits, int *changed) {
  wide_t high = ((wide_t)1 << (bits - 1)) - 1;
  wide_t low = -((wide_t)1 << (bits - 1));
  if (value > high) { *changed = 1; return high; }
  if (value < low) { *changed = 1; return low; }
  return value;
}

// verilator builds this file as c++
#ifdef __cplusplus
extern "C" {
#endif

void xu_model(int op, int aux, uint64_t a, uint64_t b, uint64_t c, uint32_t hist,
              uint64_t *result, int *pred, int *ovf, uint32_t *hist_out, int *macs) {
  int lane_bits = 8 << (aux & 3);
  int lanes = 64 / lane_bits;
  int sat = (aux >> 2) & 1;
  uint64_t r = 0;
  int p = 0;
  int flag = 0;
  *hist_out = hist;
  *macs = 0;

  switch (op) {
  case VADD:
  case VSUB:
    for (int i = 0; i < lanes; i++) {
      wide_t x = signed_field(a, i * lane_bits, lane_bits);
      wide_t y = signed_field(b, i * lane_bits, lane_bits);
      wide_t s = (op == VADD) ? x + y : x - y;
      if (sat) s = saturate(s, lane_bits, &flag);
      r = place(r, i * lane_bits, lane_bits, (uint64_t)s);
    }
    break;
  case VMAX:
  case VMIN:
  case VMAXU:
  case VMINU:
    for (int i = 0; i < lanes; i++) {
      int take_a;
      if (op == VMAX || op == VMIN) {
        int64_t x = signed_field(a, i * lane_bits, lane_bits);
        int64_t y = signed_field(b, i * lane_bits, lane_bits);
        take_a = (op == VMAX) ? (x >= y) : (x <= y);
      } else {
        uint64_t x = unsigned_field(a, i * lane_bits, lane_bits);
        uint64_t y = unsigned_field(b, i * lane_bits, lane_bits);
        take_a = (op == VMAXU) ? (x >= y) : (x <= y);
      }
      r = place(r, i * lane_bits, lane_bits, unsigned_field(take_a ? a : b, i * lane_bits, lane_bits));
    }
    break;
  case VCMPEQ:
  case VCMPGT:
  case VCMPGTU:
    for (int byte = 0; byte < 8; byte++) {
      int lsb = (byte * 8 / lane_bits) * lane_bits;
      int hit;
      if (op == VCMPEQ) hit = unsigned_field(a, lsb, lane_bits) == unsigned_field(b, lsb, lane_bits);
      else if (op == VCMPGT) hit = signed_field(a, lsb, lane_bits) > signed_field(b, lsb, lane_bits);
      else hit = unsigned_field(a, lsb, lane_bits) > unsigned_field(b, lsb, lane_bits);
      p |= hit << byte;
    }
    break;
  case VASL:
  case VASR:
  case VLSR: {
    int amount = (int)((uint32_t)b % (uint32_t)lane_bits);
    for (int i = 0; i < lanes; i++) {
      uint64_t v;
      if (op == VASL) v = unsigned_field(a, i * lane_bits, lane_bits) << amount;
      else if (op == VASR) v = (uint64_t)(signed_field(a, i * lane_bits, lane_bits) >> amount);
      else v = unsigned_field(a, i * lane_bits, lane_bits) >> amount;
      r = place(r, i * lane_bits, lane_bits, v);
    }
    break;
  }
  case AND64: r = a & b; break;
  case OR64: r = a | b; break;
  case XOR64: r = a ^ b; break;
  case VDMPY: {
    wide_t sum = (aux & 1) ? (wide_t)(int64_t)c : 0;
    for (int i = 0; i < 4; i++) {
      wide_t prod = (wide_t)signed_field(a, 16 * i, 16) * signed_field(b, 16 * i, 16);
      if (aux & 2) prod *= 2;
      sum += prod;
    }
    r = (uint64_t)sum;
    *macs = 4;
    break;
  }
  case VFIR: {
    int64_t x0 = signed_field(a, 0, 16), x1 = signed_field(a, 16, 16), x2 = signed_field(a, 32, 16);
    int64_t h0 = signed_field(b, 0, 16), h1 = signed_field(b, 16, 16);
    int scale = (aux & 2) ? 2 : 1;
    wide_t w0 = (aux & 1) ? signed_field(c, 0, 32) : 0;
    wide_t w1 = (aux & 1) ? signed_field(c, 32, 32) : 0;
    w0 += (wide_t)scale * (x0 * h0) + (wide_t)scale * (x1 * h1);
    w1 += (wide_t)scale * (x1 * h0) + (wide_t)scale * (x2 * h1);
    if (sat) {
      w0 = saturate(w0, 32, &flag);
      w1 = saturate(w1, 32, &flag);
    }
    r = place(place(0, 0, 32, (uint64_t)w0), 32, 32, (uint64_t)w1);
    *macs = 4;
    break;
  }
  case VMPYH:
    for (int i = 0; i < 4; i++) {
      wide_t f = (wide_t)signed_field(a, 16 * i, 16) * signed_field(b, 16 * i, 16);
      if (aux & 2) f *= 2;
      if (aux & 1) f += 0x8000;
      if (sat) f = saturate(f, 32, &flag);
      r = place(r, 16 * i, 16, (uint64_t)(f >> 16));
    }
    *macs = 4;
    break;
  case VMPYWH:
    for (int i = 0; i < 2; i++) {
      wide_t f = (wide_t)signed_field(a, 32 * i, 32) * signed_field(b, 16 * i, 16);
      if (aux & 2) f *= 2;
      if (aux & 1) f += 0x8000;
      if (sat) f = saturate(f, 48, &flag);
      r = place(r, 32 * i, 32, (uint64_t)(f >> 16));
    }
    *macs = 4;
    break;
  case MPY: {
    wide_t prod;
    if (aux & 8) prod = (wide_t)unsigned_field(a, 0, 32) * (wide_t)unsigned_field(b, 0, 32);
    else prod = (wide_t)signed_field(a, 0, 32) * signed_field(b, 0, 32);
    if (aux & 1) prod += (wide_t)c;
    r = (uint64_t)prod;
    *macs = 4;
    break;
  }
  case MPYI:
    r = unsigned_field((uint64_t)(signed_field(a, 0, 32) * signed_field(b, 0, 32)), 0, 32);
    *macs = 4;
    break;
  case CMPY: {
    wide_t ar = signed_field(a, 0, 16), ai = signed_field(a, 16, 16);
    wide_t br = signed_field(b, 0, 16), bi = signed_field(b, 16, 16);
    wide_t re, im;
    if (aux & 1) {
      re = ar * br + ai * bi;
      im = ai * br - ar * bi;
    } else {
      re = ar * br - ai * bi;
      im = ar * bi + ai * br;
    }
    re = saturate(re * 2 + 0x8000, 32, &flag);
    im = saturate(im * 2 + 0x8000, 32, &flag);
    r = place(place(0, 0, 16, (uint64_t)(re >> 16)), 16, 16, (uint64_t)(im >> 16));
    *macs = 4;
    break;
  }
  case LMSMAC: {
    wide_t err = signed_field(a, 0, 16);
    for (int i = 0; i < 2; i++) {
      wide_t prod = err * signed_field(b, 16 * i, 16);
      wide_t rounded = saturate(prod * 2 + 0x8000, 32, &flag) >> 16;
      wide_t coef = saturate(signed_field(c, 16 * i, 16) + rounded, 16, &flag);
      r = place(r, 16 * i, 16, (uint64_t)coef);
    }
    *macs = 2;
    break;
  }
  case VRSAD: {
    uint64_t sum = (aux & 1) ? c : 0;
    for (int i = 0; i < 8; i++) {
      int64_t d = (int64_t)unsigned_field(a, 8 * i, 8) - (int64_t)unsigned_field(b, 8 * i, 8);
      sum += (uint64_t)(d < 0 ? -d : d);
    }
    r = sum;
    break;
  }
  case VACS: {
    wide_t pm_low = signed_field(a, 0, 16), pm_high = signed_field(a, 16, 16);
    wide_t bm = signed_field(b, 0, 16);
    wide_t m[4] = {pm_low + bm, pm_high - bm, pm_low - bm, pm_high + bm};
    for (int k = 0; k < 4; k++) {
      if (sat) m[k] = saturate(m[k], 16, &flag);
      else m[k] = signed_field((uint64_t)m[k], 0, 16);
    }
    int s0 = m[1] > m[0];
    int s1 = m[3] > m[2];
    r = place(place(0, 0, 16, (uint64_t)(s0 ? m[1] : m[0])), 16, 16, (uint64_t)(s1 ? m[3] : m[2]));
    *hist_out = (hist << 2) | (uint32_t)(s1 << 1) | (uint32_t)s0;
    break;
  }
  default: break;
  }

  *result = r;
  *pred = p;
  *ovf = flag;
}

void alu_model(int op, uint32_t a, uint32_t b, uint32_t imm, uint32_t preds, int ps, int pt,
               int sel, uint64_t *result, int *pred) {
  uint32_t r = 0;
  uint32_t high = 0;
  int p = 0;
  uint32_t pv_s = (preds >> (8 * ps)) & 0xFF;
  uint32_t pv_t = (preds >> (8 * pt)) & 0xFF;
  int sh = b & 31;

  switch (op) {
  case ADD: r = a + b; break;
  case SUB: r = a - b; break;
  case AND: r = a & b; break;
  case OR: r = a | b; break;
  case XOR: r = a ^ b; break;
  case ANDN: r = a & ~b; break;
  case SLL: r = a << sh; break;
  case SRL: r = a >> sh; break;
  case SRA: r = (uint32_t)((int32_t)a >> sh); break;
  case MIN: r = ((int32_t)a < (int32_t)b) ? a : b; break;
  case MAX: r = ((int32_t)a > (int32_t)b) ? a : b; break;
  case MINU: r = (a < b) ? a : b; break;
  case MAXU: r = (a > b) ? a : b; break;
  case CMPEQ: p = (a == b) ? 0xFF : 0; break;
  case CMPGT: p = ((int32_t)a > (int32_t)b) ? 0xFF : 0; break;
  case CMPGTU: p = (a > b) ? 0xFF : 0; break;
  case MUX: r = sel ? a : b; break;
  case COMBINE: r = b; high = a; break;
  case TFR: r = a; break;
  case PAND: p = pv_s & pv_t; break;
  case POR: p = pv_s | pv_t; break;
  case PXOR: p = pv_s ^ pv_t; break;
  case PNOT: p = ~pv_s & 0xFF; break;
  case SXTB: r = (uint32_t)(int32_t)(int8_t)a; break;
  case SXTH: r = (uint32_t)(int32_t)(int16_t)a; break;
  case ZXTB: r = a & 0xFF; break;
  case ZXTH: r = a & 0xFFFF; break;
  case MOVI: r = imm; break;
  case MOVHI: r = (a & 0xFFFF) | (imm << 16); break;
  default: break;
  }

  *result = ((uint64_t)high << 32) | r;
  *pred = p;
}

#ifdef __cplusplus
}
#endif
