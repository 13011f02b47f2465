const
  POSITIONS: 2;
  TAGS: 3;
  QUADS: 4;
  FAR: 2;

  -- model.mk clears one of these at a time to replay its counterexample
  LINK_BYPASS: true;
  READY_BYPASS: true;

  FORWARD: true;

type
  pos_t: scalarset(POSITIONS);
  tag_t: scalarset(TAGS);
  seq_t: 1..QUADS;
  count_t: 0..QUADS;
  depth_t: 0..FAR;
  bit_t: 0..1;
  kind_t: 0..4;
  mode_t: enum {EARLY, LATE, DEMOTED};

  quad_t: record
    pos: pos_t;
    always: boolean;
    z: bit_t;
    discard: boolean;
    keep: boolean;
  end;

  early_t: record
    valid: boolean;
    seq: seq_t;
    tag: tag_t;
    mode: mode_t;
    depth: depth_t;
  end;

  retire_t: record
    valid: boolean;
    tag: tag_t;
    depth: depth_t;
  end;

  context_t: record
    busy: boolean;
    seq: seq_t;
    pos: pos_t;
    mode: mode_t;
    head: boolean;
    returned: boolean;
    keep: boolean;
  end;

  link_t: record
    valid: boolean;
    tag: tag_t;
  end;

  write_t: record
    valid: boolean;
    pos: pos_t;
    depth: depth_t;
  end;

  list_t: record
    n: 0..TAGS;
    tag: array[0..TAGS-1] of tag_t;
  end;

var
  -- rasterizer and shader cluster
  emitted: count_t;
  quad: array[seq_t] of quad_t;
  offer: count_t;
  held: array[tag_t] of boolean;
  ret: link_t;

  -- early stage
  e1: record valid: boolean; seq: seq_t; end;
  e2: early_t;
  pending: array[pos_t] of 0..TAGS;

  -- interlock tables
  context: array[tag_t] of context_t;
  successor: array[tag_t] of link_t;
  tail: array[pos_t] of link_t;
  free: list_t;
  ready: list_t;

  -- retirement
  r2: retire_t;

  -- tile buffers and the last depth write
  depth: array[pos_t] of depth_t;
  color: array[pos_t] of count_t;
  last_write: write_t;

  -- in-order reference
  ref_depth: array[pos_t] of depth_t;
  ref_color: array[pos_t] of count_t;

procedure push(var l: list_t; t: tag_t);
begin
  l.tag[l.n] := t;
  l.n := l.n + 1;
end;

procedure pop(var l: list_t);
begin
  for i := 0 to TAGS-2 do
    if i + 1 < l.n then l.tag[i] := l.tag[i + 1]; endif;
  end;
  l.n := l.n - 1;
  undefine l.tag[l.n];
end;

function listed(l: list_t; t: tag_t): 0..TAGS;
var n: 0..TAGS;
begin
  n := 0;
  for i := 0 to TAGS-1 do
    if i < l.n then
      if l.tag[i] = t then n := n + 1; endif;
    endif;
  end;
  return n;
end;

function owners(t: tag_t): 0..TAGS+2;
var n: 0..TAGS+2;
begin
  n := listed(free, t);
  if context[t].busy then n := n + 1; endif;
  if e2.valid then
    if e2.tag = t then n := n + 1; endif;
  endif;
  return n;
end;

function older_at(t: tag_t): 0..TAGS;
var n: 0..TAGS;
begin
  n := 0;
  for u: tag_t do
    if context[u].busy then
      if context[u].pos = context[t].pos & context[u].seq < context[t].seq then n := n + 1; endif;
    endif;
  end;
  return n;
end;

-- next younger busy tag at the same position, if any
function has_younger(t: tag_t): boolean;
begin
  return exists u: tag_t do
    context[u].busy & context[u].pos = context[t].pos & context[u].seq > context[t].seq
  end;
end;

function is_next(t: tag_t; u: tag_t): boolean;
begin
  return context[u].busy & context[u].pos = context[t].pos & context[u].seq > context[t].seq
    & !exists v: tag_t do
        context[v].busy & context[v].pos = context[t].pos
        & context[v].seq > context[t].seq & context[v].seq < context[u].seq
      end;
end;

function late_at(p: pos_t): 0..TAGS+1;
var n: 0..TAGS+1;
begin
  n := 0;
  for u: tag_t do
    if context[u].busy then
      if context[u].pos = p & context[u].mode != EARLY then n := n + 1; endif;
    endif;
  end;
  if e2.valid then
    if quad[e2.seq].pos = p & e2.mode != EARLY then n := n + 1; endif;
  endif;
  return n;
end;

function drained(): boolean;
begin
  return offer = 0 & !e1.valid & !e2.valid & !r2.valid & !ret.valid
    & forall t: tag_t do !context[t].busy end;
end;

startstate "cleared tile"
begin
  emitted := 0;
  offer := 0;
  undefine quad;
  ret.valid := false;
  undefine ret.tag;
  e1.valid := false;
  undefine e1.seq;
  e2.valid := false;
  undefine e2.seq;
  undefine e2.tag;
  undefine e2.mode;
  undefine e2.depth;
  r2.valid := false;
  undefine r2.tag;
  undefine r2.depth;
  last_write.valid := false;
  undefine last_write.pos;
  undefine last_write.depth;
  free.n := 0;
  undefine free.tag;
  ready.n := 0;
  undefine ready.tag;
  for t: tag_t do
    held[t] := false;
    context[t].busy := false;
    undefine context[t].seq;
    undefine context[t].pos;
    undefine context[t].mode;
    undefine context[t].head;
    undefine context[t].returned;
    undefine context[t].keep;
    successor[t].valid := false;
    undefine successor[t].tag;
    push(free, t);
  end;
  for p: pos_t do
    pending[p] := 0;
    tail[p].valid := false;
    undefine tail[p].tag;
    depth[p] := FAR;
    color[p] := 0;
    ref_depth[p] := FAR;
    ref_color[p] := 0;
  end;
end;

-- rasterizer and reference
ruleset p: pos_t; k: kind_t do
rule "rasterizer offers quad"
  offer = 0 & emitted < QUADS
==>
var
  q: quad_t;
  s: seq_t;
begin
  s := emitted + 1;
  emitted := s;
  q.pos := p;
  q.always := false;
  q.z := 0;
  q.discard := false;
  q.keep := true;
  switch k
    case 0:
    case 1: q.z := 1;
    case 2: q.always := true; q.z := 1;
    case 3: q.discard := true; q.keep := false;
    case 4: q.discard := true; q.z := 1;
  endswitch;
  quad[s] := q;
  offer := s;
  if q.keep & (q.always | q.z < ref_depth[p]) then
    ref_depth[p] := q.z;
    ref_color[p] := s;
  endif;
end;
end;

-- shader returns, one per cycle
ruleset t: tag_t do
rule "shader presents return"
  held[t] & !ret.valid
==>
begin
  held[t] := false;
  ret.valid := true;
  ret.tag := t;
end;
end;

rule "clock"
  true
==>
var
  old_context: array[tag_t] of context_t;
  old_successor: array[tag_t] of link_t;
  old_tail: array[pos_t] of link_t;
  old_pending: array[pos_t] of 0..TAGS;
  old_depth: array[pos_t] of depth_t;
  old_write: write_t;
  old_r2: retire_t;
  old_e2: early_t;
  old_ready: list_t;
  new_write: write_t;
  promoted: link_t;
  retiring: link_t;
  t: tag_t;
  n: tag_t;
  u: tag_t;
  s: seq_t;
  p: pos_t;
  d: depth_t;
  z: bit_t;
  e1_moves: boolean;
  popped: boolean;
  early: boolean;
begin
  old_context := context;
  old_successor := successor;
  old_tail := tail;
  old_pending := pending;
  old_depth := depth;
  old_write := last_write;
  old_r2 := r2;
  old_e2 := e2;
  old_ready := ready;
  new_write.valid := false;
  undefine new_write.pos;
  undefine new_write.depth;
  promoted.valid := false;
  undefine promoted.tag;
  retiring.valid := false;
  undefine retiring.tag;

  -- r2 test, write and unlink
  if old_r2.valid then
    t := old_r2.tag;
    s := old_context[t].seq;
    p := old_context[t].pos;
    assert older_at(t) = 0 "position retired out of order";
    retiring.valid := true;
    retiring.tag := t;

    d := old_r2.depth;
    if FORWARD & old_write.valid then
      if old_write.pos = p then d := old_write.depth; endif;
    endif;
    if old_context[t].mode = EARLY then
      if old_context[t].keep then color[p] := s; endif;
    else
      z := quad[s].z;
      if old_context[t].keep & (quad[s].always | z < d) then
        depth[p] := z;
        color[p] := s;
        new_write.valid := true;
        new_write.pos := p;
        new_write.depth := z;
      endif;
      pending[p] := pending[p] - 1;
    endif;

    if old_tail[p].valid & old_tail[p].tag = t then
      tail[p].valid := false;
      undefine tail[p].tag;
    else
      u := old_successor[t].tag;
      context[u].head := true;
      promoted.valid := true;
      promoted.tag := u;
      if old_context[u].returned then push(ready, u); endif;
    endif;

    context[t].busy := false;
    undefine context[t].seq;
    undefine context[t].pos;
    undefine context[t].mode;
    undefine context[t].head;
    undefine context[t].returned;
    undefine context[t].keep;
    push(free, t);
    undefine quad[s];
    r2.valid := false;
    undefine r2.tag;
    undefine r2.depth;
  endif;

  -- r1 reads. The color bank has one port, so a retirement starts only
  -- while r2 is empty.
  popped := old_ready.n > 0 & !old_r2.valid;
  if popped then
    t := old_ready.tag[0];
    pop(ready);
    r2.valid := true;
    r2.tag := t;
    r2.depth := old_depth[old_context[t].pos];
  endif;

  -- e2 test, link and dispatch
  if old_e2.valid then
    s := old_e2.seq;
    n := old_e2.tag;
    p := quad[s].pos;
    if old_e2.mode = EARLY then
      d := old_e2.depth;
      if FORWARD & old_write.valid then
        if old_write.pos = p then d := old_write.depth; endif;
      endif;
    else
      d := 0;
    endif;

    if old_e2.mode = EARLY & !(quad[s].always | quad[s].z < d) then
      push(free, n);
      undefine quad[s];
    else
      if old_e2.mode = EARLY then
        depth[p] := quad[s].z;
        new_write.valid := true;
        new_write.pos := p;
        new_write.depth := quad[s].z;
      endif;

      context[n].busy := true;
      context[n].seq := s;
      context[n].pos := p;
      context[n].mode := old_e2.mode;
      context[n].returned := false;
      successor[n].valid := false;
      undefine successor[n].tag;
      if old_tail[p].valid then
        t := old_tail[p].tag;
        if LINK_BYPASS & retiring.valid & retiring.tag = t then
          -- the predecessor leaves this cycle, so the new quad is the head
          context[n].head := true;
        else
          successor[t].valid := true;
          successor[t].tag := n;
          context[n].head := false;
        endif;
      else
        context[n].head := true;
      endif;
      tail[p].valid := true;
      tail[p].tag := n;
      held[n] := true;
    endif;
    e2.valid := false;
    undefine e2.seq;
    undefine e2.tag;
    undefine e2.mode;
    undefine e2.depth;
  endif;

  -- e1 mode, tag and read. Only an early quad needs the read port, and
  -- retirement has priority on it.
  if e1.valid then
    s := e1.seq;
    p := quad[s].pos;
    early := !quad[s].discard & old_pending[p] = 0;
    e1_moves := free.n > 0 & !(early & popped);
  else
    e1_moves := false;
  endif;
  if e1_moves then
    e2.valid := true;
    e2.seq := s;
    e2.tag := free.tag[0];
    pop(free);
    if early then
      e2.mode := EARLY;
      e2.depth := old_depth[p];
    else
      if quad[s].discard then e2.mode := LATE; else e2.mode := DEMOTED; endif;
      pending[p] := pending[p] + 1;
    endif;
    e1.valid := false;
    undefine e1.seq;
  endif;

  if offer != 0 & !e1.valid then
    e1.valid := true;
    e1.seq := offer;
    offer := 0;
  endif;

  -- return lane
  if ret.valid then
    t := ret.tag;
    assert context[t].busy & !old_context[t].returned "return for a tag not in flight";
    context[t].returned := true;
    context[t].keep := quad[context[t].seq].keep;
    if old_context[t].head then
      push(ready, t);
    elsif READY_BYPASS & promoted.valid & promoted.tag = t then
      -- promoted by r2 in the same cycle
      push(ready, t);
    endif;
    ret.valid := false;
    undefine ret.tag;
  endif;

  last_write := new_write;
end;

-- ownership
invariant "every tag has exactly one owner"
  forall t: tag_t do owners(t) = 1 end;

invariant "the head of a position is its oldest quad"
  forall t: tag_t do
    context[t].busy -> (context[t].head = (older_at(t) = 0))
  end;

invariant "successor links follow submission order"
  forall t: tag_t do
    (context[t].busy & has_younger(t)) ->
      (successor[t].valid & is_next(t, successor[t].tag))
  end;

invariant "tail names the youngest quad at its position"
  forall p: pos_t do
    (tail[p].valid ->
       (context[tail[p].tag].busy & context[tail[p].tag].pos = p & !has_younger(tail[p].tag)))
    & (!tail[p].valid -> forall t: tag_t do !(context[t].busy & context[t].pos = p) end)
  end;

invariant "ready tags are heads with their returns"
  forall t: tag_t do
    listed(ready, t) <= 1
    & (listed(ready, t) = 1 -> (context[t].busy & context[t].head & context[t].returned))
  end;

-- nothing lost
invariant "a quad waiting for its return is held by the shader"
  forall t: tag_t do
    (context[t].busy & !context[t].returned) -> (held[t] | (ret.valid & ret.tag = t))
  end;

invariant "a returned head is queued or retiring"
  forall t: tag_t do
    (context[t].busy & context[t].head & context[t].returned) ->
      (listed(ready, t) = 1 | (r2.valid & r2.tag = t))
  end;

invariant "pending count equals late quads in flight"
  forall p: pos_t do pending[p] = late_at(p) end;

-- data
invariant "drained tile matches in-order application"
  drained() -> forall p: pos_t do depth[p] = ref_depth[p] & color[p] = ref_color[p] end;

-- progress
liveness "every quad retires"
  drained();
