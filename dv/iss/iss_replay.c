#include <ctype.h>
#include <stdlib.h>
#include <string.h>

#include "eel_iss.h"

static int push_irq(irq_replay_t *replay, int tid, uint32_t pc, int line) {
  size_t n = replay->irq_count[tid];
  irq_record_t *grown = realloc(replay->irq[tid], (n + 1) * sizeof(*grown));
  if (!grown) return 1;
  grown[n].index = replay->records[tid];
  grown[n].pc = pc;
  grown[n].line = line;
  replay->irq[tid] = grown;
  replay->irq_count[tid] = n + 1;
  return 0;
}

/* every line that starts with T<tid> counts as a record of that thread, as in the log
   comparison, and a leading cycle number (timed log) is skipped */
int irq_replay_load(irq_replay_t *replay, const char *path) {
  FILE *f = fopen(path, "r");
  if (!f) {
    fprintf(stderr, "eel_iss: cannot open %s\n", path);
    return 1;
  }
  char text[1024];
  unsigned long row = 0;
  int bad = 0;
  while (!bad && fgets(text, sizeof(text), f)) {
    char *p = text;
    row++;
    if (isdigit((unsigned char)*p)) {
      while (isdigit((unsigned char)*p)) p++;
      if (*p != ' ') continue;
      p++;
    }
    if (p[0] != 'T' || !isdigit((unsigned char)p[1])) continue;

    int tid, used = 0;
    unsigned pc, cause, next;
    char kind;
    if (sscanf(p, "T%d %8x %c%n", &tid, &pc, &kind, &used) != 3 || p[used] != ' ' ||
        (kind != 'C' && kind != 'X')) {
      fprintf(stderr, "eel_iss: %s:%lu: malformed record\n", path, row);
      bad = 1;
      break;
    }
    if (tid < 0 || tid >= NUM_THREADS) {
      fprintf(stderr, "eel_iss: %s:%lu: bad thread %d\n", path, row, tid);
      bad = 1;
      break;
    }
    if (kind == 'X') {
      if (sscanf(p + used, " %x -> %x", &cause, &next) != 2) {
        fprintf(stderr, "eel_iss: %s:%lu: malformed exception record\n", path, row);
        bad = 1;
        break;
      }
      if (cause >= CAUSE_IRQ && cause < CAUSE_IRQ + NUM_IRQ_LINES &&
          push_irq(replay, tid, pc, (int)(cause - CAUSE_IRQ))) {
        fprintf(stderr, "eel_iss: out of memory\n");
        bad = 1;
        break;
      }
    }
    replay->records[tid]++;
  }
  fclose(f);
  return bad;
}

void irq_replay_free(irq_replay_t *replay) {
  for (int tid = 0; tid < NUM_THREADS; tid++) free(replay->irq[tid]);
}

/* returns 1 when an entry replaces the next packet, 0 when the packet runs and -1 on a
   mismatch */
int irq_replay_before(machine_t *m, irq_replay_t *replay, int tid, unsigned long done,
                      int *waiting, FILE *log) {
  thread_t *t = &m->thread[tid];
  size_t next = replay->irq_next[tid];
  int ie = (int)(t->cr[CR_STATUS] & 1u);

  if (next < replay->irq_count[tid] && replay->irq[tid][next].index == done) {
    const irq_record_t *irq = &replay->irq[tid][next];
    if (irq->pc != t->pc) {
      fprintf(stderr,
              "eel_iss: mismatch T%d record %lu: interrupt line %d taken at %08x, but the "
              "next packet is at %08x\n",
              tid, done + 1, irq->line, irq->pc, t->pc);
      return -1;
    }
    if (!ie) {
      fprintf(stderr,
              "eel_iss: mismatch T%d record %lu: interrupt line %d taken at %08x with "
              "STATUS.IE clear\n",
              tid, done + 1, irq->line, irq->pc);
      return -1;
    }
    take_interrupt(m, tid, irq->line, log);
    replay->irq_next[tid] = next + 1;
    *waiting = 0;
    return 1;
  }

  /* a line also wakes a waiting thread with IE clear, which then goes on after the wait
     without an entry. With IE set the wake must be an entry. */
  if (*waiting) {
    if (ie) {
      fprintf(stderr,
              "eel_iss: mismatch T%d record %lu: the thread left wait at %08x with "
              "STATUS.IE set and no interrupt entry\n",
              tid, done + 1, t->pc);
      return -1;
    }
    *waiting = 0;
  }
  return 0;
}
