-- ============================================================================
-- bsk_xlate_msgs.m : Translation, invalidate and append message model
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  RUN_COUNT      : 2;
  PACKET_COUNT   : 2;
  FILL_SLOTS     : 2;
  TABLE_SLOTS    : 1;
  PLANE_COUNT    : 2;
  DISPATCH_LIMIT : 2;
  REMAP_LIMIT    : 1;
  INV_LIMIT      : 2;
  COUNT_MAX      : 7;

type
  entry_t   : enum { ENTRY_A, ENTRY_B };
  value_t   : 0..2;
  page_t    : 1..2;
  epoch_t   : 0..1;
  count_t   : 0..COUNT_MAX;
  plane_t   : 0..PLANE_COUNT-1;
  planes_t  : 0..PLANE_COUNT;
  fill_t    : 0..FILL_SLOTS-1;
  client_t  : 0..RUN_COUNT+PACKET_COUNT-1;
  run_t     : 0..RUN_COUNT-1;
  packet_t  : RUN_COUNT..RUN_COUNT+PACKET_COUNT-1;
  packets_t : 0..PACKET_COUNT;

  scenario_t : enum { SCENARIO_REMAP, SCENARIO_APPEND };
  target_t   : enum { TARGET_ENTRY_A, TARGET_ALL, TARGET_NONE };

  xlate_state_t : enum { X_NONE, X_LOOKUP, X_WAIT, X_DONE };

  client_rec_t : record
    state    : xlate_state_t;
    entry    : entry_t;
    counted  : boolean;
    replayed : boolean;
    replay_epoch : epoch_t;
    epoch   : epoch_t;
    fill    : fill_t;
    value   : value_t;
  end;

  fill_state_t : enum { FILL_FREE, FILL_ISSUED, FILL_SERVED };

  fill_rec_t : record
    state : fill_state_t;
    entry : entry_t;
    epoch : epoch_t;
    stale : boolean;
    value : value_t;
  end;

  cache_rec_t : record
    valid : boolean;
    value : value_t;
  end;

  run_state_t : enum { RUN_IDLE, RUN_XLATE, RUN_HELD, RUN_ISSUED,
                       RUN_DRAIN };

  run_rec_t : record
    state   : run_state_t;
    fence   : packets_t;
    beats   : planes_t;
    held_by : packet_t;
    held_untranslated : boolean;
  end;

  packet_state_t : enum { PKT_UNSENT, PKT_STREAM, PKT_XLATE, PKT_WRITE,
                          PKT_DONE, PKT_DROPPED };

  write_state_t : enum { WR_NONE, WR_ISSUED, WR_APPLIED, WR_ACKED };

  packet_rec_t : record
    state      : packet_state_t;
    registered : boolean;
    target     : value_t;
    writes     : array [plane_t] of write_state_t;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  scenario     : scenario_t;
  block_table  : array [entry_t] of value_t;
  memory       : array [page_t] of array [plane_t] of boolean;

  epoch        : epoch_t;
  epoch_count  : array [epoch_t] of count_t;
  cache        : array [entry_t] of cache_rec_t;
  fills        : array [fill_t] of fill_rec_t;
  clients      : array [client_t] of client_rec_t;

  inv_busy     : boolean;
  inv_target   : target_t;
  inv_waiting  : array [0..1] of target_t;
  inv_kills    : array [entry_t] of array [page_t] of boolean;

  runs         : array [run_t] of run_rec_t;
  packets      : array [packet_t] of packet_rec_t;
  append_count : packets_t;

  sent_count   : packets_t;
  dispatches   : 0..DISPATCH_LIMIT;
  remaps       : 0..REMAP_LIMIT;
  inv_starts   : 0..INV_LIMIT;

  -- rewritten translations, and those the host may treat as gone
  overwritten  : array [entry_t] of array [page_t] of boolean;
  revoked      : array [entry_t] of array [page_t] of boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function covers(target : target_t; entry : entry_t) : boolean;
begin
  return target = TARGET_ALL | (target = TARGET_ENTRY_A & entry = ENTRY_A);
end;

procedure count_up(e : epoch_t);
begin
  if epoch_count[e] = COUNT_MAX then
    error "epoch count overflow";
  endif;
  epoch_count[e] := epoch_count[e] + 1;
end;

procedure count_down(e : epoch_t);
begin
  if epoch_count[e] = 0 then
    error "epoch count released twice";
  endif;
  epoch_count[e] := epoch_count[e] - 1;
end;

procedure clear_client(c : client_t);
begin
  clients[c].state := X_NONE;
  clients[c].counted := false;
  clients[c].replayed := false;
  undefine clients[c].replay_epoch;
  undefine clients[c].entry;
  undefine clients[c].epoch;
  undefine clients[c].fill;
  undefine clients[c].value;
end;

procedure release_client(c : client_t);
begin
  if clients[c].counted then
    count_down(clients[c].epoch);
  endif;
  clear_client(c);
end;

procedure free_fill(f : fill_t);
begin
  fills[f].state := FILL_FREE;
  undefine fills[f].entry;
  undefine fills[f].epoch;
  undefine fills[f].value;
  fills[f].stale := false;
end;

function joinable_fill(entry : entry_t) : boolean;
begin
  return exists f : fill_t do
    fills[f].state != FILL_FREE & fills[f].entry = entry
    & fills[f].epoch = epoch & !fills[f].stale
  endexists;
end;

function free_fill_slot() : boolean;
begin
  return exists f : fill_t do fills[f].state = FILL_FREE endexists;
end;

-- Invalidate start
procedure start_invalidate(target : target_t);
begin
  for e : entry_t do
    if covers(target, e) then
      cache[e].valid := false;
      undefine cache[e].value;
    endif;
    for v : page_t do
      inv_kills[e][v] := covers(target, e) & overwritten[e][v];
    endfor;
  endfor;
  for f : fill_t do
    if fills[f].state != FILL_FREE & covers(target, fills[f].entry) then
      fills[f].stale := true;
    endif;
  endfor;
  epoch := 1 - epoch;
  inv_busy := true;
  inv_target := target;
end;

-- Append table check after translation
function holds_run(p : packet_t; r : run_t) : boolean;
begin
  return packets[p].registered
    & (clients[p].state != X_DONE | clients[p].value = clients[r].value);
end;

function packet_faulted(p : packet_t) : boolean;
begin
  return packets[p].state = PKT_DROPPED
    | (packets[p].state = PKT_XLATE & clients[p].state = X_DONE
       & clients[p].value = 0);
end;

-- Packet that will still write the page
function sector_hazard(page : value_t) : boolean;
begin
  return exists p : packet_t do
    (packets[p].state = PKT_XLATE | packets[p].state = PKT_WRITE)
    & packets[p].target = page & !packet_faulted(p)
    & exists w : plane_t do packets[p].writes[w] != WR_ACKED endexists
  endexists;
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

function registered_count() : packets_t;
var n : packets_t;
begin
  n := 0;
  for p : packet_t do
    if packets[p].registered then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function quiescent() : boolean;
begin
  return !inv_busy & inv_waiting[0] = TARGET_NONE
    & (forall r : run_t do runs[r].state = RUN_IDLE endforall)
    & (forall p : packet_t do
         packets[p].state = PKT_UNSENT | packets[p].state = PKT_DONE
         | packets[p].state = PKT_DROPPED
       endforall)
    & (forall f : fill_t do fills[f].state = FILL_FREE endforall);
end;

-- ----------------------------------------------------------------------------
-- Start states
-- ----------------------------------------------------------------------------

-- Remap scenario: entry A moves from page 1 to page 2 under running jobs.
-- Append scenario: entry A starts invalid or shared with entry B.
ruleset start_scenario : scenario_t; initial_a : 0..1 do
  startstate "tables"
  begin
    scenario := start_scenario;
    block_table[ENTRY_A] := scenario = SCENARIO_REMAP ? 1 : initial_a;
    block_table[ENTRY_B] := 1;
    for g : page_t do
      for w : plane_t do
        memory[g][w] := false;
      endfor;
    endfor;

    epoch := 0;
    for e : epoch_t do
      epoch_count[e] := 0;
    endfor;
    for e : entry_t do
      cache[e].valid := false;
      undefine cache[e].value;
      for v : page_t do
        inv_kills[e][v] := false;
        overwritten[e][v] := false;
        revoked[e][v] := false;
      endfor;
    endfor;
    for f : fill_t do
      free_fill(f);
    endfor;
    for c : client_t do
      clear_client(c);
    endfor;

    inv_busy := false;
    inv_target := TARGET_NONE;
    inv_waiting[0] := TARGET_NONE;
    inv_waiting[1] := TARGET_NONE;

    for r : run_t do
      runs[r].state := RUN_IDLE;
      undefine runs[r].fence;
      undefine runs[r].beats;
      undefine runs[r].held_by;
      undefine runs[r].held_untranslated;
    endfor;
    for p : packet_t do
      packets[p].state := PKT_UNSENT;
      packets[p].registered := false;
      undefine packets[p].target;
      for w : plane_t do
        packets[p].writes[w] := WR_NONE;
      endfor;
    endfor;
    append_count := 0;

    sent_count := 0;
    dispatches := 0;
    remaps := 0;
    inv_starts := 0;
  end;
end;

-- ----------------------------------------------------------------------------
-- Host
-- ----------------------------------------------------------------------------

-- An entry is not rewritten while a packet through it is in flight.
rule "host remaps entry A"
  remaps < REMAP_LIMIT & block_table[ENTRY_A] < 2
  & (scenario = SCENARIO_REMAP | block_table[ENTRY_A] = 0)
  & !(exists p : packet_t do
        packets[p].state = PKT_STREAM | packets[p].state = PKT_XLATE
        | packets[p].state = PKT_WRITE
      endexists)
==>
begin
  if block_table[ENTRY_A] != 0 then
    overwritten[ENTRY_A][block_table[ENTRY_A]] := true;
  endif;
  block_table[ENTRY_A] := block_table[ENTRY_A] + 1;
  remaps := remaps + 1;
end;

ruleset target : target_t do
  rule "host starts invalidate"
    target != TARGET_NONE & inv_starts < INV_LIMIT
  ==>
  begin
    inv_starts := inv_starts + 1;
    if inv_waiting[0] = TARGET_NONE then
      inv_waiting[0] := target;
    elsif !inv_busy & inv_waiting[1] = TARGET_NONE then
      inv_waiting[1] := target;
    endif;
  end;
end;

-- The oldest waiting command starts once none runs and the lookups that
-- the last flip replayed have been answered
rule "invalidate starts"
  inv_waiting[0] != TARGET_NONE & !inv_busy
  & !(exists c : client_t do clients[c].replayed endexists)
==>
begin
  start_invalidate(inv_waiting[0]);
  inv_waiting[0] := inv_waiting[1];
  inv_waiting[1] := TARGET_NONE;
end;

-- A rewritten entry is invalidated before a packet goes through it.
ruleset p : packet_t do
  rule "host streams packet"
    scenario = SCENARIO_APPEND
    & packets[p].state = PKT_UNSENT & sent_count = p - RUN_COUNT
    & forall v : page_t do
        overwritten[ENTRY_A][v] -> revoked[ENTRY_A][v]
      endforall
  ==>
  begin
    packets[p].state := PKT_STREAM;
    sent_count := sent_count + 1;
  end;
end;

-- In the append scenario run 0 reads through entry A and run 1 through the
-- forked entry B, each once. A fenced job waits for every packet the host
-- streamed before it.
ruleset r : run_t; fenced : boolean do
  rule "host job dispatched"
    runs[r].state = RUN_IDLE & dispatches < DISPATCH_LIMIT
    & (scenario = SCENARIO_REMAP
       | (isundefined(runs[r].fence)
          & (!fenced | (sent_count > 0 & append_count >= sent_count))))
    & (scenario = SCENARIO_APPEND | !fenced)
  ==>
  begin
    dispatches := dispatches + 1;
    runs[r].state := RUN_XLATE;
    runs[r].fence := fenced ? sent_count : 0;
    runs[r].beats := 0;
    clients[r].state := X_LOOKUP;
    clients[r].entry := (scenario = SCENARIO_REMAP | r = 0) ? ENTRY_A : ENTRY_B;
  end;
end;

ruleset r : run_t do
  rule "host aborts job"
    scenario = SCENARIO_REMAP
    & (runs[r].state = RUN_XLATE | runs[r].state = RUN_ISSUED)
  ==>
  begin
    if runs[r].state = RUN_XLATE then
      release_client(r);
      runs[r].state := RUN_IDLE;
      undefine runs[r].fence;
      undefine runs[r].beats;
    else
      runs[r].state := RUN_DRAIN;
    endif;
  end;
end;

-- ----------------------------------------------------------------------------
-- Translator
-- ----------------------------------------------------------------------------

-- Lookup and epoch count
ruleset c : client_t do
  rule "lookup"
    clients[c].state = X_LOOKUP
    & (cache[clients[c].entry].valid | joinable_fill(clients[c].entry)
       | free_fill_slot())
  ==>
  var entry : entry_t;
  begin
    entry := clients[c].entry;
    if !clients[c].counted then
      count_up(epoch);
      clients[c].counted := true;
      clients[c].epoch := epoch;
    elsif clients[c].epoch != epoch then
      count_down(clients[c].epoch);
      count_up(epoch);
      clients[c].epoch := epoch;
    endif;

    if cache[entry].valid then
      clients[c].state := X_DONE;
      clients[c].value := cache[entry].value;
      clients[c].replayed := false;
      undefine clients[c].replay_epoch;
    elsif joinable_fill(entry) then
      for f : fill_t do
        if fills[f].state != FILL_FREE & fills[f].entry = entry
           & fills[f].epoch = epoch & !fills[f].stale then
          clients[c].fill := f;
        endif;
      endfor;
      clients[c].state := X_WAIT;
    else
      for f : fill_t do
        if fills[f].state = FILL_FREE & clients[c].state = X_LOOKUP then
          fills[f].state := FILL_ISSUED;
          fills[f].entry := entry;
          fills[f].epoch := epoch;
          fills[f].stale := false;
          count_up(epoch);
          clients[c].fill := f;
          clients[c].state := X_WAIT;
        endif;
      endfor;
    endif;
  end;
end;

-- Fill served from the current entry
ruleset f : fill_t; read_error : boolean do
  rule "memory serves fill"
    fills[f].state = FILL_ISSUED & (scenario = SCENARIO_REMAP | !read_error)
  ==>
  begin
    fills[f].state := FILL_SERVED;
    fills[f].value := read_error ? 0 : block_table[fills[f].entry];
  end;
end;

-- Old-epoch fills install nothing and replay their waiters.
ruleset f : fill_t do
  rule "fill returns"
    fills[f].state = FILL_SERVED
  ==>
  var current : boolean;
  begin
    current := fills[f].epoch = epoch & !fills[f].stale;
    if current & fills[f].value != 0 then
      cache[fills[f].entry].valid := true;
      cache[fills[f].entry].value := fills[f].value;
    endif;

    for c : client_t do
      if clients[c].state = X_WAIT then
        if clients[c].fill = f then
          undefine clients[c].fill;
          if current then
            clients[c].state := X_DONE;
            clients[c].value := fills[f].value;
            clients[c].replayed := false;
            undefine clients[c].replay_epoch;
          else
            -- A second replay is allowed only under the same flip
            if clients[c].replayed then
              if clients[c].replay_epoch != epoch then
                error "lookup replayed by a second invalidate";
              endif;
            endif;
            count_down(clients[c].epoch);
            count_up(epoch);
            clients[c].epoch := epoch;
            clients[c].state := X_LOOKUP;
            clients[c].replayed := true;
            clients[c].replay_epoch := epoch;
          endif;
        endif;
      endif;
    endfor;

    count_down(fills[f].epoch);
    free_fill(f);
  end;
end;

-- The running invalidate completes once its old epoch's count is zero
rule "invalidate completes"
  inv_busy & epoch_count[1 - epoch] = 0
==>
begin
  for e : entry_t do
    for v : page_t do
      revoked[e][v] := revoked[e][v] | inv_kills[e][v];
      inv_kills[e][v] := false;
    endfor;
  endfor;
  inv_busy := false;
  inv_target := TARGET_NONE;
end;

-- ----------------------------------------------------------------------------
-- Key runs
-- ----------------------------------------------------------------------------

ruleset r : run_t do
  rule "run translated"
    runs[r].state = RUN_XLATE & clients[r].state = X_DONE
  ==>
  begin
    if clients[r].value = 0 then
      release_client(r);
      runs[r].state := RUN_IDLE;
      undefine runs[r].fence;
      undefine runs[r].beats;
    elsif exists p : packet_t do holds_run(p, r) endexists then
      -- held run waits without a translation until the entry changes
      for p : packet_t do
        if holds_run(p, r) then
          runs[r].held_by := p;
          runs[r].held_untranslated := clients[p].state != X_DONE;
        endif;
      endfor;
      release_client(r);
      clients[r].entry := (scenario = SCENARIO_REMAP | r = 0) ? ENTRY_A
                                                               : ENTRY_B;
      runs[r].state := RUN_HELD;
    else
      if sector_hazard(clients[r].value) then
        error "read issued to a sector with append writes outstanding";
      endif;
      runs[r].state := RUN_ISSUED;
    endif;
  end;
end;

ruleset r : run_t do
  rule "held run looks up again"
    runs[r].state = RUN_HELD
    & (!packets[runs[r].held_by].registered
       | (runs[r].held_untranslated & clients[runs[r].held_by].state = X_DONE))
  ==>
  begin
    undefine runs[r].held_by;
    undefine runs[r].held_untranslated;
    runs[r].state := RUN_XLATE;
    clients[r].state := X_LOOKUP;
  end;
end;

-- Read beats
ruleset r : run_t do
  rule "memory serves read beat"
    (runs[r].state = RUN_ISSUED | runs[r].state = RUN_DRAIN)
    & runs[r].beats < PLANE_COUNT
  ==>
  begin
    if runs[r].state = RUN_ISSUED then
      for p : packet_t do
        if p - RUN_COUNT < runs[r].fence
           & packets[p].target = clients[r].value
           & !packet_faulted(p)
           & !memory[clients[r].value][runs[r].beats] then
          error "fenced read returned a plane older than its append";
        endif;
      endfor;
    endif;
    runs[r].beats := runs[r].beats + 1;
  end;
end;

ruleset r : run_t do
  rule "read returns"
    (runs[r].state = RUN_ISSUED | runs[r].state = RUN_DRAIN)
    & runs[r].beats = PLANE_COUNT
  ==>
  begin
    if clients[r].state != X_DONE then
      error "read response without a translation";
    endif;
    release_client(r);
    runs[r].state := RUN_IDLE;
    undefine runs[r].beats;
    if scenario = SCENARIO_REMAP then
      undefine runs[r].fence;
    endif;
  end;
end;

-- ----------------------------------------------------------------------------
-- Append unit
-- ----------------------------------------------------------------------------

-- Header acceptance
ruleset p : packet_t do
  rule "append header accepted"
    packets[p].state = PKT_STREAM & append_count = p - RUN_COUNT
    & registered_count() < TABLE_SLOTS
  ==>
  begin
    packets[p].state := PKT_XLATE;
    packets[p].registered := true;
    packets[p].target := block_table[ENTRY_A];
    append_count := append_count + 1;
    clients[p].state := X_LOOKUP;
    clients[p].entry := ENTRY_A;
  end;
end;

-- Translated packet
ruleset p : packet_t do
  rule "append translated"
    packets[p].state = PKT_XLATE & clients[p].state = X_DONE
  ==>
  begin
    if clients[p].value = 0 then
      release_client(p);
      packets[p].state := PKT_DROPPED;
      packets[p].registered := false;
      packets[p].target := 0;
    else
      if clients[p].value != packets[p].target then
        error "append translated to another page than its entry held";
      endif;
      packets[p].state := PKT_WRITE;
    endif;
  end;
end;

ruleset p : packet_t; w : plane_t do
  rule "append write issued"
    packets[p].state = PKT_WRITE & packets[p].writes[w] = WR_NONE
    & (w = 0 | packets[p].writes[w = 0 ? 0 : w - 1] != WR_NONE)
  ==>
  begin
    packets[p].writes[w] := WR_ISSUED;
  end;

  rule "memory applies append write"
    packets[p].writes[w] = WR_ISSUED
  ==>
  begin
    memory[clients[p].value][w] := true;
    packets[p].writes[w] := WR_APPLIED;
  end;

  rule "append write response"
    packets[p].writes[w] = WR_APPLIED
  ==>
  begin
    if packets[p].state != PKT_WRITE then
      error "write response for a packet not writing";
    endif;
    packets[p].writes[w] := WR_ACKED;
    if forall v : plane_t do packets[p].writes[v] = WR_ACKED endforall then
      release_client(p);
      packets[p].state := PKT_DONE;
      packets[p].registered := false;
      for v : plane_t do
        packets[p].writes[v] := WR_NONE;
      endfor;
    endif;
  end;
end;

-- ----------------------------------------------------------------------------
-- End of work
-- ----------------------------------------------------------------------------

rule "all work retired"
  quiescent()
==>
begin
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "no translation held after its invalidate completed"
  forall c : client_t do
    clients[c].state = X_DONE & clients[c].value != 0
    -> !revoked[clients[c].entry][clients[c].value]
  endforall;

invariant "no cached translation after its invalidate completed"
  forall e : entry_t do
    cache[e].valid -> !revoked[e][cache[e].value]
  endforall;

invariant "epoch counts match holders"
  forall e : epoch_t do epoch_count[e] = holders(e) endforall;

liveness "every run, packet and invalidate finishes"
  quiescent();
