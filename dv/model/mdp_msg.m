-- SIZES
const
  SLOTS: 2;
  ISSUE: 2;
  SQ: 3;                -- store-queue entries, tags {wrap, index} counted modulo 2 * SQ
  NTAG: 6;
  WIN: 4;               -- operations in flight in the core
  NPC: 2;
  NSET: 2;
  NENTRY: 4;            -- load PCs 0 and 1, then store PCs 0 and 1

type
  tag_t: 0..NTAG - 1;
  index_t: 0..SQ - 1;
  pc_t: 0..NPC - 1;
  ssid_t: 0..NSET - 1;
  slot_t: 0..SLOTS - 1;
  win_t: 0..WIN - 1;
  count_t: 0..WIN;

  entry_t: record
    valid: boolean;
    ssid: ssid_t;
  end;

  -- core
  state_t: enum { PEND, WAITING, FREE, DONE };
  stage_t: enum { AT_D0, AT_D1, AT_D2 };
  op_t: record
    st: state_t;
    store: boolean;
    pc: pc_t;
    tag: tag_t;         -- stores only
    wt: tag_t;          -- WAITING only
    pos: stage_t;       -- PEND only
    slot: slot_t;       -- PEND only
    hasset: boolean;    -- set the block looked the operation up with
    ssid: ssid_t;
    trk: boolean;       -- store entered the tracker since the last reset or flush
  end;
  phase_t: enum { ISS, SQUASH, DISPATCH };

  -- ports
  issue_t: record
    valid: boolean;
    tag: tag_t;
  end;
  req_slot_t: record
    valid: boolean;
    store: boolean;
    pc: pc_t;
    tag: tag_t;
  end;
  vio_t: record
    valid: boolean;
    l: pc_t;
    s: pc_t;
  end;

  -- block
  mode_t: enum { RUN, RST, WAKE };
  d1_slot_t: record
    valid: boolean;
    store: boolean;
    tag: tag_t;
    hasset: boolean;
    ssid: ssid_t;
  end;
  d2_slot_t: record
    valid: boolean;
    wait: boolean;
    tag: tag_t;
  end;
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

var
  -- CORE
  win: array [win_t] of op_t;
  n: count_t;
  ntag: tag_t;
  anytag: boolean;      -- no store since a flush
  vrep: vio_t;
  ph: phase_t;
  nissue: 0..ISSUE;
  last: win_t;          -- issues of a cycle are taken in window order
  sqreq: count_t;       -- squash point forced by a violation
  exp1: boolean;        -- group in D1 expects an answer
  exp2: boolean;        -- answer due in this cycle

  -- PORT INPUTS OF THE CYCLE
  in_iss: array [0..ISSUE - 1] of issue_t;
  in_sq: issue_t;
  in_fl: boolean;
  in_d0: array [slot_t] of req_slot_t;
  in_d0v: boolean;

  -- BLOCK
  mode: mode_t;
  ssit: array [0..NENTRY - 1] of entry_t;
  d1v: boolean;
  d1: array [slot_t] of d1_slot_t;
  d2v: boolean;
  d2: array [slot_t] of d2_slot_t;
  trk: array [index_t] of track_t;
  tail: tail_t;

-- TAG ORDER
function tdist(a: tag_t; b: tag_t): 0..NTAG - 1;
begin
  return (a + NTAG - b) % NTAG;
end;

function tnext(a: tag_t): tag_t;
begin
  return (a + 1) % NTAG;
end;

function tprev(a: tag_t): tag_t;
begin
  return (a + NTAG - 1) % NTAG;
end;

-- ADDRESSES
-- Load PC 0 overlaps store PC 0, load PC 1 overlaps both store PCs.
function overlap(l: pc_t; s: pc_t): boolean;
begin
  return l = 1 | s = 0;
end;

function eidx(store: boolean; pc: pc_t): 0..NENTRY - 1;
begin
  if store then return 2 + pc; else return pc; endif;
end;

-- TRAINING, MERGE RULE
procedure train(l: pc_t; s: pc_t);
var el: entry_t; es: entry_t;
begin
  el := ssit[eidx(false, l)];
  es := ssit[eidx(true, s)];
  if !el.valid & !es.valid then
    ssit[eidx(false, l)].valid := true;
    ssit[eidx(false, l)].ssid := l;
    ssit[eidx(true, s)].valid := true;
    ssit[eidx(true, s)].ssid := l;
  elsif el.valid & !es.valid then
    ssit[eidx(true, s)] := el;
  elsif !el.valid & es.valid then
    ssit[eidx(false, l)] := es;
  elsif el.ssid > es.ssid then
    ssit[eidx(false, l)].ssid := es.ssid;
  elsif es.ssid > el.ssid then
    ssit[eidx(true, s)].ssid := el.ssid;
  endif;
end;

-- CLEARS
procedure clear_op(var o: op_t);
begin
  undefine o;
end;

procedure clear_inputs();
begin
  for k: 0..ISSUE - 1 do
    in_iss[k].valid := false;
    undefine in_iss[k].tag;
  endfor;
  in_sq.valid := false;
  undefine in_sq.tag;
  in_fl := false;
  in_d0v := false;
  for k: slot_t do
    in_d0[k].valid := false;
    undefine in_d0[k].store;
    undefine in_d0[k].pc;
    undefine in_d0[k].tag;
  endfor;
end;

procedure clear_d1();
begin
  d1v := false;
  for k: slot_t do
    d1[k].valid := false;
    undefine d1[k].store;
    undefine d1[k].tag;
    undefine d1[k].hasset;
    undefine d1[k].ssid;
  endfor;
end;

procedure clear_d2();
begin
  d2v := false;
  for k: slot_t do
    d2[k].valid := false;
    d2[k].wait := false;
    d2[k].tag := 0;
  endfor;
end;

procedure clear_track(i: index_t);
begin
  trk[i].tracked := false;
  undefine trk[i].tag;
  undefine trk[i].hasset;
  undefine trk[i].ssid;
end;

procedure clear_block();
begin
  for e: 0..NENTRY - 1 do
    ssit[e].valid := false;
    undefine ssit[e].ssid;
  endfor;
  clear_d1();
  clear_d2();
  for i: index_t do clear_track(i); endfor;
  tail.set := false;
  undefine tail.tag;
end;

-- BLOCK: D1 LOOKUP
-- Rule 1, the nearest older store slot of the set, then rule 2, the youngest
-- tracked store of the set that does not issue in this cycle.
procedure lookup();
var found: boolean; best: tag_t; hit: boolean;
begin
  for k: slot_t do
    if d1[k].valid then
      d2[k].valid := true;
      found := false;
      if d1[k].hasset then
        for j: slot_t do
          if j < k & d1[j].valid & d1[j].store & d1[j].hasset & d1[j].ssid = d1[k].ssid then
            found := true;
            best := d1[j].tag;
          endif;
        endfor;
        if !found & tail.set then
          for i: index_t do
            hit := false;
            for p: 0..ISSUE - 1 do
              if in_iss[p].valid & trk[i].tracked & in_iss[p].tag = trk[i].tag then
                hit := true;
              endif;
            endfor;
            if trk[i].tracked & !hit & trk[i].hasset & trk[i].ssid = d1[k].ssid then
              if !found | tdist(tail.tag, trk[i].tag) < tdist(tail.tag, best) then
                found := true;
                best := trk[i].tag;
              endif;
            endif;
          endfor;
        endif;
      endif;
      if found then
        d2[k].wait := true;
        d2[k].tag := best;
      endif;
    endif;
  endfor;
end;

-- BLOCK: CYCLE
procedure block_cycle();
var kill: boolean; count: 0..NTAG - 1; ix: index_t;
begin
  if mode = RST then
    mode := WAKE;
    return;
  endif;

  -- answer of the group in D1
  kill := in_sq.valid | in_fl;
  clear_d2();
  if d1v & !kill then
    d2v := true;
    lookup();
  endif;

  -- issues
  for p: 0..ISSUE - 1 do
    if in_iss[p].valid then
      ix := in_iss[p].tag % SQ;
      if trk[ix].tracked & trk[ix].tag = in_iss[p].tag then
        clear_track(ix);
      endif;
    endif;
  endfor;

  -- squash and flush
  if in_fl then
    for i: index_t do clear_track(i); endfor;
    tail.set := false;
    undefine tail.tag;
  elsif in_sq.valid then
    if tail.set then
      count := tdist(tnext(tail.tag), in_sq.tag);
      if count > SQ then error "squash of more than SQ stores"; endif;
      for i: index_t do
        if trk[i].tracked & tdist(trk[i].tag, in_sq.tag) < count then
          clear_track(i);
        endif;
      endfor;
    endif;
    tail.set := true;
    tail.tag := tprev(in_sq.tag);
  endif;

  -- stores of the D1 group enter
  if d1v & !kill then
    for k: slot_t do
      if d1[k].valid & d1[k].store then
        if tail.set & d1[k].tag != tnext(tail.tag) then
          error "store tag not consecutive";
        endif;
        ix := d1[k].tag % SQ;
        if trk[ix].tracked then error "tracker entry still holds a store"; endif;
        trk[ix].tracked := true;
        trk[ix].tag := d1[k].tag;
        trk[ix].hasset := d1[k].hasset;
        if d1[k].hasset then trk[ix].ssid := d1[k].ssid; endif;
        tail.set := true;
        tail.tag := d1[k].tag;
      endif;
    endfor;
  endif;

  -- D0 group reads the table
  clear_d1();
  if mode = RUN & in_d0v then
    d1v := true;
    for k: slot_t do
      if in_d0[k].valid then
        d1[k].valid := true;
        d1[k].store := in_d0[k].store;
        if in_d0[k].store then d1[k].tag := in_d0[k].tag; endif;
        d1[k].hasset := ssit[eidx(in_d0[k].store, in_d0[k].pc)].valid;
        if d1[k].hasset then
          d1[k].ssid := ssit[eidx(in_d0[k].store, in_d0[k].pc)].ssid;
        endif;
      endif;
    endfor;
  endif;

  -- violation port
  if mode = RUN & vrep.valid then
    train(vrep.l, vrep.s);
    vrep.valid := false;
    undefine vrep.l;
    undefine vrep.s;
  endif;

  mode := RUN;
end;

-- CORE: END OF CYCLE
procedure core_cycle(was_run: boolean);
var m: count_t;
begin
  for i: win_t do
    if i < n & win[i].st = PEND then
      if win[i].pos = AT_D1 then
        if was_run & win[i].store then win[i].trk := true; endif;
        win[i].pos := AT_D2;
      elsif win[i].pos = AT_D0 then
        win[i].pos := AT_D1;
      endif;
    endif;
  endfor;
  exp2 := exp1;
  exp1 := in_d0v;

  -- commit
  m := 0;
  while m < n & win[m].st = DONE do m := m + 1; endwhile;
  if m > 0 then
    for i: win_t do
      if i + m < n then win[i] := win[i + m]; endif;
    endfor;
    for i: win_t do
      if i >= n - m & i < n then clear_op(win[i]); endif;
    endfor;
    n := n - m;
  endif;
end;

-- REFERENCE ANSWER
-- Youngest older store of the set that has not issued and is tracked.
function ref_answer(i: win_t): count_t;
var r: count_t;
begin
  r := WIN;
  if win[i].hasset then
    for j: win_t do
      if j < i & win[j].store & win[j].st != DONE & win[j].trk
         & win[j].hasset & win[j].ssid = win[i].ssid then
        r := j;
      endif;
    endfor;
  endif;
  return r;
end;

-- ANSWER
procedure answer();
var r: count_t; k: slot_t; ix: index_t;
begin
  if d2v != exp2 then
    if d2v then error "answer not expected"; else error "answer lost"; endif;
  endif;
  for i: win_t do
    if i < n & win[i].st = PEND & win[i].pos = AT_D2 then
      k := win[i].slot;
      if !d2[k].valid then error "answer slot not valid"; endif;
      r := ref_answer(i);

      -- ownership
      if d2[k].wait then
        ix := d2[k].tag % SQ;
        if !(trk[ix].tracked & trk[ix].tag = d2[k].tag) then
          error "answer names an untracked store";
        endif;
        if !(trk[ix].hasset & win[i].hasset & trk[ix].ssid = win[i].ssid) then
          error "answer names a store of another set";
        endif;
        if win[i].store & (tdist(win[i].tag, d2[k].tag) = 0 | tdist(win[i].tag, d2[k].tag) > SQ) then
          error "answer names a store that is not older";
        endif;
      endif;

      -- order
      if (r = WIN) = d2[k].wait then error "answer wait differs from the youngest store"; endif;
      if r < WIN then
        if win[r].tag != d2[k].tag then error "answer names a store that is not the youngest"; endif;
        win[i].st := WAITING;
        win[i].wt := d2[k].tag;
      else
        win[i].st := FREE;
      endif;
      undefine win[i].pos;
      undefine win[i].slot;
      if !win[i].store then
        undefine win[i].hasset;
        undefine win[i].ssid;
      endif;
    endif;
  endfor;
end;

-- Every tag is turned so that the next store tag is 0. Tag order only depends
-- on differences, so this folds states that differ by a rotation of tags.
function rot(a: tag_t; r: tag_t): tag_t;
begin
  return (a + NTAG - r) % NTAG;
end;

procedure normalize();
var r: tag_t; old: array [index_t] of track_t;
begin
  r := ntag;
  if r = 0 then return; endif;
  for i: win_t do
    if i < n then
      if win[i].store then win[i].tag := rot(win[i].tag, r); endif;
      if win[i].st = WAITING then win[i].wt := rot(win[i].wt, r); endif;
    endif;
  endfor;
  old := trk;
  for i: index_t do
    trk[rot(i, r) % SQ] := old[i];
    if old[i].tracked then trk[rot(i, r) % SQ].tag := rot(old[i].tag, r); endif;
  endfor;
  if tail.set then tail.tag := rot(tail.tag, r); endif;
  for k: slot_t do
    if d1[k].valid & d1[k].store then d1[k].tag := rot(d1[k].tag, r); endif;
    if d2[k].wait then d2[k].tag := rot(d2[k].tag, r); endif;
  endfor;
  ntag := 0;
end;

procedure tick();
var was_run: boolean;
begin
  was_run := mode = RUN;
  block_cycle();
  core_cycle(was_run);
  normalize();
  clear_inputs();
  nissue := 0;
  last := 0;
  sqreq := WIN;
  answer();
  ph := ISS;
end;

startstate "reset"
begin
  for i: win_t do clear_op(win[i]); endfor;
  n := 0;
  ntag := 0;
  anytag := true;
  vrep.valid := false;
  undefine vrep.l;
  undefine vrep.s;
  ph := ISS;
  nissue := 0;
  last := 0;
  sqreq := WIN;
  exp1 := false;
  exp2 := false;
  clear_inputs();
  clear_block();
  mode := RUN;
end;

-- RESET OF THE BLOCK ALONE
-- Asserted at the start of a cycle, after its answer, so the group in D1 is
-- lost and no group is accepted.
rule "reset"
  ph = ISS & nissue = 0 & mode = RUN
==>
begin
  clear_block();
  mode := RST;
  exp1 := false;
  exp2 := false;
  for i: win_t do
    if i < n then
      if win[i].st = PEND then
        win[i].st := FREE;
        undefine win[i].pos;
        undefine win[i].slot;
      endif;
      if win[i].store then
        win[i].trk := false;
      endif;
      if !win[i].store | win[i].st = DONE then
        undefine win[i].hasset;
        undefine win[i].ssid;
      endif;
    endif;
  endfor;
  ph := ISS;
end;

-- ISSUE
ruleset i: win_t do
  rule "issue"
    ph = ISS & i < n & win[i].st = FREE & nissue < ISSUE & i >= last
  ==>
  begin
    win[i].st := DONE;
    if win[i].store then
      in_iss[nissue].valid := true;
      in_iss[nissue].tag := win[i].tag;

      -- issue broadcast
      for j: win_t do
        if j < n & win[j].st = WAITING & win[j].wt = win[i].tag then
          win[j].st := FREE;
          undefine win[j].wt;
        endif;
      endfor;

      -- violation: a younger overlapping load has already read memory
      for j: win_t do
        if j > i & j < n & !win[j].store & win[j].st = DONE & overlap(win[j].pc, win[i].pc) then
          if j < sqreq then
            sqreq := j;
            if !vrep.valid then
              vrep.valid := true;
              vrep.l := win[j].pc;
              vrep.s := win[i].pc;
            endif;
          endif;
        endif;
      endfor;
      undefine win[i].pc;
      undefine win[i].hasset;
      undefine win[i].ssid;
      win[i].trk := false;
    endif;
    nissue := nissue + 1;
    last := i;
  end;
end;

rule "issue done"
  ph = ISS
==>
begin
  nissue := 0;
  last := 0;
  ph := SQUASH;
end;

-- SQUASH AND FLUSH
procedure squash_at(p: count_t);
var f: tag_t; found: boolean;
begin
  found := false;
  for j: win_t do
    if j >= p & j < n & win[j].store & !found then
      found := true;
      f := win[j].tag;
    endif;
  endfor;
  if !found then f := ntag; endif;
  in_sq.valid := true;
  in_sq.tag := f;
  ntag := f;
  anytag := false;
  for j: win_t do
    if j >= p & j < n then clear_op(win[j]); endif;
  endfor;
  n := p;
  exp1 := false;
  sqreq := WIN;
  ph := DISPATCH;
end;

-- A squash comes from an executed operation, so it is older than the group in D1.
function squash_ok(p: count_t): boolean;
begin
  for j: win_t do
    if j < n & win[j].st = PEND & win[j].pos = AT_D1 & j < p then return false; endif;
  endfor;
  return p <= n;
end;

rule "no squash"
  ph = SQUASH & sqreq = WIN
==>
begin
  ph := DISPATCH;
end;

rule "violation squash"
  ph = SQUASH & sqreq < WIN
==>
begin
  if !squash_ok(sqreq) then error "violating load younger than D1 group"; endif;
  squash_at(sqreq);
end;

ruleset p: count_t do
  rule "branch squash"
    ph = SQUASH & sqreq = WIN & squash_ok(p)
  ==>
  begin
    squash_at(p);
  end;
end;

rule "flush"
  ph = SQUASH
==>
begin
  in_fl := true;
  for j: win_t do clear_op(win[j]); endfor;
  n := 0;
  anytag := true;
  exp1 := false;
  sqreq := WIN;
  ph := DISPATCH;
end;

-- DISPATCH AND CLOCK EDGE
-- Kinds: 0 empty, 1 and 2 loads of PC 0 and 1, 3 and 4 stores of PC 0 and 1.
function stores_in_flight(): count_t;
var c: count_t;
begin
  c := 0;
  for j: win_t do
    if j < n & win[j].store then c := c + 1; endif;
  endfor;
  return c;
end;

rule "no dispatch"
  ph = DISPATCH
==>
begin
  tick();
end;

ruleset a: 1..4; b: 0..4 do
  rule "dispatch"
    ph = DISPATCH & mode = RUN
    & n + (b > 0 ? 2 : 1) <= WIN
    & stores_in_flight() + (a > 2 ? 1 : 0) + (b > 2 ? 1 : 0) <= SQ
  ==>
  var kind: 0..4;
  begin
    if a > 2 | b > 2 then anytag := false; endif;
    in_d0v := true;
    for k: slot_t do
      kind := (k = 0 ? a : b);
      if kind > 0 then
        in_d0[k].valid := true;
        in_d0[k].store := kind > 2;
        in_d0[k].pc := (kind - 1) % 2;
        win[n].st := PEND;
        win[n].pos := AT_D0;
        win[n].slot := k;
        win[n].store := kind > 2;
        win[n].pc := (kind - 1) % 2;
        win[n].trk := false;
        win[n].hasset := ssit[eidx(kind > 2, (kind - 1) % 2)].valid;
        if win[n].hasset then
          win[n].ssid := ssit[eidx(kind > 2, (kind - 1) % 2)].ssid;
        endif;
        if kind > 2 then
          in_d0[k].tag := ntag;
          win[n].tag := ntag;
          ntag := tnext(ntag);
        endif;
        n := n + 1;
      endif;
    endfor;
    tick();
  end;
end;

-- PROPERTIES
-- Data: between cycles the tracker holds exactly the unissued stores of the
-- core that entered it since the last reset or flush.
invariant "tracker equals the core's tracked stores"
  (ph != ISS | nissue > 0) |
  forall x: index_t do
    (trk[x].tracked ->
      exists j: win_t do
        j < n & win[j].store & win[j].st != DONE & win[j].trk & win[j].tag = trk[x].tag
        & win[j].hasset = trk[x].hasset
        & (win[j].hasset -> win[j].ssid = trk[x].ssid)
      endexists)
  endforall
  & forall j: win_t do
    (j < n & win[j].store & win[j].st != DONE & win[j].trk) ->
      (trk[win[j].tag % SQ].tracked & trk[win[j].tag % SQ].tag = win[j].tag)
  endforall;

invariant "tracked stores lie within SQ below the tail"
  (ph != ISS | nissue > 0) |
  forall x: index_t do
    trk[x].tracked -> (tail.set & tdist(tail.tag, trk[x].tag) < SQ)
  endforall;

-- Deadlock: every wait names an older store that the core still has to issue,
-- so the oldest unissued operation is never blocked.
invariant "wait names an older unissued store"
  forall i: win_t do
    (i < n & win[i].st = WAITING) ->
      exists j: win_t do
        j < i & win[j].store & win[j].st != DONE & win[j].tag = win[i].wt
      endexists
  endforall;

invariant "oldest unissued operation can proceed"
  forall i: win_t do
    (i < n & win[i].st = WAITING) ->
      exists j: win_t do j < i & win[j].st != DONE endexists
  endforall;

invariant "operation without answer has a group in flight"
  (ph != ISS | nissue > 0) |
  forall i: win_t do
    (i < n & win[i].st = PEND) ->
      (win[i].pos = AT_D1 & exp1 & d1v & d1[win[i].slot].valid)
  endforall;

