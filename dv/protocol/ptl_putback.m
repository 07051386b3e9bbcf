-- Put-back of preemptable copies between the scheduler and one link, message level

const
  PKTS: 4;
  CLASSES: 2;
  MAX_DISP: 3;
  MAX_CELLS: 2;
  EV_DEPTH: 6;
  POISON: 1;

type
  pkt_t: 0..PKTS-1;
  pkt_count_t: 0..PKTS;
  class_t: 0..CLASSES-1;
  cells_t: 0..MAX_CELLS;
  disp_idx_t: 0..MAX_DISP-1;
  disp_count_t: 0..MAX_DISP;
  space_t: 0..3;
  ev_kind_t: enum { EV_GIVEBACK, EV_DONE, EV_PUTBACK };

  -- A dispatched copy as the scheduler keeps it until its end report
  copy_t: record
    pkt: pkt_t;
    resume: boolean;
    taken: boolean;
    reported: boolean;
    put_back: boolean;
  end;

  event_t: record
    kind: ev_kind_t;
    pkt: pkt_t;
    cells: cells_t;
  end;

var
  -- scheduler: class queues, dispatched copies in dispatch order, credit in hand
  queue: array [class_t] of record
    count: pkt_count_t;
    pkts: array [0..PKTS-1] of pkt_t;
  end;
  disp: array [disp_idx_t] of copy_t;
  disp_count: disp_count_t;
  stopped: boolean;
  resume_next: boolean;
  hand: array [class_t] of space_t;

  -- link, preemptable context
  active: boolean;
  putting_back: boolean;
  cur_pkt: pkt_t;
  cur_sent: cells_t;
  kill_pending: boolean;
  kill_pkt: pkt_t;
  kill_frag: cells_t;
  hold: boolean;

  -- events from the link to the core, in order
  ev_count: 0..EV_DEPTH;
  ev: array [0..EV_DEPTH-1] of event_t;

  -- receiver reassembly and the cells it holds
  open: boolean;
  open_pkt: pkt_t;
  open_frag: cells_t;
  occ: array [class_t] of space_t;

  -- ghost
  delivered: array [pkt_t] of boolean;
  gone: array [pkt_t] of boolean;
  poison_left: 0..POISON;

-- Packets 0 to 3 are queued in that order: 0 of class 0 with 2 cells, then
-- 1 cell each of classes 1, 0 and 1. The receive spaces are 3 and 2 cells.

function class_of(p: pkt_t): class_t;
begin
  return p % 2;
end;

function cells_of(p: pkt_t): cells_t;
begin
  if p = 0 then return 2; else return 1; endif;
end;

function space_of(c: class_t): space_t;
begin
  if c = 0 then return 3; else return 2; endif;
end;

-- events and the dispatch list

procedure raise(k: ev_kind_t; p: pkt_t; n: cells_t);
begin
  assert ev_count < EV_DEPTH "event crossing overflow";
  ev[ev_count].kind := k;
  ev[ev_count].pkt := p;
  ev[ev_count].cells := n;
  ev_count := ev_count + 1;
end;

procedure end_copy(p: pkt_t; giveback: cells_t; put_back: boolean);
begin
  if giveback > 0 then
    raise(EV_GIVEBACK, p, giveback);
  endif;
  if put_back then
    raise(EV_PUTBACK, p, 0);
  else
    raise(EV_DONE, p, 0);
  endif;
end;

function next_untaken(): disp_count_t;
begin
  for i: disp_idx_t do
    if i < disp_count then
      if !disp[i].taken then
        return i;
      endif;
    endif;
  endfor;
  return MAX_DISP;
end;

function oldest_unreported(): disp_count_t;
begin
  for i: disp_idx_t do
    if i < disp_count then
      if !disp[i].reported then
        return i;
      endif;
    endif;
  endfor;
  return MAX_DISP;
end;

procedure drop_copy(at: disp_idx_t);
begin
  for i: disp_idx_t do
    if i >= at & i + 1 < disp_count then
      disp[i] := disp[i + 1];
    endif;
  endfor;
  disp_count := disp_count - 1;
  undefine disp[disp_count];
end;

-- receiver

procedure free_open();
var c: class_t;
begin
  c := class_of(open_pkt);
  assert occ[c] >= open_frag "receiver frees more than it holds";
  hand[c] := hand[c] + open_frag;
  occ[c] := occ[c] - open_frag;
  open := false;
  undefine open_pkt;
  open_frag := 0;
end;

-- one link frame on the wire, with cells 1 or 0, taken in order by the peer
procedure wire(p: pkt_t; frag: cells_t; cells: cells_t; last: boolean; abort: boolean);
var c: class_t;
begin
  c := class_of(p);
  if frag = 0 then
    assert cells > 0 "empty abort of a packet that never started";
    if open then
      free_open();
    endif;
    open := true;
    open_pkt := p;
    open_frag := 0;
  else
    assert open & open_pkt = p & open_frag = frag "fragment without its packet";
  endif;
  assert occ[c] + cells <= space_of(c) "receive space overrun";
  occ[c] := occ[c] + cells;
  open_frag := open_frag + cells;
  if abort then
    free_open();
  elsif last then
    assert !delivered[p] "packet delivered twice";
    assert !gone[p] "poisoned packet delivered";
    for q: pkt_t do
      if q < p & class_of(q) = class_of(p) then
        assert delivered[q] | gone[q] "packet overtaken in its class";
      endif;
    endfor;
    delivered[p] := true;
    free_open();
  endif;
end;

startstate
begin
  undefine queue;
  queue[0].count := 2;
  queue[0].pkts[0] := 0;
  queue[0].pkts[1] := 2;
  queue[1].count := 2;
  queue[1].pkts[0] := 1;
  queue[1].pkts[1] := 3;
  undefine disp;
  disp_count := 0;
  stopped := false;
  resume_next := false;
  for c: class_t do
    hand[c] := space_of(c);
    occ[c] := 0;
  endfor;
  active := false;
  putting_back := false;
  undefine cur_pkt;
  undefine cur_sent;
  kill_pending := false;
  undefine kill_pkt;
  undefine kill_frag;
  hold := false;
  ev_count := 0;
  undefine ev;
  open := false;
  undefine open_pkt;
  open_frag := 0;
  for p: pkt_t do
    delivered[p] := false;
    gone[p] := false;
  endfor;
  poison_left := POISON;
end;

-- scheduler

ruleset c: class_t do
  rule "scheduler dispatches the head of class c"
    !stopped & queue[c].count > 0 & disp_count < MAX_DISP
    & hand[c] >= cells_of(queue[c].pkts[0])
  ==>
  var p: pkt_t;
  begin
    p := queue[c].pkts[0];
    hand[c] := hand[c] - cells_of(p);
    for i: 0..PKTS-2 do
      if i + 1 < queue[c].count then
        queue[c].pkts[i] := queue[c].pkts[i + 1];
      endif;
    endfor;
    queue[c].count := queue[c].count - 1;
    undefine queue[c].pkts[queue[c].count];
    disp[disp_count].pkt := p;
    disp[disp_count].resume := resume_next;
    disp[disp_count].taken := false;
    disp[disp_count].reported := false;
    disp[disp_count].put_back := false;
    disp_count := disp_count + 1;
    resume_next := false;
  end;
endruleset;

rule "scheduler takes an event"
  ev_count > 0
==>
var e: event_t;
var at: disp_count_t;
begin
  e := ev[0];
  for i: 0..EV_DEPTH-2 do
    if i + 1 < ev_count then
      ev[i] := ev[i + 1];
    endif;
  endfor;
  ev_count := ev_count - 1;
  undefine ev[ev_count];

  at := oldest_unreported();
  assert at < MAX_DISP "event for no outstanding copy";
  assert disp[at].pkt = e.pkt "end report out of dispatch order";
  assert disp[at].taken "report of a copy the link never took";
  switch e.kind
  case EV_GIVEBACK:
    assert hand[class_of(e.pkt)] + e.cells <= space_of(class_of(e.pkt)) "give-back over space";
    hand[class_of(e.pkt)] := hand[class_of(e.pkt)] + e.cells;
  case EV_DONE:
    drop_copy(at);
  case EV_PUTBACK:
    disp[at].reported := true;
    disp[at].put_back := true;
    stopped := true;
  endswitch;
end;

-- once every copy is reported, the put-back copies go to the heads of their
-- queues in dispatch order, and the next dispatch carries the resume flag
rule "scheduler pushes copies back"
  stopped & oldest_unreported() = MAX_DISP
==>
var n: pkt_count_t;
begin
  for c: class_t do
    n := 0;
    for i: disp_idx_t do
      if i < disp_count then
        if class_of(disp[i].pkt) = c then
          n := n + 1;
        endif;
      endif;
    endfor;
    if n > 0 then
      for i: 0..PKTS-1 do
        if PKTS - 1 - i >= n & PKTS - 1 - i - n < queue[c].count then
          queue[c].pkts[PKTS - 1 - i] := queue[c].pkts[PKTS - 1 - i - n];
        endif;
      endfor;
      n := 0;
      for i: disp_idx_t do
        if i < disp_count then
          if class_of(disp[i].pkt) = c then
            queue[c].pkts[n] := disp[i].pkt;
            n := n + 1;
          endif;
        endif;
      endfor;
      queue[c].count := queue[c].count + n;
    endif;
  endfor;
  disp_count := 0;
  undefine disp;
  stopped := false;
  resume_next := true;
end;

-- link

rule "link takes a metadata word"
  !active & !kill_pending & next_untaken() < MAX_DISP
==>
var at: disp_idx_t;
var p: pkt_t;
begin
  at := next_untaken();
  p := disp[at].pkt;
  disp[at].taken := true;
  if disp[at].resume then
    putting_back := false;
  endif;
  if putting_back then
    -- discarded unsent after a put-back
    end_copy(p, cells_of(p), true);
  else
    active := true;
    cur_pkt := p;
    cur_sent := 0;
  endif;
end;

rule "link sends a link frame of one cell"
  active & !hold
==>
var last: boolean;
begin
  last := cur_sent + 1 = cells_of(cur_pkt);
  wire(cur_pkt, cur_sent, 1, last, false);
  cur_sent := cur_sent + 1;
  if last then
    end_copy(cur_pkt, 0, false);
    active := false;
    undefine cur_pkt;
    undefine cur_sent;
  endif;
end;

rule "link sends the empty abort"
  kill_pending
==>
begin
  wire(kill_pkt, kill_frag, 0, false, true);
  kill_pending := false;
  undefine kill_pkt;
  undefine kill_frag;
end;

-- the window passes before the start, or the gate closes on a started copy:
-- between its link frames (an empty abort follows) or inside the next one,
-- which carries its cell and ends with K_ABORT
ruleset inside: boolean do
  rule "link puts the copy back"
    active & (!inside | (!hold & cur_sent + 1 < cells_of(cur_pkt)))
  ==>
  var p: pkt_t;
  var k: cells_t;
  begin
    p := cur_pkt;
    k := cur_sent;
    if inside then
      wire(p, k, 1, false, true);
      k := k + 1;
    elsif k > 0 then
      kill_pending := true;
      kill_pkt := p;
      kill_frag := k;
    endif;
    end_copy(p, cells_of(p) - k, true);
    putting_back := true;
    active := false;
    undefine cur_pkt;
    undefine cur_sent;
  end;
endruleset;

-- an uncorrectable cell: the copy ends with K_ABORT and is not put back
rule "link ends a poisoned copy"
  active & cur_sent > 0 & poison_left > 0
==>
begin
  poison_left := poison_left - 1;
  wire(cur_pkt, cur_sent, 0, false, true);
  gone[cur_pkt] := true;
  end_copy(cur_pkt, cells_of(cur_pkt) - cur_sent, false);
  active := false;
  undefine cur_pkt;
  undefine cur_sent;
end;

rule "hold takes effect"
  !hold
==>
begin
  hold := true;
end;

rule "hold released"
  hold
==>
begin
  hold := false;
end;

-- properties

function charged(c: class_t): 0..6;
var n: 0..6;
begin
  n := 0;
  for i: disp_idx_t do
    if i < disp_count then
      if class_of(disp[i].pkt) = c & !disp[i].reported then
        if active & disp[i].pkt = cur_pkt & disp[i].taken then
          n := n + cells_of(cur_pkt) - cur_sent;
        elsif !disp[i].taken then
          n := n + cells_of(disp[i].pkt);
        endif;
      endif;
    endif;
  endfor;
  for i: 0..EV_DEPTH-1 do
    if i < ev_count then
      if ev[i].kind = EV_GIVEBACK & class_of(ev[i].pkt) = c then
        n := n + ev[i].cells;
      endif;
    endif;
  endfor;
  return n;
end;

invariant "credit conservation"
  forall c: class_t do
    hand[c] + occ[c] + charged(c) = space_of(c)
  endforall;

invariant "one copy of a packet at a time"
  forall i: disp_idx_t do
    forall j: disp_idx_t do
      i >= disp_count | j >= disp_count | i = j | disp[i].pkt != disp[j].pkt
    endforall
  endforall;

liveness "every packet delivered or poisoned, all credit back"
  disp_count = 0 & ev_count = 0 & !active & !kill_pending & !hold
  & (forall p: pkt_t do delivered[p] | gone[p] endforall)
  & (forall c: class_t do hand[c] = space_of(c) endforall);
