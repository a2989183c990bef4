-- words 0 and 1 share the synchronisation row of bank 0, word 3 is the plain row of bank 0 and word 2 the
-- plain row of bank 1; a beat is named by one word and covers every word of that row in that bank

const
  LS: 0;
  DMA: 1;
  HOST: 2;

  MAX_AGE: 24;

  -- bounds in cycles, handshake to response inclusive
  BOUND_READ: 7;
  BOUND_WRITE: 6;
  BOUND_SYNC_READ: 15;
  BOUND_SYNC_WRITE: 14;
  BOUND_ATOMIC: 18;
  BOUND_BEAT_SYNC_READ: 19;
  BOUND_BEAT_SYNC_WRITE: 18;

  LS_CHOICES: 10;
  DMA_CHOICES: 5;
  HOST_CHOICES: 7;

type
  requester_t: 0..2;
  word_t: 0..3;
  sync_word_t: 0..1;
  bank_t: 0..1;
  value_t: 0..1;
  age_t: 0..MAX_AGE;
  step_t: 0..3;

  op_t: enum { READ, WRITE, TAS, FAA };
  size_t: enum { WORD, BEAT, VECTOR };
  phase_t: enum { EMPTY, WAITING, ACCESS, RESPOND, LOADED, MODIFY, STORE };
  action_t: enum { IDLE, REQUEST, ENTER_RESET, LEAVE_RESET };

  request_t: record
    action: action_t;
    op: op_t;
    size: size_t;
    target: word_t;
    data: value_t;
  end;

  slot_t: record
    phase: phase_t;
    op: op_t;
    size: size_t;
    target: word_t;
    data: value_t;
    age: age_t;
    promoted: boolean;
  end;

  entry_t: record
    valid: boolean;
    word: sync_word_t;
  end;

var
  step: step_t;
  input: array [requester_t] of request_t;
  in_reset: array [requester_t] of boolean;
  core_busy: boolean;

  slot: array [requester_t] of slot_t;
  pending: array [requester_t] of entry_t;
  pointer: requester_t;
  first_load: requester_t;

  mem: array [sync_word_t] of value_t;
  ref: array [sync_word_t] of value_t;

-- address map of the model

function bank_of(w: word_t): bank_t;
begin
  if w = 2 then return 1; else return 0; endif;
end;

function is_sync(w: word_t): boolean;
begin
  return w <= 1;
end;

function covers(size: size_t; target: word_t; w: word_t): boolean;
begin
  switch size
  case WORD:
    return target = w;
  case BEAT:
    return bank_of(target) = bank_of(w) & is_sync(target) = is_sync(w);
  case VECTOR:
    return !is_sync(w);
  endswitch;
end;

function uses_bank(s: slot_t; b: bank_t): boolean;
begin
  return exists w: word_t do covers(s.size, s.target, w) & bank_of(w) = b endexists;
end;

function in_window(s: slot_t): boolean;
begin
  return exists w: word_t do covers(s.size, s.target, w) & is_sync(w) endexists;
end;

function is_atomic(op: op_t): boolean;
begin
  return op = TAS | op = FAA;
end;

function bound(r: requester_t; s: slot_t): age_t;
begin
  if is_atomic(s.op) then
    return BOUND_ATOMIC;
  elsif in_window(s) & r = DMA then
    if s.op = READ then return BOUND_BEAT_SYNC_READ; else return BOUND_BEAT_SYNC_WRITE; endif;
  elsif in_window(s) then
    if s.op = READ then return BOUND_SYNC_READ; else return BOUND_SYNC_WRITE; endif;
  else
    if s.op = READ then return BOUND_READ; else return BOUND_WRITE; endif;
  endif;
end;

function between_phases(s: slot_t): boolean;
begin
  return s.phase = LOADED | s.phase = MODIFY | s.phase = STORE;
end;

-- ownership, from the requesters' own state rather than the table
function owned_by_other(r: requester_t; w: word_t): boolean;
begin
  return exists q: requester_t do
    q != r & between_phases(slot[q]) & slot[q].target = w
  endexists;
end;

function other_atomic(r: requester_t): requester_t;
begin
  if r = LS then return HOST; else return LS; endif;
end;

-- request choices of each requester

function make(action: action_t; op: op_t; size: size_t; target: word_t; data: value_t): request_t;
var
  x: request_t;
begin
  x.action := action;
  if action = REQUEST then
    x.op := op;
    x.size := size;
    x.target := target;
    x.data := data;
  else
    undefine x.op;
    undefine x.size;
    undefine x.target;
    undefine x.data;
  endif;
  return x;
end;

function ls_choice(c: 0..LS_CHOICES-1): request_t;
begin
  switch c
  case 0: return make(IDLE, READ, WORD, 0, 0);
  case 1: return make(REQUEST, READ, VECTOR, 2, 0);
  case 2: return make(REQUEST, WRITE, VECTOR, 2, 0);
  case 3: return make(REQUEST, READ, WORD, 0, 0);
  case 4: return make(REQUEST, WRITE, WORD, 0, 0);
  case 5: return make(REQUEST, TAS, WORD, 0, 0);
  case 6: return make(REQUEST, FAA, WORD, 0, 0);
  case 7: return make(REQUEST, FAA, WORD, 1, 0);
  case 8: return make(ENTER_RESET, READ, WORD, 0, 0);
  else return make(LEAVE_RESET, READ, WORD, 0, 0);
  endswitch;
end;

function dma_choice(c: 0..DMA_CHOICES-1): request_t;
begin
  switch c
  case 0: return make(IDLE, READ, WORD, 0, 0);
  case 1: return make(REQUEST, READ, BEAT, 0, 0);
  case 2: return make(REQUEST, WRITE, BEAT, 0, 0);
  case 3: return make(REQUEST, READ, BEAT, 2, 0);
  else return make(REQUEST, WRITE, BEAT, 2, 0);
  endswitch;
end;

-- host writes 1 and the other requesters 0, so that every write is told apart from its neighbours
function host_choice(c: 0..HOST_CHOICES-1): request_t;
begin
  switch c
  case 0: return make(IDLE, READ, WORD, 0, 0);
  case 1: return make(REQUEST, READ, WORD, 0, 0);
  case 2: return make(REQUEST, WRITE, WORD, 0, 1);
  case 3: return make(REQUEST, READ, WORD, 3, 0);
  case 4: return make(REQUEST, TAS, WORD, 0, 0);
  case 5: return make(REQUEST, FAA, WORD, 0, 0);
  else return make(REQUEST, FAA, WORD, 1, 0);
  endswitch;
end;

-- the core issues only with nothing of its own outstanding, and leaves its soft reset only once the arbiter
-- holds nothing of it; DMA and host wait for ready
function allowed(r: requester_t; x: request_t): boolean;
begin
  switch x.action
  case IDLE:
    return true;
  case REQUEST:
    if r = LS then
      return !in_reset[r] & !core_busy;
    else
      return !in_reset[r] & slot[r].phase = EMPTY;
    endif;
  case ENTER_RESET:
    return !in_reset[r];
  case LEAVE_RESET:
    return in_reset[r] & (r != LS | slot[r].phase = EMPTY);
  endswitch;
end;

procedure clear_slot(r: requester_t);
begin
  slot[r].phase := EMPTY;
  undefine slot[r].op;
  undefine slot[r].size;
  undefine slot[r].target;
  undefine slot[r].data;
  undefine slot[r].age;
  undefine slot[r].promoted;
end;

procedure grant_store(r: requester_t);
var
  w: sync_word_t;
begin
  w := slot[r].target;
  assert ref[w] = slot[r].data "store phase finds its word changed since the load phase";
  mem[w] := slot[r].data;
  slot[r].phase := RESPOND;
end;

startstate "reset"
begin
  step := 0;
  for r: requester_t do
    input[r] := make(IDLE, READ, WORD, 0, 0);
    clear_slot(r);
    in_reset[r] := false;
    pending[r].valid := false;
    undefine pending[r].word;
  endfor;
  core_busy := false;
  pointer := LS;
  undefine first_load;
  for w: sync_word_t do
    mem[w] := 0;
    ref[w] := 0;
  endfor;
end;

-- inputs of the cycle, one requester per step

ruleset c: 0..LS_CHOICES-1 do
  rule "load-store input"
    step = 0 & allowed(LS, ls_choice(c))
  ==>
  begin
    input[LS] := ls_choice(c);
    step := 1;
  end;
endruleset;

ruleset c: 0..DMA_CHOICES-1 do
  rule "dma input"
    step = 1 & allowed(DMA, dma_choice(c))
  ==>
  begin
    input[DMA] := dma_choice(c);
    step := 2;
  end;
endruleset;

ruleset c: 0..HOST_CHOICES-1 do
  rule "host input"
    step = 2 & allowed(HOST, host_choice(c))
  ==>
  begin
    input[HOST] := host_choice(c);
    step := 3;
  end;
endruleset;

-- one clock cycle

rule "clock"
  step = 3
==>
var
  start: array [requester_t] of phase_t;
  held: array [word_t] of boolean;
  taken: array [bank_t] of boolean;
  granted: array [requester_t] of boolean;
  clear_entry: array [requester_t] of boolean;
  blocked: boolean;
  r: requester_t;
  w: sync_word_t;
  found: boolean;
  any: boolean;
  last: requester_t;
  next_pointer: requester_t;
begin
  for i: requester_t do
    start[i] := slot[i].phase;
    granted[i] := false;
    clear_entry[i] := false;
    if start[i] != EMPTY then
      assert slot[i].age + 1 <= bound(i, slot[i]) "request past its bound";
    endif;
  endfor;

  -- table and banks at the start of the cycle
  for x: word_t do held[x] := false; endfor;
  for i: requester_t do
    if pending[i].valid then held[pending[i].word] := true; endif;
  endfor;
  for b: bank_t do taken[b] := false; endfor;

  -- promoted store phases, older load phase first
  for k := 0 to 1 do
    if k = 0 then
      if !isundefined(first_load) then r := first_load; else r := LS; endif;
    else
      r := other_atomic(r);
    endif;
    if start[r] = STORE then
      if slot[r].promoted & !taken[bank_of(slot[r].target)] then
        taken[bank_of(slot[r].target)] := true;
        clear_entry[r] := true;
        grant_store(r);
      endif;
    endif;
  endfor;

  -- requesters in round-robin order
  for k := 0 to 2 do
    r := (pointer + k) % 3;
    if start[r] = WAITING then
      blocked := false;
      for x: word_t do
        if covers(slot[r].size, slot[r].target, x) & held[x] then blocked := true; endif;
      endfor;
      if is_atomic(slot[r].op) then
        for i: requester_t do
          if i != r & start[i] = WAITING then
            if slot[i].age > slot[r].age & covers(slot[i].size, slot[i].target, slot[r].target) then
              blocked := true;
            endif;
          endif;
        endfor;
      endif;
      for b: bank_t do
        if uses_bank(slot[r], b) & taken[b] then blocked := true; endif;
      endfor;

      if !blocked then
        granted[r] := true;
        for b: bank_t do
          if uses_bank(slot[r], b) then taken[b] := true; endif;
        endfor;
        for x: word_t do
          if covers(slot[r].size, slot[r].target, x) then
            assert !owned_by_other(r, x) "access between an atomic's two phases";
          endif;
        endfor;

        switch slot[r].op
        case READ:
          for x: sync_word_t do
            if covers(slot[r].size, slot[r].target, x) then
              assert mem[x] = ref[x] "read returns a stale value";
            endif;
          endfor;
          slot[r].phase := ACCESS;
        case WRITE:
          for x: sync_word_t do
            if covers(slot[r].size, slot[r].target, x) then
              mem[x] := slot[r].data;
              ref[x] := slot[r].data;
            endif;
          endfor;
          slot[r].phase := RESPOND;
        case TAS, FAA:
          w := slot[r].target;
          assert mem[w] = ref[w] "load phase reads a stale value";
          assert !pending[r].valid "second table entry for one requester";
          if slot[r].op = TAS then
            slot[r].data := 1;
          else
            slot[r].data := 1 - mem[w];
          endif;
          ref[w] := slot[r].data;
          pending[r].valid := true;
          pending[r].word := w;
          if between_phases(slot[other_atomic(r)]) then
            first_load := other_atomic(r);
          else
            first_load := r;
          endif;
          slot[r].phase := LOADED;
        endswitch;
      endif;
    endif;
  endfor;

  -- store phases not yet promoted; one that finds its bank taken has been passed
  for k := 0 to 1 do
    if k = 0 then
      if !isundefined(first_load) then r := first_load; else r := LS; endif;
    else
      r := other_atomic(r);
    endif;
    if start[r] = STORE then
      if !slot[r].promoted then
        if !taken[bank_of(slot[r].target)] then
          taken[bank_of(slot[r].target)] := true;
          clear_entry[r] := true;
          grant_store(r);
        else
          slot[r].promoted := true;
        endif;
      endif;
    endif;
  endfor;

  -- the pointer moves to the first request left waiting after the last one granted
  any := false;
  for k := 0 to 2 do
    r := (pointer + k) % 3;
    if start[r] = WAITING & granted[r] then
      any := true;
      last := r;
    endif;
  endfor;
  if any then
    found := false;
    next_pointer := (last + 1) % 3;
    for k := 1 to 3 do
      r := (last + k) % 3;
      if start[r] = WAITING & !granted[r] & !found then
        found := true;
        next_pointer := r;
      endif;
    endfor;
    pointer := next_pointer;
  endif;

  -- table entries leave when their store phase is granted
  for i: requester_t do
    if clear_entry[i] then
      pending[i].valid := false;
      undefine pending[i].word;
    endif;
  endfor;

  -- later stages
  for i: requester_t do
    switch start[i]
    case RESPOND:
      if i = LS & !in_reset[LS] then core_busy := false; endif;
      clear_slot(i);
    case ACCESS:
      slot[i].phase := RESPOND;
    case LOADED:
      slot[i].phase := MODIFY;
    case MODIFY:
      slot[i].phase := STORE;
      slot[i].promoted := false;
    else
    endswitch;
  endfor;
  if !(between_phases(slot[LS]) & between_phases(slot[HOST])) then
    undefine first_load;
  endif;

  -- core soft reset
  for i: requester_t do
    if input[i].action = ENTER_RESET then
      in_reset[i] := true;
      if i = LS then core_busy := false; endif;
    elsif input[i].action = LEAVE_RESET then
      in_reset[i] := false;
    endif;
  endfor;

  -- request registers
  for i: requester_t do
    if input[i].action = REQUEST then
      assert start[i] = EMPTY "request presented while the previous one is still inside";
      slot[i].phase := WAITING;
      slot[i].op := input[i].op;
      slot[i].size := input[i].size;
      slot[i].target := input[i].target;
      if input[i].op = WRITE & in_window(slot[i]) then
        slot[i].data := input[i].data;
      else
        undefine slot[i].data;
      endif;
      slot[i].age := 0;
      slot[i].promoted := false;
      if i = LS then core_busy := true; endif;
    endif;
  endfor;

  for i: requester_t do
    if slot[i].phase != EMPTY then
      slot[i].age := slot[i].age + 1;
    endif;
    input[i] := make(IDLE, READ, WORD, 0, 0);
  endfor;
  step := 0;
end;

-- memory agrees with the reference everywhere outside an atomic's two phases
invariant "data"
  forall w: sync_word_t do
    !(exists q: requester_t do between_phases(slot[q]) & slot[q].target = w endexists)
      -> mem[w] = ref[w]
  endforall;

invariant "table matches the atomics in flight"
  forall q: requester_t do
    pending[q].valid = between_phases(slot[q])
      & (pending[q].valid -> pending[q].word = slot[q].target)
  endforall;

invariant "one entry per word"
  !(pending[LS].valid & pending[HOST].valid & pending[LS].word = pending[HOST].word);
