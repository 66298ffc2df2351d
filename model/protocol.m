const
  NUM_THREADS : 2;
  ITERATIONS : 2;
  NO_THREAD : NUM_THREADS;

  -- banks a memop may choose: bank 0 holds W and V, bank 1 holds U
  MEMOP_BANKS : 2;

  -- reserved thread, or NO_THREAD for no reservation
  RESERVED : NO_THREAD;

  HOLD_RULE : true;
  HOLD_SEES_EARLY_WAKE : true;
  HOLD_WAITS_FOR_REGISTERED_PARK : false;
  HOLD_EXEMPTS_REPLAY : true;
  UNLOCK_WAKE_PROMPT : true;
  CONFLICT_WAKE : true;
  RANDOM_RETRY : true;
  SPURIOUS_WAKE : false;

  STREAK_BOUND : 1;

  -- interleaved mode, in which a first pass is not held but its lock-read is
  -- closed on the banks that woken threads met locked
  INTERLEAVED : false;
  LOCK_MET_AT_DECISION : false;
  BANKS_TAKEN_AT_ISSUE : true;
  CLOSED_CLEARS_BANKS : true;
  CLOSED_REPLAY_EXEMPT : false;

  -- interrupt requests of the reserved thread per run
  ENTRY_IRQS : 1;
  REQUEST_HOLD : true;
  ENTRY_HOLD : true;
  STREAK_KEPT_ON_ABANDON : false;

type
  tid_t : 0..NUM_THREADS-1;
  owner_t : 0..NUM_THREADS;
  port_t : 0..1;
  bank_t : 0..1;
  row_t : 0..1;
  pc_t : 0..2;
  iter_t : 0..ITERATIONS;
  word_t : 0..NUM_THREADS*ITERATIONS;
  streak_t : 0..STREAK_BOUND+1;

  code_t : enum { RSP_OK, RSP_RETRY };
  irq_t : enum { IRQ_IDLE, IRQ_NEXT, IRQ_DUE, IRQ_SENT };

  state_t : enum {
    TS_READY,
    TS_ISSUED,
    TS_WAIT,
    TS_PARKING,
    TS_PARKED,
    TS_MID,
    TS_UNLOCK,
    TS_DONE
  };

  req_t : record
    valid : boolean;
    we : boolean;
    lock : boolean;
    unlock : boolean;
    bank : bank_t;
    row : row_t;
    wdata : word_t;
  end;

  rsp_t : record
    valid : boolean;
    code : code_t;
    rdata : word_t;
  end;

  thread_t : record
    st : state_t;
    pc : pc_t;
    iter : iter_t;
    replay : boolean;
    woken : boolean;
    wake_rec : boolean;
    met : array [bank_t] of boolean;
    closed : array [bank_t] of boolean;
    lock_closed : boolean;
    inject : boolean;
    sent : array [port_t] of boolean;
    row1 : row_t;
    mbank : bank_t;
    done : array [port_t] of boolean;
    kept : array [port_t] of word_t;
    mdata : word_t;
  end;

var
  core : array [tid_t] of thread_t;
  rsp : array [tid_t] of array [port_t] of rsp_t;

  mem : array [bank_t] of array [row_t] of word_t;
  lock_owner : array [bank_t] of owner_t;
  waiter : array [tid_t] of array [bank_t] of boolean;
  wake_out : array [tid_t] of boolean;

  -- reference values kept beside the design
  served : array [tid_t] of array [port_t] of word_t;
  serve_count : array [tid_t] of array [port_t] of 0..2;
  store_count : array [tid_t] of 0..2;
  memops : 0..NUM_THREADS*ITERATIONS;
  streak : array [tid_t] of streak_t;
  blocked_in_hold : array [tid_t] of array [bank_t] of boolean;
  attempted : array [tid_t] of boolean;
  closed_blocked : array [tid_t] of boolean;
  lock_new : array [bank_t] of boolean;

  -- interrupt entry of the reserved thread
  irq : irq_t;
  irqs_left : 0..ENTRY_IRQS;

-- packet requests

function packet_req(t : tid_t; p : port_t) : req_t;
var
  r : req_t;
begin
  alias c : core[t] do
    r.valid := false;
    r.we := false;
    r.lock := false;
    r.unlock := false;
    r.bank := 0;
    r.row := 0;
    r.wdata := 0;

    switch c.pc
    case 0:
      r.valid := p = 0;
      r.lock := p = 0;
      r.bank := c.mbank;
    case 1:
      r.valid := true;
      if p = 1 then
        r.row := c.row1;
      end;
    case 2:
      r.valid := true;
      r.row := 1;
      r.we := p = 1;
      r.wdata := t + 1;
    end;

    if c.done[p] then
      r.valid := false;
    end;

    if !r.valid then
      undefine r;
      r.valid := false;
    end;
  end;
  return r;
end;

-- wakes

procedure deliver_wake(t : tid_t);
begin
  alias c : core[t] do
    if c.st = TS_WAIT | c.st = TS_PARKING then
      c.wake_rec := true;
    elsif c.st = TS_PARKED then
      c.st := TS_READY;
      c.woken := true;
    end;
  end;
end;

procedure send_wake(t : tid_t);
begin
  if UNLOCK_WAKE_PROMPT then
    deliver_wake(t);
  else
    wake_out[t] := true;
  end;
end;

-- memory side

procedure memory_cycle(t : tid_t; req : array [port_t] of req_t; random : array [port_t] of boolean);
var
  retry : array [port_t] of boolean;
  met : array [bank_t] of boolean;
  any_retry : boolean;
  lock_retry : boolean;
  counted : boolean;
  first_attempt : boolean;
begin
  for p : port_t do
    retry[p] := false;
  end;
  for b : bank_t do
    met[b] := false;
  end;
  lock_retry := false;
  counted := false;
  first_attempt := !attempted[t];
  attempted[t] := true;

  -- locked bank
  for p : port_t do
    if req[p].valid then
      alias b : req[p].bank do
        if lock_owner[b] != NO_THREAD & lock_owner[b] != t then
          retry[p] := true;
          lock_retry := true;
          met[b] := true;
          if lock_owner[b] != RESERVED & lock_new[b] & !blocked_in_hold[t][b] then
            counted := true;
            blocked_in_hold[t][b] := true;
          end;
          waiter[t][b] := true;
        end;
      end;
    end;
  end;

  -- conflicts inside the cycle
  if req[0].valid & req[1].valid & !retry[0] & !retry[1] & req[0].bank = req[1].bank then
    if req[0].we != req[1].we then
      if req[0].we then
        retry[0] := true;
      else
        retry[1] := true;
      end;
    elsif !req[0].we & req[0].row != req[1].row then
      retry[1] := true;
    end;
  end;

  -- injected retries
  for p : port_t do
    if req[p].valid & random[p] & !req[p].unlock then
      retry[p] := true;
    end;
  end;

  any_retry := false;
  for p : port_t do
    if req[p].valid & retry[p] then
      any_retry := true;
    end;
  end;

  -- starvation count, one step per lock hold
  if lock_retry then
    assert !(counted & closed_blocked[t]) "closed thread blocked again";
    if counted & streak[t] <= STREAK_BOUND then
      streak[t] := streak[t] + 1;
    end;
  else
    streak[t] := 0;
    closed_blocked[t] := false;
  end;
  if INTERLEAVED then
    core[t].met := met;
  end;

  if any_retry & !lock_retry & (CONFLICT_WAKE | exists p : port_t do random[p] & req[p].valid end) then
    wake_out[t] := true;
  end;

  -- serve
  for p : port_t do
    if req[p].valid then
      rsp[t][p].valid := true;
      if retry[p] | (req[p].we & any_retry) then
        assert !req[p].unlock "write-unlock retried";
        rsp[t][p].code := RSP_RETRY;
        undefine rsp[t][p].rdata;
      else
        rsp[t][p].code := RSP_OK;
        if req[p].we then
          undefine rsp[t][p].rdata;
        else
          rsp[t][p].rdata := mem[req[p].bank][req[p].row];
          served[t][p] := mem[req[p].bank][req[p].row];
          assert serve_count[t][p] < 2 "load served twice";
          serve_count[t][p] := serve_count[t][p] + 1;
        end;
      end;
    end;
  end;

  -- reads see memory before the writes of the cycle
  for p : port_t do
    if req[p].valid & req[p].we & !any_retry then
      alias b : req[p].bank do
        if req[p].unlock then
          assert lock_owner[b] = t "write-unlock from a thread that holds no lock";
          mem[b][req[p].row] := req[p].wdata;
          lock_owner[b] := NO_THREAD;
          undefine lock_new[b];
          for u : tid_t do
            blocked_in_hold[u][b] := false;
            if waiter[u][b] then
              waiter[u][b] := false;
              send_wake(u);
            end;
          end;
        else
          assert store_count[t] = 0 "store performed twice";
          store_count[t] := store_count[t] + 1;
          mem[b][req[p].row] := req[p].wdata;
        end;
      end;
    end;
  end;

  -- only the lock of a new first pass counts, which a closed attempt leaves new
  if req[0].valid & req[0].lock & rsp[t][0].code = RSP_OK then
    assert lock_owner[req[0].bank] = NO_THREAD "second lock owner";
    lock_owner[req[0].bank] := t;
    lock_new[req[0].bank] := first_attempt;
  end;
end;

-- core side

function woken_for_hold(u : tid_t) : boolean;
begin
  return core[u].woken
         | (!HOLD_WAITS_FOR_REGISTERED_PARK & core[u].wake_rec
            & (core[u].st = TS_PARKING | (HOLD_SEES_EARLY_WAKE & core[u].st = TS_WAIT)));
end;

-- dynamic mode holds a new first pass in S while any other thread is woken
function held(t : tid_t) : boolean;
begin
  if !HOLD_RULE | t = RESERVED | INTERLEAVED then
    return false;
  end;
  if HOLD_EXEMPTS_REPLAY & core[t].woken then
    return false;
  end;
  return exists u : tid_t do u != t & woken_for_hold(u) end;
end;

-- interleaved mode closes the lock-read instead
function closes(t : tid_t) : boolean;
begin
  return INTERLEAVED & HOLD_RULE & t != RESERVED;
end;

-- the lock met in E2 is known from E3, before the answer
function bank_taken(u : tid_t; b : bank_t) : boolean;
begin
  return woken_for_hold(u) & core[u].met[b]
         & (!LOCK_MET_AT_DECISION | core[u].st != TS_WAIT);
end;

procedure take_banks(t : tid_t);
begin
  alias c : core[t] do
    for b : bank_t do
      c.closed[b] := !(CLOSED_REPLAY_EXEMPT & c.lock_closed)
                     & exists u : tid_t do u != t & bank_taken(u, b) end;
    end;
  end;
end;

-- E1 and E2 of a first pass that may be closed
procedure send_lock_read(t : tid_t);
var
  req : array [port_t] of req_t;
  random : array [port_t] of boolean;
begin
  alias c : core[t] do
    if !BANKS_TAKEN_AT_ISSUE then
      take_banks(t);
    end;
    c.st := TS_WAIT;
    if c.closed[c.mbank] then
      -- not sent, answered RETRY by the core with the wake recorded in E2
      c.sent[0] := true;
      c.sent[1] := false;
      rsp[t][0].valid := true;
      rsp[t][0].code := RSP_RETRY;
      undefine rsp[t][0].rdata;
      c.wake_rec := true;
      c.lock_closed := true;
      if streak[t] > 0 then
        closed_blocked[t] := true;
      end;
      if CLOSED_CLEARS_BANKS then
        for b : bank_t do
          c.met[b] := false;
        end;
      end;
    else
      for p : port_t do
        req[p] := packet_req(t, p);
        c.sent[p] := req[p].valid;
      end;
      random[0] := c.inject;
      random[1] := false;
      c.lock_closed := false;
      memory_cycle(t, req, random);
    end;
    undefine c.closed;
    undefine c.inject;
  end;
end;

-- a packet issued later reaches E2 later
procedure send_issued();
begin
  for u : tid_t do
    if core[u].st = TS_ISSUED then
      send_lock_read(u);
    end;
  end;
end;

-- the reserved thread's own hold before its request, and in dynamic mode the
-- hold of the thread whose turn follows it
function entry_held(t : tid_t) : boolean;
begin
  if RESERVED = NO_THREAD then
    return false;
  end;
  if t = RESERVED then
    return REQUEST_HOLD & irq = IRQ_NEXT;
  end;
  return ENTRY_HOLD & !INTERLEAVED & irq = IRQ_DUE & t = (RESERVED + 1) % NUM_THREADS;
end;

function request_pending() : boolean;
begin
  return irq = IRQ_DUE | irq = IRQ_SENT;
end;

function issue_stopped(t : tid_t) : boolean;
begin
  return t = RESERVED & request_pending();
end;

procedure clear_entry(t : tid_t);
begin
  for p : port_t do
    core[t].done[p] := false;
    undefine core[t].kept[p];
    served[t][p] := 0;
    serve_count[t][p] := 0;
  end;
  store_count[t] := 0;
  attempted[t] := false;
end;

procedure next_packet(t : tid_t);
begin
  alias c : core[t] do
    clear_entry(t);
    c.replay := false;
    for b : bank_t do
      c.met[b] := false;
    end;
    c.lock_closed := false;
    undefine c.row1;
    undefine c.mbank;
    if c.pc = 2 then
      c.pc := 0;
      c.iter := c.iter + 1;
      if c.iter = ITERATIONS then
        c.st := TS_DONE;
      else
        c.st := TS_READY;
      end;
    else
      c.pc := c.pc + 1;
      c.st := TS_READY;
    end;
  end;
end;

-- a parked packet, or a woken one not yet re-issued, is dropped and fetched again
procedure abandon(t : tid_t);
begin
  alias c : core[t] do
    clear_entry(t);
    c.replay := false;
    undefine c.row1;
    undefine c.mbank;
    c.woken := false;
    c.wake_rec := false;
    for b : bank_t do
      c.met[b] := false;
    end;
    c.lock_closed := false;
    c.st := TS_READY;
  end;

  -- the re-fetched packet starts a new run of attempts
  if !STREAK_KEPT_ON_ABANDON then
    streak[t] := 0;
    closed_blocked[t] := false;
    for b : bank_t do
      blocked_in_hold[t][b] := false;
    end;
  end;
end;

-- choice picks the row of port 1 of packet 1 or the bank of a memop at the first attempt
ruleset t : tid_t; choice : 0..1; random0 : boolean; random1 : boolean do
  rule "issue packet"
    core[t].st = TS_READY
    & !issue_stopped(t)
    & (core[t].pc != 0 | (!held(t) & !entry_held(t)))
    & (RANDOM_RETRY | (!random0 & !random1))
    & (choice = 0
       | (!core[t].replay & (core[t].pc = 1 | (core[t].pc = 0 & MEMOP_BANKS = 2))))
  ==>
  var
    req : array [port_t] of req_t;
    random : array [port_t] of boolean;
    closing : boolean;
  begin
    alias c : core[t] do
      if !c.replay then
        if c.pc = 0 then
          c.mbank := choice;
        elsif c.pc = 1 then
          c.row1 := choice;
        end;
      end;
      closing := c.pc = 0 & closes(t);
      if closing & BANKS_TAKEN_AT_ISSUE then
        take_banks(t);
      end;
      c.woken := false;
      c.wake_rec := false;
      c.replay := true;

      send_issued();

      if closing then
        c.inject := random0;
        c.st := TS_ISSUED;
      else
        for p : port_t do
          req[p] := packet_req(t, p);
          c.sent[p] := req[p].valid;
        end;
        assert req[0].valid | req[1].valid "replay with nothing to send";
        random[0] := random0;
        random[1] := random1;
        c.st := TS_WAIT;
        memory_cycle(t, req, random);
      end;
    end;
  end;
end;

ruleset t : tid_t do
  rule "lock-read"
    core[t].st = TS_ISSUED
  ==>
  begin
    send_lock_read(t);
  end;
end;

ruleset t : tid_t do
  rule "write pass"
    core[t].st = TS_MID
  ==>
  var
    req : array [port_t] of req_t;
    random : array [port_t] of boolean;
  begin
    alias c : core[t] do
      assert lock_owner[c.mbank] = t "write pass without the lock";
      req[0].valid := true;
      req[0].we := true;
      req[0].lock := false;
      req[0].unlock := true;
      req[0].bank := c.mbank;
      req[0].row := 0;
      req[0].wdata := c.mdata + 1;
      undefine req[1];
      req[1].valid := false;
      random[0] := false;
      random[1] := false;
      undefine c.mdata;
      c.st := TS_UNLOCK;
      memory_cycle(t, req, random);
    end;
  end;

  rule "write pass response"
    core[t].st = TS_UNLOCK & rsp[t][0].valid
  ==>
  begin
    assert rsp[t][0].code = RSP_OK "write-unlock answered retry";
    assert !rsp[t][1].valid "response on an idle port";
    undefine rsp[t][0];
    rsp[t][0].valid := false;
    memops := memops + 1;
    next_packet(t);
  end;

  rule "W decision"
    core[t].st = TS_WAIT
  ==>
  var
    retried : boolean;
  begin
    alias c : core[t] do
      retried := false;
      for p : port_t do
        assert rsp[t][p].valid = c.sent[p] "response does not match a request";
        if c.sent[p] & rsp[t][p].code = RSP_RETRY then
          retried := true;
        end;
      end;

      if retried & t = RESERVED & request_pending() then
        -- the packet takes the entry in its own W instead of parking
        assert store_count[t] = 0 "store performed by a parking packet";
        abandon(t);
        irq := IRQ_IDLE;
      elsif retried then
        assert store_count[t] = 0 "store performed by a parking packet";
        for p : port_t do
          if c.sent[p] & rsp[t][p].code = RSP_OK then
            c.done[p] := true;
            c.kept[p] := rsp[t][p].rdata;
          end;
        end;
        c.st := TS_PARKING;
      elsif c.pc = 0 then
        c.mdata := rsp[t][0].rdata;
        assert served[t][0] = c.mdata "memop read data";
        c.st := TS_MID;
      else
        for p : port_t do
          if c.done[p] then
            assert served[t][p] = c.kept[p] "load data from the replay entry";
          elsif !(c.pc = 2 & p = 1) then
            assert served[t][p] = rsp[t][p].rdata "load data";
          end;
          if !(c.pc = 2 & p = 1) then
            assert serve_count[t][p] = 1 "load not served exactly once";
          end;
        end;
        if c.pc = 2 then
          assert store_count[t] = 1 "store not performed exactly once";
        end;
        next_packet(t);
      end;

      for p : port_t do
        undefine rsp[t][p];
        rsp[t][p].valid := false;
      end;
      if c.st != TS_PARKING then
        c.wake_rec := false;
      end;
      for p : port_t do
        undefine c.sent[p];
      end;
    end;
  end;

  rule "registered park"
    core[t].st = TS_PARKING
  ==>
  begin
    alias c : core[t] do
      if c.wake_rec then
        c.st := TS_READY;
        c.woken := true;
      else
        c.st := TS_PARKED;
      end;
      c.wake_rec := false;
    end;
  end;

  rule "memory wake"
    wake_out[t]
  ==>
  begin
    wake_out[t] := false;
    deliver_wake(t);
  end;

  rule "spurious wake"
    SPURIOUS_WAKE & !wake_out[t] & core[t].st != TS_DONE
  ==>
  begin
    wake_out[t] := true;
  end;
end;

-- interrupt entry of the reserved thread

-- the request of the next cycle, as irq_next_o shows it
rule "interrupt line"
  RESERVED != NO_THREAD & irq = IRQ_IDLE & irqs_left > 0
  & exists t : tid_t do t = RESERVED & core[t].st != TS_DONE end
==>
begin
  irq := IRQ_NEXT;
  irqs_left := irqs_left - 1;
end;

rule "interrupt request"
  irq = IRQ_NEXT
==>
begin
  irq := IRQ_DUE;
end;

ruleset t : tid_t do
  rule "entry micro-op"
    t = RESERVED & irq = IRQ_DUE
    & (core[t].st = TS_READY | core[t].st = TS_PARKED | core[t].st = TS_UNLOCK
       | core[t].st = TS_DONE | (core[t].st = TS_WAIT & core[t].pc != 0))
  ==>
  begin
    if core[t].st = TS_PARKED | (core[t].st = TS_READY & core[t].woken) then
      abandon(t);
    end;
    irq := IRQ_SENT;
  end;

  rule "entry taken"
    t = RESERVED & irq = IRQ_SENT & (core[t].st = TS_READY | core[t].st = TS_DONE)
  ==>
  begin
    irq := IRQ_IDLE;
  end;
end;

rule "finished"
  forall t : tid_t do core[t].st = TS_DONE end
==>
begin
end;

startstate "reset"
begin
  for t : tid_t do
    undefine core[t];
    core[t].st := TS_READY;
    core[t].pc := 0;
    core[t].iter := 0;
    core[t].replay := false;
    core[t].woken := false;
    core[t].wake_rec := false;
    core[t].lock_closed := false;
    for b : bank_t do
      core[t].met[b] := false;
      waiter[t][b] := false;
      blocked_in_hold[t][b] := false;
    end;
    for p : port_t do
      core[t].done[p] := false;
      undefine rsp[t][p];
      rsp[t][p].valid := false;
      served[t][p] := 0;
      serve_count[t][p] := 0;
    end;
    wake_out[t] := false;
    store_count[t] := 0;
    streak[t] := 0;
    attempted[t] := false;
    closed_blocked[t] := false;
  end;
  for b : bank_t do
    mem[b][0] := 0;
    mem[b][1] := 0;
    lock_owner[b] := NO_THREAD;
    undefine lock_new[b];
  end;
  memops := 0;
  irq := IRQ_IDLE;
  irqs_left := ENTRY_IRQS;
end;

-- properties

function unlocks_in_flight() : word_t;
var
  count : word_t;
begin
  count := 0;
  for t : tid_t do
    if core[t].st = TS_UNLOCK then
      count := count + 1;
    end;
  end;
  return count;
end;

invariant "lock owner is between its passes"
  forall b : bank_t do
    lock_owner[b] != NO_THREAD ->
      (core[lock_owner[b]].mbank = b
       & (core[lock_owner[b]].st = TS_MID
          | (core[lock_owner[b]].st = TS_WAIT & core[lock_owner[b]].pc = 0)))
  end;

invariant "memop pass holds the lock"
  forall t : tid_t do core[t].st = TS_MID -> lock_owner[core[t].mbank] = t end;

invariant "memop count"
  mem[0][0] + mem[1][0] = memops + unlocks_in_flight();

invariant "no response outside a wait"
  forall t : tid_t do
    forall p : port_t do
      rsp[t][p].valid -> (core[t].st = TS_WAIT | core[t].st = TS_UNLOCK)
    end
  end;

invariant "no lost wake"
  SPURIOUS_WAKE
  | forall t : tid_t do
      core[t].st = TS_PARKED ->
        (wake_out[t]
         | exists b : bank_t do
             waiter[t][b] & lock_owner[b] != NO_THREAD & lock_owner[b] != t
           end)
    end;

invariant "lock starvation bound"
  forall t : tid_t do streak[t] <= STREAK_BOUND end;

liveness "every thread can finish"
  forall t : tid_t do core[t].st = TS_DONE end;

liveness "interrupt entry is taken"
  irq = IRQ_IDLE;

-- the covers are met trivially in runs that cannot reach them
cover "entry hold stops a memop first pass"
  RESERVED = NO_THREAD | ENTRY_IRQS = 0 | !ENTRY_HOLD | INTERLEAVED
  | exists t : tid_t do
      t != RESERVED & entry_held(t) & core[t].st = TS_READY & core[t].pc = 0 & !held(t)
    end;

cover "reserved thread holds its memop first pass before its request"
  RESERVED = NO_THREAD | ENTRY_IRQS = 0 | !REQUEST_HOLD
  | exists t : tid_t do
      t = RESERVED & entry_held(t) & core[t].st = TS_READY & core[t].pc = 0
    end;

cover "lock-read closed for a woken thread"
  !INTERLEAVED | !HOLD_RULE
  | exists t : tid_t do core[t].st = TS_WAIT & core[t].lock_closed end;

cover "first pass to another bank sent while a woken thread has a bank taken"
  !INTERLEAVED | !HOLD_RULE | MEMOP_BANKS = 1 | !BANKS_TAKEN_AT_ISSUE
  | exists t : tid_t do
      core[t].st = TS_ISSUED & !core[t].closed[core[t].mbank]
      & exists b : bank_t do core[t].closed[b] end
    end;

cover "entry abandons a parked or woken packet"
  RESERVED = NO_THREAD | ENTRY_IRQS = 0
  | (irq = IRQ_DUE
     & exists t : tid_t do
         t = RESERVED & (core[t].st = TS_PARKED | (core[t].st = TS_READY & core[t].woken))
       end);

cover "packet takes the entry in its own W"
  RESERVED = NO_THREAD | ENTRY_IRQS = 0
  | (request_pending()
     & exists t : tid_t do
         t = RESERVED & core[t].st = TS_WAIT
         & exists p : port_t do rsp[t][p].valid & rsp[t][p].code = RSP_RETRY end
       end);
