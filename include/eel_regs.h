#ifndef EEL_REGS_H
#define EEL_REGS_H

/* control port offsets */
#define EEL_ID                0x000u
#define EEL_SCHED             0x004u
#define EEL_CYCLE_LO          0x008u
#define EEL_CYCLE_HI          0x00Cu
#define EEL_ISSUED(t)         (0x010u + 4u * (unsigned)(t))
#define EEL_MACS              0x020u
#define EEL_EMPTY             0x024u
#define EEL_RETRIES           0x028u
#define EEL_PERF_CLEAR        0x02Cu

#define EEL_IRQ_ENABLE        0x100u
#define EEL_IRQ_RAW           0x104u
#define EEL_IRQ_PENDING       0x108u
#define EEL_IRQ_CFG(k)        (0x180u + 4u * (unsigned)(k))

#define EEL_THREAD(t)         (0x400u + 0x200u * (unsigned)(t))
#define EEL_T_CTRL(t)         (EEL_THREAD(t) + 0x000u)
#define EEL_T_STATE(t)        (EEL_THREAD(t) + 0x004u)
#define EEL_T_PC(t)           (EEL_THREAD(t) + 0x008u)
#define EEL_T_R(t, n)         (EEL_THREAD(t) + 0x080u + 4u * (unsigned)(n))
#define EEL_T_C(t, n)         (EEL_THREAD(t) + 0x100u + 4u * (unsigned)(n))

#define EEL_ID_VALUE          0xEE1D0100u

/* SCHED fields, also control register 17 */
#define EEL_SCHED_DYNAMIC     (1u << 0)
#define EEL_SCHED_RESV_EN     (1u << 1)
#define EEL_SCHED_RESV_TID(t) (((unsigned)(t) & 3u) << 2)

/* IRQ_CFG fields */
#define EEL_IRQ_TARGET(t)     ((unsigned)(t) & 3u)
#define EEL_IRQ_PRIO(p)       (((unsigned)(p) & 15u) << 4)

/* CTRL bits */
#define EEL_CTRL_START        (1u << 0)
#define EEL_CTRL_HALT         (1u << 1)
#define EEL_CTRL_RESUME       (1u << 2)
#define EEL_CTRL_STEP         (1u << 3)

/* STATE fields */
#define EEL_STATE_MASK        3u
#define EEL_STATE_HALTED      0u
#define EEL_STATE_RUNNING     1u
#define EEL_STATE_WAITING     2u
#define EEL_STATE_PARKED      3u
#define EEL_STATE_HALT_PEND   (1u << 4)

/* control register numbers */
#define EEL_CR_SA0            0
#define EEL_CR_LC0            1
#define EEL_CR_SA1            2
#define EEL_CR_LC1            3
#define EEL_CR_PREDS          4
#define EEL_CR_M0             5
#define EEL_CR_M1             6
#define EEL_CR_USR            7
#define EEL_CR_CS0            8
#define EEL_CR_CS1            9
#define EEL_CR_HIST           10
#define EEL_CR_PC             11
#define EEL_CR_ELR            12
#define EEL_CR_SSR            13
#define EEL_CR_CAUSE          14
#define EEL_CR_EVB            15
#define EEL_CR_STATUS         16
#define EEL_CR_SCHED          17
#define EEL_CR_TID            18

#define EEL_USR_OVF           (1u << 0)
#define EEL_STATUS_IE         (1u << 0)

/* exception causes and vector offsets from EVB */
#define EEL_CAUSE_ILLEGAL     0x0001u
#define EEL_CAUSE_MISALIGN    0x0002u
#define EEL_CAUSE_DATA_ERR    0x0003u
#define EEL_CAUSE_FETCH_ERR   0x0004u
#define EEL_CAUSE_TRAP(n)     (0x0005u | (((unsigned)(n) & 0xFFu) << 8))
#define EEL_CAUSE_IRQ(k)      (0x0080u + (unsigned)(k))

#define EEL_VEC_ILLEGAL       0x10u
#define EEL_VEC_MISALIGN      0x20u
#define EEL_VEC_DATA_ERR      0x30u
#define EEL_VEC_FETCH_ERR     0x40u
#define EEL_VEC_TRAP          0x50u
#define EEL_VEC_IRQ           0x60u

#endif
