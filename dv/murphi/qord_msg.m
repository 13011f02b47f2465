const
  POSITIONS: 2;
  TAGS: 3;
  GENERATIONS: 2;
  QUADS: 3;
  BOGUS_RETURNS: 0;
  PROGRESS: true;
  FAR: 2;

  -- model.mk clears one fix at a time to replay its counterexample
  DECLARED_ONLY: true;
  NUMBERED_LOOSENING: true;
  WRITERS_LOOSEN: true;

  -- demand a correct image as soon as the pass has drained, before the
  -- surplus return of a spoofed or stale tag has come back and been logged
  STRICT_REPORT: false;

type
  pos_t: scalarset(POSITIONS);
  tag_t: scalarset(TAGS);
  gen_t: 0..GENERATIONS-1;
  seq_t: 1..QUADS;
  count_t: 0..QUADS;
  depth_t: 0..FAR;
  bit_t: 0..1;
  payload_t: 0..5;

  func_t: enum {LESS, ALWAYS};
  decl_t: enum {PLAIN, DISCARD, ZWRITE};
  mode_t: enum {EARLY, LATE, DEMOTED};
  held_t: enum {NONE, HELD, OVERDUE};
  phase_t: enum {RUN, ABORT};

  quad_t: record
    pos: pos_t;
    func: func_t;
    z: bit_t;
    decl: decl_t;
    keep: boolean;
    shader_z: bit_t;
    write: boolean;
    loosens: boolean;
  end;

  tag_rec_t: record
    busy: boolean;
    gen: gen_t;
    seq: seq_t;
    mode: mode_t;
    returned: boolean;
    keep: boolean;
    z: bit_t;
  end;

  shader_rec_t: record
    state: held_t;
    tag: tag_t;
    gen: gen_t;
  end;

  chain_t: record
    n: 0..TAGS;
    tag: array[0..TAGS-1] of tag_t;
  end;

  bound_t: record
    valid: boolean;
    max: depth_t;
    resolved: count_t;
  end;

var
  -- rasterizer
  emitted: count_t;
  first: 1..QUADS+1;
  quad: array[seq_t] of quad_t;
  fifo: count_t;
  hiz_max: depth_t;
  loosened: count_t;
  bound: bound_t;

  -- depth unit and tile buffers
  depth: array[pos_t] of depth_t;
  color: array[pos_t] of count_t;
  pending: array[pos_t] of 0..TAGS;
  resolved: count_t;

  -- quad ordering
  tags: array[tag_t] of tag_rec_t;
  chain: array[pos_t] of chain_t;
  phase: phase_t;

  -- shader cluster
  shader: array[seq_t] of shader_rec_t;
  bogus_left: 0..BOGUS_RETURNS;
  overdue_left: 0..1;

  -- error log
  pass_error: boolean;
  spoof_taken: boolean;
  stale_taken: boolean;

  -- in-order reference of the current pass
  ref_depth: array[pos_t] of depth_t;
  ref_color: array[pos_t] of count_t;

function max2(a: depth_t; b: depth_t): depth_t;
begin
  if a > b then return a; else return b; endif;
end;

function min2(a: depth_t; b: depth_t): depth_t;
begin
  if a < b then return a; else return b; endif;
end;

function occurrences(t: tag_t): 0..POSITIONS*TAGS;
var n: 0..POSITIONS*TAGS;
begin
  n := 0;
  for p: pos_t do
    for i := 0 to TAGS-1 do
      if i < chain[p].n then
        if chain[p].tag[i] = t then n := n + 1; endif;
      endif;
    end;
  end;
  return n;
end;

function late_count(p: pos_t): 0..TAGS;
var n: 0..TAGS;
begin
  n := 0;
  for i := 0 to TAGS-1 do
    if i < chain[p].n then
      if tags[chain[p].tag[i]].mode != EARLY then n := n + 1; endif;
    endif;
  end;
  return n;
end;

function block_max(): depth_t;
var m: depth_t;
begin
  m := 0;
  for p: pos_t do m := max2(m, depth[p]); end;
  return m;
end;

function ref_max(): depth_t;
var m: depth_t;
begin
  m := 0;
  for p: pos_t do m := max2(m, ref_depth[p]); end;
  return m;
end;

function pass_drained(): boolean;
begin
  return phase = RUN & fifo = 0 & forall t: tag_t do !tags[t].busy end;
end;

function shader_drained(): boolean;
begin
  return forall s: seq_t do shader[s].state = NONE end;
end;

procedure free_tag(t: tag_t);
begin
  tags[t].busy := false;
  tags[t].gen := (tags[t].gen + 1) % GENERATIONS;
  undefine tags[t].seq;
  undefine tags[t].mode;
  undefine tags[t].returned;
  undefine tags[t].keep;
  undefine tags[t].z;
end;

procedure dispatch(t: tag_t; s: seq_t; m: mode_t);
var p: pos_t;
begin
  p := quad[s].pos;
  tags[t].busy := true;
  tags[t].seq := s;
  tags[t].mode := m;
  tags[t].returned := false;
  chain[p].tag[chain[p].n] := t;
  chain[p].n := chain[p].n + 1;
  shader[s].state := HELD;
  shader[s].tag := t;
  shader[s].gen := tags[t].gen;
end;

procedure forget(s: seq_t);
begin
  if fifo != s & shader[s].state = NONE
     & forall t: tag_t do !(tags[t].busy & tags[t].seq = s) end then
    undefine quad[s];
  endif;
end;

-- returns true when the return is taken
function receive(t: tag_t; g: gen_t; keep: boolean; z_valid: boolean; z: bit_t;
                 honest: boolean; s: seq_t): boolean;
var q: quad_t;
begin
  if !tags[t].busy | tags[t].gen != g | tags[t].returned then
    pass_error := true;
    return false;
  endif;

  q := quad[tags[t].seq];
  tags[t].returned := true;
  if DECLARED_ONLY then
    tags[t].keep := (q.decl != DISCARD) | keep;
    if q.decl = ZWRITE & z_valid then tags[t].z := z; else tags[t].z := q.z; endif;
  else
    tags[t].keep := keep;
    if z_valid then tags[t].z := z; else tags[t].z := q.z; endif;
  endif;

  if honest & tags[t].seq != s then stale_taken := true; endif;
  if !honest then spoof_taken := true; endif;
  return true;
end;

startstate "cleared tile"
begin
  emitted := 0;
  first := 1;
  fifo := 0;
  hiz_max := FAR;
  loosened := 0;
  bound.valid := false;
  undefine bound.max;
  undefine bound.resolved;
  resolved := 0;
  phase := RUN;
  bogus_left := BOGUS_RETURNS;
  overdue_left := 1;
  pass_error := false;
  spoof_taken := false;
  stale_taken := false;
  for s: seq_t do
    undefine quad[s];
    shader[s].state := NONE;
    undefine shader[s].tag;
    undefine shader[s].gen;
  end;
  for p: pos_t do
    depth[p] := FAR;
    color[p] := 0;
    ref_depth[p] := FAR;
    ref_color[p] := 0;
    pending[p] := 0;
    chain[p].n := 0;
    undefine chain[p].tag;
  end;
  for t: tag_t do
    tags[t].gen := 0;
    free_tag(t);
    tags[t].gen := 0;
  end;
end;

-- rasterizer and reference
ruleset p: pos_t; k: 0..9 do
rule "rasterize quad"
  phase = RUN & emitted < QUADS & fifo = 0
==>
var
  q: quad_t;
  s: seq_t;
  z: bit_t;
begin
  s := emitted + 1;
  emitted := s;
  q.pos := p;
  q.func := LESS;
  q.decl := PLAIN;
  q.z := 0;
  q.keep := true;
  q.shader_z := 0;
  q.write := true;
  switch k
    case 0: q.z := 0;
    case 1: q.z := 1;
    case 2: q.func := ALWAYS; q.z := 1;
    case 3: q.decl := DISCARD; q.keep := false;
    case 4: q.decl := DISCARD;
    case 5: q.decl := DISCARD; q.keep := false; q.z := 1;
    case 6: q.decl := DISCARD; q.z := 1;
    case 7: q.decl := ZWRITE;
    case 8: q.decl := ZWRITE; q.shader_z := 1;
    case 9: q.write := false;
  endswitch;

  -- the RTL counts every quad whose draw writes depth, the replay only those
  -- that raise the bound when they are accepted
  if WRITERS_LOOSEN then
    q.loosens := q.write;
  else
    q.loosens := q.write & q.func = ALWAYS & (q.decl = ZWRITE | q.z > hiz_max);
  endif;
  quad[s] := q;

  if q.decl = ZWRITE then z := q.shader_z; else z := q.z; endif;
  if q.keep & (q.func = ALWAYS | z < ref_depth[p]) then
    if q.write then ref_depth[p] := z; endif;
    ref_color[p] := s;
  endif;

  if q.decl != ZWRITE & q.func = LESS & q.z >= hiz_max then
    undefine quad[s];
  else
    if q.loosens then loosened := loosened + 1; endif;
    if q.write & q.func = ALWAYS then
      if q.decl = ZWRITE then hiz_max := FAR; else hiz_max := max2(hiz_max, q.z); endif;
    endif;
    fifo := s;
  endif;
end;
end;

-- early stage and dispatch
ruleset t: tag_t do
rule "early stage"
  phase = RUN & fifo != 0 & !tags[t].busy
==>
var
  s: seq_t;
  p: pos_t;
begin
  s := fifo;
  fifo := 0;
  p := quad[s].pos;
  if quad[s].decl = PLAIN & pending[p] = 0 then
    if quad[s].func = ALWAYS | quad[s].z < depth[p] then
      if quad[s].write then depth[p] := quad[s].z; endif;
      dispatch(t, s, EARLY);
    endif;
    if quad[s].loosens then resolved := resolved + 1; endif;
    forget(s);
  else
    pending[p] := pending[p] + 1;
    if quad[s].decl = PLAIN then
      dispatch(t, s, DEMOTED);
    else
      dispatch(t, s, LATE);
    endif;
  endif;
end;
end;

-- tightened bound
rule "send bound"
  phase = RUN & !bound.valid & block_max() < hiz_max
==>
begin
  bound.valid := true;
  bound.max := block_max();
  bound.resolved := resolved;
end;

rule "rasterizer takes bound"
  phase = RUN & bound.valid
==>
begin
  if !NUMBERED_LOOSENING | bound.resolved = loosened then
    hiz_max := min2(hiz_max, bound.max);
  endif;
  bound.valid := false;
  undefine bound.max;
  undefine bound.resolved;
end;

-- shader returns, any order
ruleset s: seq_t; u: payload_t do
rule "shader return"
  shader[s].state != NONE
==>
var
  taken: boolean;
  keep: boolean;
  z_valid: boolean;
  z: bit_t;
begin
  keep := u % 2 = 1;
  z_valid := u / 2 != 0;
  if z_valid then z := u / 2 - 1; else z := 0; endif;
  if quad[s].decl = DISCARD then keep := quad[s].keep; endif;
  if quad[s].decl = ZWRITE then z_valid := true; z := quad[s].shader_z; endif;

  taken := receive(shader[s].tag, shader[s].gen, keep, z_valid, z, true, s);
  if !taken & s >= first & phase = RUN then
    -- a live quad may lose its return only to an earlier spoof
    assert spoof_taken | stale_taken "return of a live quad dropped";
  endif;
  shader[s].state := NONE;
  undefine shader[s].tag;
  undefine shader[s].gen;
  forget(s);
end;
end;

-- a bogus return discards all samples, or keeps all at depth 1
ruleset t: tag_t; g: gen_t; b: bit_t do
rule "bogus return"
  bogus_left > 0
==>
var taken: boolean;
begin
  bogus_left := 0;
  taken := receive(t, g, b = 1, b = 1, 1, false, 1);
end;
end;

ruleset s: seq_t do
rule "shader overruns age limit"
  overdue_left > 0 & shader[s].state = HELD
==>
begin
  overdue_left := 0;
  shader[s].state := OVERDUE;
end;
end;

-- retirement
ruleset p: pos_t do
rule "retire"
  phase = RUN & chain[p].n > 0 & tags[chain[p].tag[0]].returned
==>
var
  t: tag_t;
  s: seq_t;
  z: bit_t;
begin
  t := chain[p].tag[0];
  s := tags[t].seq;
  assert quad[s].pos = p "tag retired at a foreign position";
  assert forall u: tag_t do
    (tags[u].busy & quad[tags[u].seq].pos = p) -> tags[u].seq >= s
  end "position retired out of order";

  z := tags[t].z;
  if tags[t].mode = EARLY then
    if tags[t].keep then color[p] := s; endif;
  else
    if tags[t].keep & (quad[s].func = ALWAYS | z < depth[p]) then
      if quad[s].write then depth[p] := z; endif;
      color[p] := s;
    endif;
    pending[p] := pending[p] - 1;
    if quad[s].loosens then resolved := resolved + 1; endif;
  endif;

  for i := 0 to TAGS-2 do
    if i + 1 < chain[p].n then chain[p].tag[i] := chain[p].tag[i + 1]; endif;
  end;
  chain[p].n := chain[p].n - 1;
  undefine chain[p].tag[chain[p].n];
  free_tag(t);
  forget(s);
end;
end;

-- age watchdog
ruleset t: tag_t do
rule "age watchdog"
  phase = RUN & tags[t].busy & !tags[t].returned
  & shader[tags[t].seq].state = OVERDUE
==>
var s: seq_t;
begin
  phase := ABORT;
  pass_error := true;
  if fifo != 0 then
    s := fifo;
    fifo := 0;
    forget(s);
  endif;
  bound.valid := false;
  undefine bound.max;
  undefine bound.resolved;
end;
end;

-- tags are reclaimed one per step, so that returns can land in between
ruleset t: tag_t do
rule "reclaim tag"
  phase = ABORT & tags[t].busy
==>
var s: seq_t;
begin
  s := tags[t].seq;
  free_tag(t);
  forget(s);
end;
end;

rule "abort done"
  phase = ABORT & forall t: tag_t do !tags[t].busy end
==>
begin
  phase := RUN;
  first := emitted + 1;
  hiz_max := FAR;
  loosened := 0;
  resolved := 0;
  pass_error := false;
  for p: pos_t do
    depth[p] := FAR;
    color[p] := 0;
    ref_depth[p] := FAR;
    ref_color[p] := 0;
    pending[p] := 0;
    chain[p].n := 0;
    undefine chain[p].tag;
  end;
end;

rule "idle"
  phase = RUN & emitted = QUADS & pass_drained() & shader_drained()
==>
begin
end;

-- ownership
invariant "a busy tag sits once in one chain, a free tag in none"
  phase = RUN ->
  forall t: tag_t do
    (tags[t].busy -> occurrences(t) = 1) & (!tags[t].busy -> occurrences(t) = 0)
  end;

invariant "a busy tag holds a quad of this pass at its own position"
  phase = RUN ->
  forall p: pos_t do forall i: 0..TAGS-1 do
    i < chain[p].n ->
      (tags[chain[p].tag[i]].seq >= first & quad[tags[chain[p].tag[i]].seq].pos = p)
  end end;

-- order
invariant "chains are in submission order"
  phase = RUN -> forall p: pos_t do forall i: 0..TAGS-2 do
    i + 1 < chain[p].n ->
      tags[chain[p].tag[i]].seq < tags[chain[p].tag[i + 1]].seq
  end end;

invariant "pending count equals late quads in flight"
  phase = RUN -> forall p: pos_t do pending[p] = late_count(p) end;

-- nothing lost
invariant "a quad waiting for its return is held by the shader"
  forall t: tag_t do
    (tags[t].busy & !tags[t].returned) -> shader[tags[t].seq].state != NONE
  end;

-- hierarchical Z
invariant "hierarchical Z bound covers the in-order depth"
  (phase = RUN & !spoof_taken & !stale_taken) -> ref_max() <= hiz_max;

-- data
invariant "drained pass matches in-order application"
  (pass_drained() & (STRICT_REPORT | shader_drained()) & !pass_error) ->
  forall p: pos_t do depth[p] = ref_depth[p] & color[p] = ref_color[p] end;

-- progress
liveness "every quad retires or is reclaimed"
  !PROGRESS | pass_drained();
