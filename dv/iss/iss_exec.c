#include <string.h>

#include "eel_iss.h"

typedef struct {
  int gpr_en[NUM_GPRS + 4];
  uint32_t gpr[NUM_GPRS + 4];
  int pred_en[NUM_PREDS];
  uint8_t pred[NUM_PREDS];
  int cr_en[NUM_CRS];
  uint32_t cr[NUM_CRS];
  int st_en[2];
  uint32_t st_addr[2];
  int st_size[2];
  uint64_t st_data[2];
  int sat;
} commit_t;

typedef struct {
  machine_t *m;
  int tid;
  const thread_t *old;
  thread_t *now;
  commit_t *c;
  uint8_t newp[NUM_PREDS];
  int newp_valid[NUM_PREDS];
} ctx_t;

static const int cr_of_id[4] = {CR_M0, CR_M1, CR_CS0, CR_CS1};

/* memory */

static uint8_t *mem_ptr(machine_t *m, uint32_t addr, int size, int *target) {
  uint64_t end = (uint64_t)addr + (uint64_t)size;
  if (end <= TCM_BASE + (uint64_t)TCM_BYTES) {
    *target = 1;
    return m->tcm + (addr - TCM_BASE);
  }
  if (addr >= L2_BASE && end <= (uint64_t)L2_BASE + L2_BYTES) {
    *target = 2;
    return m->l2 + (addr - L2_BASE);
  }
  *target = 0;
  return NULL;
}

static uint64_t mem_read(machine_t *m, uint32_t addr, int size) {
  int target;
  uint8_t *p = mem_ptr(m, addr, size, &target);
  uint64_t v = 0;
  for (int i = 0; i < size; i++) v |= (uint64_t)p[i] << (8 * i);
  return v;
}

static void mem_write(machine_t *m, uint32_t addr, int size, uint64_t v) {
  int target;
  uint8_t *p = mem_ptr(m, addr, size, &target);
  for (int i = 0; i < size; i++) p[i] = (uint8_t)(v >> (8 * i));
}

/* writes into the next state and the commit record */

static void wr_gpr(ctx_t *x, int id, uint32_t v) {
  id &= 31;
  x->now->r[id] = v;
  x->c->gpr_en[id] = 1;
  x->c->gpr[id] = v;
}

static void wr_pair(ctx_t *x, int id, uint64_t v) {
  wr_gpr(x, id, (uint32_t)v);
  wr_gpr(x, id + 1, (uint32_t)(v >> 32));
}

static void wr_pred(ctx_t *x, int p, uint8_t v) {
  x->now->p[p] = v;
  x->c->pred_en[p] = 1;
  x->c->pred[p] = v;
}

static uint32_t cr_mask(int num) {
  switch (num) {
    case CR_USR: return 0x1;
    case CR_EVB: return ~0x7Fu;
    case CR_STATUS: return 0x1;
    case CR_SCHED: return 0xF;
    default: return ~0u;
  }
}

static void wr_cr(ctx_t *x, int num, uint32_t v) {
  v &= cr_mask(num);
  if (num == CR_PREDS) {
    for (int p = 0; p < NUM_PREDS; p++) wr_pred(x, p, (uint8_t)(v >> (8 * p)));
    return;
  }
  for (int i = 0; i < 4; i++) {
    if (cr_of_id[i] == num) {
      x->now->cr[num] = v;
      x->c->gpr_en[NUM_GPRS + i] = 1;
      x->c->gpr[NUM_GPRS + i] = v;
      return;
    }
  }
  if (num == CR_SCHED)
    x->m->sched = v;
  else
    x->now->cr[num] = v;
  x->c->cr_en[num] = 1;
  x->c->cr[num] = v;
}

static uint32_t rd_cr(ctx_t *x, int num, uint32_t pc) {
  switch (num) {
    case CR_PREDS:
      return (uint32_t)x->old->p[0] | ((uint32_t)x->old->p[1] << 8) |
             ((uint32_t)x->old->p[2] << 16) | ((uint32_t)x->old->p[3] << 24);
    case CR_PC: return pc;
    case CR_TID: return (uint32_t)x->tid;
    case CR_SCHED: return x->m->sched;
    default: return x->old->cr[num];
  }
}

static uint64_t rd_pair(const thread_t *t, int id) {
  return (uint64_t)t->r[id & 31] | ((uint64_t)t->r[(id + 1) & 31] << 32);
}

static int cond_holds(const ctx_t *x, int cond, int force) {
  if (!(cond & 0x10) && !force) return 1;
  int p = cond & 3;
  uint8_t v = (cond & 4) ? x->newp[p] : x->old->p[p];
  int bit = v & 1;
  return (cond & 8) ? !bit : bit;
}

/* ALU32 */

static int compare(int kind, uint32_t a, uint32_t b) {
  switch (kind) {
    case 0: return a == b;
    case 1: return (int32_t)a > (int32_t)b;
    default: return a > b;
  }
}

static uint32_t alu_value(const ctx_t *x, const insn_t *in) {
  uint32_t a = x->old->r[in->rs], b = x->old->r[in->rt];
  switch (in->op) {
    case 1: return a + b;
    case 2: return a - b;
    case 3: return a & b;
    case 4: return a | b;
    case 5: return a ^ b;
    case 6: return a & ~b;
    case 7: return a << (b & 31);
    case 8: return a >> (b & 31);
    case 9: return (uint32_t)((int32_t)a >> (b & 31));
    case 10: return (int32_t)a < (int32_t)b ? a : b;
    case 11: return (int32_t)a > (int32_t)b ? a : b;
    case 12: return a < b ? a : b;
    case 13: return a > b ? a : b;
    case 17: return cond_holds(x, in->cond, 1) ? a : b;
    case 19: return a;
    case 24: return sext(a, 8);
    case 25: return sext(a, 16);
    case 26: return a & 0xFF;
    default: return a & 0xFFFF;
  }
}

static void exec_alu(ctx_t *x, const insn_t *in) {
  if (!cond_holds(x, in->cond, 0)) return;
  const thread_t *o = x->old;
  switch (in->op) {
    case 14: case 15: case 16:
      wr_pred(x, in->rd & 3, compare(in->op - 14, o->r[in->rs], o->r[in->rt]) ? 0xFF : 0x00);
      break;
    case 18:
      wr_pair(x, in->rd, ((uint64_t)o->r[in->rs] << 32) | o->r[in->rt]);
      break;
    case 20: wr_pred(x, in->rd & 3, o->p[in->rs & 3] & o->p[in->rt & 3]); break;
    case 21: wr_pred(x, in->rd & 3, o->p[in->rs & 3] | o->p[in->rt & 3]); break;
    case 22: wr_pred(x, in->rd & 3, o->p[in->rs & 3] ^ o->p[in->rt & 3]); break;
    case 23: wr_pred(x, in->rd & 3, (uint8_t)~o->p[in->rs & 3]); break;
    default: wr_gpr(x, in->rd, alu_value(x, in)); break;
  }
}

static void exec_alui(ctx_t *x, const insn_t *in) {
  uint32_t a = x->old->r[in->rs], imm = (uint32_t)in->imm;
  switch (in->op) {
    case 0: wr_gpr(x, in->rd, a + imm); break;
    case 1: wr_gpr(x, in->rd, a & imm); break;
    case 2: wr_gpr(x, in->rd, a | imm); break;
    case 3: {
      int amount = imm & 31, kind = (imm >> 5) & 3;
      uint32_t v = kind == 0 ? a << amount : kind == 1 ? a >> amount
                                                       : (uint32_t)((int32_t)a >> amount);
      wr_gpr(x, in->rd, v);
      break;
    }
    default:
      wr_pred(x, in->rd & 3, compare(in->op - 4, a, imm) ? 0xFF : 0x00);
      break;
  }
}

static void exec_movi(ctx_t *x, const insn_t *in) {
  if (in->aux)
    wr_gpr(x, in->rd, (x->old->r[in->rd] & 0xFFFF) | ((uint32_t)in->imm << 16));
  else
    wr_gpr(x, in->rd, (uint32_t)in->imm);
}

/* memory */

static uint32_t bitrev16(uint32_t v) {
  uint32_t r = 0;
  for (int i = 0; i < 16; i++)
    if (v & (1u << i)) r |= 1u << (15 - i);
  return r;
}

static uint32_t circ(uint32_t base, uint32_t m, uint32_t start) {
  int32_t inc = (int16_t)(m >> 16);
  uint32_t length = m & 0xFFFF;
  uint32_t n = base + (uint32_t)inc;
  if (inc >= 0) return n >= start + length ? n - length : n;
  return n < start ? n + length : n;
}

static int log2_size(int size) { return size == 1 ? 0 : size == 2 ? 1 : size == 4 ? 2 : 3; }

/* address and base update of a load or store */
static uint32_t mem_address(const ctx_t *x, const insn_t *in, uint32_t *base_next) {
  const thread_t *o = x->old;
  uint32_t rs = o->r[in->rs];
  int msel = in->x & 1;
  uint32_t m = o->cr[msel ? CR_M1 : CR_M0];
  *base_next = rs;
  switch (in->mode) {
    case AM_IMM: return rs + (uint32_t)in->imm;
    case AM_POSTI: *base_next = rs + (uint32_t)in->imm; return rs;
    case AM_REG: return rs + (o->r[in->x] << log2_size(in->size));
    case AM_POSTM: *base_next = rs + m; return rs;
    case AM_CIRC: *base_next = circ(rs, m, o->cr[msel ? CR_CS1 : CR_CS0]); return rs;
    default: *base_next = rs + m; return (rs & 0xFFFF0000u) | bitrev16(rs & 0xFFFF);
  }
}

static int has_base_update(const insn_t *in) {
  return in->kind != K_MEMOP && in->mode != AM_IMM && in->mode != AM_REG;
}

static uint32_t memop_address(const ctx_t *x, const insn_t *in) {
  return x->old->r[in->rs] + (uint32_t)in->imm;
}

static void exec_load(ctx_t *x, const insn_t *in, uint32_t addr) {
  uint64_t v = mem_read(x->m, addr, in->size);
  switch (in->type) {
    case 0: wr_gpr(x, in->rt, sext((uint32_t)v, 8)); break;
    case 2: wr_gpr(x, in->rt, sext((uint32_t)v, 16)); break;
    case 5: wr_pair(x, in->rt, v); break;
    default: wr_gpr(x, in->rt, (uint32_t)v); break;
  }
}

static void plan_store(ctx_t *x, const insn_t *in, uint32_t addr) {
  int port = in->slot - 2;
  uint64_t v = in->size == 8 ? rd_pair(x->old, in->rt) : x->old->r[in->rt];
  if (in->size < 8) v &= (1ull << (8 * in->size)) - 1;
  x->c->st_en[port] = 1;
  x->c->st_addr[port] = addr;
  x->c->st_size[port] = in->size;
  x->c->st_data[port] = v;
}

static void exec_memop(ctx_t *x, const insn_t *in) {
  uint32_t addr = memop_address(x, in);
  uint64_t mask = (in->size == 4) ? 0xFFFFFFFFull : (1ull << (8 * in->size)) - 1;
  uint64_t v = mem_read(x->m, addr, in->size);
  uint64_t operand = in->memop_imm ? (uint64_t)in->rt : x->old->r[in->rt];
  switch (in->op) {
    case 0: v = v + operand; break;
    case 1: v = v - operand; break;
    case 2: v = v & operand; break;
    default: v = v | operand; break;
  }
  int port = in->slot - 2;
  x->c->st_en[port] = 1;
  x->c->st_addr[port] = addr;
  x->c->st_size[port] = in->size;
  x->c->st_data[port] = v & mask;
}

/* XU */

static int64_t sat_bits(int64_t v, int bits, int *sat) {
  int64_t high = (int64_t)((1ull << (bits - 1)) - 1), low = -high - 1;
  if (v > high) {
    *sat = 1;
    return high;
  }
  if (v < low) {
    *sat = 1;
    return low;
  }
  return v;
}

static int64_t lane_get(uint64_t v, int i, int bits, int sign) {
  uint64_t mask = bits == 64 ? ~0ull : (1ull << bits) - 1;
  uint64_t u = (v >> (i * bits)) & mask;
  if (sign && bits < 64 && (u >> (bits - 1)) & 1) u |= ~mask;
  return (int64_t)u;
}

static uint64_t lane_put(uint64_t v, int i, int bits, uint64_t value) {
  uint64_t mask = bits == 64 ? ~0ull : (1ull << bits) - 1;
  v &= ~(mask << (i * bits));
  return v | ((value & mask) << (i * bits));
}

static int16_t half(uint64_t v, int i) { return (int16_t)(v >> (16 * i)); }

static int32_t word(uint64_t v, int i) { return (int32_t)(v >> (32 * i)); }

static uint64_t xu_lanes(int op, uint64_t a, uint64_t b, uint32_t shift, int z, int sat_en,
                         int *sat) {
  int bits = 8 << z, lanes = 64 / bits;
  uint64_t r = 0;
  for (int i = 0; i < lanes; i++) {
    int64_t sa = lane_get(a, i, bits, 1), sb = lane_get(b, i, bits, 1);
    uint64_t ua = (uint64_t)lane_get(a, i, bits, 0), ub = (uint64_t)lane_get(b, i, bits, 0);
    int amount = (int)(shift & (uint32_t)(bits - 1));
    uint64_t v;
    switch (op) {
      case 0:
      case 1: {
        __int128 s = op == 0 ? (__int128)sa + sb : (__int128)sa - sb;
        if (sat_en) {
          __int128 high = (((__int128)1) << (bits - 1)) - 1, low = -high - 1;
          if (s > high) { s = high; *sat = 1; }
          if (s < low) { s = low; *sat = 1; }
        }
        v = (uint64_t)s;
        break;
      }
      case 2: v = (uint64_t)(sa > sb ? sa : sb); break;
      case 3: v = (uint64_t)(sa < sb ? sa : sb); break;
      case 4: v = ua > ub ? ua : ub; break;
      case 5: v = ua < ub ? ua : ub; break;
      case 9: v = ua << amount; break;
      case 10: v = (uint64_t)(sa >> amount); break;
      default: v = ua >> amount; break;
    }
    r = lane_put(r, i, bits, v);
  }
  return r;
}

static uint8_t xu_vcmp(int op, uint64_t a, uint64_t b, int z) {
  int bytes = 1 << z;
  uint8_t r = 0;
  for (int i = 0; i < 8; i++) {
    int lane = i / bytes, bits = 8 * bytes;
    int64_t sa = lane_get(a, lane, bits, 1), sb = lane_get(b, lane, bits, 1);
    uint64_t ua = (uint64_t)lane_get(a, lane, bits, 0), ub = (uint64_t)lane_get(b, lane, bits, 0);
    int res = op == 6 ? ua == ub : op == 7 ? sa > sb : ua > ub;
    if (res) r |= (uint8_t)(1u << i);
  }
  return r;
}

static uint16_t round_high(int64_t p, int frac, int rnd, int sat_en, int *sat) {
  if (frac) p *= 2;
  if (rnd) p += 0x8000;
  if (sat_en) p = sat_bits(p, 32, sat);
  return (uint16_t)((uint64_t)p >> 16);
}

static int16_t lms_round(int64_t p, int *sat) {
  int64_t q = sat_bits(p * 2 + 0x8000, 32, sat);
  return (int16_t)(q >> 16);
}

static void exec_xu(ctx_t *x, const insn_t *in) {
  const thread_t *o = x->old;
  uint64_t a = rd_pair(o, in->rs), b = rd_pair(o, in->rt), acc = rd_pair(o, in->rd);
  uint32_t rs = o->r[in->rs], rt = o->r[in->rt], rd = o->r[in->rd];
  int aux = in->aux, z = aux & 3, sat = 0;
  int frac = (aux >> 1) & 1, low = aux & 1, sat_en = (aux >> 2) & 1;

  switch (in->op) {
    case 0: case 1: case 2: case 3: case 4: case 5:
      wr_pair(x, in->rd, xu_lanes(in->op, a, b, 0, z, in->op <= 1 && sat_en, &sat));
      break;
    case 6: case 7: case 8:
      wr_pred(x, in->rd & 3, xu_vcmp(in->op, a, b, z));
      break;
    case 9: case 10: case 11:
      wr_pair(x, in->rd, xu_lanes(in->op, a, 0, rt, z, 0, &sat));
      break;
    case 12: wr_pair(x, in->rd, a & b); break;
    case 13: wr_pair(x, in->rd, a | b); break;
    case 14: wr_pair(x, in->rd, a ^ b); break;
    case 16: {
      uint64_t sum = low ? acc : 0;
      for (int i = 0; i < 4; i++) {
        int64_t p = (int64_t)half(a, i) * half(b, i);
        if (frac) p *= 2;
        sum += (uint64_t)p;
      }
      wr_pair(x, in->rd, sum);
      break;
    }
    case 17: {
      int64_t p[4] = {(int64_t)half(a, 0) * half(rt, 0), (int64_t)half(a, 1) * half(rt, 1),
                      (int64_t)half(a, 1) * half(rt, 0), (int64_t)half(a, 2) * half(rt, 1)};
      uint64_t r = 0;
      for (int lane = 0; lane < 2; lane++) {
        int64_t s = low ? word(acc, lane) : 0;
        s += (frac ? 2 : 1) * (p[2 * lane] + p[2 * lane + 1]);
        if (sat_en) s = sat_bits(s, 32, &sat);
        r |= (uint64_t)(uint32_t)s << (32 * lane);
      }
      wr_pair(x, in->rd, r);
      break;
    }
    case 18: {
      uint64_t r = 0;
      for (int i = 0; i < 4; i++) {
        uint16_t h = round_high((int64_t)half(a, i) * half(b, i), frac, low, sat_en, &sat);
        r |= (uint64_t)h << (16 * i);
      }
      wr_pair(x, in->rd, r);
      break;
    }
    case 19: {
      uint64_t r = 0;
      for (int i = 0; i < 2; i++) {
        int64_t p = (int64_t)word(a, i) * half(rt, i);
        if (frac) p *= 2;
        if (low) p += 0x8000;
        if (sat_en) p = sat_bits(p, 48, &sat);
        r |= (((uint64_t)p >> 16) & 0xFFFFFFFFull) << (32 * i);
      }
      wr_pair(x, in->rd, r);
      break;
    }
    case 20: {
      uint64_t p = (aux & 8) ? (uint64_t)rs * rt : (uint64_t)((int64_t)(int32_t)rs * (int32_t)rt);
      wr_pair(x, in->rd, (low ? acc : 0) + p);
      break;
    }
    case 21:
      wr_gpr(x, in->rd, rs * rt);
      break;
    case 22: {
      int64_t ca = half(rs, 0), cb = half(rs, 1), cc = half(rt, 0), cd = half(rt, 1);
      int64_t re = low ? ca * cc + cb * cd : ca * cc - cb * cd;
      int64_t im = low ? cb * cc - ca * cd : ca * cd + cb * cc;
      uint16_t r_re = round_high(re, 1, 1, 1, &sat);
      uint16_t r_im = round_high(im, 1, 1, 1, &sat);
      wr_gpr(x, in->rd, ((uint32_t)r_im << 16) | r_re);
      break;
    }
    case 23: {
      uint32_t r = 0;
      for (int i = 0; i < 2; i++) {
        int64_t p = (int64_t)half(rs, 0) * half(rt, i);
        int64_t s = sat_bits((int64_t)half(rd, i) + lms_round(p, &sat), 16, &sat);
        r |= (uint32_t)(uint16_t)s << (16 * i);
      }
      wr_gpr(x, in->rd, r);
      break;
    }
    case 24: {
      uint64_t sum = low ? acc : 0;
      for (int i = 0; i < 8; i++) {
        int da = (int)((a >> (8 * i)) & 0xFF), db = (int)((b >> (8 * i)) & 0xFF);
        sum += (uint64_t)(da > db ? da - db : db - da);
      }
      wr_pair(x, in->rd, sum);
      break;
    }
    default: {
      int64_t pm0 = half(rs, 0), pm1 = half(rs, 1), bm = half(rt, 0);
      int64_t sums[4] = {pm0 + bm, pm1 - bm, pm0 - bm, pm1 + bm};
      for (int i = 0; i < 4; i++)
        sums[i] = sat_en ? sat_bits(sums[i], 16, &sat) : (int64_t)(int16_t)sums[i];
      int s0 = sums[1] > sums[0], s1 = sums[3] > sums[2];
      int64_t h0 = s0 ? sums[1] : sums[0], h1 = s1 ? sums[3] : sums[2];
      wr_gpr(x, in->rd, ((uint32_t)(uint16_t)h1 << 16) | (uint16_t)h0);
      wr_cr(x, CR_HIST, (o->cr[CR_HIST] << 2) | ((uint32_t)s1 << 1) | (uint32_t)s0);
      break;
    }
  }
  if (sat) x->c->sat = 1;
}

/* commit log */

static const char *cr_name(int num) {
  static const char *names[NUM_CRS] = {"sa0", "lc0", "sa1", "lc1", NULL, NULL, NULL,
                                       "usr", NULL, NULL, "hist", NULL, "elr", "ssr",
                                       "cause", "evb", "status", "sched", NULL};
  return names[num];
}

static void print_commit(FILE *log, int tid, uint32_t pc, const commit_t *c, uint32_t next) {
  static const char *ids[4] = {"m0", "m1", "cs0", "cs1"};
  static const char store_size[9] = {0, 'b', 'h', 0, 'w', 0, 0, 0, 'd'};
  fprintf(log, "T%d %08x C", tid, pc);
  for (int i = 0; i < NUM_GPRS; i++)
    if (c->gpr_en[i]) fprintf(log, " r%d=%08x", i, c->gpr[i]);
  for (int i = 0; i < 4; i++)
    if (c->gpr_en[NUM_GPRS + i]) fprintf(log, " %s=%08x", ids[i], c->gpr[NUM_GPRS + i]);
  for (int p = 0; p < NUM_PREDS; p++)
    if (c->pred_en[p]) fprintf(log, " p%d=%02x", p, c->pred[p]);
  for (int n = 0; n < NUM_CRS; n++)
    if (c->cr_en[n]) fprintf(log, " %s=%08x", cr_name(n), c->cr[n]);
  for (int port = 0; port < 2; port++) {
    if (!c->st_en[port]) continue;
    int size = c->st_size[port];
    fprintf(log, " [%08x]%c=%0*llx", c->st_addr[port], store_size[size], 2 * size,
            (unsigned long long)c->st_data[port]);
  }
  fprintf(log, " -> %08x\n", next);
}

static void take_exception(machine_t *m, int tid, uint32_t pc, uint32_t cause, uint32_t vector,
                           uint32_t elr, FILE *log) {
  thread_t *t = &m->thread[tid];
  t->cr[CR_ELR] = elr;
  t->cr[CR_SSR] = t->cr[CR_STATUS];
  t->cr[CR_STATUS] &= ~1u;
  t->cr[CR_CAUSE] = cause;
  t->pc = t->cr[CR_EVB] + vector;
  fprintf(log, "T%d %08x X %04x -> %08x\n", tid, pc, cause, t->pc);
}

void take_interrupt(machine_t *m, int tid, int line, FILE *log) {
  uint32_t pc = m->thread[tid].pc;
  take_exception(m, tid, pc, CAUSE_IRQ + (uint32_t)line, VEC_IRQ, pc, log);
}

/* runs one packet of a thread; returns 1 when the thread ends with wait */
int step_thread(machine_t *m, int tid, FILE *log) {
  thread_t *t = &m->thread[tid];
  packet_t pkt;
  uint32_t pc = t->pc;

  decode_packet(m, pc, &pkt);
  check_packet(&pkt);
  uint32_t seq = pc + 4u * (uint32_t)pkt.words;

  if (pkt.fetch_err) {
    take_exception(m, tid, pc, CAUSE_FETCH_ERR, VEC_FETCH_ERR, pc, log);
    return 0;
  }
  if (pkt.illegal) {
    take_exception(m, tid, pc, CAUSE_ILLEGAL, VEC_ILLEGAL, pc, log);
    return 0;
  }

  thread_t old = *t;
  commit_t c;
  memset(&c, 0, sizeof(c));
  ctx_t x = {.m = m, .tid = tid, .old = &old, .now = t, .c = &c};

  /* .new values, each from its producer when that is enabled by a predicate before the packet */
  memcpy(x.newp, old.p, sizeof(x.newp));
  for (int i = 0; i < pkt.count; i++) {
    const insn_t *in = &pkt.insn[i];
    int p = -1, result = 0;
    if (in->kind == K_ALU && in->op >= 14 && in->op <= 16) {
      p = in->rd & 3;
      result = compare(in->op - 14, old.r[in->rs], old.r[in->rt]);
    } else if (in->kind == K_ALUI && in->op >= 4 && in->op <= 6) {
      p = in->rd & 3;
      result = compare(in->op - 4, old.r[in->rs], (uint32_t)in->imm);
    } else if (in->kind == K_FLOW && in->op == FL_CMPJ) {
      p = in->rd;
      result = compare(in->aux, old.r[in->rs], old.r[in->rt]);
    }
    if (p >= 0 && cond_holds(&x, in->cond & ~4, 0)) x.newp[p] = result ? 0xFF : 0x00;
  }

  /* faults in priority order */
  for (int i = 0; i < pkt.count; i++) {
    const insn_t *in = &pkt.insn[i];
    if (in->kind == K_FLOW && in->op == FL_TRAP) {
      take_exception(m, tid, pc, CAUSE_TRAP | ((uint32_t)in->x << 8), VEC_TRAP, seq, log);
      return 0;
    }
  }
  uint32_t addr[NUM_SLOTS] = {0};
  int active[NUM_SLOTS] = {0};
  int misaligned = 0, unmapped = 0;
  for (int i = 0; i < pkt.count; i++) {
    const insn_t *in = &pkt.insn[i];
    uint32_t base_next;
    if (!insn_is_mem_access(in) || !cond_holds(&x, in->cond, 0)) continue;
    active[i] = 1;
    addr[i] = in->kind == K_MEMOP ? memop_address(&x, in) : mem_address(&x, in, &base_next);
    if (in->size != 8 && (addr[i] & (uint32_t)(in->size - 1))) misaligned = 1;
    int target;
    if (!mem_ptr(m, addr[i], in->size, &target) || (in->kind == K_MEMOP && target != 1))
      unmapped = 1;
  }
  if (misaligned) {
    take_exception(m, tid, pc, CAUSE_MISALIGN, VEC_MISALIGN, pc, log);
    return 0;
  }
  if (unmapped) {
    take_exception(m, tid, pc, CAUSE_DATA_ERR, VEC_DATA_ERR, pc, log);
    return 0;
  }

  /* execute every slot against the state before the packet */
  int taken = 0, waits = 0;
  uint32_t target_pc = 0;
  for (int i = 0; i < pkt.count; i++) {
    const insn_t *in = &pkt.insn[i];
    switch (in->kind) {
      case K_ALU: exec_alu(&x, in); break;
      case K_ALUI: exec_alui(&x, in); break;
      case K_MOVI: exec_movi(&x, in); break;
      case K_LOAD:
      case K_STORE:
        if (active[i]) {
          uint32_t base_next;
          mem_address(&x, in, &base_next);
          if (in->kind == K_LOAD)
            exec_load(&x, in, addr[i]);
          else
            plan_store(&x, in, addr[i]);
          if (has_base_update(in)) wr_gpr(&x, in->rs, base_next);
        }
        break;
      case K_MEMOP: exec_memop(&x, in); break;
      case K_XU: exec_xu(&x, in); break;
      case K_FLOW:
        switch (in->op) {
          case FL_JUMP:
          case FL_CALL:
          case FL_JUMPR:
          case FL_CALLR:
            if (!cond_holds(&x, in->cond, 0)) break;
            taken = 1;
            target_pc = (in->op <= FL_CALL) ? pc + (uint32_t)in->imm : old.r[in->rs] & ~3u;
            if (in->op == FL_CALL || in->op == FL_CALLR) wr_gpr(&x, 31, seq);
            break;
          case FL_CMPJ: {
            int result = compare(in->aux, old.r[in->rs], old.r[in->rt]);
            wr_pred(&x, in->rd, result ? 0xFF : 0x00);
            if (result) {
              taken = 1;
              target_pc = pc + (uint32_t)in->imm;
            }
            break;
          }
          case FL_LOOP:
            wr_cr(&x, in->level ? CR_SA1 : CR_SA0, pc + (uint32_t)in->imm);
            wr_cr(&x, in->level ? CR_LC1 : CR_LC0,
                  in->regcount ? old.r[in->x & 31] : (uint32_t)in->x);
            break;
          case FL_RTE:
            taken = 1;
            target_pc = old.cr[CR_ELR];
            wr_cr(&x, CR_STATUS, old.cr[CR_SSR]);
            break;
          case FL_WAIT:
            waits = 1;
            break;
          case FL_TFRCR:
            wr_cr(&x, in->rd, old.r[in->rs]);
            break;
          case FL_TFRRC:
            wr_gpr(&x, in->rd, rd_cr(&x, in->rs, pc));
            break;
          default:
            break;
        }
        break;
      default:
        break;
    }
  }

  /* stores after every load, port 0 first */
  for (int port = 0; port < 2; port++)
    if (c.st_en[port]) mem_write(m, c.st_addr[port], c.st_size[port], c.st_data[port]);

  if (c.sat) {
    t->cr[CR_USR] |= 1;
    c.cr_en[CR_USR] = 1;
    c.cr[CR_USR] = t->cr[CR_USR];
  }

  /* hardware loops */
  uint32_t next = seq;
  if (taken) {
    next = target_pc;
  } else {
    int back = 0;
    if (pkt.loop_end & 1) {
      if (old.cr[CR_LC0] > 1) {
        wr_cr(&x, CR_LC0, old.cr[CR_LC0] - 1);
        next = old.cr[CR_SA0];
        back = 1;
      } else {
        wr_cr(&x, CR_LC0, 0);
      }
    }
    if ((pkt.loop_end & 2) && !back) {
      if (old.cr[CR_LC1] > 1) {
        wr_cr(&x, CR_LC1, old.cr[CR_LC1] - 1);
        next = old.cr[CR_SA1];
      } else {
        wr_cr(&x, CR_LC1, 0);
      }
    }
  }
  t->pc = next;
  print_commit(log, tid, pc, &c, next);
  return waits;
}
