-- =============================================================================
-- ick_fab_reorder_pipeline.m : reorder unit pipeline model
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================
const
  NSRC   : 2;
  WIN    : 4;
  MODN   : 16;
  HALF   : 8;
  NBANK  : 4;
  SDEPTH : 2;
  OQ     : 2;
  FLUSHES : 1;

  -- Run bounds
  ARRIVALS : 4;
  STALLS   : 1;

  -- Environment switches, 1 to include
  SENT_COUNTS : 0;
  FLOW_DOWN   : 0;

  -- Rumur proves liveness in one thread after the search, far slower than
  -- the search itself, so the drain property is switched off by default.
  DRAIN : 0;

type
  src_t   : scalarset(NSRC);
  seq_t   : 0..MODN-1;
  slot_t  : 0..WIN-1;
  bank_t  : 0..NBANK-1;
  lane_t  : 0..1;
  head_t  : 0..3;
  sidx_t  : 0..SDEPTH-1;
  qidx_t  : 0..OQ-1;

  -- A cell carries its own number as payload, so a wrong slot, a stale RAM
  -- word or a missing forward shows up as a payload mismatch on the lanes.
  cell_t : record
    v : boolean;
    s : src_t;
    n : seq_t;
  end;

  read_t : record
    v     : boolean;
    s     : src_t;
    n     : seq_t;
    fwd   : boolean;
    fdata : seq_t;
  end;

  entry_t : record
    s : src_t;
    d : seq_t;
  end;

  stash_t : record
    cnt : 0..SDEPTH;
    e   : array[sidx_t] of entry_t;
  end;

  pair_t : record
    c : array[lane_t] of cell_t;
  end;

  event_t : record
    v : boolean;
    s : src_t;
  end;

  sent_t : record
    v : boolean;
    s : src_t;
    n : seq_t;
  end;

-- =============================================================================
-- State
-- =============================================================================
var
  -- Sender, credit scheduler and consumer
  freed   : array[src_t] of seq_t;
  up      : array[src_t] of boolean;

  -- Window state
  expected : array[src_t] of seq_t;
  occ      : array[src_t] of array[slot_t] of boolean;
  stored   : array[src_t] of 0..WIN;
  known    : array[src_t] of seq_t;
  armed    : array[src_t] of boolean;
  mark     : array[src_t] of seq_t;
  expired  : array[src_t] of boolean;

  -- Pipeline registers
  head     : array[src_t] of array[head_t] of boolean;
  pick     : array[lane_t] of cell_t;
  rd       : array[lane_t] of read_t;
  rdata    : array[bank_t] of seq_t;
  ram      : array[bank_t] of array[src_t] of seq_t;
  stash    : array[bank_t] of stash_t;
  oq       : array[qidx_t] of pair_t;
  oqn      : 0..OQ;
  ardy     : boolean;
  pptr     : src_t;
  kptr     : src_t;
  kcand    : event_t;
  kev      : event_t;
  fev      : event_t;
  flushes  : 0..FLUSHES;
  arrivals : 0..ARRIVALS;
  stalls   : 0..STALLS;
  flushr   : event_t;
  sentr    : sent_t;

-- =============================================================================
-- Modular arithmetic
-- =============================================================================
function diff(a : seq_t; b : seq_t) : seq_t;
begin
  return (a + MODN - b) % MODN;
end;

function newer(a : seq_t; b : seq_t) : boolean;
begin
  return diff(a, b) >= 1 & diff(a, b) <= HALF;
end;

function inc(a : seq_t; k : 0..2) : seq_t;
begin
  return (a + k) % MODN;
end;

-- Arrival choice: offset WIN is none, otherwise a number from expected to
-- expected + WIN - 1 that lies within the credits (older than freed + WIN)
-- and whose slot is free, so the fabric may lose and reorder cells. Repeats
-- and stale cells are left out because stage A drops them and they change no
-- state.
function opt_ok(s : src_t; j : 0..WIN) : boolean;
begin
  if j = WIN then return true; endif;
  return diff((freed[s] + WIN) % MODN, expected[s]) > j & !occ[s][(expected[s] + j) % WIN];
end;

function opt_bank(s : src_t; j : 0..WIN) : bank_t;
begin
  return (expected[s] + j) % NBANK;
end;

-- Lane 1 alone is classified as lane 0 alone, and a second arrival of one
-- slot on lane 1 is a DUPLICATE that changes no state, so both are left out.
-- Two arrivals in different banks give the same successor in either lane
-- order, so only one order is taken.
function opt_pair(s0 : src_t; j0 : 0..WIN; s1 : src_t; j1 : 0..WIN) : boolean;
begin
  if j0 = WIN then return j1 = WIN & s0 = s1; endif;
  if j1 = WIN then return s0 = s1; endif;
  if s0 = s1 then return j0 < j1; endif;
  return opt_bank(s0, j0) = opt_bank(s1, j1) | j0 <= j1;
end;

-- The unit only ever compares numbers of one source with each other, by
-- difference, by slot and by bank. Moving every number of a source by a
-- multiple of WIN is therefore a symmetry, and the state is kept with freed
-- in the first block to cut the state space.
function down(a : seq_t; k : seq_t) : seq_t;
begin
  return (a + MODN - k) % MODN;
end;

procedure normalize(s : src_t);
var k : seq_t;
begin
  k := freed[s] - (freed[s] % WIN);
  if k != 0 then
    freed[s] := down(freed[s], k);
    expected[s] := down(expected[s], k);
    known[s] := down(known[s], k);
    if !isundefined(mark[s]) then mark[s] := down(mark[s], k); endif;
    if sentr.v then
      if sentr.s = s then sentr.n := down(sentr.n, k); endif;
    endif;
    for l : lane_t do
      if pick[l].v then
        if pick[l].s = s then pick[l].n := down(pick[l].n, k); endif;
      endif;
      if rd[l].v then
        if rd[l].s = s then
          if !isundefined(rdata[rd[l].n % NBANK]) then
            rdata[rd[l].n % NBANK] := down(rdata[rd[l].n % NBANK], k);
          endif;
          rd[l].n := down(rd[l].n, k);
          if rd[l].fwd then rd[l].fdata := down(rd[l].fdata, k); endif;
        endif;
      endif;
    endfor;
    for b : bank_t do
      if !isundefined(ram[b][s]) then ram[b][s] := down(ram[b][s], k); endif;
      for e : sidx_t do
        if e < stash[b].cnt then
          if stash[b].e[e].s = s then
            stash[b].e[e].d := down(stash[b].e[e].d, k);
          endif;
        endif;
      endfor;
    endfor;
    for q : qidx_t do
      for l : lane_t do
        if oq[q].c[l].v then
          if oq[q].c[l].s = s then oq[q].c[l].n := down(oq[q].c[l].n, k); endif;
        endif;
      endfor;
    endfor;
  endif;
end;

-- =============================================================================
-- Start state
-- =============================================================================
ruleset first : src_t do
startstate "reset"
begin
  for s : src_t do
    freed[s] := 0;
    up[s] := true;
    expected[s] := 0;
    stored[s] := 0;
    known[s] := 0;
    armed[s] := false;
    undefine mark[s];
    expired[s] := false;
    for i : slot_t do
      occ[s][i] := false;
    endfor;
    for i : head_t do
      head[s][i] := false;
    endfor;
  endfor;
  for l : lane_t do
    pick[l].v := false;
    undefine pick[l].s;
    undefine pick[l].n;
    rd[l].v := false;
    undefine rd[l].s;
    undefine rd[l].n;
    rd[l].fwd := false;
    undefine rd[l].fdata;
  endfor;
  for b : bank_t do
    undefine rdata[b];
    undefine ram[b];
    stash[b].cnt := 0;
    undefine stash[b].e;
  endfor;
  for q : qidx_t do
    for l : lane_t do
      oq[q].c[l].v := false;
      undefine oq[q].c[l].s;
      undefine oq[q].c[l].n;
    endfor;
  endfor;
  oqn := 0;
  flushes := FLUSHES;
  arrivals := ARRIVALS;
  stalls := STALLS;
  ardy := false;
  pptr := first;
  kptr := first;
  kcand.v := false;
  undefine kcand.s;
  kev.v := false;
  undefine kev.s;
  fev.v := false;
  undefine fev.s;
  flushr.v := false;
  undefine flushr.s;
  sentr.v := false;
  undefine sentr.s;
  undefine sentr.n;
end;
endruleset;

-- =============================================================================
-- Environment
-- =============================================================================
-- A STATUS with INIT: the window is flushed and the sender starts again from
-- expected. Cells of the old flow have left the fabric by then, and no sent
-- count of the old flow is given in the flush cycle or later. Any number
-- within the credits may arrive, so the new flow is the old one's numbers.
ruleset s : src_t do
  rule "restart"
    flushes > 0 & !flushr.v & !(sentr.v & sentr.s = s)
  ==>
  begin
    flushes := flushes - 1;
    flushr.v := true;
    flushr.s := s;
    up[s] := true;
  end;
endruleset;

-- Peer disabled: the flow goes down and the window is flushed.
ruleset s : src_t do
  rule "flow down"
    FLOW_DOWN = 1 & flushes > 0 & !flushr.v & up[s]
  ==>
  begin
    flushes := flushes - 1;
    flushr.v := true;
    flushr.s := s;
    up[s] := false;
  end;
endruleset;

-- A reported sent count: every number within the credits has been sent
ruleset s : src_t do
  rule "sent count"
    SENT_COUNTS = 1 & !sentr.v & newer((freed[s] + WIN) % MODN, known[s])
  ==>
  begin
    sentr.v := true;
    sentr.s := s;
    sentr.n := (freed[s] + WIN) % MODN;
  end;
endruleset;

-- The loss timer of an armed source reaches cfg_loss_timeout at any time,
-- which covers every timeout value. The flag is read only in a cycle that
-- starts with the head slot free, so it is set only before such a cycle.
ruleset s : src_t do
  rule "timer expires"
    armed[s] & !expired[s] & newer(mark[s], expected[s]) & !occ[s][expected[s] % WIN]
  ==>
  begin
    expired[s] := true;
  end;
endruleset;

-- =============================================================================
-- One clock cycle of the unit
-- =============================================================================
-- The lane readies are taken only where they change the outcome: both
-- lanes ready while the output queue is empty, and lane 0 alone only while
-- both lanes are valid.
ruleset src0 : src_t; off0 : 0..WIN; src1 : src_t; off1 : 0..WIN; ready : 0..2 do
  rule "cycle"
    opt_pair(src0, off0, src1, off1) & opt_ok(src0, off0) & opt_ok(src1, off1)
    & (ardy | off0 = WIN)
    & (oqn > 0 | ready = 2)
    & (ready != 1 | (oq[0].c[0].v & oq[0].c[1].v))
    & (off0 = WIN | arrivals >= (off1 = WIN ? 1 : 2))
    & (ready = 2 | stalls > 0)
  ==>
  var av       : array[lane_t] of boolean;
  var asrc     : array[lane_t] of src_t;
  var aseq     : array[lane_t] of seq_t;
  var astore   : array[lane_t] of boolean;
  var d        : seq_t;
  var held     : boolean;
  var fl       : boolean;
  var fs       : src_t;
  var kgo      : boolean;
  var ks       : src_t;
  var shift    : 0..3;
  var eff0     : array[src_t] of boolean;
  var eff1     : array[src_t] of boolean;
  var room     : boolean;
  var p1       : boolean;
  var s1       : src_t;
  var k1       : 0..2;
  var p2       : boolean;
  var s2       : src_t;
  var npick    : array[lane_t] of cell_t;
  var nrd      : array[lane_t] of read_t;
  var b        : bank_t;
  var breads   : array[bank_t] of 0..2;
  var hit      : boolean;
  var hdata    : seq_t;
  var ddata    : seq_t;
  var lvalid   : array[lane_t] of boolean;
  var take     : array[lane_t] of boolean;
  var pop      : boolean;
  var nhead    : array[src_t] of array[head_t] of boolean;
  var want     : array[src_t] of boolean;
  var ncand    : event_t;
  var nexp     : array[src_t] of seq_t;
  var base     : seq_t;
  var rearm    : boolean;
  var pushed   : boolean;
  var ncnt     : 0..SDEPTH+2;
  begin
    -- Arrival bus, taken only while arrival_ready is high
    for l : lane_t do
      av[l] := false;
      astore[l] := false;
    endfor;
    if off0 != WIN & ardy then
      av[0] := true;
      asrc[0] := src0;
      aseq[0] := (expected[src0] + off0) % MODN;
    endif;
    if off1 != WIN & ardy then
      av[1] := true;
      asrc[1] := src1;
      aseq[1] := (expected[src1] + off1) % MODN;
    endif;

    -- Run bounds
    if off0 != WIN then arrivals := arrivals - 1; endif;
    if off1 != WIN then arrivals := arrivals - 1; endif;
    if ready != 2 then stalls := stalls - 1; endif;

    fl := flushr.v;
    if fl then fs := flushr.s; endif;
    cover "flush" fl;

    -- -------------------------------------------------------------------------
    -- Stage A: classification against the state at the start of the cycle
    -- -------------------------------------------------------------------------
    for l : lane_t do
      if av[l] then
        d := diff(aseq[l], expected[asrc[l]]);
        held := occ[asrc[l]][aseq[l] % WIN] & !(fl & fs = asrc[l]);
        if l = 1 & astore[0] & asrc[0] = asrc[1] & (aseq[0] % WIN) = (aseq[1] % WIN) then
          held := true;
        endif;
        if !up[asrc[l]] then
          -- FLOW_DOWN
        elsif d < WIN & !held then
          astore[l] := true;
        elsif d < WIN then
          -- DUPLICATE
        elsif d >= HALF then
          -- STALE
        else
          error "OUT_OF_WINDOW arrival while credits are obeyed";
        endif;
      endif;
    endfor;

    -- -------------------------------------------------------------------------
    -- Stage K: skip of the candidate chosen in the cycle before
    -- -------------------------------------------------------------------------
    kgo := false;
    if kcand.v then
      ks := kcand.s;
      if armed[ks] & expired[ks] & !(fl & fs = ks) then
        kgo := newer(mark[ks], expected[ks]) & !occ[ks][expected[ks] % WIN];
      endif;
      for l : lane_t do
        if av[l] & asrc[l] = ks & aseq[l] = expected[ks] then
          cover "arrival of the head stops a skip" kgo;
          kgo := false;
        endif;
      endfor;
    endif;
    cover "skip" kgo;

    -- -------------------------------------------------------------------------
    -- Stage P: correct the head bits, then choose up to two cells
    -- -------------------------------------------------------------------------
    for s : src_t do
      shift := 0;
      for l : lane_t do
        if pick[l].v & pick[l].s = s then shift := shift + 1; endif;
      endfor;
      if kev.v & kev.s = s then shift := shift + 1; endif;
      assert shift <= 2 "head bits shifted by more than two";
      if fev.v & fev.s = s then
        eff0[s] := false;
        eff1[s] := false;
      else
        eff0[s] := head[s][shift];
        eff1[s] := head[s][shift + 1];
      endif;
      assert !eff0[s] | occ[s][expected[s] % WIN] "corrected head bit shows a free slot";
      assert !eff1[s] | occ[s][(expected[s] + 1) % WIN] "corrected next bit shows a free slot";
    endfor;

    room := (oqn + (pick[0].v ? 1 : 0) + (rd[0].v ? 1 : 0)) < OQ;
    p1 := false;
    p2 := false;
    k1 := 0;
    -- Round robin from pptr, written for two sources so that the sources
    -- stay a scalarset
    if room then
      if eff0[pptr] & !(fl & fs = pptr) then
        p1 := true;
        s1 := pptr;
        k1 := eff1[pptr] ? 2 : 1;
      endif;
      for cand : src_t do
        if !p1 & cand != pptr & eff0[cand] & !(fl & fs = cand) then
          p1 := true;
          s1 := cand;
          k1 := eff1[cand] ? 2 : 1;
        endif;
      endfor;
      if p1 & k1 = 1 then
        for cand : src_t do
          if !p2 & cand != s1 & eff0[cand] & !(fl & fs = cand)
             & (expected[cand] % NBANK) != (expected[s1] % NBANK) then
            p2 := true;
            s2 := cand;
          endif;
        endfor;
      endif;
    endif;

    cover "two cells of one source" p1 & k1 = 2;
    cover "cells of two sources" p2;
    cover "pick held for output room" !room & exists s : src_t do eff0[s] endexists;

    for l : lane_t do
      npick[l].v := false;
      undefine npick[l].s;
      undefine npick[l].n;
    endfor;
    if p1 then
      npick[0].v := true;
      npick[0].s := s1;
      npick[0].n := expected[s1];
      if k1 = 2 then
        npick[1].v := true;
        npick[1].s := s1;
        npick[1].n := inc(expected[s1], 1);
      endif;
    endif;
    if p2 then
      npick[1].v := true;
      npick[1].s := s2;
      npick[1].n := expected[s2];
    endif;

    -- -------------------------------------------------------------------------
    -- Stage R: read the banks and look up the stash
    -- -------------------------------------------------------------------------
    for b2 : bank_t do
      breads[b2] := 0;
    endfor;
    for l : lane_t do
      nrd[l].v := false;
      undefine nrd[l].s;
      undefine nrd[l].n;
      nrd[l].fwd := false;
      undefine nrd[l].fdata;
      if pick[l].v then
        b := pick[l].n % NBANK;
        breads[b] := breads[b] + 1;
        hit := false;
        for e : sidx_t do
          if e < stash[b].cnt then
            if stash[b].e[e].s = pick[l].s then
              hit := true;
              hdata := stash[b].e[e].d;
            endif;
          endif;
        endfor;
        nrd[l].v := true;
        nrd[l].s := pick[l].s;
        nrd[l].n := pick[l].n;
        nrd[l].fwd := hit;
        if hit then nrd[l].fdata := hdata; endif;
      endif;
    endfor;
    for b2 : bank_t do
      assert breads[b2] <= 1 "two reads of one bank";
    endfor;

    -- -------------------------------------------------------------------------
    -- Stage O: receive lanes, from the oldest pair of the output queue
    -- -------------------------------------------------------------------------
    for l : lane_t do
      lvalid[l] := oqn > 0 & oq[0].c[l].v;
    endfor;
    take[0] := lvalid[0] & ready >= 1;
    take[1] := lvalid[1] & ready = 2;
    for l : lane_t do
      if take[l] then
        assert !isundefined(oq[0].c[l].n) "payload undefined";
        freed[oq[0].c[l].s] := inc(freed[oq[0].c[l].s], 1);
      endif;
    endfor;
    pop := oqn > 0 & (!lvalid[0] | take[0]) & (!lvalid[1] | take[1]);
    -- A lane taken alone is emptied, and its cell is not kept
    cover "lane 0 taken alone" oqn > 0 & !pop & take[0];
    if oqn > 0 & !pop then
      for l : lane_t do
        if take[l] then
          oq[0].c[l].v := false;
          undefine oq[0].c[l].s;
          undefine oq[0].c[l].n;
        endif;
      endfor;
    endif;
    if pop then
      for q : qidx_t do
        if q + 1 < OQ then
          oq[q] := oq[q + 1];
        endif;
      endfor;
      for l : lane_t do
        oq[OQ - 1].c[l].v := false;
        undefine oq[OQ - 1].c[l].s;
        undefine oq[OQ - 1].c[l].n;
      endfor;
      oqn := oqn - 1;
    endif;

    -- -------------------------------------------------------------------------
    -- Stage D: RAM data or forward into the output queue
    -- -------------------------------------------------------------------------
    if rd[0].v | rd[1].v then
      assert rd[0].v "second cell without a first";
      assert oqn < OQ "output queue overflow";
      for l : lane_t do
        if rd[l].v then
          if rd[l].fwd then
            ddata := rd[l].fdata;
          else
            assert !isundefined(rdata[rd[l].n % NBANK]) "undefined RAM data delivered";
            ddata := rdata[rd[l].n % NBANK];
          endif;
          assert ddata = rd[l].n "payload of another cell delivered";
          oq[oqn].c[l].v := true;
          oq[oqn].c[l].s := rd[l].s;
          oq[oqn].c[l].n := ddata;
        else
          oq[oqn].c[l].v := false;
          undefine oq[oqn].c[l].s;
          undefine oq[oqn].c[l].n;
        endif;
      endfor;
      oqn := oqn + 1;
    endif;

    -- RAM read data registers: a read of the address written in this cycle
    -- returns undefined data.
    for b2 : bank_t do
      undefine rdata[b2];
    endfor;
    for l : lane_t do
      if pick[l].v then
        b := pick[l].n % NBANK;
        if stash[b].cnt > 0 & stash[b].e[0].s = pick[l].s then
          undefine rdata[b];
        else
          rdata[b] := ram[b][pick[l].s];
        endif;
      endif;
    endfor;

    -- -------------------------------------------------------------------------
    -- Stage H: head bits of the state at the start of the cycle
    -- -------------------------------------------------------------------------
    for s : src_t do
      for i : head_t do
        nhead[s][i] := occ[s][(expected[s] + i) % WIN];
      endfor;
    endfor;

    -- -------------------------------------------------------------------------
    -- Stage T: skip wanted, candidate for the next cycle
    -- -------------------------------------------------------------------------
    ncand.v := false;
    undefine ncand.s;
    for s : src_t do
      want[s] := false;
      if armed[s] & expired[s] & !(fl & fs = s) then
        want[s] := newer(mark[s], expected[s]) & !nhead[s][0];
      endif;
    endfor;
    if want[kptr] then
      ncand.v := true;
      ncand.s := kptr;
    endif;
    for cand : src_t do
      if !ncand.v & cand != kptr & want[cand] then
        ncand.v := true;
        ncand.s := cand;
      endif;
    endfor;

    -- -------------------------------------------------------------------------
    -- Update cycle: expected, occupancy, stored, known, loss state
    -- -------------------------------------------------------------------------
    for s : src_t do
      nexp[s] := expected[s];
    endfor;
    if p1 then
      nexp[s1] := inc(expected[s1], k1);
      occ[s1][expected[s1] % WIN] := false;
      if k1 = 2 then
        occ[s1][(expected[s1] + 1) % WIN] := false;
      endif;
      stored[s1] := stored[s1] - k1;
    endif;
    if p2 then
      nexp[s2] := inc(expected[s2], 1);
      occ[s2][expected[s2] % WIN] := false;
      stored[s2] := stored[s2] - 1;
    endif;
    if kgo then
      assert !p1 | s1 != ks "release and skip of one source";
      assert !p2 | s2 != ks "release and skip of one source";
      assert !occ[ks][expected[ks] % WIN] "skip of a stored cell";
      nexp[ks] := inc(expected[ks], 1);
      freed[ks] := inc(freed[ks], 1);
    endif;

    for s : src_t do
      -- Loss timer, from the state at the start of the cycle
      if fl & fs = s then
        armed[s] := false;
        expired[s] := false;
        undefine mark[s];
        base := expected[s];
      else
        base := known[s];
        rearm := true;
        if armed[s] then
          rearm := !newer(mark[s], expected[s]);
        endif;
        if rearm then
          if newer(known[s], expected[s]) then
            armed[s] := true;
            mark[s] := known[s];
          else
            armed[s] := false;
            undefine mark[s];
          endif;
          expired[s] := false;
        endif;
      endif;

      -- Flush
      if fl & fs = s then
        for i : slot_t do
          occ[s][i] := false;
        endfor;
        stored[s] := 0;
      endif;

      -- Known-sent boundary: newest of the base, stored arrivals and sent count
      for l : lane_t do
        if astore[l] & asrc[l] = s then
          if newer(inc(aseq[l], 1), base) then
            base := inc(aseq[l], 1);
          endif;
        endif;
      endfor;
      if sentr.v & sentr.s = s then
        if newer(sentr.n, base) then
          base := sentr.n;
        endif;
      endif;
      known[s] := base;
    endfor;

    -- Stores
    for l : lane_t do
      if astore[l] then
        occ[asrc[l]][aseq[l] % WIN] := true;
        stored[asrc[l]] := stored[asrc[l]] + 1;
      endif;
    endfor;

    for s : src_t do
      expected[s] := nexp[s];
    endfor;

    -- -------------------------------------------------------------------------
    -- Stage W: write each stash head, then append the stores
    -- -------------------------------------------------------------------------
    for b2 : bank_t do
      if stash[b2].cnt > 0 then
        ram[b2][stash[b2].e[0].s] := stash[b2].e[0].d;
        for e : sidx_t do
          if e + 1 < SDEPTH then
            stash[b2].e[e] := stash[b2].e[e + 1];
          endif;
        endfor;
        undefine stash[b2].e[SDEPTH - 1];
        stash[b2].cnt := stash[b2].cnt - 1;
      endif;
    endfor;
    for l : lane_t do
      if astore[l] then
        b := aseq[l] % NBANK;
        assert stash[b].cnt < SDEPTH "stash overflow";
        stash[b].e[stash[b].cnt].s := asrc[l];
        stash[b].e[stash[b].cnt].d := aseq[l];
        stash[b].cnt := stash[b].cnt + 1;
        cover "two entries in one stash" stash[b].cnt = 2;
      endif;
    endfor;

    -- arrival_ready: every stash holds at most SDEPTH - 2 at the next edge
    ardy := true;
    for b2 : bank_t do
      if stash[b2].cnt > SDEPTH - 2 then
        ardy := false;
      endif;
    endfor;

    -- -------------------------------------------------------------------------
    -- Registers for the next cycle
    -- -------------------------------------------------------------------------
    -- Head bits that P will not read are left undefined
    for s : src_t do
      shift := 0;
      for l : lane_t do
        if npick[l].v & npick[l].s = s then shift := shift + 1; endif;
      endfor;
      if kgo & ks = s then shift := shift + 1; endif;
      for i : head_t do
        if (fl & fs = s) | i > shift + 1 then undefine nhead[s][i]; endif;
      endfor;
    endfor;

    head := nhead;
    pick := npick;
    rd := nrd;
    kcand := ncand;
    for cand : src_t do
      if ncand.v & cand != ncand.s then kptr := cand; endif;
      if p2 then
        if cand != s2 then pptr := cand; endif;
      elsif p1 then
        if cand != s1 then pptr := cand; endif;
      endif;
    endfor;
    kev.v := kgo;
    if kgo then kev.s := ks; else undefine kev.s; endif;
    fev.v := fl;
    if fl then fev.s := fs; else undefine fev.s; endif;
    flushr.v := false;
    undefine flushr.s;
    sentr.v := false;
    undefine sentr.s;
    undefine sentr.n;

    -- Dead RAM words: a slot that is free and not about to be read
    for b2 : bank_t do
      for s : src_t do
        if !occ[s][b2 % WIN] & !(pick[0].v & pick[0].s = s & pick[0].n % NBANK = b2)
           & !(pick[1].v & pick[1].s = s & pick[1].n % NBANK = b2) then
          undefine ram[b2][s];
        endif;
      endfor;
    endfor;

    for s : src_t do
      normalize(s);
    endfor;
  end;
endruleset;

-- =============================================================================
-- Properties
-- =============================================================================
-- Cells of one source stand in the pipeline oldest first, from the lanes
-- back to the pick register, all older than expected. The lanes take the
-- oldest pair first and lane 0 no later than lane 1, so cells leave in order
-- and once.
function pipeline_ordered() : boolean;
var seen  : array[src_t] of boolean;
var prior : array[src_t] of seq_t;
var cv    : array[0..2*OQ+3] of boolean;
var cs    : array[0..2*OQ+3] of src_t;
var cn    : array[0..2*OQ+3] of seq_t;
begin
  for s : src_t do
    seen[s] := false;
    undefine prior[s];
  endfor;
  for i : 0..2*OQ+3 do
    cv[i] := false;
    undefine cs[i];
    undefine cn[i];
  endfor;
  for q : qidx_t do
    if q < oqn then
      for l : lane_t do
        if oq[q].c[l].v then
          cv[2 * q + l] := true;
          cs[2 * q + l] := oq[q].c[l].s;
          cn[2 * q + l] := oq[q].c[l].n;
        endif;
      endfor;
    endif;
  endfor;
  for l : lane_t do
    if rd[l].v then
      cv[2 * OQ + l] := true;
      cs[2 * OQ + l] := rd[l].s;
      cn[2 * OQ + l] := rd[l].n;
    endif;
    if pick[l].v then
      cv[2 * OQ + 2 + l] := true;
      cs[2 * OQ + 2 + l] := pick[l].s;
      cn[2 * OQ + 2 + l] := pick[l].n;
    endif;
  endfor;
  for i : 0..2*OQ+3 do
    if cv[i] then
      if seen[cs[i]] then
        if !newer(cn[i], prior[cs[i]]) then return false; endif;
      endif;
      if !newer(expected[cs[i]], cn[i]) then return false; endif;
      seen[cs[i]] := true;
      prior[cs[i]] := cn[i];
    endif;
  endfor;
  return true;
end;

invariant "cells leave in order and once"
  pipeline_ordered();

invariant "stored count matches the occupancy map"
  forall s : src_t do
    stored[s] = (occ[s][0] ? 1 : 0) + (occ[s][1] ? 1 : 0) + (occ[s][2] ? 1 : 0)
                + (occ[s][3] ? 1 : 0)
  endforall;

invariant "window bound: expected within the credits of freed"
  forall s : src_t do
    diff(expected[s], freed[s]) <= WIN
  endforall;

invariant "every held slot holds a number within the credits"
  forall s : src_t do
    forall i : slot_t do
      !occ[s][i] | (flushr.v & flushr.s = s)
      | diff((freed[s] + WIN) % MODN, (expected[s] + (i + WIN - expected[s] % WIN) % WIN) % MODN) >= 1
    endforall
  endforall;

invariant "stash never overflows"
  forall b : bank_t do
    stash[b].cnt <= SDEPTH
  endforall;

liveness "the unit can always drain"
  DRAIN = 0
  | forall s : src_t do
    expected[s] = known[s] & stored[s] = 0
  endforall
  & !pick[0].v & !rd[0].v & oqn = 0;
