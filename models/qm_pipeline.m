const
  NQ: 2;
  NDESC: 3;
  RELAUNCH_GAP: 3;

type
  q_t: 0..NQ-1;
  d_t: scalarset(NDESC);
  cnt_t: 0..NDESC;
  idx_t: 0..NDESC-1;
  gap_t: 0..RELAUNCH_GAP;

  ekind_t: enum { E_NONE, E_ENQ, E_ENQ_SPILL, E_APPEND, E_SPLICE };
  dkind_t: enum { D_NONE, D_LAUNCH, D_POP };

  qstate_t: record
    hh: d_t;
    ht: d_t;
    hc: cnt_t;
    th: d_t;
    tt: d_t;
    tc: cnt_t;
    spill: boolean;
  end;

  list_t: record
    cnt: cnt_t;
    e: array [idx_t] of d_t;
  end;

  eop_t: record
    kind: ekind_t;
    q: q_t;
    d: d_t;
    rd: qstate_t;
    want: qstate_t;
    nxt: qstate_t;
  end;

  wr_t: record
    valid: boolean;
    q: q_t;
    s: qstate_t;
  end;

  dop_t: record
    kind: dkind_t;
    q: q_t;
    want: d_t;
    want_st: qstate_t;
    rd: qstate_t;
    d: d_t;
    link: d_t;
    nxt: qstate_t;
  end;

var
  st: array [q_t] of qstate_t;
  link: array [d_t] of d_t;
  free: list_t;

  e1: eop_t;
  e2: eop_t;
  d1: dop_t;
  d2: dop_t;
  last: array [0..1] of wr_t;

  ref_h: array [q_t] of list_t;
  ref_t: array [q_t] of list_t;
  ref_spill: array [q_t] of boolean;
  since_launch: array [q_t] of gap_t;

procedure push(var l: list_t; d: d_t);
begin
  assert l.cnt < NDESC "list overflow";
  l.e[l.cnt] := d;
  l.cnt := l.cnt + 1;
end;

procedure pop_head(var l: list_t);
begin
  assert l.cnt > 0 "pop of empty list";
  for i: idx_t do
    if i + 1 < l.cnt then
      l.e[i] := l.e[i + 1];
    end;
  end;
  l.cnt := l.cnt - 1;
  undefine l.e[l.cnt];
end;

procedure clean(var s: qstate_t);
begin
  if s.hc = 0 then
    undefine s.hh;
    undefine s.ht;
  end;
  if s.tc = 0 then
    undefine s.th;
    undefine s.tt;
  end;
end;

-- dequeue side, applied first within a cycle

procedure deq_state(var s: qstate_t; k: dkind_t; var d: d_t);
begin
  if k = D_LAUNCH then
    assert s.hc > 0 "launch of an empty H";
    d := s.hh;
    s.hc := s.hc - 1;
  else
    assert s.tc > 0 "spill pop of an empty T";
    d := s.th;
    s.tc := s.tc - 1;
  end;
end;

-- enqueue side; returns the descriptor whose link is written, if any

procedure enq_state(var s: qstate_t; k: ekind_t; d: d_t; var lw: boolean; var la: d_t; var lv: d_t);
begin
  lw := false;
  switch k
  case E_ENQ, E_ENQ_SPILL, E_APPEND:
    if k = E_ENQ_SPILL then
      assert !s.spill "spill entry on a spilling queue";
      s.spill := true;
    end;
    if k = E_APPEND then
      assert s.spill "refill append to a normal queue";
    end;
    if s.spill & k != E_APPEND then
      if s.tc > 0 then
        lw := true;
        la := s.tt;
        lv := d;
      else
        s.th := d;
      end;
      s.tt := d;
      s.tc := s.tc + 1;
    else
      if s.hc > 0 then
        lw := true;
        la := s.ht;
        lv := d;
      else
        s.hh := d;
      end;
      s.ht := d;
      s.hc := s.hc + 1;
    end;
  case E_SPLICE:
    assert s.spill "splice of a normal queue";
    s.spill := false;
    if s.tc > 0 then
      if s.hc > 0 then
        lw := true;
        la := s.ht;
        lv := s.th;
      else
        s.hh := s.th;
      end;
      s.ht := s.tt;
      s.hc := s.hc + s.tc;
      s.tc := 0;
    end;
  else
    error "unexpected enqueue kind";
  end;
end;

function ref_ok(q: q_t; s: qstate_t): boolean;
var d: d_t;
begin
  if s.hc != ref_h[q].cnt | s.tc != ref_t[q].cnt | s.spill != ref_spill[q] then
    return false;
  end;
  for i: idx_t do
    if i < s.hc then
      if i = 0 then
        d := s.hh;
      else
        d := link[d];
      end;
      if d != ref_h[q].e[i] then
        return false;
      end;
      if i + 1 = s.hc & d != s.ht then
        return false;
      end;
    end;
  end;
  for i: idx_t do
    if i < s.tc then
      if i = 0 then
        d := s.th;
      else
        d := link[d];
      end;
      if d != ref_t[q].e[i] then
        return false;
      end;
      if i + 1 = s.tc & d != s.tt then
        return false;
      end;
    end;
  end;
  return true;
end;

function ref_state(q: q_t): qstate_t;
var s: qstate_t;
begin
  undefine s;
  s.hc := ref_h[q].cnt;
  s.tc := ref_t[q].cnt;
  s.spill := ref_spill[q];
  if s.hc > 0 then
    s.hh := ref_h[q].e[0];
    s.ht := ref_h[q].e[s.hc - 1];
  end;
  if s.tc > 0 then
    s.th := ref_t[q].e[0];
    s.tt := ref_t[q].e[s.tc - 1];
  end;
  return s;
end;

-- a head still waiting for its link read is left out of the comparison
function same_as_ref(s: qstate_t; w: qstate_t): boolean;
begin
  if s.hc != w.hc | s.tc != w.tc | s.spill != w.spill then
    return false;
  end;
  if s.hc > 0 then
    if s.ht != w.ht then
      return false;
    end;
    if !isundefined(s.hh) then
      if s.hh != w.hh then
        return false;
      end;
    end;
  end;
  if s.tc > 0 then
    if s.tt != w.tt then
      return false;
    end;
    if !isundefined(s.th) then
      if s.th != w.th then
        return false;
      end;
    end;
  end;
  return true;
end;

-- stage 1 view: RAM data, then last cycle's writes, then stage 2 results

function bypass(q: q_t; rd: qstate_t): qstate_t;
var s: qstate_t;
begin
  s := rd;
  for i: 0..1 do
    if last[i].valid then
      if last[i].q = q then
        s := last[i].s;
      end;
    end;
  end;
  if e2.kind != E_NONE then
    if e2.q = q then
      s := e2.nxt;
    end;
  end;
  if d2.kind != D_NONE then
    if d2.q = q then
      s := d2.nxt;
    end;
  end;
  return s;
end;

ruleset ek: ekind_t; eq: q_t; dk: dkind_t; dq: q_t do
  rule "cycle"
    (ek != E_NONE | eq = 0) & (dk != D_NONE | dq = 0)
    & (ek = E_NONE | ek = E_SPLICE | free.cnt > 0)
    & (ek != E_ENQ_SPILL | !ref_spill[eq])
    & ((ek != E_APPEND & ek != E_SPLICE) | ref_spill[eq])
    & (dk != D_LAUNCH | (ref_h[dq].cnt > 0 & since_launch[dq] = RELAUNCH_GAP))
    & (dk != D_POP | ref_t[dq].cnt > 0)
    & !(ek = E_SPLICE & dk = D_POP & eq = dq)
  ==>
  var old_st: array [q_t] of qstate_t;
  var old_link: array [d_t] of d_t;
  var s: qstate_t;
  var lw: boolean;
  var la: d_t;
  var lv: d_t;
  var dd: d_t;
  var ne1: eop_t;
  var nd1: dop_t;
  var wr: array [0..1] of wr_t;
  begin
    old_st := st;
    old_link := link;
    undefine wr;
    wr[0].valid := false;
    wr[1].valid := false;

    -- stage 2: the deq side takes its new head from the link read

    if d2.kind != D_NONE then
      s := d2.nxt;
      if d2.kind = D_LAUNCH & s.hc > 0 & isundefined(s.hh) then
        s.hh := d2.link;
      end;
      if d2.kind = D_POP & s.tc > 0 & isundefined(s.th) then
        s.th := d2.link;
      end;
      d2.nxt := s;
      if e2.kind != E_NONE & e2.q = d2.q then
        e2.nxt := s;
      end;
    end;

    -- stage 2: state writes and descriptor free

    if d2.kind != D_NONE then
      assert d2.d = d2.want "launch returned the wrong descriptor";
      st[d2.q] := d2.nxt;
      wr[0].valid := true;
      wr[0].q := d2.q;
      wr[0].s := d2.nxt;
      push(free, d2.d);
    end;
    if e2.kind != E_NONE & !(d2.kind != D_NONE & e2.q = d2.q) then
      st[e2.q] := e2.nxt;
      wr[1].valid := true;
      wr[1].q := e2.q;
      wr[1].s := e2.nxt;
    end;

    -- stage 1: state read data with bypass, dequeue side first

    undefine ne1;
    ne1.kind := E_NONE;
    undefine nd1;
    nd1.kind := D_NONE;

    if d1.kind != D_NONE then
      s := bypass(d1.q, d1.rd);
      deq_state(s, d1.kind, dd);
      nd1 := d1;
      nd1.d := dd;
      if d1.kind = D_LAUNCH & s.hc > 0 then
        nd1.link := old_link[dd];
        undefine s.hh;
      end;
      if d1.kind = D_POP & s.tc > 0 then
        nd1.link := old_link[dd];
        undefine s.th;
      end;
      clean(s);
      nd1.nxt := s;
      undefine nd1.rd;
      if !(e1.kind != E_NONE & e1.q = d1.q) then
        assert same_as_ref(s, d1.want_st) "bypassed state differs from sequential";
      end;
      undefine nd1.want_st;
    end;

    if e1.kind != E_NONE then
      if nd1.kind != D_NONE & nd1.q = e1.q then
        s := nd1.nxt;
      else
        s := bypass(e1.q, e1.rd);
      end;
      enq_state(s, e1.kind, e1.d, lw, la, lv);
      if lw then
        link[la] := lv;
      end;
      clean(s);
      if nd1.kind != D_NONE & nd1.q = e1.q then
        nd1.nxt := s;
      end;
      assert same_as_ref(s, e1.want) "bypassed state differs from sequential";
      ne1 := e1;
      ne1.nxt := s;
      undefine ne1.rd;
      undefine ne1.d;
      undefine ne1.want;
    end;

    -- stage 0: accept, allocate, read state

    e2 := ne1;
    d2 := nd1;
    last := wr;
    undefine e1;
    e1.kind := ek;
    undefine d1;
    d1.kind := dk;
    if ek != E_NONE then
      e1.q := eq;
      e1.rd := old_st[eq];
      if ek != E_SPLICE then
        e1.d := free.e[0];
        pop_head(free);
      end;
    end;
    if dk != D_NONE then
      d1.q := dq;
      d1.rd := old_st[dq];
    end;

    -- sequential reference, dequeue side first

    for q: q_t do
      if since_launch[q] < RELAUNCH_GAP then
        since_launch[q] := since_launch[q] + 1;
      end;
    end;
    if dk = D_LAUNCH then
      d1.want := ref_h[dq].e[0];
      pop_head(ref_h[dq]);
      since_launch[dq] := 1;
    elsif dk = D_POP then
      d1.want := ref_t[dq].e[0];
      pop_head(ref_t[dq]);
    end;
    switch ek
    case E_ENQ:
      if ref_spill[eq] then
        push(ref_t[eq], e1.d);
      else
        push(ref_h[eq], e1.d);
      end;
    case E_ENQ_SPILL:
      ref_spill[eq] := true;
      push(ref_t[eq], e1.d);
    case E_APPEND:
      push(ref_h[eq], e1.d);
    case E_SPLICE:
      ref_spill[eq] := false;
      for i: idx_t do
        if i < ref_t[eq].cnt then
          push(ref_h[eq], ref_t[eq].e[i]);
        end;
      end;
      undefine ref_t[eq];
      ref_t[eq].cnt := 0;
    else
    end;
    if ek != E_NONE then
      e1.want := ref_state(eq);
    end;
    if dk != D_NONE then
      d1.want_st := ref_state(dq);
    end;
  end;
end;

startstate
begin
  undefine st;
  undefine link;
  undefine free;
  undefine e1;
  undefine e2;
  undefine d1;
  undefine d2;
  undefine ref_h;
  undefine ref_t;
  undefine last;
  last[0].valid := false;
  last[1].valid := false;
  for q: q_t do
    st[q].hc := 0;
    st[q].tc := 0;
    st[q].spill := false;
    ref_h[q].cnt := 0;
    ref_t[q].cnt := 0;
    ref_spill[q] := false;
    since_launch[q] := RELAUNCH_GAP;
  end;
  free.cnt := 0;
  for d: d_t do
    push(free, d);
  end;
  e1.kind := E_NONE;
  e2.kind := E_NONE;
  d1.kind := D_NONE;
  d2.kind := D_NONE;
end;

function idle(): boolean;
begin
  return e1.kind = E_NONE & e2.kind = E_NONE & d1.kind = D_NONE & d2.kind = D_NONE;
end;

invariant "tables equal a sequential execution when idle"
  idle() -> forall q: q_t do ref_ok(q, st[q]) endforall;

function owners(d: d_t): 0..4 * NDESC;
var n: 0..4 * NDESC;
begin
  n := 0;
  for i: idx_t do
    if i < free.cnt & free.e[i] = d then
      n := n + 1;
    end;
    for q: q_t do
      if i < ref_h[q].cnt & ref_h[q].e[i] = d then
        n := n + 1;
      end;
      if i < ref_t[q].cnt & ref_t[q].e[i] = d then
        n := n + 1;
      end;
    end;
  end;
  if d1.kind != D_NONE then
    if d1.want = d then
      n := n + 1;
    end;
  end;
  if d2.kind != D_NONE then
    if d2.want = d then
      n := n + 1;
    end;
  end;
  return n;
end;

invariant "every descriptor free or owned once"
  forall d: d_t do owners(d) = 1 endforall;
