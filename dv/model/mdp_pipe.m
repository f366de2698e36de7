-- SIZES
const
  SLOTS: 2;
  SQ: 3;                -- store-queue entries, tags {wrap, index} counted modulo 2 * SQ
  NTAG: 6;
  LANES: 2;
  WORDS: 2;
  NENTRY: 4;            -- WORDS * LANES
  NSET: 2;
  VQ: 2;

type
  tag_t: 0..NTAG - 1;
  index_t: 0..SQ - 1;
  slot_t: 0..SLOTS - 1;
  word_t: 0..WORDS - 1;
  lane_t: 0..LANES - 1;
  entry_ix_t: 0..NENTRY - 1;
  ssid_t: 0..NSET - 1;
  kind_t: 0..4;         -- 0 empty, 1 and 2 loads of PC 0 and 1, 3 and 4 stores of PC 0 and 1
  age_t: 0..4;

  entry_t: record
    valid: boolean;
    ssid: ssid_t;
  end;
  word_data_t: array [lane_t] of entry_t;
  table_t: array [entry_ix_t] of entry_t;

  set_t: record
    valid: boolean;
    ssid: ssid_t;
  end;

  write_t: record
    en: boolean;
    word: word_t;
    data: word_data_t;
    mask: array [lane_t] of boolean;
  end;

  -- dispatch pipeline
  d1_slot_t: record
    valid: boolean;
    store: boolean;
    tag: tag_t;
    entry: entry_ix_t;
    rd: word_data_t;    -- memory output, read at the end of D0
    expect: set_t;      -- set of the table state the group sees
  end;
  d2_slot_t: record
    valid: boolean;
    wait: boolean;
    tag: tag_t;
  end;

  -- store tracker
  track_t: record
    tracked: boolean;
    tag: tag_t;
    hasset: boolean;
    ssid: ssid_t;
  end;
  tail_t: record
    set: boolean;
    tag: tag_t;
  end;

  -- training
  vio_t: record
    l: 0..1;
    s: 0..1;
  end;
  train_t: record
    busy: boolean;
    age: age_t;
    v: vio_t;
    rl: word_data_t;    -- load word after forwarding
    rs: word_data_t;    -- store word after forwarding
    w1: write_t;
    w2: write_t;
    x1: write_t;        -- writes expected from the merge rule at the start
    x2: write_t;
  end;

  -- core side: stores in flight, oldest first
  stage_t: enum { AT_D1, ANSWERED };
  part_t: enum { TRACKING, TRAINING };
  store_t: record
    tag: tag_t;
    stage: stage_t;
    hasset: boolean;
    ssid: ssid_t;
  end;

var
  part: part_t;         -- fixed by the start state

  -- TABLE
  mem: table_t;         -- every copy holds the same words
  ref: table_t;         -- merge rule applied at each start, sweep writes
  en: boolean;          -- CTRL.ENABLE
  byp: write_t;         -- table write of the previous cycle

  -- DISPATCH PIPELINE
  d1v: boolean;
  d1: array [slot_t] of d1_slot_t;
  d1set: boolean;       -- lookups enabled and no sweep write in the D0 cycle

  -- STORE TRACKER
  trk: array [index_t] of track_t;
  tail: tail_t;

  -- TRAINING
  vq: array [0..VQ - 1] of vio_t;
  vqn: 0..VQ;
  vready: boolean;
  tp: array [0..2] of train_t;   -- starts two cycles apart, five cycles long

  -- SWEEP
  pend: boolean;
  run: boolean;
  swp: word_t;

  -- CORE
  sq: array [index_t] of store_t;
  m: 0..SQ;
  ntag: tag_t;
  anytag: boolean;

-- TAG ORDER
function tdist(a: tag_t; b: tag_t): 0..NTAG - 1;
begin
  return (a + NTAG - b) % NTAG;
end;

function tadd(a: tag_t; d: 0..NTAG - 1): tag_t;
begin
  return (a + d) % NTAG;
end;

function tsub(a: tag_t; d: 0..NTAG - 1): tag_t;
begin
  return (a + NTAG - d) % NTAG;
end;

-- INDEX AND NEW SSID
-- Load 0 and store 0 share word 0, and load 1 and store 1 share one entry.
function eidx(store: boolean; pc: 0..1): entry_ix_t;
begin
  if store then
    if pc = 0 then return 1; else return 2; endif;
  else
    if pc = 0 then return 0; else return 2; endif;
  endif;
end;

function wordof(e: entry_ix_t): word_t;
begin
  return e / LANES;
end;

function laneof(e: entry_ix_t): lane_t;
begin
  return e % LANES;
end;

-- CLEARS
procedure clear_write(var w: write_t);
begin
  w.en := false;
  undefine w.word;
  undefine w.data;
  undefine w.mask;
end;

procedure clear_train(var t: train_t);
begin
  t.busy := false;
  undefine t.age;
  undefine t.v;
  undefine t.rl;
  undefine t.rs;
  clear_write(t.w1);
  clear_write(t.w2);
  clear_write(t.x1);
  clear_write(t.x2);
end;

procedure clear_track(i: index_t);
begin
  trk[i].tracked := false;
  undefine trk[i].tag;
  undefine trk[i].hasset;
  undefine trk[i].ssid;
end;

procedure clear_d1();
begin
  d1v := false;
  undefine d1set;
  for k: slot_t do
    d1[k].valid := false;
    undefine d1[k].store;
    undefine d1[k].tag;
    undefine d1[k].entry;
    undefine d1[k].rd;
    undefine d1[k].expect;
  endfor;
end;

procedure clear_store(i: index_t);
begin
  undefine sq[i];
end;

-- MERGE RULE
-- Writes of one violation against a table, the load's word first.
procedure merge(t: table_t; v: vio_t; var x1: write_t; var x2: write_t);
var el: entry_ix_t; es: entry_ix_t; nt: table_t; cl: boolean; cs: boolean;
    first: entry_ix_t; second: entry_ix_t; nfirst: boolean;
begin
  el := eidx(false, v.l);
  es := eidx(true, v.s);
  nt := t;
  cl := false;
  cs := false;
  if el = es then
    if !t[el].valid then
      nt[el].valid := true;
      nt[el].ssid := v.l;
      cl := true;
    endif;
  elsif !t[el].valid & !t[es].valid then
    nt[el].valid := true;
    nt[el].ssid := v.l;
    nt[es] := nt[el];
    cl := true;
    cs := true;
  elsif t[el].valid & !t[es].valid then
    nt[es] := t[el];
    cs := true;
  elsif !t[el].valid & t[es].valid then
    nt[el] := t[es];
    cl := true;
  elsif t[el].ssid > t[es].ssid then
    nt[el].ssid := t[es].ssid;
    cl := true;
  elsif t[es].ssid > t[el].ssid then
    nt[es].ssid := t[el].ssid;
    cs := true;
  endif;

  clear_write(x1);
  clear_write(x2);
  nfirst := false;
  if cl then
    first := el;
    nfirst := true;
  elsif cs then
    first := es;
    nfirst := true;
  endif;
  if nfirst then
    x1.en := true;
    x1.word := wordof(first);
    for j: lane_t do
      x1.data[j] := nt[x1.word * LANES + j];
      x1.mask[j] := (cl & el = x1.word * LANES + j) | (cs & es = x1.word * LANES + j);
    endfor;
    if cl & cs & wordof(es) != wordof(el) then
      x2.en := true;
      x2.word := wordof(es);
      for j: lane_t do
        x2.data[j] := nt[x2.word * LANES + j];
        x2.mask[j] := es = x2.word * LANES + j;
      endfor;
    endif;
  endif;
  for j: lane_t do
    if x1.en then
      if !x1.data[j].valid then undefine x1.data[j].ssid; endif;
    endif;
    if x2.en then
      if !x2.data[j].valid then undefine x2.data[j].ssid; endif;
    endif;
  endfor;
end;

procedure apply_write(var t: table_t; w: write_t);
begin
  for j: lane_t do
    t[w.word * LANES + j] := w.data[j];
  endfor;
end;

function same_write(a: write_t; b: write_t): boolean;
begin
  if a.en != b.en then return false; endif;
  if !a.en then return true; endif;
  if a.word != b.word then return false; endif;
  for j: lane_t do
    if a.mask[j] != b.mask[j] then return false; endif;
    if a.data[j].valid != b.data[j].valid then return false; endif;
    if a.data[j].valid & a.data[j].ssid != b.data[j].ssid then return false; endif;
  endfor;
  return true;
end;

procedure norm_entry(var e: entry_t);
begin
  if !e.valid then undefine e.ssid; endif;
end;

-- Tags are turned so that the next store tag is below SQ, which flips every
-- wrap bit and leaves the tracker index and the youngest select unchanged.
-- Tag order only depends on differences. The training run, which holds one
-- store at most, turns them all the way to 0.
procedure normalize();
var r: tag_t; old: array [index_t] of track_t;
begin
  if part = TRAINING then r := ntag; else r := ntag - ntag % SQ; endif;
  if r = 0 then return; endif;
  for i: index_t do
    if i < m then sq[i].tag := tsub(sq[i].tag, r); endif;
  endfor;
  old := trk;
  for i: index_t do
    trk[tsub(i, r) % SQ] := old[i];
    if old[i].tracked then trk[tsub(i, r) % SQ].tag := tsub(old[i].tag, r); endif;
  endfor;
  if tail.set then tail.tag := tsub(tail.tag, r); endif;
  for k: slot_t do
    if d1[k].valid & d1[k].store then d1[k].tag := tsub(d1[k].tag, r); endif;
  endfor;
  ntag := ntag - r;
end;

procedure reset_common();
begin
  en := true;
  clear_write(byp);
  clear_d1();
  for i: index_t do clear_track(i); clear_store(i); endfor;
  tail.set := false;
  undefine tail.tag;
  for i: 0..VQ - 1 do undefine vq[i]; endfor;
  vqn := 0;
  vready := true;
  for i: 0..2 do clear_train(tp[i]); endfor;
  pend := false;
  m := 0;
  ntag := 0;
  anytag := true;
end;

-- Loads and stores of PC 0 in set 0, those of PC 1 in set 1, and entry 3
-- unused.
startstate "tracking"
begin
  reset_common();
  part := TRACKING;
  for e: entry_ix_t do
    mem[e].valid := e < 3;
    if e < 3 then mem[e].ssid := (e = 2 ? 1 : 0); else undefine mem[e].ssid; endif;
  endfor;
  ref := mem;
  run := false;
  undefine swp;
end;

-- The memories hold stale entries until the sweep after reset.
startstate "training"
begin
  reset_common();
  part := TRAINING;
  for e: entry_ix_t do
    mem[e].valid := true;
    mem[e].ssid := 1;
    ref[e].valid := false;
    undefine ref[e].ssid;
  endfor;
  run := true;
  swp := 0;
end;

-- STIMULUS
-- g: dispatch group. 0 none, 1 a group with no valid slot, 2..5 one operation
-- in slot 0, 6 a store of PC 0 in slot 1 alone, 7..22 two operations.
-- u: issues. 0 none, 1..3 the store in flight at 0..2, 4 the two oldest,
-- 5 the oldest on both ports.
-- q: 0 none, 1..4 squash with F = next tag - (q - 1), 5 flush.
-- x: 0 none, 1..3 violation, 4 ENABLE toggled, 5 clear request.
function kind_a(g: 0..22): kind_t;
begin
  if g >= 2 & g <= 5 then return g - 1; endif;
  if g >= 7 then return (g - 7) / 4 + 1; endif;
  return 0;
end;

function kind_b(g: 0..22): kind_t;
begin
  if g = 6 then return 3; endif;
  if g >= 7 then return (g - 7) % 4 + 1; endif;
  return 0;
end;

function issued(i: index_t; u: 0..5): boolean;
begin
  return (u >= 1 & u <= 3 & i = u - 1) | (u = 4 & i <= 1) | (u = 5 & i = 0);
end;

function squashed(i: index_t; q: 0..5): boolean;
begin
  return q = 5 | (q >= 1 & q <= 4 & tdist(ntag, sq[i].tag) <= q - 1);
end;

function legal(g: 0..22; u: 0..5; q: 0..5; x: 0..5): boolean;
var d1st: 0..SLOTS; nt: tag_t; used: 0..NTAG - 1; seen: boolean; nstores: 0..SLOTS;
begin
  -- stores issue from their answer cycle on
  for i: index_t do
    if issued(i, u) & !(i < m & sq[i].stage = ANSWERED) then return false; endif;
  endfor;

  -- a squash is older than the group in D1, so F is at most its first store tag
  if q >= 1 & q <= 4 then
    if anytag & q != 1 then return false; endif;
    d1st := 0;
    if d1v then
      for k: slot_t do
        if d1[k].valid & d1[k].store then d1st := d1st + 1; endif;
      endfor;
    endif;
    if q - 1 < d1st then return false; endif;
  endif;
  if x >= 1 & x <= 3 & !vready then return false; endif;

  -- room in the store queue, which frees entries in order from the oldest
  -- store that has not issued
  nt := ntag;
  if q >= 1 & q <= 4 then nt := tsub(ntag, q - 1); endif;
  used := 0;
  seen := false;
  if q != 5 then
    for i: index_t do
      if i < m & !issued(i, u) & !squashed(i, q) & !seen then
        seen := true;
        used := tdist(nt, sq[i].tag);
      endif;
    endfor;
  endif;
  nstores := (kind_a(g) > 2 ? 1 : 0) + (kind_b(g) > 2 ? 1 : 0);
  if part = TRAINING then return m + nstores <= 1; endif;
  return used + nstores <= SQ;
end;

-- ONE CLOCK CYCLE
procedure cycle(g: 0..22; u: 0..5; q: 0..5; x: 0..5);
var
  ka: kind_t; kb: kind_t; kind: kind_t;
  wr: write_t; sw: boolean; iss0: boolean; iss1: boolean; it0: tag_t; it1: tag_t;
  sqz: boolean; f: tag_t; fl: boolean; kill: boolean; count: 0..NTAG - 1;
  found: boolean; best: tag_t; best_i: index_t; below: boolean; hit: boolean;
  rfound: boolean; rbest: tag_t; ix: index_t; w: word_data_t; set: set_t;
  tbusy: boolean; starting: boolean; pend0: boolean; run0: boolean;
  nv: vio_t; nm: 0..SQ; tmp: array [index_t] of store_t; mm: table_t;
  nd1: array [slot_t] of d1_slot_t; nd1v: boolean; nd1set: boolean;
  d2: array [slot_t] of d2_slot_t;
begin
  ka := kind_a(g);
  kb := kind_b(g);
  iss0 := u >= 1;
  iss1 := u >= 4;
  if u >= 1 & u <= 3 then it0 := sq[u - 1].tag; endif;
  if u >= 4 then it0 := sq[0].tag; endif;
  if u = 4 then it1 := sq[1].tag; endif;
  if u = 5 then it1 := sq[0].tag; endif;
  sqz := q >= 1 & q <= 4;
  fl := q = 5;
  if sqz then f := tsub(ntag, q - 1); endif;

  -- state at the start of the cycle
  pend0 := pend;
  run0 := run;
  tbusy := false;
  starting := vqn > 0 & !pend & !run;
  for i: 0..2 do
    if tp[i].busy then tbusy := true; endif;
    if tp[i].busy & tp[i].age = 1 then starting := false; endif;
  endfor;

  -- TABLE WRITE OF THE CYCLE
  clear_write(wr);
  sw := run;
  if run then
    wr.en := true;
    wr.word := swp;
    for l: lane_t do
      wr.data[l].valid := false;
      wr.mask[l] := true;
    endfor;
  endif;
  for i: 0..2 do
    if tp[i].busy & tp[i].age = 3 then
      if !same_write(tp[i].w1, tp[i].x1) then error "first training write differs from the merge rule"; endif;
      if tp[i].w1.en then
        if wr.en then error "two table writes in one cycle"; endif;
        wr := tp[i].w1;
      endif;
    endif;
    if tp[i].busy & tp[i].age = 4 then
      if !same_write(tp[i].w2, tp[i].x2) then error "second training write differs from the merge rule"; endif;
      if tp[i].w2.en then
        if wr.en then error "two table writes in one cycle"; endif;
        wr := tp[i].w2;
      endif;
    endif;
  endfor;

  -- D1: LANE SELECT, WRITE BYPASS AND GATING
  kill := sqz | fl;
  for k: slot_t do
    d2[k].valid := false;
    d2[k].wait := false;
    d2[k].tag := 0;
  endfor;
  if d1v then
    for k: slot_t do
      if d1[k].valid then
        w := d1[k].rd;
        if byp.en & byp.word = wordof(d1[k].entry) then w := byp.data; endif;
        set.valid := d1set & w[laneof(d1[k].entry)].valid;
        if set.valid then set.ssid := w[laneof(d1[k].entry)].ssid; else undefine set.ssid; endif;
        if set.valid != d1[k].expect.valid
           | (set.valid & set.ssid != d1[k].expect.ssid) then
          error "lookup differs from the table the group sees";
        endif;
      endif;
    endfor;
  endif;

  -- D1: TRACKER SEARCH, IN-GROUP CHAIN, ANSWER
  if d1v & !kill then
    for k: slot_t do
      if d1[k].valid then
        d2[k].valid := true;
        found := false;
        below := false;

        -- chain within the group
        if d1[k].expect.valid then
          for q: slot_t do
            if q < k & d1[q].valid & d1[q].store & d1[q].expect.valid
               & d1[q].expect.ssid = d1[k].expect.ssid then
              found := true;
              best := d1[q].tag;
            endif;
          endfor;
        endif;

        -- nearest candidate at or below the tail index, else the highest above
        if d1[k].expect.valid & !found & tail.set then
          for i: index_t do
            hit := (iss0 & trk[i].tracked & trk[i].tag = it0)
                   | (iss1 & trk[i].tracked & trk[i].tag = it1);
            if trk[i].tracked & !hit & trk[i].hasset & trk[i].ssid = d1[k].expect.ssid then
              if i <= tail.tag % SQ then
                best_i := i;
                below := true;
                found := true;
              elsif !below then
                best_i := i;
                found := true;
              endif;
            endif;
          endfor;
          if found then best := trk[best_i].tag; endif;
        endif;
        if found then
          d2[k].wait := true;
          d2[k].tag := best;
        endif;

        -- reference: the nearest older store slot of the set, else the
        -- youngest answered store of the set that does not issue now
        rfound := false;
        if d1[k].expect.valid then
          for i: index_t do
            if i < m & sq[i].stage = ANSWERED & sq[i].hasset & sq[i].ssid = d1[k].expect.ssid
               & !issued(i, u) then
              rfound := true;
              rbest := sq[i].tag;
            endif;
          endfor;
          for q: slot_t do
            if q < k & d1[q].valid & d1[q].store & d1[q].expect.valid
               & d1[q].expect.ssid = d1[k].expect.ssid then
              rfound := true;
              rbest := d1[q].tag;
            endif;
          endfor;
        endif;
        if rfound != found then error "answer wait differs from the youngest store"; endif;
        if found & rbest != best then error "answer names a store that is not the youngest"; endif;
      endif;
    endfor;
  endif;

  -- TRACKER: ISSUES, SQUASH, FLUSH, ENTRY OF THE D1 STORES
  if iss0 then
    ix := it0 % SQ;
    if trk[ix].tracked & trk[ix].tag = it0 then clear_track(ix); endif;
  endif;
  if iss1 then
    ix := it1 % SQ;
    if trk[ix].tracked & trk[ix].tag = it1 then clear_track(ix); endif;
  endif;
  if fl then
    for i: index_t do clear_track(i); endfor;
    tail.set := false;
    undefine tail.tag;
  elsif sqz then
    if tail.set then
      count := tdist(tadd(tail.tag, 1), f);
      if count > SQ then error "squash of more than SQ stores"; endif;
      for i: index_t do
        if trk[i].tracked & tdist(trk[i].tag, f) < count then clear_track(i); endif;
      endfor;
    endif;
    tail.set := true;
    tail.tag := tsub(f, 1);
  endif;
  if d1v & !kill then
    for k: slot_t do
      if d1[k].valid & d1[k].store then
        ix := d1[k].tag % SQ;
        if trk[ix].tracked then error "tracker entry still holds a store"; endif;
        trk[ix].tracked := true;
        trk[ix].tag := d1[k].tag;
        trk[ix].hasset := d1[k].expect.valid;
        if d1[k].expect.valid then trk[ix].ssid := d1[k].expect.ssid; endif;
        tail.set := true;
        tail.tag := d1[k].tag;
      endif;
    endfor;
  endif;

  -- the answer register names a tracked older store of the set
  for k: slot_t do
    if d2[k].wait then
      ix := d2[k].tag % SQ;
      if !(trk[ix].tracked & trk[ix].tag = d2[k].tag) then
        error "answer names a store that is not tracked in the answer cycle";
      endif;
      if !(trk[ix].hasset & trk[ix].ssid = d1[k].expect.ssid) then
        error "answer names a store of another set";
      endif;
      if d1[k].store & !(tdist(d1[k].tag, d2[k].tag) >= 1 & tdist(d1[k].tag, d2[k].tag) <= SQ) then
        error "answer names a store that is not older";
      endif;
    endif;
  endfor;

  -- CORE: STORES IN FLIGHT
  nm := 0;
  for i: index_t do
    if i < m & !issued(i, u) & !squashed(i, q) then
      tmp[nm] := sq[i];
      tmp[nm].stage := ANSWERED;
      nm := nm + 1;
    endif;
  endfor;
  for i: index_t do
    if i < nm then sq[i] := tmp[i]; else clear_store(i); endif;
  endfor;
  m := nm;
  if fl then anytag := true; endif;
  if sqz then ntag := f; anytag := false; endif;

  -- D0: GROUP ACCEPTED, READ AT THE END OF THE CYCLE
  -- A word written in the cycle of the read comes back old, and the bypass
  -- of the next cycle replaces it.
  mm := mem;
  if wr.en then apply_write(mm, wr); endif;
  nd1v := g > 0;
  nd1set := en & !sw;
  for k: slot_t do
    kind := (k = 0 ? ka : kb);
    undefine nd1[k];
    nd1[k].valid := kind > 0;
    if kind > 0 then
      nd1[k].store := kind > 2;
      nd1[k].entry := eidx(kind > 2, (kind - 1) % 2);
      for l: lane_t do
        nd1[k].rd[l] := mem[wordof(nd1[k].entry) * LANES + l];
      endfor;
      nd1[k].expect.valid := nd1set & mm[nd1[k].entry].valid;
      if nd1[k].expect.valid then
        nd1[k].expect.ssid := mm[nd1[k].entry].ssid;
      endif;
      if kind > 2 then
        anytag := false;
        nd1[k].tag := ntag;
        sq[m].tag := ntag;
        sq[m].stage := AT_D1;
        sq[m].hasset := nd1[k].expect.valid;
        if nd1[k].expect.valid then sq[m].ssid := nd1[k].expect.ssid; endif;
        m := m + 1;
        ntag := tadd(ntag, 1);
      endif;
    endif;
  endfor;
  d1v := nd1v;
  d1 := nd1;
  if nd1v then d1set := nd1set; else undefine d1set; endif;

  -- TRAINING PIPELINE
  -- Every word read takes the newest write to the same word up to the merge.
  for i: 0..2 do
    if tp[i].busy then
      if tp[i].age = 1 then
        if wr.en & wr.word = wordof(eidx(false, tp[i].v.l)) then tp[i].rl := wr.data; endif;
        for l: lane_t do
          tp[i].rs[l] := mem[wordof(eidx(true, tp[i].v.s)) * LANES + l];
        endfor;
        if wr.en & wr.word = wordof(eidx(true, tp[i].v.s)) then tp[i].rs := wr.data; endif;
      elsif tp[i].age = 2 then
        if wr.en & wr.word = wordof(eidx(false, tp[i].v.l)) then tp[i].rl := wr.data; endif;
        if wr.en & wr.word = wordof(eidx(true, tp[i].v.s)) then tp[i].rs := wr.data; endif;
        for l: lane_t do
          mm[wordof(eidx(false, tp[i].v.l)) * LANES + l] := tp[i].rl[l];
        endfor;
        for l: lane_t do
          mm[wordof(eidx(true, tp[i].v.s)) * LANES + l] := tp[i].rs[l];
        endfor;
        merge(mm, tp[i].v, tp[i].w1, tp[i].w2);
        undefine tp[i].rl;
        undefine tp[i].rs;
      endif;
      if tp[i].age = 4 then clear_train(tp[i]); else tp[i].age := tp[i].age + 1; endif;
    endif;
  endfor;

  -- start of the oldest queued violation, two cycles after the previous one
  if starting then
    nv := vq[0];
    for i: 0..VQ - 2 do vq[i] := vq[i + 1]; endfor;
    undefine vq[VQ - 1];
    vqn := vqn - 1;
    found := false;
    for i: 0..2 do
      if !tp[i].busy & !found then
        found := true;
        tp[i].busy := true;
        tp[i].age := 1;
        tp[i].v := nv;
        for l: lane_t do
          tp[i].rl[l] := mem[wordof(eidx(false, nv.l)) * LANES + l];
        endfor;
        if wr.en & wr.word = wordof(eidx(false, nv.l)) then tp[i].rl := wr.data; endif;
        merge(ref, nv, tp[i].x1, tp[i].x2);
        if tp[i].x1.en then apply_write(ref, tp[i].x1); endif;
        if tp[i].x2.en then apply_write(ref, tp[i].x2); endif;
      endif;
    endfor;
    if !found then error "training pipeline overflow"; endif;
  endif;

  -- violation port, dropped while ENABLE is 0
  if x >= 1 & x <= 3 & en then
    nv.l := (x = 1 ? 0 : 1);
    nv.s := (x = 3 ? 1 : 0);
    vq[vqn] := nv;
    vqn := vqn + 1;
  endif;
  vready := vqn < VQ;

  -- SWEEP
  if sw then
    for l: lane_t do
      ref[wr.word * LANES + l].valid := false;
      undefine ref[wr.word * LANES + l].ssid;
    endfor;
    if swp = WORDS - 1 then
      run := false;
      undefine swp;
    else
      swp := swp + 1;
    endif;
  endif;
  if pend0 & !tbusy then
    pend := false;
    run := true;
    swp := 0;
  endif;
  if x = 5 & !pend0 & !run0 then pend := true; endif;

  -- REGISTERS
  if x = 4 then en := !en; endif;
  if wr.en then apply_write(mem, wr); endif;
  byp := wr;
  for x: entry_ix_t do norm_entry(mem[x]); norm_entry(ref[x]); endfor;
  normalize();
end;

-- The tracking run holds the table still and drives stores, issues,
-- squashes, flushes and ENABLE. The training run drives violations, sweeps,
-- ENABLE and single lookups, with at most one store in flight.
ruleset g: 0..22; u: 0..5; q: 0..5; e: 0..1 do
  rule "tracking cycle"
    part = TRACKING & (e = 0 | (u = 0 & q = 0)) & legal(g, u, q, 4 * e)
  ==>
  begin
    cycle(g, u, q, 4 * e);
  end;
end;

-- The training run dispatches nothing, a load of either PC, a store of PC 0,
-- or both of PC 0, and a store issues in its answer cycle.
function train_group(g: 0..4): 0..22;
begin
  if g = 4 then return 9; endif;
  if g > 0 then return g + 1; endif;
  return 0;
end;

function first_issue(): 0..1;
begin
  if m > 0 then
    if sq[0].stage = ANSWERED then return 1; endif;
  endif;
  return 0;
end;

ruleset g: 0..4; x: 0..5 do
  rule "training cycle"
    part = TRAINING & legal(train_group(g), first_issue(), 0, x)
  ==>
  begin
    cycle(train_group(g), first_issue(), 0, x);
  end;
end;

-- PROPERTIES
invariant "tracker equals the core's answered stores"
  forall x: index_t do
    (trk[x].tracked ->
      exists i: index_t do
        i < m & sq[i].stage = ANSWERED & sq[i].tag = trk[x].tag
        & sq[i].hasset = trk[x].hasset & (sq[i].hasset -> sq[i].ssid = trk[x].ssid)
      endexists)
  endforall
  & forall i: index_t do
    (i < m & sq[i].stage = ANSWERED) ->
      (trk[sq[i].tag % SQ].tracked & trk[sq[i].tag % SQ].tag = sq[i].tag)
  endforall;

invariant "tracked stores lie within SQ below the tail"
  forall x: index_t do
    trk[x].tracked -> (tail.set & tdist(tail.tag, trk[x].tag) < SQ)
  endforall;

invariant "table settles to the merge rule"
  (forall i: 0..2 do !tp[i].busy endforall & !run) ->
    forall x: entry_ix_t do
      mem[x].valid = ref[x].valid & (mem[x].valid -> mem[x].ssid = ref[x].ssid)
    endforall;
