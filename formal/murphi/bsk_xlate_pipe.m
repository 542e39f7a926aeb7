-- ============================================================================
-- bsk_xlate_pipe.m : Translator lookup pipeline, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  CLIENT_COUNT  : 2;
  FILL_SLOTS    : 2;
  REQUEST_LIMIT : 3;
  REMAP_LIMIT   : 1;
  INV_LIMIT     : 3;
  COUNT_MAX     : 5;

type
  value_t   : 0..2;
  page_t    : 1..2;
  epoch_t   : 0..1;
  count_t   : 0..COUNT_MAX;
  client_t  : 0..CLIENT_COUNT-1;
  fill_t    : 0..FILL_SLOTS-1;

  client_state_t : enum { C_IDLE, C_REQUEST, C_PIPE, C_WAIT, C_REPLAY,
                          C_HOLD };

  client_rec_t : record
    state    : client_state_t;
    counted  : boolean;
    replayed : boolean;
    replay_epoch : epoch_t;
    epoch   : epoch_t;
    fill    : fill_t;
    value   : value_t;
  end;

  stage_rec_t : record
    valid  : boolean;
    client : client_t;
    hit    : boolean;
    value  : value_t;
  end;

  fill_state_t : enum { FILL_FREE, FILL_ISSUED, FILL_SERVED };

  fill_rec_t : record
    state : fill_state_t;
    epoch : epoch_t;
    stale : boolean;
    value : value_t;
  end;

  client_pick_t : 0..CLIENT_COUNT;
  fill_pick_t   : 0..FILL_SLOTS;
  host_t        : enum { HOST_NONE, HOST_REMAP, HOST_INVALIDATE,
                         HOST_ABORT };

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  block_table : value_t;

  epoch       : epoch_t;
  epoch_count : array [epoch_t] of count_t;
  cache_valid : boolean;
  cache_value : value_t;
  lookup      : stage_rec_t;
  fills       : array [fill_t] of fill_rec_t;
  clients     : array [client_t] of client_rec_t;

  inv_busy    : boolean;
  inv_waiting : 0..2;
  inv_kill    : boolean;

  requests    : 0..REQUEST_LIMIT;
  remaps      : 0..REMAP_LIMIT;
  inv_starts  : 0..INV_LIMIT;

  overwritten : boolean;
  revoked     : boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

procedure clear_client(c : client_t);
begin
  clients[c].state := C_IDLE;
  clients[c].counted := false;
  clients[c].replayed := false;
  undefine clients[c].replay_epoch;
  undefine clients[c].epoch;
  undefine clients[c].fill;
  undefine clients[c].value;
end;

procedure free_fill(f : fill_t);
begin
  fills[f].state := FILL_FREE;
  fills[f].stale := false;
  undefine fills[f].epoch;
  undefine fills[f].value;
end;

function holders(e : epoch_t) : count_t;
var n : count_t;
begin
  n := 0;
  for c : client_t do
    if clients[c].counted then
      if clients[c].epoch = e then
        n := n + 1;
      endif;
    endif;
  endfor;
  for f : fill_t do
    if fills[f].state != FILL_FREE then
      if fills[f].epoch = e then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function replay_waiting() : boolean;
begin
  return exists c : client_t do clients[c].replayed endexists;
end;

function quiescent() : boolean;
begin
  return !inv_busy & inv_waiting = 0 & !lookup.valid
    & (forall c : client_t do clients[c].state = C_IDLE endforall)
    & (forall f : fill_t do fills[f].state = FILL_FREE endforall);
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate "reset"
begin
  block_table := 1;
  epoch := 0;
  for e : epoch_t do
    epoch_count[e] := 0;
  endfor;
  cache_valid := false;
  undefine cache_value;
  lookup.valid := false;
  undefine lookup.client;
  undefine lookup.hit;
  undefine lookup.value;
  for f : fill_t do
    free_fill(f);
  endfor;
  for c : client_t do
    clear_client(c);
  endfor;
  inv_busy := false;
  inv_waiting := 0;
  inv_kill := false;
  requests := 0;
  remaps := 0;
  inv_starts := 0;
  overwritten := false;
  revoked := false;
end;

-- ----------------------------------------------------------------------------
-- One clock edge
-- ----------------------------------------------------------------------------

-- Inputs of the cycle: a client raising a request, memory serving and
-- returning a fill, a client's read returning, and one host action.
ruleset new_request : client_pick_t; serve : fill_pick_t; ret : fill_pick_t;
        done : client_pick_t; host : host_t; abort_client : client_t do
  rule "clock"
    (new_request = CLIENT_COUNT
     | (clients[new_request].state = C_IDLE & requests < REQUEST_LIMIT))
    & (serve = FILL_SLOTS | fills[serve].state = FILL_ISSUED)
    & (ret = FILL_SLOTS | fills[ret].state = FILL_SERVED)
    & (done = CLIENT_COUNT | clients[done].state = C_HOLD)
    & (host != HOST_REMAP | (remaps < REMAP_LIMIT & block_table < 2))
    & (host != HOST_INVALIDATE | inv_starts < INV_LIMIT)
    & (host != HOST_ABORT
       | clients[abort_client].state = C_REQUEST
       | clients[abort_client].state = C_WAIT
       | clients[abort_client].state = C_REPLAY)
    & (host = HOST_ABORT | abort_client = 0)
  ==>
  var
    next_epoch   : epoch_t;
    next_valid   : boolean;
    current      : boolean;
    s0_client    : client_pick_t;
    s1_stall     : boolean;
    joined       : fill_pick_t;
    free_slot    : fill_pick_t;
    start_inv    : boolean;
    read_valid   : boolean;
    read_value   : value_t;
  begin
    -- Cache flops as they stand before the edge
    read_valid := cache_valid;
    if cache_valid then
      read_value := cache_value;
    endif;

    -- Memory samples the entry for a fill
    if serve != FILL_SLOTS then
      fills[serve].state := FILL_SERVED;
      fills[serve].value := block_table;
    endif;

    -- Drain check. It never runs in the flip cycle, because inv_busy
    -- rises at the flip edge.
    if inv_busy & epoch_count[1 - epoch] = 0 then
      inv_busy := false;
      revoked := revoked | inv_kill;
      inv_kill := false;
    endif;

    -- Start of the oldest waiting command, once none runs and the lookups
    -- that the last flip replayed have been answered
    start_inv := false;
    if inv_waiting > 0 & !inv_busy & !replay_waiting() then
      inv_waiting := inv_waiting - 1;
      start_inv := true;
    endif;

    -- Command. At most two are outstanding, and a completion frees its
    -- place in the same cycle.
    if host = HOST_INVALIDATE then
      inv_starts := inv_starts + 1;
      if inv_waiting + (inv_busy | start_inv ? 1 : 0) < 2 then
        inv_waiting := inv_waiting + 1;
      endif;
    endif;

    -- Stage 1
    s1_stall := false;
    if lookup.valid then
      if lookup.hit then
        clients[lookup.client].state := C_HOLD;
        clients[lookup.client].value := lookup.value;
        clients[lookup.client].replayed := false;
        undefine clients[lookup.client].replay_epoch;
      else
        joined := FILL_SLOTS;
        free_slot := FILL_SLOTS;
        for f : fill_t do
          if fills[f].state != FILL_FREE
             & fills[f].epoch = clients[lookup.client].epoch
             & !fills[f].stale then
            joined := f;
          endif;
          if fills[f].state = FILL_FREE then
            free_slot := f;
          endif;
        endfor;
        if joined != FILL_SLOTS then
          clients[lookup.client].state := C_WAIT;
          clients[lookup.client].fill := joined;
        elsif free_slot != FILL_SLOTS then
          fills[free_slot].state := FILL_ISSUED;
          fills[free_slot].epoch := clients[lookup.client].epoch;
          fills[free_slot].stale := false;
          epoch_count[clients[lookup.client].epoch] :=
            epoch_count[clients[lookup.client].epoch] + 1;
          clients[lookup.client].state := C_WAIT;
          clients[lookup.client].fill := free_slot;
        else
          s1_stall := true;
        endif;
      endif;
    endif;

    -- Fill return. A lookup that joined the fill in this cycle is answered
    -- by the same return, or it would wait on a freed slot.
    if ret != FILL_SLOTS then
      current := fills[ret].epoch = epoch & !fills[ret].stale & !start_inv;
      if current then
        cache_valid := true;
        cache_value := fills[ret].value;
      endif;
      for c : client_t do
        if clients[c].state = C_WAIT then
          if clients[c].fill = ret then
            undefine clients[c].fill;
            if current then
              clients[c].state := C_HOLD;
              clients[c].value := fills[ret].value;
              clients[c].replayed := false;
              undefine clients[c].replay_epoch;
            else
              -- A second replay is allowed only under the same flip. A
              -- return in the flip cycle replays under the new epoch.
              if clients[c].replayed then
                if clients[c].replay_epoch != (start_inv ? 1 - epoch : epoch) then
                  error "lookup replayed by a second invalidate";
                endif;
              endif;
              clients[c].state := C_REPLAY;
              clients[c].replayed := true;
              clients[c].replay_epoch := start_inv ? 1 - epoch : epoch;
            endif;
          endif;
        endif;
      endfor;
      if epoch_count[fills[ret].epoch] = 0 then
        error "fill returned uncounted";
      endif;
      epoch_count[fills[ret].epoch] := epoch_count[fills[ret].epoch] - 1;
      free_fill(ret);
    endif;

    -- Stage 0, replays first
    if !s1_stall then
      s0_client := CLIENT_COUNT;
      for c : client_t do
        if clients[c].state = C_REQUEST & s0_client = CLIENT_COUNT then
          s0_client := c;
        endif;
      endfor;
      for c : client_t do
        if clients[c].state = C_REPLAY then
          s0_client := c;
        endif;
      endfor;
      if s0_client != CLIENT_COUNT then
        if clients[s0_client].counted then
          epoch_count[clients[s0_client].epoch] :=
            epoch_count[clients[s0_client].epoch] - 1;
        endif;
        if epoch_count[epoch] = COUNT_MAX then
          error "epoch count overflow";
        endif;
        epoch_count[epoch] := epoch_count[epoch] + 1;
        clients[s0_client].counted := true;
        clients[s0_client].epoch := epoch;
        clients[s0_client].state := C_PIPE;
        lookup.valid := true;
        lookup.client := s0_client;
        lookup.hit := read_valid;
        if read_valid then
          lookup.value := read_value;
        else
          undefine lookup.value;
        endif;
      else
        lookup.valid := false;
        undefine lookup.client;
        undefine lookup.hit;
        undefine lookup.value;
      endif;
    endif;

    -- Drop and flip at the edge. The drop wins over a fill installed in
    -- the same cycle.
    if start_inv then
      cache_valid := false;
      undefine cache_value;
      for f : fill_t do
        if fills[f].state != FILL_FREE then
          fills[f].stale := true;
        endif;
      endfor;
      epoch := 1 - epoch;
      inv_busy := true;
      inv_kill := overwritten;
    endif;

    -- Reads, aborts, requests and remap
    if done != CLIENT_COUNT then
      epoch_count[clients[done].epoch] := epoch_count[clients[done].epoch] - 1;
      clear_client(done);
    endif;

    if host = HOST_ABORT then
      if clients[abort_client].counted then
        epoch_count[clients[abort_client].epoch] :=
          epoch_count[clients[abort_client].epoch] - 1;
      endif;
      clear_client(abort_client);
      if lookup.valid then
        if lookup.client = abort_client then
          lookup.valid := false;
          undefine lookup.client;
          undefine lookup.hit;
          undefine lookup.value;
        endif;
      endif;
    endif;

    if new_request != CLIENT_COUNT then
      requests := requests + 1;
      clients[new_request].state := C_REQUEST;
    endif;

    if host = HOST_REMAP then
      remaps := remaps + 1;
      block_table := block_table + 1;
      overwritten := true;
    endif;
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "no translation held after its invalidate completed"
  forall c : client_t do
    clients[c].state = C_HOLD -> !(revoked & clients[c].value = 1)
  endforall;

invariant "no cached translation after its invalidate completed"
  cache_valid -> !(revoked & cache_value = 1);

invariant "waiting lookups wait on fills in flight"
  forall c : client_t do
    clients[c].state = C_WAIT -> fills[clients[c].fill].state != FILL_FREE
  endforall;

invariant "epoch counts match holders"
  forall e : epoch_t do epoch_count[e] = holders(e) endforall;

liveness "every lookup and invalidate finishes"
  quiescent();
