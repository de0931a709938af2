const
  NQ: 2;
  NCLS: 1;
  MAXPKT: 2;
  MAXINF: 2;
  MAXINF_Q1: 1;
  SPOOL: 2;
  RPOOL: 4;
  LANDING: 2;
  NCELL: 6;
  NBLK: 3;
  NSLOT: 2;
  NPOP: 2;
  NTAG: 2;
  SPILL_TH: 2;
  EXIT_TH: 2;
  HDR_ERR_MAX: 2;

type
  q_t: 0..NQ-1;
  cls_t: 0..NCLS-1;
  seq_t: 0..MAXINF-1;
  size_t: 1..MAXPKT;
  pidx_t: 0..NPOP-1;
  blk_t: scalarset(NBLK);
  slot_t: 0..NSLOT-1;
  fill_t: 0..NSLOT;
  tag_t: scalarset(NTAG);
  lidx_t: 0..MAXINF-1;
  lcnt_t: 0..MAXINF;
  sidx_t: 0..NBLK-1;
  scnt_t: 0..NBLK;
  cnt_t: 0..NCELL;
  dcnt_t: 0..NBLK * NSLOT;

  mig_t: enum { NORMAL, SPILLING, CLOSING };
  bst_t: enum { B_FREE, B_AHEAD, B_STAGE, B_WRITE, B_DONE, B_LOST };
  tst_t: enum { T_FREE, T_ISSUED, T_LANDED, T_FLUSHED };

  pkt_t: record
    seq: seq_t;
    cls: cls_t;
    n: size_t;
    rf: boolean;
  end;

  list_t: record
    cnt: lcnt_t;
    e: array [lidx_t] of pkt_t;
  end;

  cell_t: record
    seq: seq_t;
    cls: cls_t;
    eop: boolean;
  end;

  blk_rec_t: record
    st: bst_t;
    q: q_t;
    fill: fill_t;
    slot: array [slot_t] of cell_t;
    wr_out: fill_t;
    issued: fill_t;
    committed: fill_t;
    retried: boolean;
  end;

  tag_rec_t: record
    st: tst_t;
    q: q_t;
    blk: blk_t;
    burst: slot_t;
  end;

  part_t: record
    seq: seq_t;
    cls: cls_t;
    got: size_t;
  end;

  popped_t: record
    seq: seq_t;
    cls: cls_t;
    left: size_t;
  end;

  -- packets popped and not yet staged, oldest first
  turn_t: record
    busy: boolean;
    q: q_t;
    pkt: array [pidx_t] of popped_t;
    npkt: 0..NPOP;
    blk: blk_t;
    has_blk: boolean;
  end;

  seg_t: record
    cnt: scnt_t;
    b: array [sidx_t] of blk_t;
  end;

var
  mig: array [q_t] of mig_t;
  h: array [q_t] of list_t;
  t: array [q_t] of list_t;
  seg: array [q_t] of seg_t;
  ahead: array [q_t] of blk_t;
  has_ahead: array [q_t] of boolean;
  part: array [q_t] of part_t;
  has_part: array [q_t] of boolean;
  inflight: array [q_t] of lcnt_t;

  blk: array [blk_t] of blk_rec_t;
  tag: array [tag_t] of tag_rec_t;
  turn: turn_t;

  free_cells: cnt_t;
  spool_used: cnt_t;
  rpool_used: cnt_t;
  loan_held: boolean;
  loan_owner: q_t;
  q_onchip: array [q_t] of cnt_t;
  q_dram: array [q_t] of dcnt_t;
  c_dram: array [cls_t] of 0..2 * NBLK * NSLOT;

  lossless: array [cls_t] of boolean;
  commit_pending: array [cls_t] of boolean;
  commit_done: array [cls_t] of boolean;
  dram_lost: boolean;
  hdr_errs: 0..HDR_ERR_MAX;

-- list procedures

procedure push(var l: list_t; p: pkt_t);
begin
  assert l.cnt < MAXINF "list overflow";
  l.e[l.cnt] := p;
  l.cnt := l.cnt + 1;
end;

procedure pop_head(var l: list_t);
begin
  assert l.cnt > 0 "pop of empty list";
  for i: lidx_t do
    if i + 1 < l.cnt then
      l.e[i] := l.e[i + 1];
    end;
  end;
  l.cnt := l.cnt - 1;
  undefine l.e[l.cnt];
end;

function list_cells(l: list_t): cnt_t;
var s: cnt_t;
begin
  s := 0;
  for i: lidx_t do
    if i < l.cnt then
      s := s + l.e[i].n;
    end;
  end;
  return s;
end;

procedure seg_pop(q: q_t);
begin
  for i: sidx_t do
    if i + 1 < seg[q].cnt then
      seg[q].b[i] := seg[q].b[i + 1];
    end;
  end;
  seg[q].cnt := seg[q].cnt - 1;
  undefine seg[q].b[seg[q].cnt];
end;

procedure seg_push(q: q_t; b: blk_t);
begin
  assert seg[q].cnt < NBLK "segment overflow";
  seg[q].b[seg[q].cnt] := b;
  seg[q].cnt := seg[q].cnt + 1;
end;

-- block pool

function pool_has_block(): boolean;
begin
  return exists b: blk_t do blk[b].st = B_FREE endexists;
end;

procedure free_block(b: blk_t);
begin
  undefine blk[b];
  blk[b].st := B_FREE;
end;

procedure alloc_ahead(q: q_t);
var done: boolean;
begin
  done := false;
  for b: blk_t do
    if !done & blk[b].st = B_FREE then
      blk[b].st := B_AHEAD;
      blk[b].q := q;
      ahead[q] := b;
      has_ahead[q] := true;
      done := true;
    end;
  end;
end;

-- ghost order: seq is the distance from the next packet the queue must deliver

procedure forget(q: q_t; s: seq_t; k: lcnt_t);
begin
  for i: lidx_t do
    if i < h[q].cnt & h[q].e[i].seq > s then
      h[q].e[i].seq := h[q].e[i].seq - k;
    end;
    if i < t[q].cnt & t[q].e[i].seq > s then
      t[q].e[i].seq := t[q].e[i].seq - k;
    end;
  end;
  if has_part[q] & part[q].seq > s then
    part[q].seq := part[q].seq - k;
  end;
  if turn.busy & turn.q = q then
    for i: pidx_t do
      if i < turn.npkt & turn.pkt[i].seq > s then
        turn.pkt[i].seq := turn.pkt[i].seq - k;
      end;
    end;
  end;
  for b: blk_t do
    if blk[b].st != B_FREE & blk[b].st != B_LOST & blk[b].st != B_AHEAD & blk[b].q = q then
      for j: slot_t do
        if j >= blk[b].committed & j < blk[b].fill then
          if blk[b].slot[j].seq > s then
            blk[b].slot[j].seq := blk[b].slot[j].seq - k;
          end;
        end;
      end;
    end;
  end;
  inflight[q] := inflight[q] - k;
end;

-- release of a refill reservation

procedure unreserve(q: q_t);
begin
  q_onchip[q] := q_onchip[q] - 1;
  rpool_used := rpool_used - 1;
end;

procedure give_back_loan(q: q_t);
begin
  if loan_held & loan_owner = q then
    loan_held := false;
    undefine loan_owner;
  end;
end;

procedure free_tag(g: tag_t);
begin
  undefine tag[g];
  tag[g].st := T_FREE;
end;

-- header read failed twice: the segment ends at once

procedure end_segment(q: q_t);
var lo: seq_t;
var dropped: lcnt_t;
var b: blk_t;
begin
  lo := h[q].cnt;
  dropped := 0;

  for g: tag_t do
    if tag[g].st = T_ISSUED & tag[g].q = q then
      unreserve(q);
      undefine tag[g].blk;
      undefine tag[g].burst;
      undefine tag[g].q;
      tag[g].st := T_FLUSHED;
    elsif tag[g].st = T_LANDED & tag[g].q = q then
      free_cells := free_cells + 1;
      unreserve(q);
      free_tag(g);
    end;
  end;

  if has_part[q] then
    free_cells := free_cells + part[q].got;
    q_onchip[q] := q_onchip[q] - part[q].got;
    rpool_used := rpool_used - part[q].got;
    undefine part[q];
    has_part[q] := false;
  end;
  give_back_loan(q);

  for i: sidx_t do
    if i < seg[q].cnt then
      b := seg[q].b[i];
      for j: slot_t do
        if j >= blk[b].committed & j < blk[b].fill then
          if blk[b].slot[j].eop then
            dropped := dropped + 1;
          end;
        end;
      end;
      undefine blk[b].slot;
      undefine blk[b].fill;
      undefine blk[b].issued;
      undefine blk[b].committed;
      undefine blk[b].retried;
      undefine blk[b].q;
      if blk[b].st != B_WRITE then
        undefine blk[b].wr_out;
      end;
      blk[b].st := B_LOST;
    end;
  end;
  undefine seg[q];
  seg[q].cnt := 0;

  if turn.busy & turn.q = q then
    for i: pidx_t do
      if i < turn.npkt then
        free_cells := free_cells + turn.pkt[i].left;
        dropped := dropped + 1;
      end;
    end;
    undefine turn;
    turn.busy := false;
    turn.npkt := 0;
    turn.has_blk := false;
  end;

  if has_ahead[q] then
    free_block(ahead[q]);
    undefine ahead[q];
    has_ahead[q] := false;
  end;

  -- packets of S are the ones between H and T
  for i: lidx_t do
    if i < t[q].cnt then
      assert t[q].e[i].seq >= lo + dropped "T not behind S";
      t[q].e[i].seq := t[q].e[i].seq - dropped;
      push(h[q], t[q].e[i]);
    end;
  end;
  undefine t[q];
  t[q].cnt := 0;
  inflight[q] := inflight[q] - dropped;

  q_dram[q] := 0;
  dram_lost := true;
  mig[q] := NORMAL;
end;

-- counts used by the invariants

function s_cells(q: q_t; c: cls_t; any: boolean): dcnt_t;
var s: dcnt_t;
var b: blk_t;
begin
  s := 0;
  if turn.busy & turn.q = q then
    for i: pidx_t do
      if i < turn.npkt & (any | turn.pkt[i].cls = c) then
        s := s + turn.pkt[i].left;
      end;
    end;
  end;
  for i: sidx_t do
    if i < seg[q].cnt then
      b := seg[q].b[i];
      for j: slot_t do
        if j >= blk[b].committed & j < blk[b].fill then
          if any | blk[b].slot[j].cls = c then
            s := s + 1;
          end;
        end;
      end;
    end;
  end;
  return s;
end;

function tags_of(q: q_t; landed_only: boolean): cnt_t;
var s: cnt_t;
begin
  s := 0;
  for g: tag_t do
    if (tag[g].st = T_LANDED | (!landed_only & tag[g].st = T_ISSUED)) & tag[g].q = q then
      s := s + 1;
    end;
  end;
  return s;
end;

function part_cells(q: q_t): cnt_t;
begin
  if has_part[q] then
    return part[q].got;
  end;
  return 0;
end;

function s_holds_data(q: q_t): boolean;
begin
  return seg[q].cnt > 0 | (turn.busy & turn.q = q);
end;

function s_drained(q: q_t): boolean;
begin
  return seg[q].cnt = 0
       & !(turn.busy & turn.q = q)
       & !has_part[q]
       & !exists g: tag_t do (tag[g].st = T_ISSUED | tag[g].st = T_LANDED) & tag[g].q = q endexists;
end;

-- ingress and launch

-- queue 1 holds one maximum packet, enough to load the shared pools
ruleset q: q_t; c: cls_t; n: size_t do
  rule "enqueue"
    inflight[q] < (q = 0 ? MAXINF : MAXINF_Q1) & (q = 0 | (c = NCLS - 1 & n = MAXPKT))
    & spool_used + n <= SPOOL & free_cells >= n
  ==>
  var p: pkt_t;
  begin
    p.seq := inflight[q];
    p.cls := c;
    p.n := n;
    p.rf := false;
    if mig[q] = NORMAL then
      push(h[q], p);
    else
      push(t[q], p);
    end;
    inflight[q] := inflight[q] + 1;
    spool_used := spool_used + n;
    free_cells := free_cells - n;
    q_onchip[q] := q_onchip[q] + n;
  end;
end;

ruleset q: q_t do
  rule "launch"
    h[q].cnt > 0
  ==>
  var p: pkt_t;
  begin
    p := h[q].e[0];
    assert p.seq = 0 "launch out of order";
    pop_head(h[q]);
    free_cells := free_cells + p.n;
    q_onchip[q] := q_onchip[q] - p.n;
    if p.rf then
      rpool_used := rpool_used - p.n;
    else
      spool_used := spool_used - p.n;
    end;
    forget(q, 0, 1);
  end;
end;

-- migration state

ruleset q: q_t do
  rule "spill enter"
    mig[q] = NORMAL & q_onchip[q] >= SPILL_TH
  ==>
  begin
    assert seg[q].cnt = 0 & t[q].cnt = 0 & !has_ahead[q] "normal queue with a segment";
    mig[q] := SPILLING;
  end;

  rule "spill exit"
    mig[q] = SPILLING & q_onchip[q] + q_dram[q] < EXIT_TH
  ==>
  begin
    mig[q] := CLOSING;
  end;

  rule "respill"
    mig[q] = CLOSING & q_onchip[q] >= SPILL_TH & s_holds_data(q) & has_ahead[q]
  ==>
  begin
    mig[q] := SPILLING;
  end;

  rule "splice"
    mig[q] = CLOSING & s_drained(q)
  ==>
  begin
    if has_ahead[q] then
      free_block(ahead[q]);
      undefine ahead[q];
      has_ahead[q] := false;
    end;
    for i: lidx_t do
      if i < t[q].cnt then
        push(h[q], t[q].e[i]);
      end;
    end;
    undefine t[q];
    t[q].cnt := 0;
    mig[q] := NORMAL;
  end;
end;

-- spill engine, one queue per turn

ruleset q: q_t do
  rule "turn start"
    !turn.busy & mig[q] = SPILLING & t[q].cnt > 0
  ==>
  begin
    if seg[q].cnt = 0 & !has_ahead[q] then
      alloc_ahead(q);
    end;
    if has_ahead[q] then
      turn.busy := true;
      turn.q := q;
      turn.npkt := 0;
      turn.has_blk := false;
    else
      mig[q] := CLOSING;
    end;
  end;
end;

function turn_room(): 0..2 * NSLOT;
var r: 0..2 * NSLOT;
begin
  r := 0;
  if turn.has_blk then
    r := NSLOT - blk[turn.blk].fill;
  end;
  if has_ahead[turn.q] then
    r := r + NSLOT;
  end;
  return r;
end;

-- cells popped and not yet staged
function popped_left(): 0..2 * NSLOT + NPOP * MAXPKT;
var r: 0..2 * NSLOT + NPOP * MAXPKT;
begin
  r := 0;
  for i: pidx_t do
    if i < turn.npkt then
      r := r + turn.pkt[i].left;
    end;
  end;
  return r;
end;

function block_rest(): 0..NSLOT;
begin
  if turn.has_blk then
    return NSLOT - blk[turn.blk].fill;
  end;
  return NSLOT;
end;

-- pops run ahead of staging until the popped cells fill the open block, and each
-- is checked against the room left after the packets popped before it
rule "spill pop"
  turn.busy & turn.npkt < NPOP & popped_left() < block_rest() & mig[turn.q] = SPILLING
  & t[turn.q].cnt > 0
==>
var q: q_t;
var p: pkt_t;
begin
  q := turn.q;
  p := t[q].e[0];
  if lossless[p.cls] then
    mig[q] := CLOSING;
  elsif turn_room() < popped_left() + p.n then
    mig[q] := CLOSING;
  else
    assert !lossless[p.cls] "lossless packet popped for DRAM";
    pop_head(t[q]);
    turn.pkt[turn.npkt].seq := p.seq;
    turn.pkt[turn.npkt].cls := p.cls;
    turn.pkt[turn.npkt].left := p.n;
    turn.npkt := turn.npkt + 1;
    q_onchip[q] := q_onchip[q] - p.n;
    spool_used := spool_used - p.n;
    q_dram[q] := q_dram[q] + p.n;
    c_dram[p.cls] := c_dram[p.cls] + p.n;
  end;
end;

procedure write_block(b: blk_t);
begin
  blk[b].st := B_WRITE;
  blk[b].wr_out := blk[b].fill;
end;

rule "spill stage"
  turn.busy & turn.npkt > 0
==>
var q: q_t;
var b: blk_t;
var f: fill_t;
begin
  q := turn.q;
  if !turn.has_blk then
    assert has_ahead[q] "popped packet with no block";
    b := ahead[q];
    undefine ahead[q];
    has_ahead[q] := false;
    blk[b].st := B_STAGE;
    blk[b].fill := 0;
    blk[b].issued := 0;
    blk[b].committed := 0;
    blk[b].retried := false;
    seg_push(q, b);
    turn.blk := b;
    turn.has_blk := true;
    alloc_ahead(q);
  end;
  b := turn.blk;
  f := blk[b].fill;
  assert !commit_done[turn.pkt[0].cls] | dram_lost "cell staged after commit done";
  blk[b].slot[f].seq := turn.pkt[0].seq;
  blk[b].slot[f].cls := turn.pkt[0].cls;
  blk[b].slot[f].eop := turn.pkt[0].left = 1;
  blk[b].fill := f + 1;
  free_cells := free_cells + 1;
  if turn.pkt[0].left = 1 then
    for i: pidx_t do
      if i + 1 < turn.npkt then
        turn.pkt[i] := turn.pkt[i + 1];
      end;
    end;
    undefine turn.pkt[turn.npkt - 1];
    turn.npkt := turn.npkt - 1;
  else
    turn.pkt[0].left := turn.pkt[0].left - 1;
  end;
  if blk[b].fill = NSLOT then
    write_block(b);
    undefine turn.blk;
    turn.has_blk := false;
    if !has_ahead[q] & mig[q] = SPILLING then
      mig[q] := CLOSING;
    end;
  end;
end;

rule "turn end"
  turn.busy & turn.npkt = 0
==>
var q: q_t;
begin
  q := turn.q;
  if turn.has_blk then
    write_block(turn.blk);
  end;
  undefine turn;
  turn.busy := false;
  turn.npkt := 0;
  turn.has_blk := false;
  if !has_ahead[q] & mig[q] = SPILLING then
    mig[q] := CLOSING;
  end;
end;

-- a BRESP error is counted only, so one rule stands for both responses
ruleset b: blk_t do
  rule "write response"
    (blk[b].st = B_WRITE | blk[b].st = B_LOST) & !isundefined(blk[b].wr_out)
  ==>
  begin
    assert blk[b].wr_out > 0 "write response with none outstanding";
    blk[b].wr_out := blk[b].wr_out - 1;
    if blk[b].wr_out = 0 then
      if blk[b].st = B_WRITE then
        blk[b].st := B_DONE;
      else
        undefine blk[b].wr_out;
      end;
    end;
  end;
end;

-- refill engine

function next_read(q: q_t): sidx_t;
var r: sidx_t;
var found: boolean;
begin
  found := false;
  r := 0;
  for i: sidx_t do
    if !found & i < seg[q].cnt then
      if blk[seg[q].b[i]].issued < NSLOT then
        r := i;
        found := true;
      end;
    end;
  end;
  return r;
end;

function can_read(q: q_t): boolean;
var i: sidx_t;
var b: blk_t;
begin
  if mig[q] = NORMAL then
    return false;
  end;
  if !exists i: sidx_t do i < seg[q].cnt & blk[seg[q].b[i]].issued < NSLOT endexists then
    return false;
  end;
  i := next_read(q);
  b := seg[q].b[i];
  if blk[b].st != B_DONE then
    return false;
  end;
  -- the address of a later block comes from the header of the one before it
  if i > 0 then
    if blk[seg[q].b[i - 1]].committed = 0 then
      return false;
    end;
  end;
  return true;
end;

function holds_loan(q: q_t): boolean;
begin
  return loan_held & loan_owner = q;
end;

-- every burst reserves one cell
function ordinary_room(): boolean;
begin
  return rpool_used + 1 <= RPOOL - LANDING;
end;

function holder_room(q: q_t): boolean;
begin
  return rpool_used + 1 <= RPOOL & tags_of(q, false) = 0;
end;

function may_borrow(q: q_t): boolean;
begin
  return !loan_held & has_part[q] & rpool_used <= RPOOL - LANDING;
end;

-- the holder reserves only under its own limits; another queue borrows only
-- when its ordinary reservation fails
function can_reserve(q: q_t): boolean;
begin
  if holds_loan(q) then
    return holder_room(q);
  end;
  return ordinary_room() | (may_borrow(q) & holder_room(q));
end;

ruleset q: q_t; g: tag_t do
  rule "refill issue"
    tag[g].st = T_FREE & can_read(q) & can_reserve(q)
  ==>
  var b: blk_t;
  begin
    if !holds_loan(q) & !ordinary_room() then
      loan_held := true;
      loan_owner := q;
    end;
    b := seg[q].b[next_read(q)];
    tag[g].st := T_ISSUED;
    tag[g].q := q;
    tag[g].blk := b;
    tag[g].burst := blk[b].issued;
    blk[b].issued := blk[b].issued + 1;
    q_onchip[q] := q_onchip[q] + 1;
    rpool_used := rpool_used + 1;
  end;
end;

-- a data burst with an error lands as usual, so only header errors get a rule
-- of their own; they are injected on queue 0 only, to bound the run
ruleset g: tag_t; ok: boolean do
  rule "read return"
    (tag[g].st = T_FLUSHED & ok)
    | (tag[g].st = T_ISSUED & (ok | (tag[g].burst = 0 & hdr_errs < HDR_ERR_MAX & tag[g].q = 0)))
  ==>
  var q: q_t;
  var b: blk_t;
  begin
    if tag[g].st = T_FLUSHED then
      free_tag(g);
    elsif !ok & tag[g].burst = 0 & hdr_errs < HDR_ERR_MAX & tag[g].q = 0 then
      q := tag[g].q;
      b := tag[g].blk;
      hdr_errs := hdr_errs + 1;
      if !blk[b].retried then
        blk[b].retried := true;
      else
        end_segment(q);
      end;
    elsif free_cells > 0 then
      tag[g].st := T_LANDED;
      free_cells := free_cells - 1;
    end;
  end;
end;

ruleset q: q_t; g: tag_t do
  rule "refill commit"
    seg[q].cnt > 0 & tag[g].st = T_LANDED & tag[g].q = q
    & tag[g].blk = seg[q].b[0] & tag[g].burst = blk[seg[q].b[0]].committed
  ==>
  var b: blk_t;
  var j: slot_t;
  var s: cell_t;
  var p: pkt_t;
  begin
    b := seg[q].b[0];
    j := tag[g].burst;
    if j < blk[b].fill then
      s := blk[b].slot[j];
      if has_part[q] then
        assert part[q].seq = s.seq & part[q].cls = s.cls "cell of another packet";
        part[q].got := part[q].got + 1;
      else
        part[q].seq := s.seq;
        part[q].cls := s.cls;
        part[q].got := 1;
        has_part[q] := true;
      end;
      q_dram[q] := q_dram[q] - 1;
      c_dram[s.cls] := c_dram[s.cls] - 1;
      if s.eop then
        p.seq := part[q].seq;
        p.cls := part[q].cls;
        p.n := part[q].got;
        p.rf := true;
        push(h[q], p);
        undefine part[q];
        has_part[q] := false;
      end;
      undefine blk[b].slot[j];
    else
      free_cells := free_cells + 1;
      unreserve(q);
    end;
    free_tag(g);
    if !has_part[q] then
      give_back_loan(q);
    end;
    blk[b].committed := blk[b].committed + 1;
    if blk[b].committed = NSLOT then
      free_block(b);
      seg_pop(q);
    end;
  end;
end;

-- configuration

ruleset c: cls_t do
  rule "commit lossless"
    !lossless[c]
  ==>
  begin
    lossless[c] := true;
    commit_pending[c] := true;
  end;

  rule "commit done"
    commit_pending[c] & (c_dram[c] = 0 | dram_lost)
  ==>
  begin
    commit_pending[c] := false;
    commit_done[c] := true;
  end;
end;

rule "class dram clear"
  dram_lost & forall q: q_t do q_dram[q] = 0 endforall
  & exists c: cls_t do c_dram[c] != 0 endexists
==>
begin
  for c: cls_t do
    c_dram[c] := 0;
  end;
end;

startstate
begin
  undefine mig;
  undefine h;
  undefine t;
  undefine seg;
  undefine ahead;
  undefine part;
  undefine blk;
  undefine tag;
  undefine turn;
  undefine loan_owner;
  for q: q_t do
    mig[q] := NORMAL;
    h[q].cnt := 0;
    t[q].cnt := 0;
    seg[q].cnt := 0;
    has_ahead[q] := false;
    has_part[q] := false;
    inflight[q] := 0;
    q_onchip[q] := 0;
    q_dram[q] := 0;
  end;
  for b: blk_t do
    blk[b].st := B_FREE;
  end;
  for g: tag_t do
    tag[g].st := T_FREE;
  end;
  turn.busy := false;
  turn.npkt := 0;
  turn.has_blk := false;
  free_cells := NCELL;
  spool_used := 0;
  rpool_used := 0;
  loan_held := false;
  for c: cls_t do
    c_dram[c] := 0;
    lossless[c] := false;
    commit_pending[c] := false;
    commit_done[c] := false;
  end;
  dram_lost := false;
  hdr_errs := 0;
end;

-- invariants

function cells_held(): 0..4 * NCELL;
var s: 0..4 * NCELL;
begin
  s := free_cells;
  for q: q_t do
    s := s + list_cells(h[q]) + list_cells(t[q]) + part_cells(q) + tags_of(q, true);
  end;
  if turn.busy then
    s := s + popped_left();
  end;
  return s;
end;

invariant "every cell free or owned once"
  cells_held() = NCELL;

function pools_match(): boolean;
var sp: 0..4 * NCELL;
var rp: 0..4 * NCELL;
begin
  sp := 0;
  rp := 0;
  for q: q_t do
    for i: lidx_t do
      if i < h[q].cnt then
        if h[q].e[i].rf then
          rp := rp + h[q].e[i].n;
        else
          sp := sp + h[q].e[i].n;
        end;
      end;
      if i < t[q].cnt then
        assert !t[q].e[i].rf "refilled packet in T";
        sp := sp + t[q].e[i].n;
      end;
    end;
    rp := rp + part_cells(q) + tags_of(q, false);
  end;
  return sp = spool_used & rp = rpool_used;
end;

invariant "pool counters equal what is held"
  pools_match();

invariant "queue counters equal what is held"
  forall q: q_t do
    q_onchip[q] = list_cells(h[q]) + list_cells(t[q]) + part_cells(q) + tags_of(q, false)
    & q_dram[q] = s_cells(q, 0, true)
  endforall;

function class_in_dram(c: cls_t): dcnt_t;
var s: dcnt_t;
begin
  s := 0;
  for q: q_t do
    s := s + s_cells(q, c, false);
  end;
  return s;
end;

invariant "class dram counters equal what is held"
  forall c: cls_t do
    dram_lost ? c_dram[c] >= class_in_dram(c) : c_dram[c] = class_in_dram(c)
  endforall;

invariant "commit done only with no class cells in dram"
  forall c: cls_t do
    (commit_done[c] & !dram_lost) -> class_in_dram(c) = 0
  endforall;

-- every packet of a queue is held exactly once, counted where its last cell is

function holders(q: q_t; s: seq_t): 0..4 * MAXINF;
var n: 0..4 * MAXINF;
var b: blk_t;
begin
  n := 0;
  for i: lidx_t do
    if i < h[q].cnt & h[q].e[i].seq = s then
      n := n + 1;
    end;
    if i < t[q].cnt & t[q].e[i].seq = s then
      n := n + 1;
    end;
  end;
  if turn.busy & turn.q = q then
    for i: pidx_t do
      if i < turn.npkt & turn.pkt[i].seq = s then
        n := n + 1;
      end;
    end;
  end;
  for i: sidx_t do
    if i < seg[q].cnt then
      b := seg[q].b[i];
      for j: slot_t do
        if j >= blk[b].committed & j < blk[b].fill then
          if blk[b].slot[j].eop & blk[b].slot[j].seq = s then
            n := n + 1;
          end;
        end;
      end;
    end;
  end;
  return n;
end;

invariant "each admitted packet held once"
  forall q: q_t do
    forall s: seq_t do
      holders(q, s) = (s < inflight[q] ? 1 : 0)
    endforall
  endforall;

-- every block is free, lost, or owned by exactly one queue place

function block_refs(b: blk_t): 0..2 * NQ * NBLK;
var n: 0..2 * NQ * NBLK;
begin
  n := 0;
  for q: q_t do
    if has_ahead[q] & ahead[q] = b then
      n := n + 1;
    end;
    for i: sidx_t do
      if i < seg[q].cnt & seg[q].b[i] = b then
        n := n + 1;
        if blk[b].q != q then
          n := n + NBLK;
        end;
      end;
    end;
  end;
  return n;
end;

invariant "every block free or owned once"
  forall b: blk_t do
    block_refs(b) = ((blk[b].st = B_FREE | blk[b].st = B_LOST) ? 0 : 1)
  endforall;

invariant "staging block belongs to the turn"
  forall b: blk_t do
    blk[b].st = B_STAGE -> (turn.busy & turn.has_blk & turn.blk = b)
  endforall;

invariant "tags point into their segment"
  forall g: tag_t do
    (tag[g].st = T_ISSUED | tag[g].st = T_LANDED)
    -> exists i: sidx_t do i < seg[tag[g].q].cnt & seg[tag[g].q].b[i] = tag[g].blk endexists
  endforall;

invariant "normal queue has no segment"
  forall q: q_t do
    mig[q] = NORMAL -> (t[q].cnt = 0 & s_drained(q) & !has_ahead[q])
  endforall;

invariant "refill pool within its size"
  rpool_used <= RPOOL;

invariant "loan holder finishing one packet"
  loan_held -> (has_part[loan_owner] & tags_of(loan_owner, false) <= 1);

function quiet(): boolean;
begin
  return forall q: q_t do
           mig[q] = NORMAL & inflight[q] = 0 & q_onchip[q] = 0 & q_dram[q] = 0
         endforall
         & !turn.busy
         & forall g: tag_t do tag[g].st = T_FREE endforall
         & forall b: blk_t do blk[b].st = B_FREE | (blk[b].st = B_LOST & isundefined(blk[b].wr_out)) endforall
         & free_cells = NCELL & spool_used = 0 & rpool_used = 0 & !loan_held;
end;

liveness "drains when arrivals stop"
  quiet();
