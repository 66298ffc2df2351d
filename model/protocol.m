const
  NUM_THREADS : 2;
  ITERATIONS : 2;

  -- banks a memop may choose: bank 0 holds W and V, bank 1 holds U
  MEMOP_BANKS : 2;

  -- one thread reserved, the threads being otherwise alike
  RESERVATION : false;

  -- dynamic mode holds a new first pass in S while another thread is woken
  HOLD_RULE : true;
  HOLD_EXEMPTS_REPLAY : true;

  -- the unlock wake reaches the waiters in a step of its own, and the owner
  -- issues no memop first pass before it
  UNLOCK_WAKE_STEP : true;
  AFTER_WRITE_PASS_HOLD : true;

  CONFLICT_WAKE : true;
  RANDOM_RETRY : true;
  SPURIOUS_WAKE : false;

  STREAK_BOUND : 1;
  INTERLEAVED : false;

  -- queue of the threads that wait for a bank, and the lock-reads it closes
  CLOSE_RULE : true;
  QUEUE_ORDER : true;
  RESERVED_CLOSES : true;
  CLOSED_JOINS : true;
  CLOSED_REPLAY_EXEMPT : false;
  WAIT_FROM_WAKE : false;
  WAIT_ENDS_AT_SEND : false;
  BANKS_TAKEN_AT_ISSUE : false;

  -- interrupt requests of the reserved thread per run
  ENTRY_IRQS : 1;
  REQUEST_HOLD : true;
  ENTRY_HOLD : true;
  STREAK_KEPT_ON_ABANDON : false;

type
  tid_t : scalarset(NUM_THREADS);
  port_t : 0..1;
  bank_t : 0..1;
  row_t : 0..1;
  pc_t : 0..2;
  iter_t : 0..ITERATIONS;
  word_t : 0..NUM_THREADS*ITERATIONS;
  streak_t : 0..STREAK_BOUND+1;
  holds_t : 0..NUM_THREADS;

  code_t : enum { RSP_OK, RSP_RETRY };
  irq_t : enum { IRQ_IDLE, IRQ_NEXT, IRQ_DUE, IRQ_SENT };

  -- what happened to the last lock-read that could be closed, for the covers
  note_t : enum { NOTE_SENT, NOTE_SENT_PAST_TAKEN, NOTE_JOINED, NOTE_KEPT };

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

  banks_t : array [bank_t] of boolean;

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
    reserved : boolean;
    follows_reserved : boolean;
    st : state_t;
    pc : pc_t;
    iter : iter_t;
    replay : boolean;
    fresh : boolean;
    woken : boolean;
    wake_rec : boolean;
    waiting : boolean;
    heard : boolean;
    wait_banks : banks_t;
    closed : banks_t;
    lock_closed : boolean;
    note : note_t;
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
  locked : array [bank_t] of boolean;
  lock_owner : array [bank_t] of tid_t;
  stores : word_t;
  waiter : array [tid_t] of array [bank_t] of boolean;
  wake_out : array [tid_t] of boolean;
  unlock_wake : array [tid_t] of array [tid_t] of boolean;

  -- older[u][t]: u began to wait before t, kept only while both wait
  older : array [tid_t] of array [tid_t] of boolean;

  -- reference values kept beside the design
  served : array [tid_t] of array [port_t] of word_t;
  serve_count : array [tid_t] of array [port_t] of 0..2;
  store_count : array [tid_t] of 0..2;
  memops : 0..NUM_THREADS*ITERATIONS;
  streak : array [tid_t] of streak_t;
  blocked_in_hold : array [tid_t] of array [bank_t] of boolean;
  closed_blocked : array [tid_t] of boolean;
  lock_new : array [bank_t] of boolean;
  blocked : array [tid_t] of boolean;
  blocked_bank : array [tid_t] of bank_t;
  holds : array [tid_t] of holds_t;
  hold_counted : array [tid_t] of array [bank_t] of boolean;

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
      r.wdata := stores + 1;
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

-- queue of waiting threads

procedure join_queue(t : tid_t; banks : banks_t);
begin
  core[t].waiting := true;
  core[t].wait_banks := banks;
  for u : tid_t do
    if u != t then
      older[u][t] := core[u].waiting;
      older[t][u] := false;
    end;
  end;
end;

procedure leave_queue(t : tid_t);
begin
  core[t].waiting := false;
  core[t].heard := false;
  for b : bank_t do
    core[t].wait_banks[b] := false;
  end;
  for u : tid_t do
    older[u][t] := false;
    older[t][u] := false;
  end;
end;

function locked_by_other(b : bank_t; t : tid_t) : boolean;
begin
  return locked[b] & lock_owner[b] != t;
end;

-- a waiting thread that the closing sees
function queued(u : tid_t) : boolean;
begin
  return core[u].waiting & (!WAIT_FROM_WAKE | core[u].heard);
end;

-- the threads whose banks are closed to a first pass of t
function ahead(u : tid_t; t : tid_t) : boolean;
begin
  return u != t & queued(u)
         & (RESERVED_CLOSES | !core[u].reserved)
         & (!QUEUE_ORDER | !queued(t) | older[u][t]);
end;

-- count of holds during which a thread is blocked, every non-reserved owner
procedure count_hold(t : tid_t; b : bank_t);
begin
  if !hold_counted[t][b] then
    hold_counted[t][b] := true;
    if holds[t] < NUM_THREADS then
      holds[t] := holds[t] + 1;
    end;
  end;
end;

procedure block(t : tid_t; b : bank_t);
begin
  if !blocked[t] then
    blocked[t] := true;
    blocked_bank[t] := b;
  end;
  if locked_by_other(b, t) & !core[lock_owner[b]].reserved then
    count_hold(t, b);
  end;
end;

procedure unblock(t : tid_t);
begin
  blocked[t] := false;
  undefine blocked_bank[t];
  holds[t] := 0;
  for b : bank_t do
    hold_counted[t][b] := false;
  end;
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
    if WAIT_FROM_WAKE & c.waiting then
      c.heard := true;
    end;
  end;
end;

-- memory side

procedure memory_cycle(t : tid_t; req : array [port_t] of req_t; random : array [port_t] of boolean);
var
  retry : array [port_t] of boolean;
  met : banks_t;
  sent_banks : banks_t;
  any_retry : boolean;
  lock_retry : boolean;
  counted : boolean;
begin
  for p : port_t do
    retry[p] := false;
  end;
  for b : bank_t do
    met[b] := false;
    sent_banks[b] := false;
  end;
  lock_retry := false;
  counted := false;

  -- locked bank
  for p : port_t do
    if req[p].valid then
      alias b : req[p].bank do
        sent_banks[b] := true;
        if locked_by_other(b, t) then
          retry[p] := true;
          lock_retry := true;
          met[b] := true;
          if !core[lock_owner[b]].reserved & lock_new[b] & !blocked_in_hold[t][b] then
            counted := true;
            blocked_in_hold[t][b] := true;
          end;
          waiter[t][b] := true;
          block(t, b);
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

  -- starvation counts, one step per lock hold
  if lock_retry then
    assert !(counted & closed_blocked[t]) "closed thread blocked again";
    if counted & streak[t] <= STREAK_BOUND then
      streak[t] := streak[t] + 1;
    end;
  else
    streak[t] := 0;
    closed_blocked[t] := false;
  end;

  -- a RETRY of another cause keeps the place, so the queue count goes on
  if !any_retry then
    unblock(t);
  end;

  -- queue
  if lock_retry then
    if core[t].waiting then
      core[t].wait_banks := met;
    else
      join_queue(t, met);
    end;
  elsif core[t].waiting then
    if WAIT_ENDS_AT_SEND & req[0].valid & req[0].lock then
      leave_queue(t);
    else
      core[t].wait_banks := sent_banks;
    end;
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
          assert locked[b] & lock_owner[b] = t "write-unlock from a thread that holds no lock";
          mem[b][req[p].row] := req[p].wdata;
          locked[b] := false;
          undefine lock_owner[b];
          undefine lock_new[b];
          for u : tid_t do
            blocked_in_hold[u][b] := false;
            hold_counted[u][b] := false;
            if waiter[u][b] then
              waiter[u][b] := false;
              if UNLOCK_WAKE_STEP then
                unlock_wake[u][t] := true;
              else
                deliver_wake(u);
              end;
            end;
          end;
        else
          assert store_count[t] = 0 "store performed twice";
          store_count[t] := store_count[t] + 1;
          stores := stores + 1;
          mem[b][req[p].row] := req[p].wdata;
        end;
      end;
    end;
  end;

  -- only the lock of a packet's first issue counts for the streak
  if req[0].valid & req[0].lock & rsp[t][0].code = RSP_OK then
    alias b : req[0].bank do
      assert !locked[b] "second lock owner";
      locked[b] := true;
      lock_owner[b] := t;
      lock_new[b] := core[t].fresh;
      if !core[t].reserved then
        for u : tid_t do
          if u != t & blocked[u] & blocked_bank[u] = b then
            count_hold(u, b);
          end;
        end;
      end;
    end;
  end;
end;

-- core side

function woken_for_hold(u : tid_t) : boolean;
begin
  return core[u].woken
         | (core[u].wake_rec & (core[u].st = TS_PARKING | core[u].st = TS_WAIT));
end;

-- dynamic mode holds a new first pass in S while any other thread is woken
function held(t : tid_t) : boolean;
begin
  if !HOLD_RULE | core[t].reserved | INTERLEAVED then
    return false;
  end;
  if HOLD_EXEMPTS_REPLAY & core[t].woken then
    return false;
  end;
  return exists u : tid_t do u != t & woken_for_hold(u) end;
end;

-- no memop first pass in the owner's first own turn after its write pass, so
-- its unlock wakes are recorded first
function unlock_held(t : tid_t) : boolean;
begin
  return AFTER_WRITE_PASS_HOLD & exists u : tid_t do unlock_wake[u][t] end;
end;

function closes(t : tid_t) : boolean;
begin
  return CLOSE_RULE & !core[t].reserved;
end;

procedure take_banks(t : tid_t);
begin
  alias c : core[t] do
    for b : bank_t do
      c.closed[b] := !(CLOSED_REPLAY_EXEMPT & c.lock_closed)
                     & exists u : tid_t do ahead(u, t) & core[u].wait_banks[b] end;
    end;
  end;
end;

-- R, E1 and E2 of a first pass that may be closed
procedure send_lock_read(t : tid_t);
var
  req : array [port_t] of req_t;
  random : array [port_t] of boolean;
  was_waiting : boolean;
begin
  alias c : core[t] do
    if !BANKS_TAKEN_AT_ISSUE then
      take_banks(t);
    end;
    was_waiting := c.waiting;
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
      block(t, c.mbank);
      if !CLOSED_JOINS then
        leave_queue(t);
      elsif !c.waiting then
        join_queue(t, c.closed);
      end;
      if WAIT_FROM_WAKE & c.waiting then
        c.heard := true;
      end;
      if was_waiting & c.waiting then
        c.note := NOTE_KEPT;
      elsif c.waiting then
        c.note := NOTE_JOINED;
      else
        c.note := NOTE_SENT;
      end;
    else
      for p : port_t do
        req[p] := packet_req(t, p);
        c.sent[p] := req[p].valid;
      end;
      random[0] := c.inject;
      random[1] := false;
      c.lock_closed := false;
      if exists b : bank_t do c.closed[b] end then
        c.note := NOTE_SENT_PAST_TAKEN;
      else
        c.note := NOTE_SENT;
      end;
      memory_cycle(t, req, random);
    end;
    undefine c.closed;
    undefine c.inject;
    undefine c.fresh;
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
  if core[t].reserved then
    return REQUEST_HOLD & irq = IRQ_NEXT;
  end;
  return ENTRY_HOLD & !INTERLEAVED & irq = IRQ_DUE & core[t].follows_reserved;
end;

function request_pending() : boolean;
begin
  return irq = IRQ_DUE | irq = IRQ_SENT;
end;

function issue_stopped(t : tid_t) : boolean;
begin
  return core[t].reserved & request_pending();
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
end;

procedure next_packet(t : tid_t);
begin
  alias c : core[t] do
    clear_entry(t);
    leave_queue(t);
    c.replay := false;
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
    leave_queue(t);
    c.replay := false;
    undefine c.row1;
    undefine c.mbank;
    c.woken := false;
    c.wake_rec := false;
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
    unblock(t);
  end;
end;

-- choice picks the row of port 1 of packet 1 or the bank of a memop at the first attempt
ruleset t : tid_t; choice : 0..1; random0 : boolean; random1 : boolean do
  rule "issue packet"
    core[t].st = TS_READY
    & !issue_stopped(t)
    & (core[t].pc != 0 | (!held(t) & !entry_held(t) & !unlock_held(t)))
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
      if c.pc = 0 then
        c.fresh := !c.replay;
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
        undefine c.fresh;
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
      assert locked[c.mbank] & lock_owner[c.mbank] = t "write pass without the lock";
      leave_queue(t);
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
      undefine c.note;

      if retried & c.reserved & request_pending() then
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

ruleset t : tid_t; owner : tid_t do
  rule "unlock wake"
    unlock_wake[t][owner]
  ==>
  begin
    unlock_wake[t][owner] := false;
    deliver_wake(t);
  end;
end;

-- interrupt entry of the reserved thread

-- the request of the next cycle, as irq_next_o shows it
rule "interrupt line"
  RESERVATION & irq = IRQ_IDLE & irqs_left > 0
  & exists t : tid_t do core[t].reserved & core[t].st != TS_DONE end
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
    core[t].reserved & irq = IRQ_DUE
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
    core[t].reserved & irq = IRQ_SENT & (core[t].st = TS_READY | core[t].st = TS_DONE)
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
var
  placed : 0..2;
begin
  placed := 0;
  for t : tid_t do
    undefine core[t];
    core[t].reserved := RESERVATION & placed = 0;
    core[t].follows_reserved := RESERVATION & placed = 1;
    if placed < 2 then
      placed := placed + 1;
    end;
    core[t].st := TS_READY;
    core[t].pc := 0;
    core[t].iter := 0;
    core[t].replay := false;
    core[t].woken := false;
    core[t].wake_rec := false;
    core[t].waiting := false;
    core[t].heard := false;
    core[t].lock_closed := false;
    for b : bank_t do
      core[t].wait_banks[b] := false;
      waiter[t][b] := false;
      blocked_in_hold[t][b] := false;
      hold_counted[t][b] := false;
    end;
    for p : port_t do
      core[t].done[p] := false;
      undefine rsp[t][p];
      rsp[t][p].valid := false;
      served[t][p] := 0;
      serve_count[t][p] := 0;
    end;
    for u : tid_t do
      unlock_wake[t][u] := false;
      older[t][u] := false;
    end;
    wake_out[t] := false;
    store_count[t] := 0;
    streak[t] := 0;
    closed_blocked[t] := false;
    blocked[t] := false;
    undefine blocked_bank[t];
    holds[t] := 0;
  end;
  for b : bank_t do
    mem[b][0] := 0;
    mem[b][1] := 0;
    locked[b] := false;
    undefine lock_owner[b];
    undefine lock_new[b];
  end;
  memops := 0;
  stores := 0;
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
    locked[b] ->
      (core[lock_owner[b]].mbank = b
       & (core[lock_owner[b]].st = TS_MID
          | (core[lock_owner[b]].st = TS_WAIT & core[lock_owner[b]].pc = 0)))
  end;

invariant "memop pass holds the lock"
  forall t : tid_t do
    core[t].st = TS_MID -> (locked[core[t].mbank] & lock_owner[core[t].mbank] = t)
  end;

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
         | (exists u : tid_t do unlock_wake[t][u] end)
         | exists b : bank_t do
             waiter[t][b] & locked_by_other(b, t)
           end)
    end;

invariant "lock starvation bound"
  forall t : tid_t do streak[t] <= STREAK_BOUND end;

invariant "queue bound"
  forall t : tid_t do holds[t] <= NUM_THREADS - 1 end;

liveness "every thread can finish"
  forall t : tid_t do core[t].st = TS_DONE end;

liveness "interrupt entry is taken"
  irq = IRQ_IDLE;

-- the covers are met trivially in runs that cannot reach them
cover "entry hold stops a memop first pass"
  !RESERVATION | ENTRY_IRQS = 0 | !ENTRY_HOLD | INTERLEAVED
  | exists t : tid_t do
      !core[t].reserved & entry_held(t) & core[t].st = TS_READY & core[t].pc = 0 & !held(t)
    end;

cover "reserved thread holds its memop first pass before its request"
  !RESERVATION | ENTRY_IRQS = 0 | !REQUEST_HOLD
  | exists t : tid_t do
      core[t].reserved & entry_held(t) & core[t].st = TS_READY & core[t].pc = 0
    end;

cover "closed lock-read joins the queue"
  !CLOSE_RULE | !CLOSED_JOINS
  | exists t : tid_t do core[t].st = TS_WAIT & !isundefined(core[t].note) & core[t].note = NOTE_JOINED end;

cover "replay of a waiting thread closed by an older waiting thread"
  !CLOSE_RULE | !CLOSED_JOINS | CLOSED_REPLAY_EXEMPT
  | exists t : tid_t do core[t].st = TS_WAIT & !isundefined(core[t].note) & core[t].note = NOTE_KEPT end;

cover "first pass to another bank sent while a bank of a waiting thread is closed to it"
  !CLOSE_RULE | MEMOP_BANKS = 1
  | exists t : tid_t do core[t].st = TS_WAIT & !isundefined(core[t].note) & core[t].note = NOTE_SENT_PAST_TAKEN end;

cover "entry abandons a parked or woken packet"
  !RESERVATION | ENTRY_IRQS = 0
  | (irq = IRQ_DUE
     & exists t : tid_t do
         core[t].reserved & (core[t].st = TS_PARKED | (core[t].st = TS_READY & core[t].woken))
       end);

cover "packet takes the entry in its own W"
  !RESERVATION | ENTRY_IRQS = 0
  | (request_pending()
     & exists t : tid_t do
         core[t].reserved & core[t].st = TS_WAIT
         & exists p : port_t do rsp[t][p].valid & rsp[t][p].code = RSP_RETRY end
       end);
