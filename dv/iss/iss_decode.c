#include <string.h>

#include "eel_iss.h"

uint32_t sext(uint32_t value, int bits) {
  uint32_t sign = 1u << (bits - 1);
  value &= (sign << 1) - 1;
  return (value ^ sign) - sign;
}

static const int type_size[16] = {1, 1, 2, 2, 4, 8, 0, 0, 1, 2, 4, 8, 0, 0, 0, 0};

static int type_valid(int type) { return type <= 5 || (type >= 8 && type <= 11); }

/* pair kinds of XU operands: 'p' pair, 'r' single register, 'q' predicate */
static const char *xu_operands(int op) {
  switch (op) {
    case 0: case 1: case 2: case 3: case 4: case 5: case 12: case 13:
    case 14: case 16: case 18: case 24:
      return "ppp";
    case 6: case 7: case 8:
      return "qpp";
    case 9: case 10: case 11: case 17: case 19:
      return "ppr";
    case 20:
      return "prr";
    case 21: case 22: case 23: case 25:
      return "rrr";
    default:
      return NULL;
  }
}

static int xu_aux_allowed(int op) {
  switch (op) {
    case 0: case 1: case 17: case 18: case 19:
      return 0x7;
    case 2: case 3: case 4: case 5: case 6: case 7: case 8: case 9: case 10:
    case 11: case 16:
      return 0x3;
    case 20:
      return 0x9;
    case 22: case 24:
      return 0x1;
    case 25:
      return 0x4;
    default:
      return 0;
  }
}

int xu_pair_fields(int op, int *d, int *s, int *t) {
  const char *kinds = xu_operands(op);
  if (!kinds) return 0;
  *d = kinds[0];
  *s = kinds[1];
  *t = kinds[2];
  return 1;
}

static void decode_alu(uint32_t w, insn_t *in) {
  if (((w >> 25) & 1) == 0) {
    in->op = (w >> 20) & 31;
    in->rd = (w >> 15) & 31;
    in->rs = (w >> 10) & 31;
    in->rt = (w >> 5) & 31;
    in->cond = w & 31;
    in->kind = in->op == 0 ? K_NOP : K_ALU;
    if (in->op >= 28) in->illegal = 1;
    if (in->op >= 14 && in->op <= 16 && (in->rd >> 2)) in->illegal = 1;
    if (in->op == 17 && (in->cond & 0x10)) in->illegal = 1;
    if (in->op == 18 && (in->rd & 1)) in->illegal = 1;
    if (in->op >= 20 && in->op <= 23 && ((in->rd | in->rs | in->rt) >> 2)) in->illegal = 1;
    if (in->op == 0) in->cond = 0;
    return;
  }
  in->op = (w >> 22) & 7;
  in->rd = (w >> 17) & 31;
  in->rs = (w >> 12) & 31;
  if (in->op == 7) {
    in->kind = K_MOVI;
    in->aux = (w >> 16) & 1;
    in->imm = (int32_t)(in->aux ? (w & 0xFFFF) : sext(w & 0xFFFF, 16));
    return;
  }
  in->kind = K_ALUI;
  in->imm = (int32_t)(in->op == 6 ? (w & 0xFFF) : sext(w & 0xFFF, 12));
  if (in->op == 3 && (((w >> 5) & 3) == 3 || ((w >> 7) & 0x1F))) in->illegal = 1;
  if (in->op >= 4 && in->op <= 6 && (in->rd >> 2)) in->illegal = 1;
}

static void decode_mem(uint32_t w, insn_t *in) {
  int form = (w >> 24) & 3;
  in->type = (w >> 20) & 15;
  if (form == 3) {
    in->kind = K_MEMOP;
    in->op = (w >> 22) & 3;
    in->size = 1 << ((w >> 20) & 3);
    in->memop_imm = (w >> 19) & 1;
    in->rs = (w >> 14) & 31;
    in->imm = (int32_t)(((w >> 8) & 63) * (uint32_t)in->size);
    in->rt = (w >> 3) & 31;
    if (((w >> 20) & 3) == 3 || (w & 7)) in->illegal = 1;
    return;
  }
  if (!type_valid(in->type)) {
    in->illegal = 1;
    in->kind = K_LOAD;
    in->size = 1;
    return;
  }
  in->kind = in->type >= 8 ? K_STORE : K_LOAD;
  in->size = type_size[in->type];
  if (form == 0) {
    in->mode = ((w >> 19) & 1) ? AM_POSTI : AM_IMM;
    in->rt = (w >> 14) & 31;
    in->rs = (w >> 9) & 31;
    in->imm = (int32_t)sext(w & 0x1FF, 9) * in->size;
  } else if (form == 1) {
    static const int modes[4] = {AM_REG, AM_POSTM, AM_CIRC, AM_BREV};
    int mode = (w >> 18) & 3;
    in->mode = modes[mode];
    in->rt = (w >> 13) & 31;
    in->rs = (w >> 8) & 31;
    in->x = (w >> 3) & 31;
    if (w & 7) in->illegal = 1;
    if (mode != 0 && (in->x >> 1)) in->illegal = 1;
  } else {
    in->mode = AM_IMM;
    in->rt = (w >> 15) & 31;
    in->rs = (w >> 10) & 31;
    in->cond = (w >> 5) & 31;
    in->imm = (int32_t)((w & 31) * (uint32_t)in->size);
  }
  if (in->size == 8 && (in->rt & 1)) in->illegal = 1;
}

static void decode_flow(uint32_t w, insn_t *in) {
  in->kind = K_FLOW;
  in->op = (w >> 22) & 15;
  switch (in->op) {
    case FL_JUMP:
    case FL_CALL:
      in->cond = (w >> 17) & 31;
      in->imm = (int32_t)sext(w & 0x1FFFF, 17) * 4;
      break;
    case FL_JUMPR:
    case FL_CALLR:
      in->cond = (w >> 17) & 31;
      in->rs = (w >> 12) & 31;
      break;
    case FL_CMPJ:
      in->aux = (w >> 20) & 3;
      in->rd = (w >> 18) & 3;
      in->rs = (w >> 13) & 31;
      in->rt = (w >> 8) & 31;
      in->imm = (int32_t)sext(w & 0xFF, 8) * 4;
      if (in->aux == 3) in->illegal = 1;
      break;
    case FL_LOOP:
      in->level = (w >> 21) & 1;
      in->regcount = (w >> 20) & 1;
      in->imm = (int32_t)sext((w >> 10) & 0x3FF, 10) * 4;
      in->x = w & 0x3FF;
      if (in->regcount && (in->x >> 5)) in->illegal = 1;
      break;
    case FL_TRAP:
      in->x = w & 0xFF;
      if ((w >> 8) & 0x3FFF) in->illegal = 1;
      break;
    case FL_RTE:
    case FL_WAIT:
      if (w & 0x3FFFFF) in->illegal = 1;
      break;
    case FL_TFRCR:
      in->rd = (w >> 17) & 31;
      in->rs = (w >> 12) & 31;
      if (in->rd >= NUM_CRS || in->rd == CR_PC || in->rd == CR_TID) in->illegal = 1;
      break;
    case FL_TFRRC:
      in->rd = (w >> 17) & 31;
      in->rs = (w >> 12) & 31;
      if (in->rs >= NUM_CRS) in->illegal = 1;
      break;
    default:
      in->illegal = 1;
      break;
  }
}

static void decode_xu(uint32_t w, insn_t *in) {
  int d, s, t;
  in->kind = K_XU;
  in->op = (w >> 20) & 63;
  in->rd = (w >> 15) & 31;
  in->rs = (w >> 10) & 31;
  in->rt = (w >> 5) & 31;
  in->aux = w & 31;
  if (!xu_pair_fields(in->op, &d, &s, &t)) {
    in->illegal = 1;
    return;
  }
  if ((d == 'p' && (in->rd & 1)) || (s == 'p' && (in->rs & 1)) || (t == 'p' && (in->rt & 1)))
    in->illegal = 1;
  if (d == 'q' && (in->rd >> 2)) in->illegal = 1;
  if (in->aux & ~xu_aux_allowed(in->op)) in->illegal = 1;
}

static void decode_word(uint32_t w, insn_t *in) {
  switch ((w >> 26) & 3) {
    case 0: decode_alu(w, in); break;
    case 1: decode_mem(w, in); break;
    case 2: decode_flow(w, in); break;
    default: decode_xu(w, in); break;
  }
}

static void decode_sub(uint32_t s, insn_t *in) {
  int op = (s >> 11) & 7;
  in->sub = 1;
  switch (op) {
    case 0:
    case 1:
    case 7:
      in->kind = op == 1 ? K_STORE : K_LOAD;
      in->type = op == 0 ? 4 : op == 1 ? 10 : 1;
      in->size = op == 7 ? 1 : 4;
      in->mode = AM_IMM;
      in->rt = (s >> 8) & 7;
      in->rs = (s >> 5) & 7;
      in->imm = (int32_t)((s & 31) * (uint32_t)in->size);
      break;
    case 2:
    case 3:
      in->kind = op == 3 ? K_STORE : K_LOAD;
      in->type = op == 3 ? 11 : 5;
      in->size = 8;
      in->mode = AM_POSTI;
      in->rt = 2 * ((s >> 8) & 7);
      in->rs = (s >> 5) & 7;
      in->imm = (int32_t)sext(s & 31, 5) * 8;
      break;
    case 4:
      in->kind = K_ALUI;
      in->op = 0;
      in->rd = (s >> 8) & 7;
      in->rs = in->rd;
      in->imm = (int32_t)sext(s & 0xFF, 8);
      break;
    case 5:
      in->kind = K_ALU;
      in->op = 19;
      in->rd = (s >> 4) & 15;
      in->rs = s & 15;
      if ((s >> 8) & 7) in->illegal = 1;
      break;
    default:
      in->kind = K_MOVI;
      in->aux = 0;
      in->rd = (s >> 7) & 15;
      in->imm = (int32_t)sext(s & 0x7F, 7);
      break;
  }
}

void decode_packet(const machine_t *m, uint32_t pc, packet_t *pkt) {
  uint32_t words[NUM_SLOTS];
  int n = 0, ended = 0, duplex = 0;

  memset(pkt, 0, sizeof(*pkt));
  pkt->pc = pc;

  /* gather words up to the end of the packet */
  while (n < NUM_SLOTS) {
    uint32_t addr = (pc & ~3u) + 4u * (uint32_t)n;
    if (addr >= IMEM_BYTES || addr < (pc & ~3u)) {
      pkt->fetch_err = 1;
      return;
    }
    words[n] = m->imem[addr / 4];
    int parse = words[n] >> 30;
    n++;
    if (parse == 3) pkt->illegal = 1;
    if (parse == 2 || parse == 0) {
      ended = 1;
      duplex = parse == 0;
      break;
    }
  }
  pkt->words = n;
  if (!ended) {
    pkt->illegal = 1;
    return;
  }

  uint32_t last = words[n - 1];
  pkt->loop_end = duplex ? (last >> 14) & 3 : (last >> 28) & 3;
  pkt->slots = n + duplex;
  if (pkt->slots > NUM_SLOTS) {
    pkt->illegal = 1;
    return;
  }

  /* slots are filled from the right */
  int slot = NUM_SLOTS - pkt->slots;
  for (int i = 0; i < n; i++) {
    if (duplex && i == n - 1) {
      insn_t *low = &pkt->insn[pkt->count++];
      insn_t *high = &pkt->insn[pkt->count++];
      low->slot = slot;
      high->slot = slot + 1;
      decode_sub(words[i] & 0x3FFF, low);
      decode_sub((words[i] >> 16) & 0x3FFF, high);
    } else {
      insn_t *in = &pkt->insn[pkt->count++];
      in->slot = slot++;
      decode_word(words[i], in);
    }
  }
}

int insn_is_mem_access(const insn_t *in) {
  return in->kind == K_LOAD || in->kind == K_STORE || in->kind == K_MEMOP;
}

static int is_compare(const insn_t *in) {
  return (in->kind == K_ALU && in->op >= 14 && in->op <= 16) ||
         (in->kind == K_ALUI && in->op >= 4 && in->op <= 6) ||
         (in->kind == K_FLOW && in->op == FL_CMPJ);
}

/* predicate writers that carry a condition field */
static int writes_pred_cond(const insn_t *in) {
  return in->kind == K_ALU && ((in->op >= 14 && in->op <= 16) || (in->op >= 20 && in->op <= 23));
}

static int can_saturate(const insn_t *in) {
  if (in->kind != K_XU) return 0;
  switch (in->op) {
    case 0: case 1: case 17: case 18: case 19: case 25:
      return (in->aux >> 2) & 1;
    case 22: case 23:
      return 1;
    default:
      return 0;
  }
}

static int add_write(int *seen, int res) {
  if (seen[res]) return 1;
  seen[res] = 1;
  return 0;
}

/* writes of one instruction; returns nonzero on a repeated write */
static int collect_writes(const insn_t *in, int *seen) {
  int clash = 0;
  switch (in->kind) {
    case K_ALU:
      if (in->op >= 14 && in->op <= 16)
        clash |= add_write(seen, RES_PRED + (in->rd & 3));
      else if (in->op >= 20 && in->op <= 23)
        clash |= add_write(seen, RES_PRED + (in->rd & 3));
      else if (in->op == 18) {
        clash |= add_write(seen, in->rd);
        clash |= add_write(seen, in->rd + 1);
      } else
        clash |= add_write(seen, in->rd);
      break;
    case K_ALUI:
      if (in->op >= 4 && in->op <= 6)
        clash |= add_write(seen, RES_PRED + (in->rd & 3));
      else
        clash |= add_write(seen, in->rd);
      break;
    case K_MOVI:
      clash |= add_write(seen, in->rd);
      break;
    case K_LOAD:
    case K_STORE:
      if (in->kind == K_LOAD) {
        clash |= add_write(seen, in->rt);
        if (in->size == 8) clash |= add_write(seen, (in->rt + 1) & 31);
      }
      if (in->mode == AM_POSTI || in->mode == AM_POSTM || in->mode == AM_CIRC ||
          in->mode == AM_BREV)
        clash |= add_write(seen, in->rs);
      break;
    case K_FLOW:
      switch (in->op) {
        case FL_CALL:
        case FL_CALLR:
          clash |= add_write(seen, 31);
          break;
        case FL_CMPJ:
          clash |= add_write(seen, RES_PRED + in->rd);
          break;
        case FL_LOOP:
          clash |= add_write(seen, RES_CR + (in->level ? CR_SA1 : CR_SA0));
          clash |= add_write(seen, RES_CR + (in->level ? CR_LC1 : CR_LC0));
          break;
        case FL_RTE:
          clash |= add_write(seen, RES_CR + CR_STATUS);
          break;
        case FL_TFRCR:
          if (in->rd == CR_PREDS) {
            for (int p = 0; p < NUM_PREDS; p++) clash |= add_write(seen, RES_PRED + p);
          } else if (in->rd < NUM_CRS) {
            clash |= add_write(seen, RES_CR + in->rd);
          }
          break;
        case FL_TFRRC:
          clash |= add_write(seen, in->rd);
          break;
        default:
          break;
      }
      break;
    case K_XU: {
      int d, s, t;
      if (!xu_pair_fields(in->op, &d, &s, &t)) break;
      if (d == 'q') {
        clash |= add_write(seen, RES_PRED + (in->rd & 3));
      } else {
        clash |= add_write(seen, in->rd);
        if (d == 'p') clash |= add_write(seen, (in->rd + 1) & 31);
      }
      if (in->op == 25) clash |= add_write(seen, RES_CR + CR_HIST);
      break;
    }
    default:
      break;
  }
  return clash;
}

void check_packet(packet_t *pkt) {
  int seen[NUM_RES];
  int flows = 0, mem = 0, memops = 0, saturating = 0;
  int produced[NUM_PREDS] = {0};

  if (pkt->illegal || pkt->fetch_err) return;
  memset(seen, 0, sizeof(seen));

  for (int i = 0; i < pkt->count; i++) {
    const insn_t *in = &pkt->insn[i];
    int xu_slot = in->slot <= 1;
    if (in->illegal) pkt->illegal = 1;
    if (insn_is_mem_access(in) && xu_slot) pkt->illegal = 1;
    if (in->kind == K_XU && !xu_slot) pkt->illegal = 1;
    if (collect_writes(in, seen)) pkt->illegal = 1;
    if (in->kind == K_FLOW) flows++;
    if (insn_is_mem_access(in)) mem++;
    if (in->kind == K_MEMOP) memops++;
    if (can_saturate(in)) saturating = 1;
    if (is_compare(in)) produced[in->rd & 3] = 1;
  }
  if (pkt->loop_end & 1) {
    if (add_write(seen, RES_CR + CR_LC0)) pkt->illegal = 1;
  }
  if (pkt->loop_end & 2) {
    if (add_write(seen, RES_CR + CR_LC1)) pkt->illegal = 1;
  }
  if (flows > 1) pkt->illegal = 1;

  /* sticky OVF does not count as a write, but it cannot meet a tfrcr to USR */
  if (saturating && seen[RES_CR + CR_USR]) pkt->illegal = 1;
  if (memops && mem > 1) pkt->illegal = 1;

  /* .new needs a compare of the same packet, and no predicate writer may use one */
  for (int i = 0; i < pkt->count; i++) {
    const insn_t *in = &pkt->insn[i];
    int uses_cond = (in->cond & 0x10) || (in->kind == K_ALU && in->op == 17);
    if (uses_cond && (in->cond & 4) && !produced[in->cond & 3]) pkt->illegal = 1;
    if (writes_pred_cond(in) && (in->cond & 0x10) && (in->cond & 4)) pkt->illegal = 1;
  }
}
