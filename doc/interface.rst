Interface
=========

This document gives everything that can be seen at the ports of ``eel_core``:
the port list, the fetch and data contracts that the instruction memory, the
TCM and the L2 implement, the commit trace, and the register map of the
AXI4-Lite control port. The memory models of the testbench are built from it,
and so is the later TCM block, so every rule of the contract is stated here.

Parameters and ports
--------------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Description
   * - ``NUM_THREADS``
     - 4
     - Hardware threads, 2 or 4. Thread numbers are always two bits wide.
       ``eel_fetch`` alone can also be built with 1 for its reduced layout,
       which the core does not support.
   * - ``NUM_GPRS``
     - 32
     - General registers per thread, 8, 16 or 32. Fewer registers are only
       used for proofs and reduced layouts.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - Core clock
   * - ``rst_ni``
     - in
     - logic
     - Active-low reset, asserted asynchronously, released synchronously
   * - ``imem_req_o``
     - out
     - ``imem_req_t``
     - Fetch request
   * - ``imem_rsp_i``
     - in
     - ``imem_rsp_t``
     - Fetch response
   * - ``dmem_req_o[1:0]``
     - out
     - ``dmem_req_t``
     - Data requests of slots D0 (port 0) and D1 (port 1)
   * - ``dmem_rsp_i[1:0]``
     - in
     - ``dmem_rsp_t``
     - Data responses
   * - ``dmem_wake_i[3:0]``
     - in
     - logic
     - Wake, one bit per thread
   * - ``irq_i[31:0]``
     - in
     - logic
     - Level-sensitive interrupt lines, active high
   * - ``s_axi_*``
     - both
     - logic
     - AXI4-Lite slave, 12-bit address, 32-bit data
   * - ``trace_o``
     - out
     - ``trace_t``
     - Commit trace

The struct types are defined in ``eel_pkg``. Response codes are
``RSP_OK`` (0), ``RSP_RETRY`` (1) and ``RSP_ERROR`` (2).

Port timing
~~~~~~~~~~~

Every port is synchronous to ``clk_i`` and is timed against it with the
budgets below, which the SoC must meet. No input reaches an output in the same
cycle, so every output depends only on flops of the core.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock period
     - 2500 ps (400 MHz)
   * - Clock uncertainty before the clock tree is built
     - 50 ps for setup (20 ps of jitter, 30 ps of skew), 20 ps for hold
   * - Input arrival after the clock edge
     - 0 ps to 1000 ps
   * - Output required before the next clock edge
     - 1000 ps, with no hold requirement beyond 0 ps
   * - Transition at every input
     - 40 ps
   * - Load on every output
     - 4 fF

Fetch port
----------

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Description
   * - ``imem_req_t.valid``
     - 1
     - A request this cycle
   * - ``imem_req_t.tid``
     - 2
     - Requesting thread
   * - ``imem_req_t.addr``
     - 32
     - Line address, bits 3:0 zero
   * - ``imem_rsp_t.valid``
     - 1
     - A response this cycle
   * - ``imem_rsp_t.code``
     - 2
     - OK, RETRY or ERROR
   * - ``imem_rsp_t.data``
     - 128
     - The 16-byte line, byte 0 at bits 7:0, valid with OK

The core may send one request every cycle. Every request is answered exactly
two cycles later, with ``valid`` set, in request order. The memory does not
hold back a request. It may answer RETRY at any time, and the core then
requests the line again. ERROR marks the line as unreadable. The instruction
memory is read-only to the core and separate from the data memory.

Data ports
----------

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Description
   * - ``dmem_req_t.valid``
     - 1
     - A request this cycle
   * - ``dmem_req_t.we``
     - 1
     - Write
   * - ``dmem_req_t.size``
     - 2
     - 0 byte, 1 halfword, 2 word, 3 doubleword
   * - ``dmem_req_t.lock``
     - 1
     - Memop lock-read (``we`` = 0)
   * - ``dmem_req_t.unlock``
     - 1
     - Memop write-unlock (``we`` = 1)
   * - ``dmem_req_t.tid``
     - 2
     - Thread of the packet
   * - ``dmem_req_t.addr``
     - 32
     - Byte address
   * - ``dmem_req_t.wdata``
     - 64
     - Write data, byte 0 is the byte at ``addr``
   * - ``dmem_rsp_t.valid``
     - 1
     - A response this cycle
   * - ``dmem_rsp_t.code``
     - 2
     - OK, RETRY or ERROR
   * - ``dmem_rsp_t.rdata``
     - 64
     - Read data with OK, byte 0 is the byte at ``addr``; bytes beyond the
       size are zero

Each port carries at most one request per cycle, and every request is answered
exactly two cycles later on the same port. Byte, halfword, word and memop
requests are naturally aligned. A doubleword may start at any byte address.

Address map of the data side:

.. list-table::
   :header-rows: 1

   * - Range
     - Target
   * - 0x0000_0000 to 0x0003_FFFF
     - TCM, 256 KB, eight banks of 64 bits selected by address bits 5:3
   * - 0x1000_0000 to 0x100F_FFFF
     - L2, 1 MB
   * - anything else
     - unmapped, answered ERROR

Outcome of the two requests of one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two requests of one cycle always belong to one packet of one thread, and
the memory decides their outcomes together, in this order:

1. A request whose bytes are not all inside one target, or inside no target,
   is answered ERROR. A memop to anything but the TCM is answered ERROR.
2. A TCM request that touches a bank locked by another thread is answered
   RETRY, and the thread is woken when the bank unlocks.
3. A read and a write of the cycle that touch one bank: the read is served and
   the write is answered RETRY. Two reads of one bank that touch the same
   64-bit row are both served from one row read. Two reads of one bank in
   different rows: port 0 is served and port 1 is answered RETRY. Two writes
   are both served, port 0 first.
4. An L2 request is answered RETRY unless its line (64 bytes) is present. A
   missed line is filled after a variable delay, and the thread is then woken.
   Every L2 line starts absent after reset, and a filled line stays present.
5. The memory may answer any request RETRY at random (the models inject such
   retries), and wakes the thread later.
6. A write is performed only if neither request of the cycle is answered RETRY
   or ERROR. A write that is not performed for this reason, and that was not
   already answered ERROR, is answered RETRY.

A doubleword that crosses a 64-bit boundary touches two banks (or two rows of
one bank pair) and is served only if both are free. So a packet's loads always
see memory as it was before the packet's stores, and a packet that is not
answered OK on every port has changed no memory.

Memops
~~~~~~

A lock-read is a read that also locks its bank for the requesting thread when
it is answered OK. A retried or faulted lock-read takes no lock. The owner's
write-unlock to the same address is always served, is never retried, performs
the write and releases the lock. Requests of the owner thread to its locked
bank are served as usual. Note that the core holds a lock for exactly five
cycles (from the lock-read to the write-unlock), so the lock is never held
across an idle owner.

The core does not send the lock-read of a memop to a bank for which another
thread waits ahead of it. A thread waits for a bank from its request that is
answered RETRY on that bank while another thread holds the lock, or from its
own lock-read that the core held back, until the packet commits or is
abandoned, and the threads that wait for a bank are served in the order in
which they began to wait (Microarchitecture, Memops). The packet whose
lock-read is held back parks and replays without a RETRY answer or a wake.
The reserved thread's lock-reads are never held back.

Wake
~~~~

``dmem_wake_i[t]`` is a one-cycle pulse that tells thread t that a retried
access of its own can now be served. Every RETRY answer is followed by a wake
of its thread, and a wake follows the request that it answers:

* a retry on a bank locked by another thread is woken in the cycle after the
  owner's write-unlock request,
* an L2 miss is woken when its line has been filled,
* any other retry (a bank conflict, a write held back by a RETRY on the other
  port, a random retry) is woken at any time from the cycle after the request,
  so possibly before the RETRY response arrives.

A write held back only by an ERROR on the other port owes no wake, because its
packet takes an exception. A spurious wake may come at any time and only costs
a replay. The core counts a wake from the cycle in which its packet's requests
leave in E2, through the packet's W stage and the cycle after it, in which the
park takes effect, and while the thread is parked.

Order between threads
~~~~~~~~~~~~~~~~~~~~~

Requests of different threads never share a cycle, so the memory serves them in
cycle order. Accesses of different threads to one word are ordered by the
cycles in which they are served, and the core gives no other order between
threads. Memops of several threads to one word are serialized by the lock, in
an order that is free.

Reset
~~~~~

The memory system shares the core's reset. Reset releases every lock, forgets
every retried access and every pending fill, and answers no request that was
sent before it. While ``rst_ni`` is low the core sends no fetch or data
request and holds every AXI ready low, and a response that arrives then is
ignored. The first request may leave in the first cycle after reset ends.

Commit trace
------------

``trace_o`` carries one record for each packet that commits or takes an
exception, in the cycle after the packet's W stage, and one when a thread takes
an interrupt. Records of one thread come in program order. The trace exists
only when the core is built with the parameter ``TRACE`` set to 1, as every
testbench does. Synthesis and layout leave ``TRACE`` at its default of 0, and
``trace_o`` is then driven to zero.

.. list-table::
   :header-rows: 1

   * - Field
     - Description
   * - ``valid``
     - A record this cycle
   * - ``tid``
     - Thread
   * - ``pc``
     - Packet address. For an interrupt, the address of the packet that was
       not executed.
   * - ``next_pc``
     - Address of the thread's next packet, or the vector
   * - ``exc``
     - The packet took an exception, or the record is an interrupt entry
   * - ``cause``
     - CAUSE value when ``exc`` is set
   * - ``gpr[9:0]``
     - Register writes (``en``, ``id``, ``data``). Ids 0 to 31 are R0 to R31,
       32 M0, 33 M1, 34 CS0, 35 CS1. A pair appears as its two registers.
   * - ``pred_en[3:0]``, ``pred[3:0]``
     - Predicate writes and values
   * - ``cr[5:0]``
     - Writes of the other control registers (``en``, ``num``, ``data``),
       including the loop counts that a loop-end packet changes
   * - ``st[1:0]``
     - Stores of ports 0 and 1 (``en``, ``addr``, ``size``, ``data``)

A packet that takes an exception has no writes in its record.

Commit log
~~~~~~~~~~

Testbenches and the instruction-set simulator both print one line per record,
and a thread's lines must match exactly. The fields are lower-case hex without
a prefix::

   T<tid> <pc:8> C <writes> -> <next_pc:8>
   T<tid> <pc:8> X <cause:4> -> <next_pc:8>

The writes are separated by single spaces, in this order, each at most once:
registers by id (``r0=`` to ``r31=``, then ``m0=``, ``m1=``, ``cs0=``,
``cs1=``) with eight digits, predicates (``p0=`` to ``p3=``) with two digits,
control registers by number with eight digits and their names from the
instruction set (``sa0 lc0 sa1 lc1 usr hist elr ssr cause evb status sched``),
then stores of port 0 and port 1 as ``[<addr:8>]<b|h|w|d>=<data>`` with 2, 4,
8 or 16 digits. A write is listed whenever the packet performs it, even if the
value does not change. A loop-end packet lists the count it writes. A saturating
instruction that saturates lists ``usr``. An example::

   T0 00000100 C r1=00000005 p0=ff lc0=00000003 [00000200]w=00000005 -> 000000f0

AXI4-Lite control port
----------------------

The slave accepts one write and one read at a time. Reads are accepted only in
odd cycles and write addresses and data only in even cycles, so no ready
depends on a valid of the same cycle. Cycle 0 is the first cycle in which
``rst_ni`` is high. Nothing is accepted in it, so the first read can be
accepted in cycle 1 and the first write in cycle 2. A write completes when both
its address and data have been accepted, and every response has OKAY (0),
SLVERR (2) or DECERR (3). An address that maps to no register answers DECERR.
An address whose bits 1:0 are not zero maps to no register, and DECERR takes
precedence over SLVERR. A write of a register that is read-only answers SLVERR
and writes nothing. Byte strobes other than all ones answer SLVERR and write
nothing.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ID
     - RO
     - 0xEE1D_0100
   * - 0x004
     - SCHED
     - RW
     - As control register SCHED: bit 0 dynamic mode, bit 1 reservation
       enable, bits 3:2 reserved thread
   * - 0x008
     - CYCLE_LO
     - RO
     - Cycle counter, bits 31:0
   * - 0x00C
     - CYCLE_HI
     - RO
     - Cycle counter, bits 63:32, captured when CYCLE_LO is read
   * - 0x010 + 4t
     - ISSUED[t]
     - RO
     - Packets of thread t issued. Every issue counts, a replay and a packet
       later removed included, and no micro-op does. Zero for a thread at or
       above ``NUM_THREADS``.
   * - 0x020
     - MACS
     - RO
     - 16x16 multiply operations performed by X0 and X1 in committed packets.
       A 32x16 product counts two and a 32x32 product four, the multipliers
       it takes.
   * - 0x024
     - EMPTY
     - RO
     - Cycles in which neither a packet nor a memop write micro-op issued. A
       cycle of an entry or debug micro-op counts.
   * - 0x028
     - RETRIES
     - RO
     - Packets that parked, including packets whose lock-read the core held
       back (Memops)
   * - 0x02C
     - PERF_CLEAR
     - WO
     - Writing 1 to bit 0 clears the counters above. Reads as zero.

Interrupt registers
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x100
     - IRQ_ENABLE
     - RW
     - One enable bit per line
   * - 0x104
     - IRQ_RAW
     - RO
     - The lines as sampled
   * - 0x108
     - IRQ_PENDING
     - RO
     - Sampled lines that are enabled
   * - 0x180 + 4k
     - IRQ_CFG[k]
     - RW
     - Bits 1:0 target thread, bits 7:4 priority (15 is highest). Other bits
       read as zero. A line whose target is at or above ``NUM_THREADS`` is
       never taken.

The lines are sampled into IRQ_RAW in every cycle. In the next cycle the
enabled pending line of the highest priority among the lines that target a
thread is registered as that thread's request, and a tie goes to the lower
line number. A write of IRQ_ENABLE or IRQ_CFG is used from the cycle in which
its response is given. The lines are level-sensitive, so the request follows
the line and a handler must clear its source before it returns.

A thread takes its request at its next packet boundary when STATUS.IE is set
and the thread is running or parked, not stepping and not being halted. It
stops issuing, and the entry is made once every older packet of the thread has
left W (a memop takes its write pass first). The entry writes ELR with the
address of the next packet not executed, SSR = STATUS, STATUS.IE = 0 and
CAUSE = 0x80 + line, and the thread continues at EVB + 0x60. A parked thread
abandons its packet, so ELR holds that packet's address. A request is not
taken if an older packet clears IE. A waiting thread is woken by a request
routed to it whatever IE is, and takes the interrupt only if IE is set.
Handlers are not nested by hardware.

The first handler packet of the reserved thread issues at most 12 cycles after
its line is asserted (its first selection in S, also when it then parks), in
both modes and under data and fetch retries. The bound assumes that the packet
at the vector writes no loop register (no loop setup, loop-end mark or tfrcr to
SA0, LC0, SA1 or LC1) and that EVB and the reservation have not changed in the
last ten cycles. Other threads fetch the vector after the entry.

A line that drops before its entry is made is owed no entry. The entry is made
in W, by the entry micro-op or by a packet that would park, so a short pulse
can be missed. A line that drops after the micro-op was sent is still taken
unless an older packet faults or parks. A request of the reserved thread
that held the thread's memop first pass for its entry is kept in the same way
until its micro-op is sent, unless the thread is halted or stepped or the
reservation changes first (Scheduling in the microarchitecture). If the
thread has another request by then, that request's line is taken. The same
holds when the line is
disabled or moved to another thread, so a line moved while it is pending can
be taken by both threads.
When a line is dropped in this way, the bound holds from the rise of the line
that is taken next.

Thread registers
~~~~~~~~~~~~~~~~

Thread t has a block at 0x400 + 0x200 t.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - CTRL
     - WO
     - Bit 0 start, bit 1 halt, bit 2 resume, bit 3 step. A write must set at
       most one bit. Reads as zero.
   * - 0x004
     - STATE
     - RO
     - Bits 1:0 state (0 HALTED, 1 RUNNING, 2 WAITING, 3 PARKED), bit 4 a halt
       is pending, from the second cycle after the halt is accepted until the
       thread is HALTED. A halt written to a HALTED thread sets no pending
       halt.
   * - 0x008
     - PC
     - RW
     - The address of the thread's next packet. Written only while HALTED.
       Bits 1:0 of a write are ignored. They read as zero unless the thread
       returned by rte, or took a loop back edge, to an ELR, SA0 or SA1 value
       written with them set, because those targets are used as written.
   * - 0x080 + 4n
     - R[n]
     - RW
     - General register n, only while HALTED
   * - 0x100 + 4n
     - C[n]
     - RW
     - Control register n, only while HALTED

Start moves a HALTED thread to RUNNING at PC. Halt stops a thread at its next
packet boundary, abandoning a parked packet. A halt of a WAITING thread acts at
once, and PC then holds the packet after the wait. Resume ends WAITING. Step
runs one packet of a HALTED thread and halts it again. Start and step are
ignored unless the thread is HALTED, and resume unless it is WAITING.

A stepped packet that parks waits for its wake and replays. The step ends when
the packet commits, after its memop write pass, or takes an exception, and the
thread then halts at the next packet or at the handler. A stepped packet with a
wait halts the thread at the next packet without waiting. A stepped thread
takes no interrupt.

R[n] and C[n] are accessed by a debug micro-op that the thread issues in its
own turn through the normal operand and commit paths. The response is given
when the micro-op commits, and no other transfer is accepted meanwhile. Once
the response is valid, the other channel can accept a transfer while the
response waits for its ready. No
redirect of the halted thread removes the micro-op, so once issued it always
commits. Debug writes do not appear in the commit trace. C[11] returns PC
without a micro-op. A write of C[11] or C[18] answers SLVERR, and C[19] to
C[31] and R[n] at or above ``NUM_GPRS`` answer DECERR. Access to PC, R[n] or
C[n] of a thread that is not HALTED answers SLVERR and has no effect. A thread counts
as running from the cycle after the write of its start or step is accepted,
although its STATE reads HALTED for one more cycle, so an access taken in that
cycle answers SLVERR as well. A start or step written then is ignored. A thread of a
number at or above ``NUM_THREADS`` answers DECERR.

Reset
-----

Reset clears every register of the core. After reset every thread is HALTED
with PC zero, the mode is interleaved with no reservation, and every counter is
zero.

Port assertions
---------------

``eel_core`` checks the rules of this document at its own ports with the
macros of ``eel_assert.svh``, so they run in every simulation of the core and
are removed under ``SYNTHESIS``. A rule that the memory or the AXI master must
keep is checked in the same way, because the core depends on it. Every
assertion except ``CoreQuietInReset`` is disabled while ``rst_ni`` is low.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``CoreQuietInReset``
     - While ``rst_ni`` is low, no fetch or data request is valid and
       ``awready``, ``wready`` and ``arready`` are low. It is sampled at the
       rising edge, where a request that is not cleared by the asynchronous
       reset still shows.
   * - ``CoreFetchRspTiming``
     - A fetch response is valid exactly when a request was sent two cycles
       earlier with no reset in between
   * - ``CoreFetchRspCode``
     - A fetch response carries OK, RETRY or ERROR
   * - ``CoreDataRspTiming``
     - The same as ``CoreFetchRspTiming`` for each data port
   * - ``CoreDataRspCode``
     - A data response carries OK, RETRY or ERROR
   * - ``CoreDataThread``
     - A data request names a thread below ``NUM_THREADS``
   * - ``CoreDataOneThread``
     - The two data requests of one cycle belong to one thread
   * - ``CoreReadDataSized``
     - Read data answered OK is zero beyond the size of its request
   * - ``CoreLockReleased``
     - A lock-read answered OK is followed four cycles after its request by a
       write-unlock of the same thread and address, unless reset comes first
   * - ``CoreUnlockOwed``
     - Every write-unlock has such a lock-read
   * - ``CoreAxiAwHeld``, ``CoreAxiWHeld``, ``CoreAxiArHeld``
     - A valid address or write data is held with its payload unchanged until
       it is accepted
   * - ``CoreAxiBHeld``, ``CoreAxiRHeld``
     - A valid response is held with its payload unchanged until it is taken
   * - ``CoreAxiBAfterWrite``, ``CoreAxiRAfterRead``
     - A response is given only for an accepted transfer whose response has
       not been taken
   * - ``CoreAxiOneWrite``, ``CoreAxiOneRead``
     - A second write address, write data or read address is accepted only
       once the response of the first has been taken, at the latest in the
       same cycle
   * - ``CoreAxiReadPhase``, ``CoreAxiWritePhase``
     - ``arready`` is high only in odd cycles and ``awready`` and ``wready``
       only in even cycles, numbered as for the control port
   * - ``CoreAxiRespCode``
     - No response is EXOKAY
   * - ``CoreAxiStrobeError``
     - A write with byte strobes other than all ones is not answered OKAY
   * - ``CoreTraceOff``
     - With ``TRACE`` = 0, ``trace_o`` is zero. The core testbench sets
       ``TRACE``, so this check runs only in a build without the trace.

The line address and thread of a fetch request, the alignment of a data
request and the lock and unlock rules of a single request are asserted inside
``eel_fetch`` and ``eel_du``. The wake rules are not asserted, because the
wait before a wake has no bound.
