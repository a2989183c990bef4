-- words 0 and 1 share the synchronisation row of bank 0, word 3 is the plain row of bank 0 and word 2 the
-- plain row of bank 1; a beat is named by one word and covers every word of that row in that bank

const
  LS: 0;
  DMA: 1;
  HOST: 2;

  MAX_PASSES: 6;

type
  requester_t: 0..2;
  word_t: 0..3;
  sync_word_t: 0..1;
  bank_t: 0..1;
  value_t: 0..1;
  passes_t: 0..MAX_PASSES;

  op_t: enum { READ, WRITE, TAS, FAA };
  size_t: enum { WORD, BEAT, VECTOR };
  requester_state_t: enum { IDLE, WAITING_RESPONSE, IN_RESET };
  stage_t: enum { NONE, QUEUED, LOADING, STORE_READY };

  message_t: record
    valid: boolean;
    op: op_t;
    size: size_t;
    target: word_t;
    data: value_t;
    tag: boolean;
  end;

  request_t: record
    stage: stage_t;
    op: op_t;
    size: size_t;
    target: word_t;
    data: value_t;
    old: value_t;
    tag: boolean;
    passes: passes_t;
    promoted: boolean;
    dropped: boolean;
  end;

  entry_t: record
    valid: boolean;
    word: sync_word_t;
  end;

var
  -- requester side
  state: array [requester_t] of requester_state_t;
  tag: array [requester_t] of boolean;
  sent_op: array [requester_t] of op_t;

  -- channels
  response_channel: array [requester_t] of message_t;
  load_channel: array [requester_t] of message_t;

  -- arbiter
  request: array [requester_t] of request_t;
  older: array [requester_t] of array [requester_t] of boolean;
  pending: array [requester_t] of entry_t;
  pointer: requester_t;
  first_load: requester_t;

  mem: array [sync_word_t] of value_t;
  ref: array [sync_word_t] of value_t;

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

function uses_bank(x: request_t; b: bank_t): boolean;
begin
  return exists w: word_t do covers(x.size, x.target, w) & bank_of(w) = b endexists;
end;

function is_atomic(op: op_t): boolean;
begin
  return op = TAS | op = FAA;
end;

function other_atomic(r: requester_t): requester_t;
begin
  if r = LS then return HOST; else return LS; endif;
end;

function holds_word(x: request_t): boolean;
begin
  return x.stage = LOADING | x.stage = STORE_READY;
end;

-- host writes 1 and the other requesters 0, so that every write is told apart from its neighbours
function legal(r: requester_t; op: op_t; size: size_t; target: word_t; data: value_t): boolean;
begin
  if data != (r = HOST & op = WRITE ? 1 : 0) then return false; endif;
  switch r
  case LS:
    return (size = VECTOR & op = READ & target = 2)
      | (size = WORD & target = 0 & (op = WRITE | op = TAS))
      | (size = WORD & target = 1 & op = FAA);
  case DMA:
    return size = BEAT & op = READ & (target = 0 | target = 3);
  case HOST:
    return size = WORD & ((target = 0 & (op = READ | op = WRITE | op = TAS)) | (target = 1 & op = FAA));
  endswitch;
end;

-- a request free to go is passed at most by the store phases already in service and by one request of each
-- other requester, an atomic counting twice
function passes_bound(r: requester_t): passes_t;
begin
  if r = DMA then return 6; else return 4; endif;
end;

procedure clear_message(var m: message_t);
begin
  m.valid := false;
  undefine m.op;
  undefine m.size;
  undefine m.target;
  undefine m.data;
  undefine m.tag;
end;

procedure clear_request(r: requester_t);
begin
  request[r].stage := NONE;
  undefine request[r].op;
  undefine request[r].size;
  undefine request[r].target;
  undefine request[r].data;
  undefine request[r].old;
  undefine request[r].tag;
  undefine request[r].passes;
  undefine request[r].promoted;
  undefine request[r].dropped;
  for q: requester_t do
    older[r][q] := false;
    older[q][r] := false;
  endfor;
end;

procedure respond(r: requester_t; data: value_t; with_data: boolean);
begin
  if !request[r].dropped then
    if response_channel[r].valid then error "response channel already full"; endif;
    response_channel[r].valid := true;
    response_channel[r].op := request[r].op;
    undefine response_channel[r].size;
    undefine response_channel[r].target;
    if with_data then response_channel[r].data := data; else undefine response_channel[r].data; endif;
    response_channel[r].tag := request[r].tag;
  endif;
  clear_request(r);
end;

startstate "reset"
begin
  for r: requester_t do
    state[r] := IDLE;
    tag[r] := false;
    undefine sent_op[r];
    clear_message(response_channel[r]);
    clear_message(load_channel[r]);
    clear_request(r);
    pending[r].valid := false;
    undefine pending[r].word;
  endfor;
  pointer := LS;
  undefine first_load;
  for w: sync_word_t do
    mem[w] := 0;
    ref[w] := 0;
  endfor;
end;

-- requesters; DMA and host wait for ready, while the core sends whenever nothing of its own is outstanding and
-- its request must find the register free

ruleset r: requester_t; op: op_t; size: size_t; target: word_t; data: value_t do
  rule "send request"
    state[r] = IDLE & legal(r, op, size, target, data) & (r = LS | request[r].stage = NONE)
  ==>
  begin
    if request[r].stage != NONE then
      error "load-store request while the previous one is still inside";
    endif;
    if r != HOST then tag[r] := !tag[r]; endif;
    sent_op[r] := op;
    state[r] := WAITING_RESPONSE;

    request[r].stage := QUEUED;
    request[r].op := op;
    request[r].size := size;
    request[r].target := target;
    if op = WRITE & is_sync(target) then
      request[r].data := data;
    else
      undefine request[r].data;
    endif;
    undefine request[r].old;
    request[r].tag := tag[r];
    request[r].passes := 0;
    request[r].promoted := false;
    request[r].dropped := false;
    for q: requester_t do
      older[q][r] := request[q].stage = QUEUED & q != r;
      older[r][q] := false;
    endfor;
  end;
endruleset;

ruleset r: requester_t do
  rule "receive response"
    response_channel[r].valid
  ==>
  begin
    if state[r] != WAITING_RESPONSE then
      error "response that the requester does not expect";
    endif;
    if response_channel[r].tag != tag[r] | response_channel[r].op != sent_op[r] then
      error "response belongs to another request";
    endif;
    clear_message(response_channel[r]);
    undefine sent_op[r];
    state[r] := IDLE;
  end;

  -- a reset requester forgets its request; the arbiter finishes it and drops the response
  rule "enter reset"
    r != HOST & state[r] != IN_RESET
  ==>
  begin
    state[r] := IN_RESET;
    undefine sent_op[r];
    if request[r].stage != NONE then request[r].dropped := true; endif;
    if response_channel[r].valid then clear_message(response_channel[r]); endif;
  end;

  rule "leave reset"
    state[r] = IN_RESET & (r != LS | request[r].stage = NONE)
  ==>
  begin
    state[r] := IDLE;
  end;
endruleset;

-- load data of an atomic returns and the new value is formed

ruleset r: requester_t do
  rule "modify"
    load_channel[r].valid
  ==>
  begin
    if request[r].stage != LOADING then
      error "load data for an atomic that is not loading";
    endif;
    request[r].old := load_channel[r].data;
    if request[r].op = TAS then
      request[r].data := 1;
    else
      request[r].data := 1 - load_channel[r].data;
    endif;
    request[r].stage := STORE_READY;
    request[r].promoted := false;
    request[r].passes := 0;
    clear_message(load_channel[r]);
  end;
endruleset;

-- one arbitration cycle

rule "arbitrate"
  exists q: requester_t do request[q].stage = QUEUED | request[q].stage = STORE_READY endexists
==>
var
  start: array [requester_t] of stage_t;
  held: array [word_t] of boolean;
  taken: array [bank_t] of boolean;
  granted: array [requester_t] of boolean;
  clear_entry: array [requester_t] of boolean;
  blocked: boolean;
  eligible: boolean;
  r: requester_t;
  w: sync_word_t;
  found: boolean;
  any: boolean;
  last: requester_t;
  next_pointer: requester_t;
begin
  for i: requester_t do
    start[i] := request[i].stage;
    granted[i] := false;
    clear_entry[i] := false;
  endfor;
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
    if start[r] = STORE_READY then
      if request[r].promoted & !taken[bank_of(request[r].target)] then
        taken[bank_of(request[r].target)] := true;
        granted[r] := true;
      endif;
    endif;
  endfor;

  -- requesters in round-robin order
  for k := 0 to 2 do
    r := (pointer + k) % 3;
    if start[r] = QUEUED then
      blocked := false;
      for x: word_t do
        if covers(request[r].size, request[r].target, x) & held[x] then blocked := true; endif;
      endfor;
      if is_atomic(request[r].op) then
        for i: requester_t do
          if i != r & start[i] = QUEUED & older[i][r] then
            if covers(request[i].size, request[i].target, request[r].target) then blocked := true; endif;
          endif;
        endfor;
      endif;
      eligible := !blocked;
      for b: bank_t do
        if uses_bank(request[r], b) & taken[b] then blocked := true; endif;
      endfor;
      if !blocked then
        granted[r] := true;
        for b: bank_t do
          if uses_bank(request[r], b) then taken[b] := true; endif;
        endfor;
      elsif eligible then
        if request[r].passes = passes_bound(r) then
          error "request passed more often than its bound allows";
        endif;
        request[r].passes := request[r].passes + 1;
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
    if start[r] = STORE_READY then
      if !request[r].promoted then
        if !taken[bank_of(request[r].target)] then
          taken[bank_of(request[r].target)] := true;
          granted[r] := true;
        else
          if request[r].passes = 2 then
            error "store phase passed more than twice";
          endif;
          request[r].passes := request[r].passes + 1;
          request[r].promoted := true;
        endif;
      elsif !granted[r] then
        if !(granted[other_atomic(r)] & start[other_atomic(r)] = STORE_READY & first_load = other_atomic(r)) then
          error "promoted store phase passed by anything but the older store phase";
        endif;
        if request[r].passes = 2 then
          error "store phase passed more than twice";
        endif;
        request[r].passes := request[r].passes + 1;
      endif;
    endif;
  endfor;

  -- bank accesses of the granted requests, in grant order per word
  for i: requester_t do
    if granted[i] then
      for x: sync_word_t do
        if covers(request[i].size, request[i].target, x) & start[i] = QUEUED then
          for q: requester_t do
            if q != i & holds_word(request[q]) & request[q].target = x then
              error "access between an atomic's two phases";
            endif;
          endfor;
        endif;
      endfor;
      if start[i] = STORE_READY then
        w := request[i].target;
        if ref[w] != request[i].data then error "store phase finds its word changed"; endif;
        mem[w] := request[i].data;
        clear_entry[i] := true;
        respond(i, request[i].old, true);
      else
        switch request[i].op
        case READ:
          for x: sync_word_t do
            if covers(request[i].size, request[i].target, x) & mem[x] != ref[x] then
              error "read returns a stale value";
            endif;
          endfor;
          if request[i].size = WORD & is_sync(request[i].target) then
            respond(i, mem[request[i].target], true);
          else
            respond(i, 0, false);
          endif;
        case WRITE:
          for x: sync_word_t do
            if covers(request[i].size, request[i].target, x) then
              mem[x] := request[i].data;
              ref[x] := request[i].data;
            endif;
          endfor;
          respond(i, 0, false);
        case TAS, FAA:
          w := request[i].target;
          for q: requester_t do
            if q != i & start[q] = QUEUED & older[q][i] then
              if covers(request[q].size, request[q].target, w) then
                error "atomic takes a word ahead of an older request waiting for it";
              endif;
            endif;
          endfor;
          if pending[i].valid then error "second table entry for one requester"; endif;
          if load_channel[i].valid then error "load channel already full"; endif;
          pending[i].valid := true;
          pending[i].word := w;
          if holds_word(request[other_atomic(i)]) then
            first_load := other_atomic(i);
          else
            first_load := i;
          endif;
          if request[i].op = TAS then ref[w] := 1; else ref[w] := 1 - ref[w]; endif;
          load_channel[i].valid := true;
          undefine load_channel[i].op;
          undefine load_channel[i].size;
          undefine load_channel[i].target;
          load_channel[i].data := mem[w];
          undefine load_channel[i].tag;
          request[i].stage := LOADING;
          undefine request[i].passes;
          for q: requester_t do
            older[i][q] := false;
            older[q][i] := false;
          endfor;
        endswitch;
      endif;
    endif;
  endfor;

  -- the pointer moves to the first request left waiting after the last one granted
  any := false;
  for k := 0 to 2 do
    r := (pointer + k) % 3;
    if start[r] = QUEUED & granted[r] then
      any := true;
      last := r;
    endif;
  endfor;
  if any then
    found := false;
    next_pointer := (last + 1) % 3;
    for k := 1 to 3 do
      r := (last + k) % 3;
      if start[r] = QUEUED & !granted[r] & !found then
        found := true;
        next_pointer := r;
      endif;
    endfor;
    pointer := next_pointer;
  endif;

  for i: requester_t do
    if clear_entry[i] then
      pending[i].valid := false;
      undefine pending[i].word;
    endif;
  endfor;
  if !(holds_word(request[LS]) & holds_word(request[HOST])) then
    undefine first_load;
  endif;
end;

invariant "data"
  forall w: sync_word_t do
    !(exists q: requester_t do holds_word(request[q]) & request[q].target = w endexists)
      -> mem[w] = ref[w]
  endforall;

invariant "table matches the atomics in flight"
  forall q: requester_t do
    pending[q].valid = holds_word(request[q])
      & (pending[q].valid -> pending[q].word = request[q].target)
  endforall;

invariant "only the load-store port and the host issue atomics"
  !holds_word(request[DMA]);

liveness "load-store port gets its response"
  state[LS] != WAITING_RESPONSE;

liveness "dma gets its response"
  state[DMA] != WAITING_RESPONSE;

liveness "host gets its response"
  state[HOST] != WAITING_RESPONSE;
