# eel_du unit testbench

The testbench drives one `eel_du` (port 0) through a model of the pipeline stages, the scheduler and the W decision. A second, standalone `eel_agu` is driven with directed and random vectors. The reference model is written in the testbench from the instruction set, with 64-bit integer arithmetic for the circular increment and a bit loop for the bit reverse.

## Stimulus

Each cycle a random thread issues a packet into R, or the slot stays empty. About 20 percent of packets hold an ALU32 operation and 70 percent a load, store or memop in a random mode and size. A store or memop is held back while its thread has a packet in R or E1. When a memop first pass enters W, its write micro-op enters R, and the thread issues nothing between the two passes. The write micro-op is given random operands, condition and `req_ok_e1_i`, which the unit must ignore. Conditions are false for 15 percent of packets, and 4 percent carry a fault from another slot.

About 40 percent of packets carry a random mask of closed banks, which is driven on `closed_banks_e1_i` while the packet is in E1, and an empty E1 gets a random mask. A memop first pass to a TCM address whose bank is in the mask is closed. The model expects no request and `lock_closed_e2_o` in E2 and RETRY in W, so the thread parks, and the write micro-op behind it sends nothing. A load, a store, a write micro-op or a memop outside the TCM is never closed.

The memory answers every request two cycles later with RETRY (20 percent), ERROR (5 percent) or OK, and with random load data that is zero beyond the size. A port with no answer due carries code OK and random data, which an access that sent nothing must not take. The other port of the packet is given its own random code. The W decision follows the priority of the specification, so a load answered OK is often parked by a retry on the other port. A parked thread is woken after zero to six cycles and issues the same packet again, or is abandoned instead (3 percent per cycle).

The replay entry takes the decision of its own W cycle, but the scheduler acts on it one cycle later. In that cycle every packet of the thread in R to W is cleared in `pipe_i`, including one that was selected while the decision was made, and the thread issues nothing. A younger load in E2 during the decision cycle therefore still sends its request.

A directed case runs right after reset, before the random traffic. Thread 1 issues four packets one at a time, each with bank 3 closed: a word memop to 0x118 (bank 3), a memop to 0x120 (bank 4), a load from 0x118 and a memop to the L2 at 0x1000_0118. Nothing removes a write micro-op in this case, so the one behind the closed lock-read reaches E2 and W. The case checks that the closed lock-read sends no request, raises `lock_closed_e2_o` and is answered RETRY in W, that its write micro-op sends no request and traces no store, and that the other three packets send their requests without `lock_closed_e2_o`. Each of the seven packets must reach E2 and W exactly once.

Circular operands place the base near a buffer that may lie at either end of the address space, with lengths of 0, 1 to 4, 16, 0xFFFF or random, and increments below, equal to and above the length in both directions.

## Checks

| Stage | Outputs compared with the model |
| --- | --- |
| E1 | `misalign_e1_o`, `cmp_e1_o` |
| E2 | every field of `dmem_req_o`, `lock_closed_e2_o`, `lane_e2_o`, `base_e2_o`, `pred_e2_o` |
| W | `ld_w_o` (extension of fresh or kept data), `stat_w_o`, `st_w_o` (also the write-unlock) |

The testbench is built and run twice, with `TRACE` set and clear. With `TRACE` clear, `st_w_o` must stay zero.

A write-unlock is expected exactly when the first pass sent its lock-read and was answered OK. Its address, size and data (the memop result on the lock-read data, truncated to the size) are compared in E2 and on `st_w_o` in W, and the memory always answers it OK.

The replay entry is modelled per thread, including the rule that the replay spends the done bit when it reaches E2. The run fails if any of the following was never seen: circular wraps up and down, a wrap with an increment of at least the length, a bit-reversed access, a misaligned access, a negative signed byte and halfword, a stored access, a kept load, a load kept while the other port retried with another thread's packet one stage behind, a replay returned in W, an abandon, a request that left from a packet removed one stage later, a lock-read answered OK, a write-unlock of each memop operation, a write micro-op removed with its parked first pass, a closed lock-read, a TCM lock-read sent while only other banks were closed, another TCM access to a closed bank and an L2 lock-read with the bank bits of a closed bank.

## Running

```
make -C dv/unit/du            # lint eel_du, build and run seed 1
make -C dv/unit/du run SEED=7 CYCLES=500000
```

The builds go to `build/du/trace/` and `build/du/notrace/`. Each run ends with `TB PASS cycles=N` or `TB FAIL errors=N`.
