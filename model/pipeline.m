-- Slice, walk and local-tag pipeline against one shootdown, cycle by cycle

const
  NTAG: 2;
  NKEY: 2;
  NID: 2;
  NWAY: 2;
  QDEPTH: 2;
  SPLIT_KEY: 0;

  -- Design choices. The formal models document gives the counterexample
  -- that each one avoids, or says that there is none.
  DRAIN_CYCLES: 3;
  RESOLVE_SKIPS_RETIRING: true;
  LOOKUPS_HOLD_TAGS: true;
  MARK_IN_SCOPE_CYCLE: true;
  SPLIT_BYPASS: false;
  HOLD_AFTER_FILL: 2;
  FLUSH_SWEPT_AT_DRAIN: true;

  -- Cuts for run time. START_WAIT 1 and ASID_CONTEXTS 2 undo them.
  START_WAIT: 0;
  ASID_CONTEXTS: 1;

type
  tag_t: scalarset(NTAG);
  key_t: 0..NKEY-1;
  id_t: scalarset(NID);
  way_t: scalarset(NWAY);
  piece_t: enum { PA, PB };
  tstate_t: enum { FREE, ACTIVE, RETIRED };
  kind_t: enum { VA, ASID, ALL };
  mstate_t: enum { NONE, WAITING, ATTACHED };
  wstate_t: enum { IDLE, READ, RET, HOLD };
  qkind_t: enum { FILL, PROBE };
  estate_t: enum { E_IDLE, E_PROBE_ENQ, E_PROBE_WAIT, E_DRAIN, E_MARK };
  tagmask_t: array [tag_t] of boolean;

  -- data fields marked (ghost) are checker state only
  entry_t: record
    valid: boolean;
    ltag: tag_t;
    ekey: key_t;       -- ghost: context the translation belongs to
    stale: boolean;    -- ghost: read before the latest PTE edit
  end;

  lookup_t: record
    valid: boolean;
    id: id_t;
    piece: piece_t;
    ltag: tag_t;
    key: key_t;        -- ghost
  end;

  result_t: record
    valid: boolean;
    id: id_t;
    piece: piece_t;
    ltag: tag_t;
    key: key_t;        -- ghost
    hit: boolean;
    ekey: key_t;       -- ghost
    stale: boolean;    -- ghost
  end;

  miss_t: record
    state: mstate_t;
    behind: boolean;   -- another miss has waited longer
    piece: piece_t;
    ltag: tag_t;
    key: key_t;        -- ghost
  end;

  walk_t: record
    state: wstate_t;
    piece: piece_t;
    ltag: tag_t;
    key: key_t;
    drop: boolean;
    fill_wait: boolean;
    hold: 0..HOLD_AFTER_FILL;
    stale: boolean;    -- ghost
  end;

  qent_t: record
    kind: qkind_t;
    piece: piece_t;
    ltag: tag_t;
    ekey: key_t;       -- ghost
    stale: boolean;    -- ghost
    mine: boolean;
    mask: tagmask_t;
  end;

  map_t: record
    state: tstate_t;
    key: key_t;
    split: boolean;
    swept: boolean;
    in_sweep: boolean;
  end;

var
  -- core port
  core_key: key_t;
  port_tag: tag_t;
  busy: array [id_t] of boolean;

  -- slice
  set_a: array [way_t] of entry_t;
  set_b: entry_t;
  s1: lookup_t;
  s2: lookup_t;
  s3: result_t;
  q: array [0..QDEPTH-1] of qent_t;
  qn: 0..QDEPTH;
  qphase: 0..3;

  -- scrubber
  scr_active: boolean;
  scr_next: 0..2;
  scr_read: 0..2;
  scr_clear: 0..2;

  -- miss table and walk
  miss: array [id_t] of miss_t;
  walk: walk_t;

  -- local tags
  map: array [tag_t] of map_t;
  hold_reg: tagmask_t;

  -- shootdown engine and the OS agent
  cmd_valid: boolean;
  cmd_kind: kind_t;
  cmd_key: key_t;
  eng: estate_t;
  eng_count: 0..DRAIN_CYCLES;
  eng_mask: tagmask_t;
  eng_flush: boolean;
  eng_retire: boolean;
  acked: boolean;

-- Helpers

function covers(kind: kind_t; key: key_t; t: tag_t): boolean;
begin
  return map[t].state != FREE & (kind = ALL | map[t].key = key);
end;

function key_covered(kind: kind_t; cmdkey: key_t; k: key_t): boolean;
begin
  return kind = ALL | cmdkey = k;
end;

-- The first or the last way, so that one boolean input picks either of two
function pick_way(last: boolean): way_t;
var
  picked: way_t;
begin
  for w: way_t do
    if last | isundefined(picked) then picked := w; end;
  end;
  return picked;
end;

function pick_tag(last: boolean): tag_t;
var
  picked: tag_t;
begin
  for t: tag_t do
    if last | isundefined(picked) then picked := t; end;
  end;
  return picked;
end;

function free_tags(): 0..NTAG;
var
  n: 0..NTAG;
begin
  n := 0;
  for t: tag_t do
    if map[t].state = FREE then n := n + 1; end;
  end;
  return n;
end;

-- Whether a lookup asked for this cycle would be granted, so that an
-- ungranted one is not explored as a separate input
function lookup_granted(): boolean;
begin
  if isundefined(port_tag) then return false; end;
  if qn > 0 then
    if qphase = 0 | (q[0].kind = FILL & qphase = 2) then return false; end;
  end;
  if s3.valid & s3.hit then return true; end;
  return exists i: id_t do !busy[i] end;
end;

function retired_unseen(t: tag_t): boolean;
begin
  if map[t].state != RETIRED then return false; end;
  if s1.valid then
    if s1.ltag = t then return false; end;
  end;
  if s2.valid then
    if s2.ltag = t then return false; end;
  end;
  return true;
end;

function held(t: tag_t): boolean;
begin
  if !isundefined(port_tag) then
    if port_tag = t then return true; end;
  end;
  if LOOKUPS_HOLD_TAGS then
    if s1.valid then
      if s1.ltag = t then return true; end;
    end;
    if s2.valid then
      if s2.ltag = t then return true; end;
    end;
    if s3.valid & !s3.hit then
      if s3.ltag = t then return true; end;
    end;
  end;
  for i: id_t do
    if miss[i].state != NONE then
      if miss[i].ltag = t then return true; end;
    end;
  end;
  if walk.state != IDLE then
    if walk.ltag = t then return true; end;
  end;
  for k := 0 to QDEPTH-1 do
    if k < qn then
      if q[k].kind = FILL then
        if q[k].ltag = t then return true; end;
      end;
    end;
  end;
  return false;
end;

-- Response to the core. A response seen after the acknowledge must not
-- carry a translation that the acknowledged shootdown covered.
procedure respond(id: id_t; key: key_t; ekey: key_t; stale: boolean);
begin
  assert busy[id] "response to a request that is not outstanding";
  assert ekey = key "translation of another context";
  assert !(acked & stale) "stale translation after the acknowledge";
  busy[id] := false;
end;

procedure clear_entry(var e: entry_t);
begin
  e.valid := false;
  undefine e.ltag;
  undefine e.ekey;
  undefine e.stale;
end;

procedure clear_walk();
begin
  undefine walk;
  walk.state := IDLE;
end;

procedure pop_queue();
begin
  for k := 0 to QDEPTH-2 do
    if k + 1 < qn then
      q[k] := q[k+1];
    end;
  end;
  qn := qn - 1;
  undefine q[qn];
  qphase := 0;
end;

-- Retirement squashes the queued fills that carry a retiring tag. A
-- squashed fill still reports done to its walk.
procedure squash_fills(ret: tagmask_t; var done: boolean; var mine: boolean);
var
  n: 0..QDEPTH;
  kept: array [0..QDEPTH-1] of qent_t;
begin
  n := 0;
  undefine kept;
  for j := 0 to QDEPTH-1 do
    if j < qn then
      if q[j].kind = FILL & ret[q[j].ltag] then
        done := true;
        if q[j].mine then mine := true; end;
        if j = 0 then qphase := 0; end;
      else
        kept[n] := q[j];
        n := n + 1;
      end;
    end;
  end;
  q := kept;
  qn := n;
end;

procedure push_queue(e: qent_t);
begin
  assert qn < QDEPTH "maintenance queue overflow";
  q[qn] := e;
  qn := qn + 1;
end;

startstate "reset"
  core_key := 0;
  undefine port_tag;
  for i: id_t do
    busy[i] := false;
    undefine miss[i];
    miss[i].state := NONE;
  end;
  for w: way_t do
    clear_entry(set_a[w]);
  end;
  clear_entry(set_b);
  undefine s1;
  s1.valid := false;
  undefine s2;
  s2.valid := false;
  undefine s3;
  s3.valid := false;
  undefine q;
  qn := 0;
  qphase := 0;
  scr_active := false;
  undefine scr_next;
  scr_read := 0;
  scr_clear := 0;
  clear_walk();
  for t: tag_t do
    undefine map[t];
    map[t].state := FREE;
    hold_reg[t] := false;
  end;
  cmd_valid := false;
  undefine cmd_kind;
  undefine cmd_key;
  eng := E_IDLE;
  undefine eng_count;
  undefine eng_mask;
  eng_flush := false;
  eng_retire := false;
  acked := true;
end;

-- One clock cycle. The ruleset parameters are the inputs of the cycle:
-- what the core asks for, what the OS agent does, whether the memory
-- returns the outstanding read, and which way or tag is picked when there
-- is a choice (the victim of a fill into a full set, or the tag handed out
-- when both are FREE). The two choices never fall in one cycle, because no
-- entry is valid while both tags are FREE. With START_WAIT at 0 the engine
-- takes a queued command in the cycle after the edit.
ruleset
  core_op: 0..3;        -- 0 idle, 1 lookup piece A, 2 lookup piece B, 3 context switch
  os_op: 0..3+ASID_CONTEXTS;  -- 0 idle, 1..2 VA edit and fence, then ASID, then flush-all
  mem: boolean;
  pick: boolean;
  wait: 0..START_WAIT
do
rule "cycle"
  (os_op = 0 | (!cmd_valid & eng = E_IDLE))
  & (wait = 0 | (cmd_valid & eng = E_IDLE))
  & (!mem | walk.state = READ)
  & (core_op != 2 | core_key = SPLIT_KEY)
  & ((core_op != 1 & core_op != 2) | lookup_granted())
  & (!pick
     | (qphase = 3 & forall w: way_t do set_a[w].valid end)
     | (free_tags() > 1 & isundefined(port_tag) & core_op != 3))
==>
var
  start: boolean;
  tag_choice: boolean;
  hold_now: tagmask_t;
  ret: tagmask_t;
  mark: tagmask_t;
  active: tagmask_t;
  scope: tagmask_t;
  split_set: boolean;
  split_tag: tag_t;
  slot_taken: boolean;
  grant: boolean;
  free_id: id_t;
  have_id: boolean;
  written_a: array [way_t] of boolean;
  written_b: boolean;
  fill_done: boolean;
  fill_mine: boolean;
  prb_done: boolean;
  flush_swept: boolean;
  flush_now: boolean;
  nxt_s1: lookup_t;
  nxt_s2: lookup_t;
  nxt_s3: result_t;
  match: boolean;
  nmatch: 0..NWAY;
  hitstale: boolean;
  hitkey: key_t;
  e: qent_t;
  attach_now: boolean;
  resolve_ok: boolean;
  alloc: boolean;
  new_port_tag: tag_t;
  port_clear: boolean;
  walk_was_idle: boolean;
  hold_marked: boolean;
  done_way: boolean;
  target: way_t;
  scr_clear_set: 0..2;
  new_miss: boolean;
  waiting: 0..NID;
begin
  start := wait = 0 & cmd_valid & eng = E_IDLE;
  tag_choice := free_tags() > 1;
  for t: tag_t do
    hold_now[t] := held(t);
    ret[t] := false;
    mark[t] := false;
    scope[t] := false;
  end;
  for w: way_t do
    written_a[w] := false;
  end;
  written_b := false;
  split_set := false;
  undefine split_tag;
  fill_done := false;
  fill_mine := false;
  prb_done := false;
  flush_swept := false;
  flush_now := false;
  port_clear := false;
  attach_now := false;
  hold_marked := false;
  walk_was_idle := walk.state = IDLE;

  -- OS agent: edit the page table, then queue the shootdown.
  -- Every copy of the edited translation is stale from here on.
  if os_op != 0 then
    cmd_valid := true;
    acked := false;
    if os_op <= 2 then
      cmd_kind := VA;
      cmd_key := os_op - 1;
    elsif os_op < 3 + ASID_CONTEXTS then
      cmd_kind := ASID;
      cmd_key := os_op - 3;
    else
      cmd_kind := ALL;
      cmd_key := 0;
    end;
    for w: way_t do
      if set_a[w].valid then
        if key_covered(cmd_kind, cmd_key, set_a[w].ekey) then set_a[w].stale := true; end;
      end;
    end;
    if set_b.valid then
      if key_covered(cmd_kind, cmd_key, set_b.ekey) then set_b.stale := true; end;
    end;
    if s3.valid & s3.hit then
      if key_covered(cmd_kind, cmd_key, s3.ekey) then s3.stale := true; end;
    end;
    for j := 0 to QDEPTH-1 do
      if j < qn then
        if q[j].kind = FILL then
          if key_covered(cmd_kind, cmd_key, q[j].ekey) then q[j].stale := true; end;
        end;
      end;
    end;
    if walk.state != IDLE then
      if key_covered(cmd_kind, cmd_key, walk.key) then walk.stale := true; end;
    end;
  end;

  -- Engine: drain count and the acknowledge
  if eng = E_DRAIN then
    if FLUSH_SWEPT_AT_DRAIN & eng_flush & eng_count = DRAIN_CYCLES then
      flush_swept := true;
    end;
    eng_flush := false;
    if eng_count = 0 then
      acked := true;
      cmd_valid := false;
      undefine cmd_kind;
      undefine cmd_key;
      eng := E_IDLE;
      undefine eng_count;
      undefine eng_mask;
      eng_flush := false;
      eng_retire := false;
    else
      eng_count := eng_count - 1;
    end;
  end;

  -- Engine: walk marks that land one cycle after the scope
  if eng = E_MARK then
    mark := eng_mask;
    if eng_retire then
      eng := E_DRAIN;
      eng_count := DRAIN_CYCLES;
      undefine eng_mask;
    else
      eng := E_PROBE_ENQ;
    end;
    eng_retire := false;
  end;

  -- Responses seen at the port this cycle
  if s3.valid & s3.hit then
    respond(s3.id, s3.key, s3.ekey, s3.stale);
  end;

  -- Walk result this cycle, for the split bypass
  if walk.state = RET & qn < QDEPTH & walk.key = SPLIT_KEY then
    split_set := true;
    split_tag := walk.ltag;
  end;

  -- Engine scope step. It stands for the start cycle and the scope cycle
  -- together: the split flags read here are those registered at the end of
  -- the start cycle, which is what the registered retire decision counts.
  if start then
    for t: tag_t do
      scope[t] := covers(cmd_kind, cmd_key, t);
    end;
    eng_retire := cmd_kind != VA;
    if cmd_kind = VA then
      for t: tag_t do
        if scope[t] & map[t].split then eng_retire := true; end;
        if SPLIT_BYPASS & split_set then
          if split_tag = t & scope[t] then eng_retire := true; end;
        end;
      end;
    end;
    if eng_retire then
      for t: tag_t do
        if scope[t] & map[t].state = ACTIVE then ret[t] := true; end;
      end;
    end;
    eng_flush := cmd_kind = ALL;
    flush_now := eng_flush;
    eng_mask := scope;
    if MARK_IN_SCOPE_CYCLE then
      mark := scope;
      if eng_retire then
        eng := E_DRAIN;
        eng_count := DRAIN_CYCLES;
        undefine eng_mask;
      else
        eng := E_PROBE_ENQ;
      end;
      eng_retire := false;
    else
      eng := E_MARK;
    end;

    -- the command fields are idle once the engine has its masks
    undefine cmd_kind;
    undefine cmd_key;
  end;

  -- Local tag map: resolve for the core port, or evict
  resolve_ok := false;
  alloc := false;
  undefine new_port_tag;
  if isundefined(port_tag) & core_op != 3 then
    for t: tag_t do
      if map[t].state = ACTIVE & map[t].key = core_key then
        if !RESOLVE_SKIPS_RETIRING | !ret[t] then
          resolve_ok := true;
          new_port_tag := t;
        end;
      end;
    end;
    if !resolve_ok then
      for t: tag_t do
        if !alloc & map[t].state = FREE & (free_tags() = 1 | t = pick_tag(pick)) then
          alloc := true;
          assert !hold_now[t] "tag reused while still held";
          map[t].state := ACTIVE;
          map[t].key := core_key;
          map[t].split := false;
          map[t].swept := false;
          map[t].in_sweep := false;
        end;
      end;
      if !alloc then
        -- evict an ACTIVE entry that the port does not hold
        for t: tag_t do
          if map[t].state = ACTIVE & map[t].key != core_key then
            ret[t] := true;
          end;
        end;
      end;
    end;
  end;

  for t: tag_t do
    active[t] := map[t].state = ACTIVE & !ret[t];
  end;
  if !isundefined(port_tag) then
    if ret[port_tag] then port_clear := true; end;
  end;

  -- Slice slot: maintenance, then the lookup, then the scrubber. A fill
  -- asks for its write slot in its compare cycle.
  slot_taken := false;
  if qn > 0 then
    if qphase = 0 | (q[0].kind = FILL & qphase = 2) then
      slot_taken := true;
    end;
  end;

  have_id := false;
  for i: id_t do
    if !have_id & !busy[i] then
      have_id := true;
      free_id := i;
    end;
  end;

  grant := (core_op = 1 | core_op = 2) & !isundefined(port_tag) & have_id & !slot_taken;
  assert grant = (core_op = 1 | core_op = 2) "lookup input not granted";
  undefine nxt_s1;
  nxt_s1.valid := false;
  if grant then
    busy[free_id] := true;
    nxt_s1.valid := true;
    nxt_s1.id := free_id;
    if core_op = 1 then nxt_s1.piece := PA; else nxt_s1.piece := PB; end;
    nxt_s1.ltag := port_tag;
    nxt_s1.key := core_key;
    slot_taken := true;
  end;

  -- Lookup cycle 1: the input register addresses the macros
  nxt_s2 := s1;

  -- Lookup cycle 2: compare against the set as read in cycle 1. A hit goes
  -- to the port register, a miss to the register in front of the table.
  undefine nxt_s3;
  nxt_s3.valid := false;
  if s2.valid then
    nmatch := 0;
    match := false;
    if s2.piece = PA then
      for w: way_t do
        if set_a[w].valid then
          if set_a[w].ltag = s2.ltag then
            nmatch := nmatch + 1;
            match := true;
            hitstale := set_a[w].stale;
            hitkey := set_a[w].ekey;
          end;
        end;
      end;
    else
      if set_b.valid then
        if set_b.ltag = s2.ltag then
          nmatch := 1;
          match := true;
          hitstale := set_b.stale;
          hitkey := set_b.ekey;
        end;
      end;
    end;
    assert nmatch <= 1 "two ways hit";
    nxt_s3.valid := true;
    nxt_s3.id := s2.id;
    nxt_s3.piece := s2.piece;
    nxt_s3.ltag := s2.ltag;
    nxt_s3.key := s2.key;
    nxt_s3.hit := match;

    -- a hit no longer holds its tag
    if match then
      nxt_s3.ekey := hitkey;
      nxt_s3.stale := hitstale;
      undefine nxt_s3.piece;
      undefine nxt_s3.ltag;
    end;
  end;

  -- Lookup cycle 3: a miss is written into the table at the end of it
  new_miss := s3.valid & !s3.hit;

  -- Scrub clear of the set read in the previous cycle (applied below)
  scr_clear_set := scr_clear;
  scr_clear := scr_read;
  scr_read := 0;

  -- Maintenance queue head: slot, macro read, compare, then a fill writes
  -- in the cycle after its write slot and a probe clears at its compare
  if qn > 0 then
    e := q[0];
    if qphase = 0 then
      qphase := 1;
    elsif qphase = 1 then
      qphase := 2;
    elsif e.kind = FILL & qphase = 2 then
      qphase := 3;
    elsif e.kind = FILL then
      if active[e.ltag] then
        assert map[e.ltag].key = e.ekey "entry written under a reused tag";
        if e.piece = PA then
          done_way := false;
          for w: way_t do
            if !done_way & set_a[w].valid then
              if set_a[w].ltag = e.ltag then
                target := w;
                done_way := true;
              end;
            end;
          end;
          for w: way_t do
            if !done_way & !set_a[w].valid then
              target := w;
              done_way := true;
            end;
          end;
          if !done_way then
            assert !tag_choice "one input for two choices";
            target := pick_way(pick);
          end;
          set_a[target].valid := true;
          set_a[target].ltag := e.ltag;
          set_a[target].ekey := e.ekey;
          set_a[target].stale := e.stale;
          written_a[target] := true;
        else
          set_b.valid := true;
          set_b.ltag := e.ltag;
          set_b.ekey := e.ekey;
          set_b.stale := e.stale;
          written_b := true;
        end;
      end;
      fill_done := true;
      fill_mine := e.mine;
      pop_queue();
    else
      -- probe: clear the matching ways of the owning set
      for w: way_t do
        if set_a[w].valid then
          if e.mask[set_a[w].ltag] then clear_entry(set_a[w]); end;
        end;
      end;
      prb_done := true;
      pop_queue();
    end;
  end;

  -- Retirement squashes queued fills
  squash_fills(ret, fill_done, fill_mine);

  -- Scrubber
  if scr_clear_set = 1 then
    for w: way_t do
      if set_a[w].valid & !written_a[w] then
        if map[set_a[w].ltag].in_sweep then clear_entry(set_a[w]); end;
      end;
    end;
  elsif scr_clear_set = 2 then
    if set_b.valid & !written_b then
      if map[set_b.ltag].in_sweep then clear_entry(set_b); end;
    end;
    -- sweep finished
    for t: tag_t do
      if map[t].state = RETIRED then
        if map[t].in_sweep then
          map[t].swept := true;
          map[t].in_sweep := false;
        end;
      end;
    end;
    scr_active := false;
    undefine scr_next;
  end;
  if scr_active then
    if !slot_taken & scr_next < 2 then
      scr_read := scr_next + 1;
      scr_next := scr_next + 1;
      slot_taken := true;
    end;
  elsif scr_clear_set = 0 then
    for t: tag_t do
      if map[t].state = RETIRED & !map[t].swept then
        map[t].in_sweep := true;
        scr_active := true;
        scr_next := 0;
      end;
    end;
  end;

  -- Flush-all clears every valid bit in the scope cycle
  if flush_now then
    for w: way_t do
      clear_entry(set_a[w]);
    end;
    clear_entry(set_b);
  end;

  -- Walk context
  switch walk.state
    case READ:
      if mark[walk.ltag] then
        if mem then
          walk.stale := false;
          walk.drop := false;
        else
          walk.drop := true;
        end;
      elsif mem then
        if walk.drop then
          walk.stale := false;
          walk.drop := false;
        else
          walk.state := RET;
        end;
      end;
    case RET:
      if mark[walk.ltag] then
        walk.state := READ;
        walk.stale := false;
        walk.drop := false;
      elsif qn < QDEPTH then
        e.kind := FILL;
        e.piece := walk.piece;
        e.ltag := walk.ltag;
        e.ekey := walk.key;
        e.stale := walk.stale;
        e.mine := true;
        undefine e.mask;
        push_queue(e);
        if walk.key = SPLIT_KEY & active[walk.ltag] then
          map[walk.ltag].split := true;
        end;
        for i: id_t do
          if miss[i].state = ATTACHED then
            respond(i, miss[i].key, walk.key, walk.stale);
            undefine miss[i];
            miss[i].state := NONE;
          end;
        end;
        walk.state := HOLD;
        walk.fill_wait := true;
        walk.hold := HOLD_AFTER_FILL;
      end;
    case HOLD:
      if mark[walk.ltag] then
        hold_marked := true;
        for j := 0 to QDEPTH-1 do
          if j < qn then q[j].mine := false; end;
        end;
        clear_walk();
      elsif walk.fill_wait then
        if fill_done & fill_mine then
          walk.fill_wait := false;
        end;
      end;
  end;

  -- Misses waiting in the table attach to a matching walk
  for i: id_t do
    if miss[i].state = WAITING & walk.state != IDLE then
      if miss[i].piece = walk.piece & miss[i].ltag = walk.ltag then
        if walk.state = HOLD then
          respond(i, miss[i].key, walk.key, walk.stale);
          undefine miss[i];
          miss[i].state := NONE;
          attach_now := true;
        else
          miss[i].state := ATTACHED;
        end;
      end;
    end;
  end;

  -- A finished walk frees only in a cycle with no attach
  if walk.state = HOLD & !walk.fill_wait then
    if walk.hold > 0 then
      walk.hold := walk.hold - 1;
    elsif !attach_now then
      for j := 0 to QDEPTH-1 do
        if j < qn then q[j].mine := false; end;
      end;
      clear_walk();
    end;
  end;

  -- A context that was idle goes to a waiting miss
  if walk_was_idle then
    for i: id_t do
      if walk.state = IDLE & miss[i].state = WAITING & !miss[i].behind then
        walk.state := READ;
        walk.piece := miss[i].piece;
        walk.ltag := miss[i].ltag;
        walk.key := map[miss[i].ltag].key;
        walk.drop := false;
        walk.stale := false;
        undefine walk.fill_wait;
        undefine walk.hold;
      end;
    end;
    for i: id_t do
      if miss[i].state = WAITING & walk.state = READ then
        if miss[i].piece = walk.piece & miss[i].ltag = walk.ltag then
          miss[i].state := ATTACHED;
        end;
      end;
    end;
  end;

  -- Age order of the misses still waiting
  waiting := 0;
  for i: id_t do
    if miss[i].state = WAITING then
      waiting := waiting + 1;
    else
      undefine miss[i].behind;
    end;
  end;
  if waiting = 1 then
    for i: id_t do
      if miss[i].state = WAITING then miss[i].behind := false; end;
    end;
  end;

  -- New miss written at the end of cycle 3
  if new_miss then
    miss[s3.id].state := WAITING;
    miss[s3.id].behind := waiting > 0;
    miss[s3.id].piece := s3.piece;
    miss[s3.id].ltag := s3.ltag;
    miss[s3.id].key := s3.key;
  end;

  -- Engine: probe into the maintenance queue behind queued fills
  if eng = E_PROBE_ENQ & qn < QDEPTH then
    undefine e;
    e.kind := PROBE;
    e.mask := eng_mask;
    e.mine := false;
    push_queue(e);
    eng := E_PROBE_WAIT;
    undefine eng_mask;
  elsif eng = E_PROBE_WAIT & prb_done then
    eng := E_DRAIN;
    eng_count := DRAIN_CYCLES;
  end;

  -- Map: retirements, flush sweep and freeing
  for t: tag_t do
    if flush_swept & map[t].state = RETIRED then
      map[t].swept := true;
      map[t].in_sweep := false;
    end;
  end;
  for t: tag_t do
    if ret[t] then
      map[t].state := RETIRED;
      map[t].swept := !FLUSH_SWEPT_AT_DRAIN & flush_now;
      map[t].in_sweep := false;
    end;
  end;
  for t: tag_t do
    if map[t].state = RETIRED & map[t].swept & !hold_reg[t] then
      undefine map[t];
      map[t].state := FREE;
    end;
  end;
  -- Only a RETIRED tag's hold is read in the next cycle
  for t: tag_t do
    hold_reg[t] := hold_now[t] & (map[t].state = RETIRED | !FLUSH_SWEPT_AT_DRAIN);
  end;

  -- A dropped read restarts clean, so its staleness is idle
  if walk.state = READ then
    if walk.drop then walk.stale := false; end;
  end;

  -- Core port register
  if core_op = 3 then
    core_key := 1 - core_key;
    undefine port_tag;
  elsif port_clear then
    undefine port_tag;
  elsif resolve_ok then
    port_tag := new_port_tag;
  end;

  -- Pipeline registers
  s1 := nxt_s1;
  s2 := nxt_s2;
  s3 := nxt_s3;

  -- Once no lookup can compare against it, the staleness of an entry under
  -- a RETIRED tag is idle. A hit on it would read an undefined value.
  for w: way_t do
    if set_a[w].valid then
      if retired_unseen(set_a[w].ltag) then undefine set_a[w].stale; end;
    end;
  end;
  if set_b.valid then
    if retired_unseen(set_b.ltag) then undefine set_b.stale; end;
  end;
end;
end;

invariant "the port holds only ACTIVE tags"
  !isundefined(port_tag) -> map[port_tag].state = ACTIVE;

invariant "every outstanding request is in the pipeline or the miss table"
  forall i: id_t do
    busy[i] = ((s1.valid & s1.id = i) | (s2.valid & s2.id = i)
               | (s3.valid & s3.id = i) | miss[i].state != NONE)
  end;

invariant "an attached miss has a walk that will answer it"
  forall i: id_t do
    miss[i].state = ATTACHED -> (walk.state = READ | walk.state = RET)
  end;
