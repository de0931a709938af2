const
  NQ: 1;
  NDESC: 3;
  NCOUNT: 8;

type
  q_t: 0..NQ-1;
  d_t: scalarset(NDESC);
  cnt_t: 0..NDESC;
  idx_t: 0..NDESC-1;
  pc_t: 0..NCOUNT-1;
  slot_t: 0..1;

  ekind_t: enum { E_NONE, E_ENQ, E_ENQ_SPILL, E_APPEND, E_SPLICE };
  dkind_t: enum { D_NONE, D_LAUNCH, D_POP };

  -- enqueue-side state of one list slot
  eslot_t: record
    epoch: boolean;
    first: d_t;
    tail: d_t;
    enq: pc_t;
  end;

  estate_t: record
    spill: boolean;
    h: slot_t;
    s: array [slot_t] of eslot_t;
  end;

  -- dequeue-side state of one list slot
  dslot_t: record
    epoch: boolean;
    head_valid: boolean;
    next_valid: boolean;
    head: d_t;
    deq: pc_t;
  end;

  dstate_t: array [slot_t] of dslot_t;
  heads_t: array [slot_t] of d_t;

  list_t: record
    cnt: cnt_t;
    e: array [idx_t] of d_t;
  end;

  eop_t: record
    kind: ekind_t;
    q: q_t;
    d: d_t;
    moved: array [d_t] of boolean;
    rd_est: estate_t;
    rd_dst: dstate_t;
    nxt: estate_t;
    tab_we: boolean;
    tab_second: boolean;
    tab_slot: slot_t;
    tab_ref: d_t;
    link_we: boolean;
    link_addr: d_t;
    link_data: d_t;
  end;

  dop_t: record
    kind: dkind_t;
    q: q_t;
    want: d_t;
    want_cnt: cnt_t;
    rd_est: estate_t;
    rd_dst: dstate_t;
    rd_first: heads_t;
    rd_second: heads_t;
    rd_next: heads_t;
    d: d_t;
    slot: slot_t;
    nxt: dstate_t;
    link_re: boolean;
    link_addr: d_t;
    link_data: d_t;
  end;

var
  est: array [q_t] of estate_t;
  dst: array [q_t] of dstate_t;
  first: array [q_t] of heads_t;
  second: array [q_t] of heads_t;
  next: array [q_t] of heads_t;
  link: array [d_t] of d_t;
  free: list_t;

  e1: eop_t;
  e2: eop_t;
  last_e: eop_t;
  d1: dop_t;
  d2: dop_t;
  d3: dop_t;
  last_d: dop_t;
  last_n: dop_t;

  ref_h: array [q_t] of list_t;
  ref_t: array [q_t] of list_t;
  ref_spill: array [q_t] of boolean;

-- counts wrap like the design's counters

function inc(a: pc_t): pc_t;
begin
  return (a + 1) % NCOUNT;
end;

function diff(a: pc_t; b: pc_t): pc_t;
begin
  return (a + NCOUNT - b) % NCOUNT;
end;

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

-- the scheduler and the spill engine learn of a packet from the event of the
-- operation that placed it, so they take it three cycles later at the earliest

function young(d: d_t): boolean;
begin
  return (e1.kind != E_NONE & e1.moved[d]) | (e2.kind != E_NONE & e2.moved[d]);
end;

function may_launch(q: q_t): boolean;
begin
  return ref_h[q].cnt > 0
       & !young(ref_h[q].e[0])
       & !(d1.kind = D_LAUNCH & d1.q = q)
       & !(d2.kind = D_LAUNCH & d2.q = q);
end;

function may_pop(q: q_t): boolean;
begin
  return ref_t[q].cnt > 0
       & !young(ref_t[q].e[0])
       & !(d1.kind = D_POP & d1.q = q)
       & !(d2.kind = D_POP & d2.q = q);
end;

-- stage 1 takes the RAM read of the cycle before, then the write of the
-- previous cycle, then the write of this cycle

function enq_view(q: q_t; rd: estate_t): estate_t;
var s: estate_t;
begin
  s := rd;
  if last_e.kind != E_NONE then
    if last_e.q = q then
      s := last_e.nxt;
    end;
  end;
  if e2.kind != E_NONE then
    if e2.q = q then
      s := e2.nxt;
    end;
  end;
  return s;
end;

function deq_view(q: q_t; rd: dstate_t): dstate_t;
var s: dstate_t;
begin
  s := rd;
  if last_d.kind != D_NONE then
    if last_d.q = q then
      s := last_d.nxt;
    end;
  end;
  if d2.kind != D_NONE then
    if d2.q = q then
      s := d2.nxt;
    end;
  end;
  return s;
end;

function table_hit(o: eop_t; q: q_t; sec: boolean; s: slot_t): boolean;
begin
  if o.kind = E_NONE then
    return false;
  end;
  if !o.tab_we then
    return false;
  end;
  return o.q = q & o.tab_second = sec & o.tab_slot = s;
end;

function head_view(q: q_t; sec: boolean; rd: heads_t): heads_t;
var r: heads_t;
begin
  r := rd;
  for s: slot_t do
    if table_hit(last_e, q, sec, s) then
      r[s] := last_e.tab_ref;
    end;
    if table_hit(e2, q, sec, s) then
      r[s] := e2.tab_ref;
    end;
  end;
  return r;
end;

function next_pending(o: dop_t; q: q_t; s: slot_t): boolean;
begin
  if o.kind = D_NONE then
    return false;
  end;
  return o.link_re & o.q = q & o.slot = s;
end;

-- a splice empties a slot by setting its epoch against the dequeue side, which
-- then drops the head it kept
procedure drop_stale(var w: dstate_t; v: estate_t);
begin
  for s: slot_t do
    if w[s].epoch != v.s[s].epoch then
      w[s].epoch := v.s[s].epoch;
      w[s].head_valid := false;
      w[s].next_valid := false;
      undefine w[s].head;
    end;
  end;
end;

-- canonical form of a state

function busy(q: q_t): boolean;
begin
  return (e1.kind != E_NONE & e1.q = q) | (e2.kind != E_NONE & e2.q = q)
       | (d1.kind != D_NONE & d1.q = q) | (d2.kind != D_NONE & d2.q = q)
       | (d3.kind != D_NONE & d3.q = q);
end;

procedure shift_e(var e: estate_t; s: slot_t; k: pc_t);
begin
  if !isundefined(e.s[s].enq) then
    e.s[s].enq := diff(e.s[s].enq, k);
  end;
end;

procedure shift_d(var w: dstate_t; s: slot_t; k: pc_t);
begin
  if !isundefined(w[s].deq) then
    w[s].deq := diff(w[s].deq, k);
  end;
end;

procedure flip_e(var e: estate_t; s: slot_t);
begin
  if !isundefined(e.s[s].epoch) then
    e.s[s].epoch := !e.s[s].epoch;
  end;
end;

procedure flip_d(var w: dstate_t; s: slot_t);
begin
  if !isundefined(w[s].epoch) then
    w[s].epoch := !w[s].epoch;
  end;
end;

-- only equality of the two sides' epochs matters
procedure flip_epochs(q: q_t; s: slot_t);
begin
  flip_e(est[q], s);
  flip_d(dst[q], s);
  if e1.kind != E_NONE & e1.q = q then
    flip_e(e1.rd_est, s);
    flip_d(e1.rd_dst, s);
  end;
  if e2.kind != E_NONE & e2.q = q then
    flip_e(e2.nxt, s);
  end;
  if last_e.kind != E_NONE & last_e.q = q then
    flip_e(last_e.nxt, s);
  end;
  if d1.kind != D_NONE & d1.q = q then
    flip_e(d1.rd_est, s);
    flip_d(d1.rd_dst, s);
  end;
  if d2.kind != D_NONE & d2.q = q then
    flip_d(d2.nxt, s);
  end;
  if last_d.kind != D_NONE & last_d.q = q then
    flip_d(last_d.nxt, s);
  end;
end;

procedure shift_counts(q: q_t; s: slot_t; k: pc_t);
begin
  shift_e(est[q], s, k);
  shift_d(dst[q], s, k);
  if e1.kind != E_NONE & e1.q = q then
    shift_e(e1.rd_est, s, k);
    shift_d(e1.rd_dst, s, k);
  end;
  if e2.kind != E_NONE & e2.q = q then
    shift_e(e2.nxt, s, k);
  end;
  if last_e.kind != E_NONE & last_e.q = q then
    shift_e(last_e.nxt, s, k);
  end;
  if d1.kind != D_NONE & d1.q = q then
    shift_e(d1.rd_est, s, k);
    shift_d(d1.rd_dst, s, k);
  end;
  if d2.kind != D_NONE & d2.q = q then
    shift_d(d2.nxt, s, k);
  end;
  if last_d.kind != D_NONE & last_d.q = q then
    shift_d(last_d.nxt, s, k);
  end;
end;

procedure swap_heads(var r: heads_t);
var old: heads_t;
begin
  old := r;
  for s: slot_t do
    if isundefined(old[1 - s]) then
      undefine r[s];
    else
      r[s] := old[1 - s];
    end;
  end;
end;

procedure swap_slots(q: q_t);
var e: eslot_t;
var w: dslot_t;
begin
  e := est[q].s[0];
  est[q].s[0] := est[q].s[1];
  est[q].s[1] := e;
  est[q].h := 1 - est[q].h;
  w := dst[q][0];
  dst[q][0] := dst[q][1];
  dst[q][1] := w;
  swap_heads(first[q]);
  swap_heads(second[q]);
  swap_heads(next[q]);
end;

function held(q: q_t; s: slot_t): pc_t;
begin
  return diff(est[q].s[s].enq, dst[q][s].deq);
end;

procedure clean_quiet(q: q_t);
var n: pc_t;
begin
  drop_stale(dst[q], est[q]);
  for s: slot_t do
    est[q].s[s].epoch := false;
    dst[q][s].epoch := false;
    n := held(q, s);
    if n = 0 then
      undefine est[q].s[s].first;
      undefine est[q].s[s].tail;
      undefine first[q][s];
    elsif dst[q][s].head_valid then
      undefine est[q].s[s].first;
      undefine first[q][s];
    end;
    if !dst[q][s].head_valid then
      undefine dst[q][s].head;
    end;
    if n < 2 | dst[q][s].next_valid then
      undefine second[q][s];
    end;
    if n < 2 | !dst[q][s].next_valid then
      undefine next[q][s];
    end;
  end;
end;

-- a link is read when its descriptor becomes the head with two more behind
-- it, and the head of T can move behind H at a splice
function link_live(d: d_t): boolean;
begin
  for q: q_t do
    for i: idx_t do
      if i < ref_h[q].cnt & ref_h[q].e[i] = d then
        return busy(q) | (i >= 1 & i + 2 <= ref_h[q].cnt);
      end;
      if i < ref_t[q].cnt & ref_t[q].e[i] = d then
        return busy(q) | i + 2 <= ref_t[q].cnt;
      end;
    end;
  end;
  return false;
end;

procedure canonicalize();
var k: pc_t;
begin
  for q: q_t do
    for s: slot_t do
      k := dst[q][s].deq;
      shift_counts(q, s, k);
      if dst[q][s].epoch then
        flip_epochs(q, s);
      end;
    end;
    if !busy(q) then
      clean_quiet(q);
      if est[q].h = 1 then
        swap_slots(q);
      end;
    end;
  end;
  for d: d_t do
    if !link_live(d) then
      undefine link[d];
    end;
  end;
end;

-- read data that the write of the same cycle replaces is never used
procedure drop_dead_reads();
begin
  if e1.kind != E_NONE then
    if last_e.kind != E_NONE & last_e.q = e1.q then
      undefine e1.rd_est;
    end;
    if last_d.kind != D_NONE & last_d.q = e1.q then
      undefine e1.rd_dst;
    end;
  end;
  if d1.kind != D_NONE then
    if last_e.kind != E_NONE & last_e.q = d1.q then
      undefine d1.rd_est;
    end;
    if last_d.kind != D_NONE & last_d.q = d1.q then
      undefine d1.rd_dst;
    end;
    for s: slot_t do
      if table_hit(last_e, d1.q, false, s) then
        undefine d1.rd_first[s];
      end;
      if table_hit(last_e, d1.q, true, s) then
        undefine d1.rd_second[s];
      end;
      if last_n.kind != D_NONE then
        if last_n.q = d1.q & last_n.slot = s then
          undefine d1.rd_next[s];
        end;
      end;
    end;
  end;
end;

-- the bypass registers matter only to an operation of the same queue in stage 1
procedure drop_unused_bypass();
begin
  if last_e.kind != E_NONE then
    if !((e1.kind != E_NONE & e1.q = last_e.q) | (d1.kind != D_NONE & d1.q = last_e.q)) then
      undefine last_e;
      last_e.kind := E_NONE;
    end;
  end;
  if last_d.kind != D_NONE then
    if !((e1.kind != E_NONE & e1.q = last_d.q) | (d1.kind != D_NONE & d1.q = last_d.q)) then
      undefine last_d;
      last_d.kind := D_NONE;
    end;
  end;
  if last_n.kind != D_NONE then
    if !(d1.kind != D_NONE & d1.q = last_n.q) then
      undefine last_n;
      last_n.kind := D_NONE;
    end;
  end;
end;

ruleset ek: ekind_t; eq: q_t; dk: dkind_t; dq: q_t do
  rule "cycle"
    (ek != E_NONE | eq = 0) & (dk != D_NONE | dq = 0)
    & (ek = E_NONE | ek = E_SPLICE | free.cnt > 0)
    & (ek != E_ENQ_SPILL | !ref_spill[eq])
    & ((ek != E_APPEND & ek != E_SPLICE) | ref_spill[eq])
    & (dk != D_LAUNCH | may_launch(dq))
    & (dk != D_POP | may_pop(dq))
    & !(ek = E_SPLICE & dk = D_POP & eq = dq)
  ==>
  var old_est: array [q_t] of estate_t;
  var old_dst: array [q_t] of dstate_t;
  var old_first: array [q_t] of heads_t;
  var old_second: array [q_t] of heads_t;
  var old_next: array [q_t] of heads_t;
  var old_link: array [d_t] of d_t;
  var wrote_n: dop_t;
  var ne1: eop_t;
  var nd1: dop_t;
  var v: estate_t;
  var w: dstate_t;
  var fi: heads_t;
  var se: heads_t;
  var nx: heads_t;
  var sl: slot_t;
  var n: pc_t;
  var nh: d_t;
  var h: slot_t;
  var t: slot_t;
  var p: slot_t;
  var same_launch: boolean;
  var same_pop: boolean;
  var same_deq: boolean;
  var was_empty: array [slot_t] of boolean;
  var was_one: array [slot_t] of boolean;
  var t_head: d_t;
  var t_busy: boolean;
  var to_h: boolean;
  var cnt_h: pc_t;
  var cnt_t: pc_t;
  begin
    old_est := est;
    old_dst := dst;
    old_first := first;
    old_second := second;
    old_next := next;
    old_link := link;

    -- stage 3 next slot write

    undefine wrote_n;
    wrote_n.kind := D_NONE;
    if d3.kind != D_NONE then
      next[d3.q][d3.slot] := d3.link_data;
      wrote_n := d3;
    end;

    -- stage 2 writes, link read and descriptor free

    if d2.kind != D_NONE then
      dst[d2.q] := d2.nxt;
      if d2.link_re then
        d2.link_data := old_link[d2.link_addr];
      end;
      push(free, d2.d);
    end;
    if e2.kind != E_NONE then
      est[e2.q] := e2.nxt;
      if e2.tab_we then
        if e2.tab_second then
          second[e2.q][e2.tab_slot] := e2.tab_ref;
        else
          first[e2.q][e2.tab_slot] := e2.tab_ref;
        end;
      end;
      if e2.link_we then
        link[e2.link_addr] := e2.link_data;
      end;
    end;

    -- stage 1 dequeue side

    undefine nd1;
    nd1.kind := D_NONE;
    if d1.kind != D_NONE then
      v := enq_view(d1.q, d1.rd_est);
      w := deq_view(d1.q, d1.rd_dst);
      fi := head_view(d1.q, false, d1.rd_first);
      se := head_view(d1.q, true, d1.rd_second);
      nx := d1.rd_next;
      for s: slot_t do
        if last_n.kind != D_NONE then
          if last_n.q = d1.q & last_n.slot = s then
            nx[s] := last_n.link_data;
          end;
        end;
      end;
      drop_stale(w, v);

      if d1.kind = D_LAUNCH then
        sl := v.h;
      else
        sl := 1 - v.h;
      end;
      n := diff(v.s[sl].enq, w[sl].deq);
      assert n = d1.want_cnt "dequeue side sees a wrong packet count";
      assert n > 0 "dequeue of an empty list";

      nd1 := d1;
      nd1.slot := sl;
      if w[sl].head_valid then
        nd1.d := w[sl].head;
      else
        nd1.d := fi[sl];
      end;
      assert nd1.d = d1.want "dequeue returned the wrong descriptor";

      if n >= 2 then
        if w[sl].next_valid then
          assert !next_pending(d2, d1.q, sl) & !next_pending(d3, d1.q, sl)
            "next head read while its link is in flight";
          nh := nx[sl];
        else
          nh := se[sl];
        end;
        w[sl].head := nh;
      else
        undefine w[sl].head;
      end;
      w[sl].head_valid := n >= 2;
      w[sl].next_valid := n >= 3;
      w[sl].deq := inc(w[sl].deq);
      nd1.nxt := w;
      nd1.link_re := n >= 3;
      if n >= 3 then
        nd1.link_addr := nh;
      end;
      undefine nd1.rd_est;
      undefine nd1.rd_dst;
      undefine nd1.rd_first;
      undefine nd1.rd_second;
      undefine nd1.rd_next;
      undefine nd1.want_cnt;
    end;

    -- stage 1 enqueue side, after a dequeue of the same queue in this cycle

    undefine ne1;
    ne1.kind := E_NONE;
    if e1.kind != E_NONE then
      v := enq_view(e1.q, e1.rd_est);
      w := deq_view(e1.q, e1.rd_dst);
      same_launch := d1.kind = D_LAUNCH & d1.q = e1.q;
      same_pop := d1.kind = D_POP & d1.q = e1.q;
      h := v.h;
      t := 1 - v.h;
      for s: slot_t do
        n := diff(v.s[s].enq, w[s].deq);
        if s = h then
          same_deq := same_launch;
        else
          same_deq := same_pop & n != 0;
        end;
        if same_deq then
          was_empty[s] := n = 1;
          was_one[s] := n = 2;
        else
          was_empty[s] := n = 0;
          was_one[s] := n = 1;
        end;
      end;
      t_busy := diff(v.s[t].enq, w[t].deq) != 0;

      ne1 := e1;
      ne1.tab_we := false;
      ne1.link_we := false;
      switch e1.kind
      case E_ENQ, E_ENQ_SPILL, E_APPEND:
        if e1.kind = E_ENQ_SPILL then
          assert !v.spill "spill start of a spilling queue";
          v.spill := true;
        end;
        if e1.kind = E_APPEND then
          assert v.spill "refill append to a normal queue";
        end;
        to_h := e1.kind = E_APPEND | !v.spill;
        if to_h then
          p := h;
        else
          p := t;
        end;
        if was_empty[p] then
          v.s[p].first := e1.d;
          ne1.tab_we := true;
          ne1.tab_second := false;
        else
          ne1.link_we := true;
          ne1.link_addr := v.s[p].tail;
          ne1.link_data := e1.d;
          if was_one[p] then
            ne1.tab_we := true;
            ne1.tab_second := true;
          end;
        end;
        ne1.tab_slot := p;
        ne1.tab_ref := e1.d;
        v.s[p].tail := e1.d;
        v.s[p].enq := inc(v.s[p].enq);
      case E_SPLICE:
        assert v.spill "splice of a normal queue";
        assert !same_pop "splice and spill pop of one queue in one cycle";
        v.spill := false;
        if was_empty[h] then
          v.h := t;
        else
          if t_busy then
            if w[t].head_valid & w[t].epoch = v.s[t].epoch then
              t_head := w[t].head;
            else
              t_head := v.s[t].first;
            end;
            ne1.link_we := true;
            ne1.link_addr := v.s[h].tail;
            ne1.link_data := t_head;
            if was_one[h] then
              ne1.tab_we := true;
              ne1.tab_second := true;
              ne1.tab_slot := h;
              ne1.tab_ref := t_head;
            end;
            v.s[h].tail := v.s[t].tail;
          end;
          v.s[h].enq := (v.s[h].enq + diff(v.s[t].enq, w[t].deq)) % NCOUNT;
          v.s[t].enq := w[t].deq;
          v.s[t].epoch := !w[t].epoch;
          undefine v.s[t].first;
          undefine v.s[t].tail;
        end;
      else
        error "unexpected enqueue kind";
      end;

      -- the reference has taken this operation last, after the dequeue of its cycle
      for s: slot_t do
        if (s = h & same_launch) | (s = t & same_pop) then
          w[s].deq := inc(w[s].deq);
        end;
      end;
      h := v.h;
      t := 1 - v.h;
      cnt_h := diff(v.s[h].enq, w[h].deq);
      cnt_t := diff(v.s[t].enq, w[t].deq);
      assert v.spill = ref_spill[e1.q] "enqueue side has the wrong migration state";
      assert cnt_h = ref_h[e1.q].cnt & cnt_t = ref_t[e1.q].cnt "enqueue side has wrong list counts";
      if cnt_h > 0 then
        assert v.s[h].tail = ref_h[e1.q].e[cnt_h - 1] "enqueue side has the wrong tail of H";
      end;
      if cnt_t > 0 then
        assert v.s[t].tail = ref_t[e1.q].e[cnt_t - 1] "enqueue side has the wrong tail of T";
      end;

      ne1.nxt := v;
      undefine ne1.rd_est;
      undefine ne1.rd_dst;
      undefine ne1.d;
    end;

    -- stage 0 accept, allocation and table reads

    if last_e.kind != E_NONE then
      undefine last_e;
      last_e.kind := E_NONE;
    end;
    if e2.kind != E_NONE then
      last_e := e2;
      undefine last_e.moved;
      undefine last_e.link_we;
      undefine last_e.link_addr;
      undefine last_e.link_data;
    end;
    undefine last_d;
    last_d.kind := D_NONE;
    if d2.kind != D_NONE then
      last_d.kind := d2.kind;
      last_d.q := d2.q;
      last_d.nxt := d2.nxt;
    end;
    undefine last_n;
    last_n.kind := D_NONE;
    if wrote_n.kind != D_NONE then
      last_n.kind := wrote_n.kind;
      last_n.q := wrote_n.q;
      last_n.slot := wrote_n.slot;
      last_n.link_data := wrote_n.link_data;
    end;
    undefine d3;
    d3.kind := D_NONE;
    if d2.kind != D_NONE then
      if d2.link_re then
        d3.kind := d2.kind;
        d3.q := d2.q;
        d3.slot := d2.slot;
        d3.link_re := true;
        d3.link_data := d2.link_data;
      end;
    end;
    e2 := ne1;
    d2 := nd1;

    undefine e1;
    e1.kind := ek;
    if ek != E_NONE then
      e1.q := eq;
      e1.rd_est := old_est[eq];
      e1.rd_dst := old_dst[eq];
      for d: d_t do
        e1.moved[d] := false;
      end;
      if ek != E_SPLICE then
        e1.d := free.e[0];
        pop_head(free);
        e1.moved[e1.d] := true;
      end;
    end;
    undefine d1;
    d1.kind := dk;
    if dk != D_NONE then
      d1.q := dq;
      d1.rd_est := old_est[dq];
      d1.rd_dst := old_dst[dq];
      d1.rd_first := old_first[dq];
      d1.rd_second := old_second[dq];
      d1.rd_next := old_next[dq];
    end;

    -- sequential reference, dequeue side first

    if dk = D_LAUNCH then
      d1.want := ref_h[dq].e[0];
      d1.want_cnt := ref_h[dq].cnt;
      pop_head(ref_h[dq]);
    elsif dk = D_POP then
      d1.want := ref_t[dq].e[0];
      d1.want_cnt := ref_t[dq].cnt;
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
          e1.moved[ref_t[eq].e[i]] := true;
        end;
      end;
      undefine ref_t[eq];
      ref_t[eq].cnt := 0;
    else
    end;

    drop_dead_reads();
    drop_unused_bypass();
    canonicalize();
  end;
end;

startstate
begin
  undefine est;
  undefine dst;
  undefine first;
  undefine second;
  undefine next;
  undefine link;
  undefine free;
  undefine ref_h;
  undefine ref_t;
  for q: q_t do
    est[q].spill := false;
    est[q].h := 0;
    for s: slot_t do
      est[q].s[s].epoch := false;
      est[q].s[s].enq := 0;
      dst[q][s].epoch := false;
      dst[q][s].head_valid := false;
      dst[q][s].next_valid := false;
      dst[q][s].deq := 0;
    end;
    ref_h[q].cnt := 0;
    ref_t[q].cnt := 0;
    ref_spill[q] := false;
  end;
  free.cnt := 0;
  for d: d_t do
    push(free, d);
  end;
  undefine e1;
  undefine e2;
  undefine last_e;
  undefine d1;
  undefine d2;
  undefine d3;
  undefine last_d;
  undefine last_n;
  e1.kind := E_NONE;
  e2.kind := E_NONE;
  last_e.kind := E_NONE;
  d1.kind := D_NONE;
  d2.kind := D_NONE;
  d3.kind := D_NONE;
  last_d.kind := D_NONE;
  last_n.kind := D_NONE;
end;

-- the tables of a queue with nothing in flight hold exactly its lists

function list_ok(q: q_t; s: slot_t; l: list_t): boolean;
var d: d_t;
begin
  if held(q, s) != l.cnt then
    return false;
  end;
  if dst[q][s].epoch != est[q].s[s].epoch then
    return false;
  end;
  if l.cnt = 0 then
    return !dst[q][s].head_valid & !dst[q][s].next_valid;
  end;
  if dst[q][s].next_valid & l.cnt < 2 then
    return false;
  end;
  if est[q].s[s].tail != l.e[l.cnt - 1] then
    return false;
  end;
  for i: idx_t do
    if i < l.cnt then
      if i = 0 then
        if dst[q][s].head_valid then
          d := dst[q][s].head;
        else
          d := first[q][s];
        end;
      elsif i = 1 then
        if dst[q][s].next_valid then
          d := next[q][s];
        else
          d := second[q][s];
        end;
      else
        d := link[d];
      end;
      if d != l.e[i] then
        return false;
      end;
    end;
  end;
  return true;
end;

invariant "tables hold the lists of every queue at rest"
  forall q: q_t do
    !busy(q) -> (est[q].spill = ref_spill[q]
                 & list_ok(q, est[q].h, ref_h[q])
                 & list_ok(q, 1 - est[q].h, ref_t[q]))
  endforall;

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
