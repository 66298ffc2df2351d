const
  LOCK_THREAD : true;
  EVENTS : 1;
  SPURIOUS_WAKE : false;

  -- faulty variants, all false in the design
  WAKE_CLEARED_BY_ANY_REQUEST : false;
  ENTRY_KEPT_ON_EXCEPTION : false;
  RETRY_BEATS_ERROR : false;
  ENTRY_USED_BY_ANY_PACKET : false;
  NO_STORE_RULE : false;
  ENTRY_WRITTEN_LATE : false;
  WAKE_AFTER_W_IGNORED : false;
  KILL_SPARES_R : false;
  MWR_KEPT_ON_REMOVAL : false;
  CLOSED_NO_WAKE : false;

  -- requests of a removed packet in E2 that are held back, both true in the design
  GATE_READS : true;
  GATE_WRITES : true;

  -- false leaves the ERROR priority to the lost-wake check
  CHECK_ERROR_PRIORITY : true;

  PC_MEMOP : 4;
  PC_HANDLER : 5;
  PC_END : 6;

type
  port_t : 0..1;
  row_t : 0..1;
  pc_t : 0..PC_END;
  stage_t : 1..5;
  data_t : 0..2;
  events_t : 0..EVENTS;

  kind_t : enum { AK_NONE, AK_LOAD, AK_STORE, AK_LOCK, AK_UNLOCK };
  code_t : enum { RSP_OK, RSP_RETRY, RSP_ERROR };
  choice_t : enum { MEM_SERVE, MEM_RETRY, MEM_ERROR, MEM_CLOSE };
  state_t : enum { TS_RUNNING, TS_PARKED, TS_DONE };
  owner_t : enum { LK_FREE, LK_CORE, LK_OTHER };

  packet_t : record
    valid : boolean;
    pc : pc_t;
    mwr : boolean;
    replay : boolean;
    wake : boolean;
    stored : boolean;
    sent : array [port_t] of boolean;
    from_entry : array [port_t] of boolean;
    code : array [port_t] of code_t;
    rdata : array [port_t] of data_t;
  end;

  entry_t : record
    done : boolean;
    data : data_t;
    owner : pc_t;
    source : pc_t;
  end;

  -- registered W decision (wdec_q)
  decision_t : record
    kill : boolean;
    park : boolean;
    woken : boolean;
    target : pc_t;
    late_done : array [port_t] of boolean;
    late_data : array [port_t] of data_t;
  end;

var
  -- stages R (1), E1 (2), E2 (3), E3 (4) and W (5)
  pipe : array [stage_t] of packet_t;
  dec : decision_t;

  st : state_t;
  fetch_pc : pc_t;
  resume_pc : pc_t;
  replay_next : boolean;
  entry : array [port_t] of entry_t;
  thread_wake : boolean;
  mwr_data : data_t;
  mwr_wait : 0..5;

  mem : array [row_t] of data_t;
  lock : owner_t;
  waiter : boolean;
  wake_owed : boolean;
  events_left : events_t;

  -- reference values kept beside the design
  commit_pc : pc_t;
  ref_mem : array [row_t] of data_t;

-- program

function kind(pc : pc_t; p : port_t) : kind_t;
begin
  switch pc
  case 0:
    return AK_LOAD;
  case 1, PC_HANDLER:
    if p = 0 then
      return AK_LOAD;
    end;
  case 2:
    if p = 1 then
      return AK_STORE;
    end;
  case 3:
    if p = 0 then
      return AK_LOAD;
    else
      return AK_STORE;
    end;
  case PC_MEMOP:
    if p = 0 then
      return AK_LOCK;
    end;
  end;
  return AK_NONE;
end;

function row(pc : pc_t; p : port_t) : row_t;
begin
  switch pc
  case 0:
    return 1 - p;
  case 2, 3:
    return 1;
  end;
  return 0;
end;

function store_data(pc : pc_t) : data_t;
begin
  if pc = 2 then
    return 2;
  end;
  return 0;
end;

function access(pkt : packet_t; p : port_t) : kind_t;
begin
  if pkt.mwr then
    if p = 0 then
      return AK_UNLOCK;
    end;
    return AK_NONE;
  end;
  return kind(pkt.pc, p);
end;

function is_write(k : kind_t) : boolean;
begin
  return k = AK_STORE | k = AK_UNLOCK;
end;

function needs_distance(pc : pc_t) : boolean;
begin
  return kind(pc, 0) = AK_STORE | kind(pc, 1) = AK_STORE | pc = PC_MEMOP;
end;

function first_pass(pkt : packet_t) : boolean;
begin
  return pkt.valid & !pkt.mwr & pkt.pc = PC_MEMOP;
end;

function next_pc(pc : pc_t) : pc_t;
begin
  if pc = PC_HANDLER then
    return resume_pc;
  elsif pc = PC_MEMOP then
    return PC_END;
  end;
  return pc + 1;
end;

-- replay entries

procedure empty(var pkt : packet_t);
begin
  undefine pkt;
  pkt.valid := false;
end;

procedure clear_entries();
begin
  for p : port_t do
    entry[p].done := false;
    undefine entry[p].data;
    undefine entry[p].owner;
    undefine entry[p].source;
  end;
end;

function uses_entry(pkt : packet_t; p : port_t) : boolean;
begin
  return entry[p].done & (pkt.replay | ENTRY_USED_BY_ANY_PACKET);
end;

procedure no_decision();
begin
  undefine dec;
  dec.kill := false;
end;

-- memory decision for the requests that leave in E2

procedure memory(var pkt : packet_t; send : array [port_t] of boolean; choice : array [port_t] of choice_t);
var
  we : array [port_t] of boolean;
  code : array [port_t] of code_t;
  any_bad : boolean;
  owe : boolean;
begin
  owe := false;
  for p : port_t do
    we[p] := is_write(access(pkt, p));
    code[p] := RSP_OK;
  end;

  -- unreadable addresses
  for p : port_t do
    if send[p] & choice[p] = MEM_ERROR then
      code[p] := RSP_ERROR;
      events_left := events_left - 1;
    end;
  end;

  -- bank locked by the other thread
  if lock = LK_OTHER then
    for p : port_t do
      if send[p] & code[p] = RSP_OK then
        code[p] := RSP_RETRY;
        waiter := true;
      end;
    end;
  end;

  -- conflicts inside the cycle
  if send[0] & send[1] & code[0] = RSP_OK & code[1] = RSP_OK then
    if we[0] != we[1] then
      if we[0] then
        code[0] := RSP_RETRY;
      else
        code[1] := RSP_RETRY;
      end;
      owe := true;
    elsif !we[0] & row(pkt.pc, 0) != row(pkt.pc, 1) then
      code[1] := RSP_RETRY;
      owe := true;
    end;
  end;

  -- injected retries
  for p : port_t do
    if send[p] & code[p] = RSP_OK & choice[p] = MEM_RETRY then
      code[p] := RSP_RETRY;
      owe := true;
    end;
  end;

  -- a write held back only by an ERROR on the other port owes no wake
  any_bad := false;
  for p : port_t do
    if send[p] & code[p] != RSP_OK then
      any_bad := true;
    end;
  end;
  for p : port_t do
    if send[p] & we[p] & any_bad & code[p] = RSP_OK then
      code[p] := RSP_RETRY;
    end;
  end;

  if owe then
    wake_owed := true;
  end;

  for p : port_t do
    if send[p] then
      pkt.code[p] := code[p];
    else
      undefine pkt.code[p];
    end;
    if send[p] & code[p] = RSP_OK & !we[p] then
      pkt.rdata[p] := mem[row(pkt.pc, p)];
    else
      undefine pkt.rdata[p];
    end;
  end;

  -- lock-read
  if send[0] & access(pkt, 0) = AK_LOCK & code[0] = RSP_OK then
    assert lock = LK_FREE "second lock owner";
    lock := LK_CORE;
  end;

  -- writes
  for p : port_t do
    if send[p] & we[p] & code[p] = RSP_OK then
      assert !pkt.stored "store performed twice";
      if access(pkt, p) = AK_UNLOCK then
        assert lock = LK_CORE "write-unlock without the lock";
        mem[row(pkt.pc, p)] := mwr_data + 1;
        undefine mwr_data;
        lock := LK_FREE;
      else
        mem[row(pkt.pc, p)] := store_data(pkt.pc);
      end;
      pkt.stored := true;
    end;
  end;
end;

-- W decision

procedure commit(var pkt : packet_t);
var
  value : data_t;
begin
  if pkt.mwr then
    assert pkt.code[0] = RSP_OK "write-unlock not answered OK";
    assert pkt.stored "write-unlock not performed";
    ref_mem[0] := ref_mem[0] + 1;
    return;
  end;

  assert pkt.pc = commit_pc "packet out of program order";
  for p : port_t do
    if kind(pkt.pc, p) = AK_LOAD | kind(pkt.pc, p) = AK_LOCK then
      if pkt.from_entry[p] then
        assert entry[p].done "replay entry cleared before use";
        assert entry[p].owner = pkt.pc "replay entry feeds another packet";
        assert entry[p].source = pkt.pc "replay returns another packet's data";
        value := entry[p].data;
      else
        value := pkt.rdata[p];
      end;
      assert value = ref_mem[row(pkt.pc, p)] "load data";
      if kind(pkt.pc, p) = AK_LOCK then
        mwr_data := value;
      end;
    elsif kind(pkt.pc, p) = AK_STORE then
      assert pkt.stored "store not performed";
      ref_mem[row(pkt.pc, p)] := store_data(pkt.pc);
    end;
  end;
  assert !(kind(pkt.pc, 0) != AK_STORE & kind(pkt.pc, 1) != AK_STORE & pkt.stored) "store without a store";
  commit_pc := next_pc(pkt.pc);
  clear_entries();
end;

procedure take_exception(var pkt : packet_t);
begin
  assert pkt.pc = commit_pc "packet out of program order";
  assert !pkt.stored "store performed by a faulting packet";
  resume_pc := next_pc(pkt.pc);
  commit_pc := PC_HANDLER;
  if !ENTRY_KEPT_ON_EXCEPTION then
    clear_entries();
  end;
  dec.kill := true;
  dec.park := false;
  dec.woken := false;
  dec.target := PC_HANDLER;
end;

procedure park(var pkt : packet_t; woken : boolean);
begin
  assert !pkt.stored "store performed by a parking packet";
  for p : port_t do
    if pkt.sent[p] & pkt.code[p] = RSP_OK & kind(pkt.pc, p) = AK_LOAD then
      if ENTRY_WRITTEN_LATE then
        dec.late_done[p] := true;
        dec.late_data[p] := pkt.rdata[p];
      else
        entry[p].done := true;
        entry[p].data := pkt.rdata[p];
        entry[p].owner := pkt.pc;
        entry[p].source := pkt.pc;
      end;
    end;
  end;
  dec.kill := true;
  dec.park := true;
  dec.woken := woken;
  dec.target := pkt.pc;
end;

-- one clock cycle

ruleset issue : boolean; choice0 : choice_t; choice1 : choice_t; wake : boolean; lock_event : boolean; interrupt : boolean do
  rule "cycle"
    (choice0 = MEM_SERVE & choice1 = MEM_SERVE
     | (pipe[3].valid & !pipe[3].mwr & (!dec.kill | !GATE_READS | !GATE_WRITES)))
    & (events_left > 0 | (choice0 != MEM_ERROR & choice1 != MEM_ERROR))
    & !(choice0 = MEM_ERROR & choice1 = MEM_ERROR)
    & choice1 != MEM_CLOSE
    & (choice0 != MEM_CLOSE | (first_pass(pipe[3]) & !dec.kill & choice1 = MEM_SERVE))
    & (!wake | wake_owed | SPURIOUS_WAKE)
    & (!lock_event | (LOCK_THREAD & lock != LK_CORE & !pipe[3].valid))
    & (!interrupt | (events_left > 0 & st = TS_PARKED & !wake))
    & (!issue
       | (st = TS_RUNNING & !dec.kill & fetch_pc != PC_END
          & !exists s : 1..4 do first_pass(pipe[s]) end & mwr_wait = 0
          & (!needs_distance(fetch_pc) | NO_STORE_RULE | (!pipe[1].valid & !pipe[2].valid))))
  ==>
  var
    choice : array [port_t] of choice_t;
    send : array [port_t] of boolean;
    any_error : boolean;
    any_retry : boolean;
    woken : boolean;
    k : kind_t;
  begin
    choice[0] := choice0;
    choice[1] := choice1;

    -- entry written from the port one cycle late
    if dec.kill & dec.park & ENTRY_WRITTEN_LATE then
      for p : port_t do
        if !isundefined(dec.late_done[p]) then
          entry[p].done := true;
          entry[p].owner := dec.target;
          if pipe[5].valid & pipe[5].sent[p] & pipe[5].code[p] = RSP_OK & !is_write(access(pipe[5], p)) then
            entry[p].data := pipe[5].rdata[p];
            entry[p].source := pipe[5].pc;
          else
            entry[p].data := dec.late_data[p];
            entry[p].source := dec.target;
          end;
        end;
      end;
    end;

    -- requests leave in E2, gated by the registered decision
    if choice0 = MEM_CLOSE then
      -- lock-read closed in E1, answered RETRY by the core with the wake recorded in E2
      pipe[3].sent[0] := true;
      pipe[3].sent[1] := false;
      pipe[3].from_entry[0] := false;
      pipe[3].from_entry[1] := false;
      pipe[3].code[0] := RSP_RETRY;
      undefine pipe[3].code[1];
      undefine pipe[3].rdata;
      if !CLOSED_NO_WAKE then
        pipe[3].wake := true;
      end;
    elsif pipe[3].valid then
      for p : port_t do
        k := access(pipe[3], p);
        pipe[3].from_entry[p] := k = AK_LOAD & uses_entry(pipe[3], p);
        pipe[3].sent[p] := k != AK_NONE & !pipe[3].from_entry[p];
        send[p] := pipe[3].sent[p]
                   & (!dec.kill | (is_write(k) & !GATE_WRITES) | (!is_write(k) & !GATE_READS));
      end;
      if !dec.kill & WAKE_CLEARED_BY_ANY_REQUEST then
        thread_wake := false;
      end;
      memory(pipe[3], send, choice);
    end;

    -- removal of the thread's packets
    if dec.kill then
      for s : stage_t do
        if pipe[s].valid & !(KILL_SPARES_R & s = 1) then
          assert !pipe[s].stored "store performed by a removed packet";
          empty(pipe[s]);
        end;
      end;
    end;

    -- wake pulse
    if wake then
      wake_owed := false;
      thread_wake := true;
      for s := 3 to 5 do
        if pipe[s].valid then
          pipe[s].wake := true;
        end;
      end;
      if st = TS_PARKED then
        st := TS_RUNNING;
      end;
    end;

    -- park, redirect and replay mark from the registered decision
    if dec.kill then
      fetch_pc := dec.target;
      replay_next := dec.park;
      if dec.park & !dec.woken & !(wake & !WAKE_AFTER_W_IGNORED) then
        st := TS_PARKED;
      end;
    end;
    no_decision();

    -- W decision
    if pipe[5].valid then
      any_error := false;
      any_retry := false;
      for p : port_t do
        if pipe[5].sent[p] then
          if pipe[5].code[p] = RSP_ERROR then
            any_error := true;
          elsif pipe[5].code[p] = RSP_RETRY then
            any_retry := true;
          end;
        end;
      end;
      if WAKE_CLEARED_BY_ANY_REQUEST then
        woken := thread_wake;
      else
        woken := pipe[5].wake;
      end;

      if any_error & !(RETRY_BEATS_ERROR & any_retry) then
        take_exception(pipe[5]);
      elsif any_retry then
        assert !CHECK_ERROR_PRIORITY | !any_error "packet with an ERROR parks";
        park(pipe[5], woken);
      else
        commit(pipe[5]);
      end;
    end;

    -- advance
    for s := 5 to 2 by -1 do
      pipe[s] := pipe[s - 1];
    end;
    empty(pipe[1]);

    -- issue from S, or the write micro-op while the first pass is in E3
    if first_pass(pipe[5]) | mwr_wait = 1 then
      pipe[1].valid := true;
      pipe[1].pc := PC_MEMOP;
      pipe[1].mwr := true;
      pipe[1].replay := false;
      pipe[1].wake := false;
      pipe[1].stored := false;
    elsif issue then
      pipe[1].valid := true;
      pipe[1].pc := fetch_pc;
      pipe[1].mwr := false;
      pipe[1].replay := replay_next;
      pipe[1].wake := false;
      pipe[1].stored := false;
      replay_next := false;
      if MWR_KEPT_ON_REMOVAL & fetch_pc = PC_MEMOP then
        mwr_wait := 5;
      end;
      fetch_pc := next_pc(fetch_pc);
    end;
    if mwr_wait > 0 then
      mwr_wait := mwr_wait - 1;
    end;

    -- other thread takes or frees the lock in a cycle with no core packet in E2
    if lock_event then
      if lock = LK_OTHER then
        lock := LK_FREE;
        if waiter then
          waiter := false;
          wake_owed := true;
        end;
      else
        lock := LK_OTHER;
      end;
    end;

    -- interrupt abandons the parked packet
    if interrupt then
      events_left := events_left - 1;
      clear_entries();
      resume_pc := fetch_pc;
      commit_pc := PC_HANDLER;
      fetch_pc := PC_HANDLER;
      replay_next := false;
      st := TS_RUNNING;
    end;

    if st = TS_RUNNING & fetch_pc = PC_END & !dec.kill & forall s : stage_t do !pipe[s].valid end then
      st := TS_DONE;
    end;

    if !WAKE_CLEARED_BY_ANY_REQUEST then
      thread_wake := false;
    end;
  end;
end;

startstate "reset"
begin
  for s : stage_t do
    empty(pipe[s]);
  end;
  no_decision();
  st := TS_RUNNING;
  fetch_pc := 0;
  undefine resume_pc;
  replay_next := false;
  clear_entries();
  thread_wake := false;
  undefine mwr_data;
  mwr_wait := 0;
  mem[0] := 0;
  mem[1] := 1;
  ref_mem[0] := 0;
  ref_mem[1] := 1;
  lock := LK_FREE;
  waiter := false;
  wake_owed := false;
  events_left := EVENTS;
  commit_pc := 0;
end;

-- properties

invariant "no lost wake"
  SPURIOUS_WAKE | (st = TS_PARKED -> (wake_owed | (waiter & lock = LK_OTHER)));

invariant "parked thread has no packet in flight"
  st = TS_PARKED -> (!dec.kill & forall s : stage_t do !pipe[s].valid end);

invariant "lock held only ahead of a write-unlock"
  lock = LK_CORE ->
    exists s : stage_t do
      (first_pass(pipe[s]) & s >= 4) | (pipe[s].valid & pipe[s].mwr & s <= 3)
    end;

invariant "memory matches committed stores"
  forall s : stage_t do !(pipe[s].valid & pipe[s].stored) end
  -> (mem[0] = ref_mem[0] & mem[1] = ref_mem[1]);

liveness "thread can finish"
  st = TS_DONE;
