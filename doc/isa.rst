Instruction set
===============

Eelpout-DSP executes packets of one to four 32-bit instruction words. All
instructions of a packet read their sources, then execute, then write their
results together. A thread sees the results of a packet in every later packet
of that thread, whatever the scheduling mode.

Architectural state
-------------------

Each thread has its own copy of the state below.

.. list-table::
   :header-rows: 1

   * - Name
     - Width
     - Description
   * - R0 to R31
     - 32
     - General registers. R31 is the link register of calls. A pair
       R(2k+1):R(2k) is named by its even register and reads or writes 64
       bits, with the even register in bits 31:0.
   * - P0 to P3
     - 8
     - Predicates. A scalar compare sets all eight bits to its result. A
       condition tests bit 0.
   * - C0 to C18
     - 32
     - Control registers, listed below.

Control registers
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Number
     - Name
     - Access
     - Description
   * - 0
     - SA0
     - RW
     - Start address of loop 0
   * - 1
     - LC0
     - RW
     - Count of loop 0
   * - 2
     - SA1
     - RW
     - Start address of loop 1
   * - 3
     - LC1
     - RW
     - Count of loop 1
   * - 4
     - P3:0
     - RW
     - P0 in bits 7:0, P1 in 15:8, P2 in 23:16, P3 in 31:24
   * - 5
     - M0
     - RW
     - Modifier 0
   * - 6
     - M1
     - RW
     - Modifier 1
   * - 7
     - USR
     - RW
     - Bit 0 is the sticky saturation flag OVF. Other bits read as zero.
   * - 8
     - CS0
     - RW
     - Circular start 0
   * - 9
     - CS1
     - RW
     - Circular start 1
   * - 10
     - HIST
     - RW
     - Viterbi history
   * - 11
     - PC
     - RO
     - Address of the packet that reads it
   * - 12
     - ELR
     - RW
     - Exception link
   * - 13
     - SSR
     - RW
     - Saved STATUS
   * - 14
     - CAUSE
     - RW
     - Cause of the last exception or interrupt
   * - 15
     - EVB
     - RW
     - Exception vector base. Bits 6:0 read as zero.
   * - 16
     - STATUS
     - RW
     - Bit 0 is IE, the interrupt enable. Other bits read as zero.
   * - 17
     - SCHED
     - RW
     - Shared by all threads. Bit 0 is the mode (0 interleaved, 1 dynamic),
       bit 1 enables the reservation and bits 3:2 name the reserved thread.
   * - 18
     - TID
     - RO
     - The thread's own number

Control registers 19 to 31 do not exist. Reset clears every register of every
thread to zero.

Packet format
-------------

Instruction words are little-endian and aligned to four bytes. Bits 31:30 of
each word are its parse field, and bits 29:28 are its loop-end marks.

.. list-table::
   :header-rows: 1

   * - Parse bits 31:30
     - Meaning
   * - 01
     - The packet continues with the next word.
   * - 10
     - The word ends the packet.
   * - 00
     - The word is a duplex and ends the packet.
   * - 11
     - Reserved. The packet is illegal.

A packet ends at the first word whose parse field is 10 or 00, and holds at
most four words. A word with parse field 11 does not end the packet, and a
packet that no word ends within four words is four words long. Both are
illegal. The loop-end marks of a packet are bits 29:28 of its last word
(bit 28 ends loop 0, bit 29 ends loop 1). The marks of other words are ignored.
A packet may lie across a 16-byte line boundary.

Slots
~~~~~

The four slots are X0, X1, D0 and D1, in that order. The words of a packet
fill the last slots of this order, so a packet of n words occupies the last n
slots, and a duplex counts as two words that fill D0 (its low half) and D1 (its
high half). A single-word packet therefore goes to D1, and a packet of two
words and a duplex to X0, X1, D0 and D1.

.. list-table::
   :header-rows: 1

   * - Class
     - Allowed slots
   * - ALU32 (group 00), NOP
     - any
   * - Flow (group 10)
     - any
   * - Memory (group 01), subinstructions that access memory
     - D0, D1
   * - XU (group 11)
     - X0, X1

Illegal packets
~~~~~~~~~~~~~~~

A packet is illegal, and raises the illegal-packet exception when it reaches
issue, when any of the following holds. It then has no other effect.

* Its parse field is 11 in any word, or it would need a fifth word.
* A duplex is not the last word. (A duplex is always last, because it ends the
  packet, so this appears as a duplex packet of more than three words.)
* An instruction is in a slot that its class does not allow.
* Two instructions write one register. A pair write counts as a write of both
  halves. Predicates, HIST and every control register count, and so does
  an implicit write: a load or store with post-increment writes its base, a
  call writes R31, a compare-and-jump writes its predicate, a loop setup writes
  SAn and LCn, and a packet with loop-end mark n writes LCn. A conditional
  write counts as a write. The sticky setting of USR.OVF by saturating
  instructions does not count, but a tfrcr to USR does, so a packet may not
  hold both.
* It holds more than one flow instruction.
* It holds a memop together with any other memory access.
* An instruction uses ``.new`` on a predicate that no ALU32 compare or
  compare-and-jump of the same packet writes.
* An instruction that writes a predicate is conditional on a ``.new``
  predicate. Of the predicate writers, only the register-form compares and
  the predicate-logic instructions (and.p to not.p) have a condition field, so
  this rule concerns them. A condition on a predicate before the packet is
  allowed.
* An opcode, function or field value is marked reserved below, a pair field
  names an odd register, or a control-register transfer names a register that
  does not exist or writes a read-only one.

Conditions
~~~~~~~~~~

Instructions that can be conditional carry a five-bit condition field.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Meaning
   * - 4
     - C
     - 1 makes the instruction conditional. With 0 the other bits are ignored.
   * - 3
     - N
     - 1 executes when bit 0 of the predicate is 0.
   * - 2
     - W
     - 1 uses the ``.new`` value that a compare in the same packet writes.
   * - 1:0
     - P
     - Predicate number

Without W the predicate is read as it was before the packet. A conditional
instruction whose condition is false has no effect, raises no exception and
sends no memory request.

Only ALU32 compares (register and immediate forms) and cmpjump produce
``.new`` values, and a predicate has at most one writer in a packet. The
``.new`` value of Pn is the result of its producer when the producer is
enabled, and Pn as it was before the packet otherwise. A producer that is
itself conditional is enabled by a predicate before the packet, because a
predicate writer may not be conditional on a ``.new`` predicate, so ``.new``
values are one level deep. For example, in
``{ if p1 cmp.eq p0, r2, r3 ; if p0.new memw [r4+0], r5 }`` with P1 false the
compare is disabled, P0.new is the old P0, and the store is performed only if
that old value is true, whatever R2 and R3 hold.

Encoding
--------

Bits 27:26 of a non-duplex word select the group. Fields named rd, rs, rt and
ru are register numbers. Immediates are two's complement where marked s and
unsigned where marked u.

ALU32 group (00)
~~~~~~~~~~~~~~~~

Register form, bit 25 = 0::

   31:30 parse | 29:28 loop | 27:26 00 | 25 0 | 24:20 func | 19:15 rd |
   14:10 rs | 9:5 rt | 4:0 cond

.. list-table::
   :header-rows: 1

   * - func
     - Mnemonic
     - Operation
   * - 0
     - nop
     - No operation. All other fields are ignored.
   * - 1
     - add
     - rd = rs + rt
   * - 2
     - sub
     - rd = rs - rt
   * - 3
     - and
     - rd = rs & rt
   * - 4
     - or
     - rd = rs | rt
   * - 5
     - xor
     - rd = rs ^ rt
   * - 6
     - andn
     - rd = rs & ~rt
   * - 7
     - sll
     - rd = rs << rt[4:0]
   * - 8
     - srl
     - rd = rs >> rt[4:0], logical
   * - 9
     - sra
     - rd = rs >> rt[4:0], arithmetic
   * - 10
     - min
     - signed minimum
   * - 11
     - max
     - signed maximum
   * - 12
     - minu
     - unsigned minimum
   * - 13
     - maxu
     - unsigned maximum
   * - 14
     - cmp.eq
     - P(rd[1:0]) = (rs == rt) ? 0xFF : 0x00. rd[4:2] must be zero.
   * - 15
     - cmp.gt
     - Signed greater-than, as cmp.eq.
   * - 16
     - cmp.gtu
     - Unsigned greater-than, as cmp.eq.
   * - 17
     - mux
     - rd = (P bit 0 tested as by the condition field) ? rs : rt. The
       condition field names the predicate, with N and W as usual, and its C
       bit must be 0.
   * - 18
     - combine
     - Pair rd = rs:rt, so R(rd+1) = rs and R(rd) = rt. rd must be even.
   * - 19
     - tfr
     - rd = rs
   * - 20
     - and.p
     - P(rd[1:0]) = P(rs[1:0]) & P(rt[1:0]), values before the packet
   * - 21
     - or.p
     - P(rd[1:0]) = P(rs[1:0]) | P(rt[1:0])
   * - 22
     - xor.p
     - P(rd[1:0]) = P(rs[1:0]) ^ P(rt[1:0])
   * - 23
     - not.p
     - P(rd[1:0]) = ~P(rs[1:0])
   * - 24
     - sxtb
     - rd = sign-extended rs[7:0]
   * - 25
     - sxth
     - rd = sign-extended rs[15:0]
   * - 26
     - zxtb
     - rd = zero-extended rs[7:0]
   * - 27
     - zxth
     - rd = zero-extended rs[15:0]
   * - 28 to 31
     - reserved
     -

Every register-form instruction except nop and mux may be conditional. For
and.p to not.p the rd, rs and rt fields must have bits 4:2 zero.

Immediate form, bit 25 = 1::

   31:30 parse | 29:28 loop | 27:26 00 | 25 1 | 24:22 op | 21:17 rd |
   16:12 rs | 11:0 imm

.. list-table::
   :header-rows: 1

   * - op
     - Mnemonic
     - Operation
   * - 0
     - addi
     - rd = rs + s12
   * - 1
     - andi
     - rd = rs & s12
   * - 2
     - ori
     - rd = rs | s12
   * - 3
     - shifti
     - imm[6:5] selects sll (0), srl (1) or sra (2) of rs by imm[4:0]. 3 and
       imm[11:7] other than zero are reserved.
   * - 4
     - cmpi.eq
     - P(rd[1:0]) = (rs == s12). rd[4:2] must be zero, as for all three
       immediate compares.
   * - 5
     - cmpi.gt
     - P(rd[1:0]) = (rs > s12), signed
   * - 6
     - cmpi.gtu
     - P(rd[1:0]) = (rs > u12), unsigned
   * - 7
     - movi / movhi
     - Bits 16:0 are instead {hi, imm16}. hi = 0: rd = sign-extended imm16.
       hi = 1: rd = (rd & 0x0000FFFF) | (imm16 << 16), reading rd.

Immediate forms are never conditional.

Memory group (01)
~~~~~~~~~~~~~~~~~

Bits 25:24 select the form. The access type field is shared:

.. list-table::
   :header-rows: 1

   * - type
     - Mnemonic
     - Access
   * - 0
     - memb
     - load byte, sign-extended
   * - 1
     - memub
     - load byte, zero-extended
   * - 2
     - memh
     - load halfword, sign-extended
   * - 3
     - memuh
     - load halfword, zero-extended
   * - 4
     - memw
     - load word
   * - 5
     - memd
     - load doubleword into pair rt
   * - 8
     - memb store
     - store rt[7:0]
   * - 9
     - memh store
     - store rt[15:0]
   * - 10
     - memw store
     - store rt
   * - 11
     - memd store
     - store pair rt
   * - other
     - reserved
     -

The access size in bytes is 1, 2, 4 or 8, and an immediate offset is scaled by
it. For a load the rt field is the destination and for a store the source.

Form A, base plus immediate or post-increment by immediate::

   27:26 01 | 25:24 00 | 23:20 type | 19 post | 18:14 rt | 13:9 rs | 8:0 s9

With post = 0 the address is rs + s9 * size. With post = 1 the address is rs,
and rs becomes rs + s9 * size.

Form B, register modes::

   27:26 01 | 25:24 01 | 23:20 type | 19:18 mode | 17:13 rt | 12:8 rs |
   7:3 x | 2:0 000

.. list-table::
   :header-rows: 1

   * - mode
     - Address
     - Base update
   * - 0
     - rs + (R(x) << log2(size))
     - none
   * - 1
     - rs
     - rs = rs + M(x[0])
   * - 2
     - rs
     - rs = circ(rs, M(x[0]), CS(x[0])), below
   * - 3
     - rs[31:16] : bitrev(rs[15:0])
     - rs = rs + M(x[0])

In modes 1 to 3, x[4:1] must be zero. Bits 2:0 must be zero.

Form C, conditional base plus immediate::

   27:26 01 | 25:24 10 | 23:20 type | 19:15 rt | 14:10 rs | 9:5 cond | 4:0 u5

The address is rs + u5 * size.

Form D, memop::

   27:26 01 | 25:24 11 | 23:22 op | 21:20 size | 19 imm | 18:14 rs |
   13:8 u6 | 7:3 rt or u5 | 2:0 000

The memop reads the byte (size 0), halfword (1) or word (2) at rs + u6 *
size, combines it with rt or with the zero-extended u5 by add (op 0), subtract
(1, memory minus operand), and (2) or or (3), and writes the result back,
truncated to the size. Size 3 is reserved. A memop writes no register. Only a
TCM address is served, and any other answers ERROR. The read and the write are
one atomic operation towards every other thread.

Circular increment
~~~~~~~~~~~~~~~~~~

M(x) holds the increment I in bits 31:16 (signed) and the buffer length L in
bits 15:0 (unsigned bytes). With S = CS(x), the new base is computed with one
wrap:

* I >= 0: n = rs + I. If n >= S + L, the result is n - L, else n.
* I < 0: n = rs + I. If n < S, the result is n + L, else n.

The comparisons are unsigned on 32 bits and the sums wrap modulo 2^32. When
abs(I) >= L the single wrap can leave the result outside the buffer. For example
with S = 0x100, L = 16, rs = 0x10C and I = 40, n = 0x134 and the result is
0x124. Software must keep abs(I) < L to stay inside the buffer.

Bit-reversed addressing
~~~~~~~~~~~~~~~~~~~~~~~

bitrev(v) reverses the order of the sixteen bits of v. With the buffer at a
64 KB-aligned base and element size e = 2^k bytes for N = 2^n elements, setting
the low half of rs to i << (16 - n - k) and M to 1 << (16 - n - k) visits the
elements in bit-reversed order of i.

Alignment
~~~~~~~~~

Byte, halfword and word accesses and memops must be naturally aligned. A
doubleword may start at any byte address. A misaligned access of a packet whose
condition holds raises the misaligned-access exception, and the packet sends no
request.

Flow group (10)
~~~~~~~~~~~~~~~

::

   27:26 10 | 25:22 fop | 21:0 by fop

.. list-table::
   :header-rows: 1

   * - fop
     - Mnemonic
     - Fields and operation
   * - 0
     - jump
     - 21:17 cond, 16:0 s17. Target PC + s17 * 4.
   * - 1
     - call
     - As jump, and R31 = the address of the next packet.
   * - 2
     - jumpr
     - 21:17 cond, 16:12 rs. Target rs with bits 1:0 cleared.
   * - 3
     - callr
     - As jumpr, and R31 = the address of the next packet.
   * - 4
     - cmpjump
     - 21:20 cmp (0 eq, 1 gt, 2 gtu, 3 reserved), 19:18 pd, 17:13 rs, 12:8 rt,
       7:0 s8. P(pd) = cmp(rs, rt), and the jump to PC + s8 * 4 is taken when
       the result is true.
   * - 5
     - loop
     - 21 level n, 20 reg, 19:10 s10, 9:0 count. SAn = PC + s10 * 4 and LCn =
       u10 count, or LCn = R(count[4:0]) when reg is 1 (count[9:5] must then be
       zero).
   * - 6
     - trap
     - 7:0 u8. Raises the trap exception. Bits 21:8 must be zero.
   * - 7
     - rte
     - PC = ELR and STATUS = SSR. Bits 21:0 must be zero.
   * - 8
     - wait
     - The thread waits after the packet. Bits 21:0 must be zero.
   * - 9
     - tfrcr
     - 21:17 crd, 16:12 rs. C(crd) = rs.
   * - 10
     - tfrrc
     - 21:17 rd, 16:12 crs. rd = C(crs).
   * - 11 to 15
     - reserved
     -

PC is the address of the packet that holds the instruction. Jump, call, jumpr
and callr may be conditional. A taken jump replaces the loop handling of its
packet. Writes to P3:0 by tfrcr write all four predicates. Writing SCHED changes
the scheduling for packets selected after the packet commits.

XU group (11)
~~~~~~~~~~~~~

::

   27:26 11 | 25:20 op | 19:15 rd | 14:10 rs | 9:5 rt | 4:0 aux

Register names with a doubled letter (Rdd, Rss, Rtt) are pairs and their fields
must be even. Lane size z in aux[1:0] selects 8 (0), 16 (1), 32 (2) or 64 (3)
bits. Lanes are numbered from bit 0. The other aux bits are listed after the
operations.

.. list-table::
   :header-rows: 1

   * - op
     - Mnemonic
     - Operation
   * - 0
     - vadd
     - Rdd = Rss + Rtt per lane of size z, with sat
   * - 1
     - vsub
     - Rdd = Rss - Rtt per lane, with sat
   * - 2
     - vmax
     - signed maximum per lane
   * - 3
     - vmin
     - signed minimum per lane
   * - 4
     - vmaxu
     - unsigned maximum per lane
   * - 5
     - vminu
     - unsigned minimum per lane
   * - 6
     - vcmp.eq
     - P(rd[1:0]) bit i = (Rss == Rtt) in the lane of size z that holds
       byte i. rd[4:2] must be zero.
   * - 7
     - vcmp.gt
     - As vcmp.eq with (Rss > Rtt), signed
   * - 8
     - vcmp.gtu
     - As vcmp.eq with (Rss > Rtt), unsigned
   * - 9
     - vasl
     - Rdd = Rss << (Rt mod lane bits) per lane. rt is a single register.
   * - 10
     - vasr
     - arithmetic right shift per lane
   * - 11
     - vlsr
     - logical right shift per lane
   * - 12
     - and64
     - Rdd = Rss & Rtt
   * - 13
     - or64
     - Rdd = Rss | Rtt
   * - 14
     - xor64
     - Rdd = Rss ^ Rtt
   * - 16
     - vdmpy
     - Rdd = (aux[0] ? Rdd : 0) + sum over i of Rss.h[i] * Rtt.h[i], signed
       16 x 16 products, each shifted left by one when aux[1] is set, summed
       on 64 bits
   * - 17
     - vfir
     - Rdd.w[0] = acc0 + Rss.h[0] * Rt.h[0] + Rss.h[1] * Rt.h[1] and
       Rdd.w[1] = acc1 + Rss.h[1] * Rt.h[0] + Rss.h[2] * Rt.h[1], where acc is
       Rdd.w when aux[0] is set and zero otherwise. Products are signed, shifted
       left by one when aux[1] is set, and each sum saturates to 32 bits when
       sat is set. rt is a single register.
   * - 18
     - vmpyh
     - Rdd.h[i] = bits 31:16 of f(Rss.h[i] * Rtt.h[i]) for four lanes, signed
   * - 19
     - vmpywh
     - Rdd.w[i] = bits 47:16 of f(Rss.w[i] * Rt.h[i]) for two lanes, signed.
       rt is a single register.
   * - 20
     - mpy
     - Rdd = (aux[0] ? Rdd : 0) + Rs * Rt, 32 x 32 into 64 bits, unsigned
       when aux[3] is set. rs and rt are single registers.
   * - 21
     - mpyi
     - rd = low 32 bits of Rs * Rt
   * - 22
     - cmpy
     - 16-bit complex multiply of Rs and Rt (or its conjugate when aux[0] is
       set), below
   * - 23
     - lmsmac
     - Rd.h[i] = sat16(Rd.h[i] + r(Rs.h[0] * Rt.h[i])) for i = 0, 1, below
   * - 24
     - vrsad
     - Rdd = (aux[0] ? Rdd : 0) + sum over eight bytes of abs(Rss.b[i] -
       Rtt.b[i]), unsigned bytes, 64-bit sum
   * - 25
     - vacs
     - Add-compare-select, below
   * - other
     - reserved
     -

The aux bits that each operation uses are given below by the names of their
assembler flags. Every aux bit that an operation does not use must be zero, and
any other aux value is reserved.

.. list-table::
   :header-rows: 1

   * - Operation
     - aux[1:0]
     - aux[2]
     - aux[3]
   * - vadd, vsub
     - z
     - sat
     -
   * - vmax to vlsr (op 2 to 11)
     - z
     -
     -
   * - vdmpy
     - acc (bit 0), frac (bit 1)
     -
     -
   * - vfir
     - acc (bit 0), frac (bit 1)
     - sat
     -
   * - vmpyh, vmpywh
     - rnd (bit 0), frac (bit 1)
     - sat
     -
   * - mpy
     - acc (bit 0)
     -
     - u
   * - cmpy
     - conj (bit 0)
     -
     -
   * - vrsad
     - acc (bit 0)
     -
     -
   * - vacs
     -
     - sat
     -
   * - and64, or64, xor64, mpyi, lmsmac
     -
     -
     -

The sat bit saturates the lane results of vadd and vsub to the signed lane
width, and the results of vfir, vmpyh, vmpywh and vacs as their descriptions
give. USR.OVF is set when a saturation changes a result.

For vmpyh and vmpywh, f(p) shifts p left by one when aux[1] is set (fractional),
adds 0x8000 when aux[0] is set (rounding), and saturates the result to 32 bits
(vmpyh) or 48 bits (vmpywh) when sat is set, before the high part is taken.
Without sat, vmpyh takes bits 31:16 also when f(p) does not fit in 32 bits.

Complex multiply. Rs and Rt each hold a complex number with the real part in
bits 15:0 and the imaginary part in bits 31:16. With a = Rs.re, b = Rs.im,
c = Rt.re and d = Rt.im::

   re = sat32(((a*c - b*d) << 1) + 0x8000)[31:16]    (conjugate: a*c + b*d)
   im = sat32(((a*d + b*c) << 1) + 0x8000)[31:16]    (conjugate: b*c - a*d)
   Rd = im : re

after the complex multiply figure of the Hexagon article. The sums are formed
on 34 bits before saturation, and USR.OVF is set when a sum saturates.

LMS coefficient update. r(p) = sat32((p << 1) + 0x8000) >> 16, taken as a
signed 16-bit value. Rs.h[0] holds the scaled error and Rt holds two samples.
This is the 16-bit multiply-accumulate with rounding of the SPXK5 paper,
section 2.1, applied to two coefficients in Rd. USR.OVF is set when either
lane saturates.

Add-compare-select. Rs holds the old path metrics pm(m) in h[0] and
pm(m + M/2) in h[1], and Rt.h[0] holds the branch metric bm. Following
equations 5 and 6 of the SPXK5 paper::

   a0 = pm(m) + bm        b0 = pm(m + M/2) - bm
   a1 = pm(m) - bm        b1 = pm(m + M/2) + bm
   Rd.h[0] = max(a0, b0)  Rd.h[1] = max(a1, b1)
   HIST = (HIST << 2) | (s1 << 1) | s0

where si is 1 when bi > ai. The sums wrap on 16 bits, or saturate when sat
is set. A packet may hold only one instruction that writes HIST.

Duplex words
------------

A duplex word has parse bits 00 and holds two subinstructions, one in each
16-bit half::

   31:30 00 | 29:16 subinstruction for D1
   15:14 loop-end marks | 13:0 subinstruction for D0

Note that the loop-end marks of a duplex are in bits 15:14 (bit 14 ends loop 0,
bit 15 ends loop 1). Subinstruction fields r3 name R0 to R7, r4 name R0 to
R15, and p3 names the pairs R1:0 to R15:14 (register 2 * p3).

.. list-table::
   :header-rows: 1

   * - 13:11
     - Fields
     - Operation
   * - 0
     - 10:8 rt r3, 7:5 rs r3, 4:0 u5
     - rt = memw(rs + u5 * 4)
   * - 1
     - 10:8 rt r3, 7:5 rs r3, 4:0 u5
     - memw(rs + u5 * 4) = rt
   * - 2
     - 10:8 rtt p3, 7:5 rs r3, 4:0 s5
     - rtt = memd(rs), then rs = rs + s5 * 8
   * - 3
     - 10:8 rtt p3, 7:5 rs r3, 4:0 s5
     - memd(rs) = rtt, then rs = rs + s5 * 8
   * - 4
     - 10:8 rd r3, 7:0 s8
     - rd = rd + s8
   * - 5
     - 7:4 rd r4, 3:0 rs r4
     - rd = rs. Bits 10:8 must be zero.
   * - 6
     - 10:7 rd r4, 6:0 s7
     - rd = s7
   * - 7
     - 10:8 rt r3, 7:5 rs r3, 4:0 u5
     - rt = memub(rs + u5)

Subinstructions are never conditional, and they follow every rule for whole
instructions, such as the one on two writes to one register.

Hardware loops
--------------

A loop setup writes SAn and LCn. The body runs from SAn to the packet that
carries loop-end mark n. When a packet with mark 0 completes without a taken
jump, LC0 is examined: if it is above 1 it is decremented and the next packet
is the one at SA0, and otherwise LC0 becomes 0 and loop 1 is examined. Loop 1 is
examined when the packet has mark 1, takes no jump and does not go back to
SA0, with the same rule on LC1 and SA1. Otherwise the next packet is the
sequential one. A packet can end both loops. A taken jump in a loop-end packet
wins, and neither count changes. The back edge goes to SAn as it was before
the packet, even when the packet itself writes SAn by tfrcr.

Exceptions and interrupts
-------------------------

A packet that raises an exception has no effect other than the exception
entry: ELR is written, SSR = STATUS, STATUS.IE = 0, CAUSE is written and the
thread continues at EVB plus the vector offset. When a packet has several
faults, the first in the table wins.

.. list-table::
   :header-rows: 1

   * - Cause
     - CAUSE
     - Offset
     - ELR
   * - fetch ERROR
     - 0x04
     - 0x40
     - packet address
   * - illegal packet
     - 0x01
     - 0x10
     - packet address
   * - trap
     - 0x05 + (u8 << 8)
     - 0x50
     - next packet address
   * - misaligned access
     - 0x02
     - 0x20
     - packet address
   * - data ERROR
     - 0x03
     - 0x30
     - packet address
   * - interrupt line k
     - 0x80 + k
     - 0x60
     - address of the packet not yet executed

The trap exception takes ELR = the sequential next packet even in a loop-end
packet. rte behaves as a taken jump, so its packet has no loop handling, and
its commit-log record lists ``status``. Control registers with fixed zero bits
(EVB, USR, STATUS, SCHED) are listed in the commit log with those bits
cleared.

An ERROR answer on either data port takes priority over RETRY on the other,
so a packet with one of each raises the data ERROR exception and does not
replay. Interrupts are described in the interface document.

The wait instruction commits its packet and then stops the thread in the
WAITING state, from which an interrupt routed to it or a resume through the
control port wakes it.
