-- Translation cache pipeline, cycle by cycle, for one function and one set of two ways.
-- Stage A issues one operation and reads the set, B compares tags, C delivers and writes.
-- Invalidations enter A ahead of lookups because the ordered stream is never stalled. A response
-- is registered in F and answered in the next cycle through a fill port of its own, so it takes
-- no slot of A. The set RAM returns old data when read and written in one cycle.

const
  NP: 2;
  NW: 2;
  ND: 2;
  MAXREMAP: 2;
  NE: 4;
  QLEN: 3;
  -- lookups in B compare against the write in C and the write of the previous cycle
  BYPASS_C: true;
  BYPASS_W: true;

type
  pid: 0..NP-1;
  wid: 0..NW-1;
  did: 0..ND-1;
  ver_t: 0..MAXREMAP;
  ep_t: 0..NE-1;
  cnt_t: 0..ND;
  seq_t: 0..MAXREMAP;
  gen_t: 0..1;
  opkind: enum {OP_NONE, OP_LOOKUP, OP_INV_PAGE, OP_INV_ALL, OP_SCRUB};
  way_t: record
    valid: boolean;
    p: pid;
    v: ver_t;
    g: gen_t;
  end;
  set_t: array [wid] of way_t;
  op_t: record
    kind: opkind;
    d: did;
    p: pid;
    v: ver_t;
    rd: set_t;
    hit: boolean;
    hit_v: ver_t;
    way: wid;
  end;
  msgkind: enum {M_RESP, M_INV_PAGE, M_INV_ALL};
  msg_t: record
    kind: msgkind;
    p: pid;
    v: ver_t;
  end;
  dstate: enum {D_IDLE, D_REQ, D_PIPE, D_WAIT, D_HAVE};
  dma_t: record
    st: dstate;
    p: pid;
    v: ver_t;
    e: ep_t;
  end;
  inv_t: record
    valid: boolean;
    applied: boolean;
    all: boolean;
    p: pid;
    v: ver_t;
    closed: ep_t;
  end;

var
  map: array [pid] of ver_t;
  dead: array [pid] of ver_t;
  remaps: 0..MAXREMAP;
  req_pending: array [pid] of boolean;
  stream: array [0..QLEN-1] of msg_t;
  stream_len: 0..QLEN;
  ram: set_t;
  gen: gen_t;
  sa: op_t;
  sb: op_t;
  sc: op_t;
  wlast_valid: boolean;
  wlast: op_t;
  wprev_valid: boolean;
  wprev: op_t;
  -- fill register, the fill answered in this cycle, and the fill of the previous cycle
  fr_valid: boolean;
  fr: msg_t;
  fnow_valid: boolean;
  fnow: way_t;
  flast_valid: boolean;
  flast: way_t;
  mshr: array [pid] of boolean;
  dma: array [did] of dma_t;
  cur: ep_t;
  cnt: array [ep_t] of cnt_t;
  itab: array [seq_t] of inv_t;
  next_seq: seq_t;

procedure clear_way(var x: way_t);
begin
  x.valid := false;
  undefine x.p;
  undefine x.v;
  undefine x.g;
end;

procedure clear_op(var o: op_t);
begin
  o.kind := OP_NONE;
  undefine o.d;
  undefine o.p;
  undefine o.v;
  undefine o.rd;
  undefine o.hit;
  undefine o.hit_v;
  undefine o.way;
end;

procedure push_stream(k: msgkind; p: pid; v: ver_t);
begin
  assert stream_len < QLEN "stream overflow";
  stream[stream_len].kind := k;
  stream[stream_len].p := p;
  stream[stream_len].v := v;
  stream_len := stream_len + 1;
end;

procedure pop_stream();
begin
  for i: 0..QLEN-2 do stream[i] := stream[i+1]; end;
  undefine stream[QLEN-1];
  stream_len := stream_len - 1;
end;

procedure deliver(d: did; v: ver_t);
begin
  assert v >= dead[dma[d].p] "delivered a translation whose invalidation has completed";
  dma[d].st := D_HAVE;
  dma[d].v := v;
  dma[d].e := cur;
  cnt[cur] := cnt[cur] + 1;
end;

function epoch_busy(e: ep_t): boolean;
begin
  if cnt[e] > 0 then return true; end;
  for s: seq_t do
    if itab[s].valid & itab[s].applied & itab[s].closed = e then return true; end;
  end;
  return false;
end;

function stale_ways(): boolean;
begin
  for w: wid do
    if ram[w].valid & ram[w].g != gen then return true; end;
  end;
  return false;
end;

-- does a write by operation o kill a hit on page p read before it
function kills(o: op_t; p: pid): boolean;
begin
  if o.kind = OP_INV_ALL then return true; end;
  if o.kind = OP_INV_PAGE & o.p = p then return true; end;
  return false;
end;

startstate
begin
  for p: pid do
    map[p] := 0;
    dead[p] := 0;
    req_pending[p] := false;
    mshr[p] := false;
  end;
  remaps := 0;
  stream_len := 0;
  undefine stream;
  for w: wid do
    ram[w].valid := false;
    undefine ram[w].p;
    undefine ram[w].v;
    undefine ram[w].g;
  end;
  gen := 0;
  clear_op(sa);
  clear_op(sb);
  clear_op(sc);
  wlast_valid := false;
  clear_op(wlast);
  wprev_valid := false;
  clear_op(wprev);
  fr_valid := false;
  undefine fr;
  fnow_valid := false;
  clear_way(fnow);
  flast_valid := false;
  clear_way(flast);
  for d: did do
    dma[d].st := D_IDLE;
    undefine dma[d].p;
    undefine dma[d].v;
    undefine dma[d].e;
  end;
  cur := 0;
  for e: ep_t do cnt[e] := 0; end;
  for s: seq_t do
    itab[s].valid := false;
    itab[s].applied := false;
    itab[s].all := false;
    undefine itab[s].p;
    undefine itab[s].v;
    undefine itab[s].closed;
  end;
  next_seq := 0;
end;

-- environment: a client raises a lookup request, the core answers or remaps, a DMA finishes
ruleset d: did; p: pid do
  rule "client request"
    dma[d].st = D_IDLE
  ==>
  begin
    dma[d].st := D_REQ;
    dma[d].p := p;
  end;
end;

ruleset p: pid do
  rule "core answers"
    req_pending[p] & stream_len < QLEN
  ==>
  begin
    req_pending[p] := false;
    push_stream(M_RESP, p, map[p]);
  end;
end;

ruleset p: pid; all: boolean do
  rule "hypervisor remaps"
    remaps < MAXREMAP & stream_len < QLEN & map[p] < MAXREMAP
  ==>
  begin
    push_stream(all ? M_INV_ALL : M_INV_PAGE, p, map[p]);
    map[p] := map[p] + 1;
    remaps := remaps + 1;
  end;
end;

ruleset d: did do
  rule "dma leaves"
    dma[d].st = D_HAVE
  ==>
  begin
    assert dma[d].v >= dead[dma[d].p] "DMA used a translation whose invalidation has completed";
    assert cnt[dma[d].e] > 0 "epoch count underflow";
    cnt[dma[d].e] := cnt[dma[d].e] - 1;
    dma[d].st := D_IDLE;
    undefine dma[d].p;
    undefine dma[d].v;
    undefine dma[d].e;
  end;
end;

-- completion of the oldest invalidation once its epoch has drained
ruleset s: seq_t do
  rule "complete invalidation"
    itab[s].valid & itab[s].applied & cnt[itab[s].closed] = 0
    & forall t: seq_t do !(itab[t].valid & t < s) end
  ==>
  var p: pid;
  begin
    if itab[s].all then
      for q: pid do
        if q = itab[s].p then
          if dead[q] < itab[s].v + 1 then dead[q] := itab[s].v + 1; end;
        end;
      end;
    else
      p := itab[s].p;
      if dead[p] < itab[s].v + 1 then dead[p] := itab[s].v + 1; end;
    end;
    itab[s].valid := false;
    itab[s].applied := false;
    itab[s].all := false;
    undefine itab[s].p;
    undefine itab[s].v;
    undefine itab[s].closed;
  end;
end;

-- a waiting invalidation takes a new epoch once one is free
ruleset s: seq_t do
  rule "apply waiting invalidation"
    itab[s].valid & !itab[s].applied & !epoch_busy((cur + 1) % NE)
    & forall t: seq_t do !(itab[t].valid & !itab[t].applied & t < s) end
  ==>
  begin
    itab[s].closed := cur;
    itab[s].applied := true;
    cur := (cur + 1) % NE;
  end;
end;

-- one clock cycle of the pipeline
rule "cycle"
  true
==>
var na: op_t; took_lookup: boolean; found: boolean; ram_old: set_t; fw: wid; gen_old: gen_t;
begin
  ram_old := ram;
  gen_old := gen;

  -- the write of the previous cycle, seen by the bypass in B
  wprev := wlast;
  wprev_valid := wlast_valid;
  wlast_valid := false;
  clear_op(wlast);
  flast := fnow;
  flast_valid := fnow_valid;
  fnow_valid := false;
  clear_way(fnow);

  -- stage C: deliver, fill, invalidate
  switch sc.kind
  case OP_LOOKUP:
    if sc.hit then
      deliver(sc.d, sc.hit_v);
    else
      dma[sc.d].st := D_WAIT;
      if !mshr[sc.p] then
        mshr[sc.p] := true;
        req_pending[sc.p] := true;
      end;
    end;
  case OP_INV_PAGE, OP_INV_ALL:
    assert !itab[next_seq].valid "invalidation table overflow";
    itab[next_seq].valid := true;
    itab[next_seq].all := (sc.kind = OP_INV_ALL);
    itab[next_seq].p := sc.p;
    itab[next_seq].v := sc.v;
    if sc.kind = OP_INV_PAGE then
      for x: wid do
        if ram[x].valid & ram[x].p = sc.p then
          ram[x].valid := false;
          undefine ram[x].p;
          undefine ram[x].v;
          undefine ram[x].g;
        end;
      end;
    else
      gen := (gen + 1) % 2;
    end;
    if !epoch_busy((cur + 1) % NE) & forall t: seq_t do !(itab[t].valid & !itab[t].applied) end then
      itab[next_seq].closed := cur;
      itab[next_seq].applied := true;
      cur := (cur + 1) % NE;
    else
      itab[next_seq].applied := false;
    end;
    if next_seq < MAXREMAP then next_seq := next_seq + 1; end;
    wlast := sc;
    wlast_valid := true;
  case OP_SCRUB:
    ram[sc.way].valid := false;
    undefine ram[sc.way].p;
    undefine ram[sc.way].v;
    undefine ram[sc.way].g;
  else
  end;

  -- fill port: answer the registered response, binding its waiters (a miss in C of this cycle
  -- among them), and write the first free way of the set as it is now, else way 0. The write
  -- lands after C's clears, so a fill and a clear of one way leave the fill. The fill takes the
  -- generation from before this cycle's change, as the design does.
  if fr_valid then
    assert fr.kind = M_RESP "fill register holds an invalidation";
    assert mshr[fr.p] "response without an outstanding request";
    for d: did do
      if dma[d].st = D_WAIT & dma[d].p = fr.p then deliver(d, fr.v); end;
    end;
    mshr[fr.p] := false;
    found := false;
    fw := 0;
    for x: wid do
      if !found & !ram[x].valid then fw := x; found := true; end;
    end;
    ram[fw].valid := true;
    ram[fw].p := fr.p;
    ram[fw].v := fr.v;
    ram[fw].g := gen_old;
    fnow := ram[fw];
    fnow_valid := true;
    fr_valid := false;
    undefine fr;
  end;

  -- stage B: compare the set read in A, with the fill of the previous cycle forwarded, a
  -- response answered in this cycle taken as a hit, and the bypasses the specification states
  if sb.kind = OP_LOOKUP then
    sb.hit := false;
    for x: wid do
      if sb.rd[x].valid & sb.rd[x].p = sb.p & sb.rd[x].g = gen then
        sb.hit := true;
        sb.hit_v := sb.rd[x].v;
      end;
    end;
    if flast_valid & flast.p = sb.p & flast.g = gen then
      sb.hit := true;
      sb.hit_v := flast.v;
    end;
    if fnow_valid & fnow.p = sb.p then
      sb.hit := true;
      sb.hit_v := fnow.v;
    end;
    if BYPASS_C & kills(sc, sb.p) then sb.hit := false; end;
    if BYPASS_W & wprev_valid & kills(wprev, sb.p) then sb.hit := false; end;
    if !sb.hit then undefine sb.hit_v; end;
  end;
  undefine sb.rd;
  sc := sb;

  -- a response at the stream head goes to the fill register beside whatever A issues
  if stream_len > 0 & stream[0].kind = M_RESP then
    fr := stream[0];
    fr_valid := true;
    pop_stream();
  end;

  -- stage A: take an invalidation at the stream head, else a lookup, else scrub one stale way.
  -- The fill register is empty here, so every response ahead of the invalidation has been
  -- answered.
  clear_op(na);
  took_lookup := false;
  if stream_len > 0 & stream[0].kind != M_RESP & !fr_valid
     & (stream[0].kind != M_INV_ALL | (!stale_ways() & sb.kind != OP_INV_ALL & sc.kind != OP_INV_ALL)) then
    na.p := stream[0].p;
    na.v := stream[0].v;
    if stream[0].kind = M_INV_PAGE then na.kind := OP_INV_PAGE;
    else na.kind := OP_INV_ALL;
    end;
    pop_stream();
  else
    for d: did do
      if !took_lookup & dma[d].st = D_REQ then
        na.kind := OP_LOOKUP;
        na.d := d;
        na.p := dma[d].p;
        dma[d].st := D_PIPE;
        took_lookup := true;
      end;
    end;
    if !took_lookup then
      found := false;
      for x: wid do
        if !found & ram[x].valid & ram[x].g != gen then
          na.kind := OP_SCRUB;
          na.way := x;
          found := true;
        end;
      end;
    end;
  end;
  if na.kind != OP_NONE then na.rd := ram_old; end;
  sb := na;
end;

liveness "every invalidation completes"
  forall s: seq_t do !itab[s].valid end;
