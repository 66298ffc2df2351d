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

  -- false leaves the ERROR priority to the lost-wake check
  CHECK_ERROR_PRIORITY : true;

  PC_HANDLER : 4;
  PC_END : 5;

type
  port_t : 0..1;
  row_t : 0..1;
  pc_t : 0..PC_END;
  stage_t : 1..5;
  data_t : 0..2;
  events_t : 0..EVENTS;

  kind_t : enum { AK_NONE, AK_LOAD, AK_STORE };
  code_t : enum { RSP_OK, RSP_RETRY, RSP_ERROR };
  choice_t : enum { MEM_SERVE, MEM_RETRY, MEM_ERROR };
  state_t : enum { TS_RUNNING, TS_PARKED, TS_DONE };

  packet_t : record
    valid : boolean;
    pc : pc_t;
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
  end;

var
  -- stages R (1), E1 (2), E2 (3), E3 (4) and W (5)
  pipe : array [stage_t] of packet_t;

  st : state_t;
  fetch_pc : pc_t;
  resume_pc : pc_t;
  redirect : boolean;
  replay_next : boolean;
  entry : array [port_t] of entry_t;
  thread_wake : boolean;

  mem : array [row_t] of data_t;
  locked : boolean;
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

function has_store(pc : pc_t) : boolean;
begin
  return kind(pc, 0) = AK_STORE | kind(pc, 1) = AK_STORE;
end;

function next_pc(pc : pc_t) : pc_t;
begin
  if pc = PC_HANDLER then
    return resume_pc;
  elsif pc = 3 then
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
  end;
end;

function uses_entry(pkt : packet_t; p : port_t) : boolean;
begin
  return entry[p].done & (pkt.replay | ENTRY_USED_BY_ANY_PACKET);
end;

-- memory decision for the requests that leave in E2

procedure memory(var pkt : packet_t; choice : array [port_t] of choice_t);
var
  we : array [port_t] of boolean;
  code : array [port_t] of code_t;
  any_bad : boolean;
  owe : boolean;
begin
  owe := false;
  for p : port_t do
    pkt.from_entry[p] := kind(pkt.pc, p) = AK_LOAD & uses_entry(pkt, p);
    pkt.sent[p] := kind(pkt.pc, p) != AK_NONE & !pkt.from_entry[p];
    we[p] := kind(pkt.pc, p) = AK_STORE;
    code[p] := RSP_OK;
  end;

  -- unreadable addresses
  for p : port_t do
    if pkt.sent[p] & choice[p] = MEM_ERROR then
      code[p] := RSP_ERROR;
      events_left := events_left - 1;
    end;
  end;

  -- bank locked by the other thread
  if locked then
    for p : port_t do
      if pkt.sent[p] & code[p] = RSP_OK then
        code[p] := RSP_RETRY;
        waiter := true;
      end;
    end;
  end;

  -- conflicts inside the cycle
  if pkt.sent[0] & pkt.sent[1] & code[0] = RSP_OK & code[1] = RSP_OK then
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
    if pkt.sent[p] & code[p] = RSP_OK & choice[p] = MEM_RETRY then
      code[p] := RSP_RETRY;
      owe := true;
    end;
  end;

  -- a write held back only by an ERROR on the other port owes no wake
  any_bad := false;
  for p : port_t do
    if pkt.sent[p] & code[p] != RSP_OK then
      any_bad := true;
    end;
  end;
  for p : port_t do
    if pkt.sent[p] & we[p] & any_bad & code[p] = RSP_OK then
      code[p] := RSP_RETRY;
    end;
  end;

  if owe then
    wake_owed := true;
  end;

  for p : port_t do
    if pkt.sent[p] then
      pkt.code[p] := code[p];
    else
      undefine pkt.code[p];
    end;
    if pkt.sent[p] & code[p] = RSP_OK & !we[p] then
      pkt.rdata[p] := mem[row(pkt.pc, p)];
    else
      undefine pkt.rdata[p];
    end;
  end;

  for p : port_t do
    if pkt.sent[p] & we[p] & code[p] = RSP_OK then
      assert !pkt.stored "store performed twice";
      mem[row(pkt.pc, p)] := store_data(pkt.pc);
      pkt.stored := true;
    end;
  end;
end;

-- W decision

procedure commit(var pkt : packet_t);
var
  value : data_t;
begin
  assert pkt.pc = commit_pc "packet out of program order";
  for p : port_t do
    if kind(pkt.pc, p) = AK_LOAD then
      if pkt.from_entry[p] then
        assert entry[p].done "replay entry cleared before use";
        assert entry[p].owner = pkt.pc "replay entry feeds another packet";
        value := entry[p].data;
      else
        value := pkt.rdata[p];
      end;
      assert value = ref_mem[row(pkt.pc, p)] "load data";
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
  fetch_pc := PC_HANDLER;
  replay_next := false;
  if !ENTRY_KEPT_ON_EXCEPTION then
    clear_entries();
  end;
end;

procedure park(var pkt : packet_t; woken : boolean);
begin
  assert !pkt.stored "store performed by a parking packet";
  for p : port_t do
    if pkt.sent[p] & pkt.code[p] = RSP_OK & kind(pkt.pc, p) = AK_LOAD then
      entry[p].done := true;
      entry[p].data := pkt.rdata[p];
      entry[p].owner := pkt.pc;
    end;
  end;
  fetch_pc := pkt.pc;
  replay_next := true;
  if woken then
    st := TS_RUNNING;
  else
    st := TS_PARKED;
  end;
end;

-- one clock cycle

ruleset issue : boolean; choice0 : choice_t; choice1 : choice_t; wake : boolean; lock_event : boolean; interrupt : boolean do
  rule "cycle"
    (choice0 = MEM_SERVE & choice1 = MEM_SERVE | pipe[3].valid)
    & (events_left > 0 | (choice0 != MEM_ERROR & choice1 != MEM_ERROR))
    & !(choice0 = MEM_ERROR & choice1 = MEM_ERROR)
    & (!wake | wake_owed | SPURIOUS_WAKE)
    & (!lock_event | LOCK_THREAD)
    & (!interrupt | (events_left > 0 & st = TS_PARKED & !wake))
    & (!issue
       | (st = TS_RUNNING & !redirect & fetch_pc != PC_END
          & (!has_store(fetch_pc) | NO_STORE_RULE | (!pipe[1].valid & !pipe[2].valid))))
  ==>
  var
    choice : array [port_t] of choice_t;
    any_error : boolean;
    any_retry : boolean;
    woken : boolean;
    remove : boolean;
  begin
    choice[0] := choice0;
    choice[1] := choice1;
    remove := false;

    -- requests leave in E2
    if pipe[3].valid then
      if WAKE_CLEARED_BY_ANY_REQUEST then
        thread_wake := false;
      end;
      memory(pipe[3], choice);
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
        remove := true;
      elsif any_retry then
        assert !CHECK_ERROR_PRIORITY | !any_error "packet with an ERROR parks";
        park(pipe[5], woken);
        remove := true;
      else
        commit(pipe[5]);
      end;
    end;

    -- removal of the younger packets
    if remove then
      for s := 1 to 4 do
        if pipe[s].valid then
          assert !pipe[s].stored "store performed by a removed packet";
          empty(pipe[s]);
        end;
      end;
    end;

    -- advance
    for s := 5 to 2 by -1 do
      pipe[s] := pipe[s - 1];
    end;
    empty(pipe[1]);

    -- issue from S, removed with the others in a removal cycle
    if issue & !remove then
      pipe[1].valid := true;
      pipe[1].pc := fetch_pc;
      pipe[1].replay := replay_next;
      pipe[1].wake := false;
      pipe[1].stored := false;
      for p : port_t do
        undefine pipe[1].sent[p];
        undefine pipe[1].from_entry[p];
        undefine pipe[1].code[p];
        undefine pipe[1].rdata[p];
      end;
      replay_next := false;
      fetch_pc := next_pc(fetch_pc);
    end;
    redirect := remove;

    -- other thread holds or frees the lock
    if lock_event then
      if locked then
        locked := false;
        if waiter then
          waiter := false;
          wake_owed := true;
        end;
      else
        locked := true;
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

    if st = TS_RUNNING & fetch_pc = PC_END & forall s : stage_t do !pipe[s].valid end then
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
  st := TS_RUNNING;
  fetch_pc := 0;
  undefine resume_pc;
  redirect := false;
  replay_next := false;
  clear_entries();
  thread_wake := false;
  mem[0] := 0;
  mem[1] := 1;
  ref_mem[0] := 0;
  ref_mem[1] := 1;
  locked := false;
  waiter := false;
  wake_owed := false;
  events_left := EVENTS;
  commit_pc := 0;
end;

-- properties

invariant "no lost wake"
  SPURIOUS_WAKE | (st = TS_PARKED -> (wake_owed | (waiter & locked)));

invariant "parked thread has no packet in flight"
  st = TS_PARKED -> forall s : stage_t do !pipe[s].valid end;

invariant "memory matches committed stores"
  forall s : stage_t do !(pipe[s].valid & pipe[s].stored) end -> mem[1] = ref_mem[1];

liveness "thread can finish"
  st = TS_DONE;
