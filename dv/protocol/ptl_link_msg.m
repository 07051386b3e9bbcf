-- Endpoint link retry, credit and init protocol, message level

const
  SEQ_N: 6;
  MAX_OUT: 2;
  SPACE: 2;
  CNT_N: 6;
  CH_DEPTH: 2;
  PKTS: 3;
  EPOCH_N: 4;
  REPLAY_LIMIT: 1;
  MAX_CELLS: 2;
  FAULTS: 2;
  -- the liveness check and the hub reset are slow and run on smaller sizes,
  -- see the run script
  CHECK_DRAIN: 0;
  HUB_RESET: 0;

type
  seq_t: 0..SEQ_N-1;
  cnt_t: 0..CNT_N-1;
  pkt_t: 0..PKTS-1;
  pkt_count_t: 0..PKTS;
  epoch_t: 0..EPOCH_N-1;
  cells_t: 0..MAX_CELLS;
  occ_t: 0..SPACE;
  state_t: enum { ST_INIT, ST_UP };
  kind_t: enum { M_FRAME, M_ACK, M_NAK, M_CREDIT, M_SYNC, M_INIT };
  fate_t: enum { F_LIVE, F_GONE, F_MAYBE };

  -- One link frame or control block. Fields a kind does not use stay undefined.
  msg_t: record
    kind: kind_t;
    seq: seq_t;
    pkt: pkt_t;
    cells: 0..1;
    first: boolean;
    last: boolean;
    abort: boolean;
    bad: boolean;
    value: cnt_t;
    epoch: epoch_t;
    echo_valid: boolean;
    echo: epoch_t;
    kept: boolean;
    sender_up: boolean;
  end;

  chan_t: record
    count: 0..CH_DEPTH;
    msgs: array [0..CH_DEPTH-1] of msg_t;
  end;

  stored_t: record
    pkt: pkt_t;
    cells: 0..1;
    first: boolean;
    last: boolean;
    abort: boolean;
  end;

  init_t: record
    state: state_t;
    epoch: epoch_t;
    kept: boolean;
    has_state: boolean;
    peer_valid: boolean;
    peer_epoch: epoch_t;
    peer_es: seq_t;
    peer_kept: boolean;
    answer: boolean;
  end;

var
  -- channels, hub to endpoint and endpoint to hub
  down: chan_t;
  up: chan_t;

  -- hub transmitter
  hub: init_t;
  hub_ns: seq_t;
  hub_as: seq_t;
  hub_rp: seq_t;
  hub_replay: boolean;
  hub_rcount: 0..REPLAY_LIMIT;
  hub_store: array [seq_t] of stored_t;
  hub_g: cnt_t;
  hub_c: cnt_t;
  hub_cur_valid: boolean;
  hub_cur_pkt: pkt_t;
  hub_cur_n: 1..MAX_CELLS;
  hub_cur_sent: cells_t;
  hub_cur_kill: boolean;
  hub_next_pkt: pkt_count_t;

  -- endpoint receiver
  ep: init_t;
  ep_es: seq_t;
  ep_nak_sent: boolean;
  ep_nak_pending: boolean;
  ep_ack_pending: boolean;
  ep_sync_pending: boolean;
  ep_ack_yield: boolean;
  ep_open: boolean;
  ep_open_pkt: pkt_t;
  ep_open_cells: occ_t;
  ep_dropping: boolean;
  ep_app: occ_t;
  ep_occ: occ_t;
  ep_g: cnt_t;
  ep_return: occ_t;

  -- ghost: fate of each packet and the next one the endpoint must deliver
  fate: array [pkt_t] of fate_t;
  expect: pkt_count_t;

  -- faults left to inject
  faults: 0..FAULTS;

-- modular arithmetic and channels

function seq_add(a: seq_t; n: 0..SEQ_N): seq_t;
begin
  return (a + n) % SEQ_N;
end;

function seq_dist(a: seq_t; b: seq_t): 0..SEQ_N-1;
begin
  return (a - b + SEQ_N) % SEQ_N;
end;

function cnt_add(a: cnt_t; n: 0..CNT_N): cnt_t;
begin
  return (a + n) % CNT_N;
end;

function cnt_sub(a: cnt_t; n: 0..CNT_N): cnt_t;
begin
  return (a - n + CNT_N) % CNT_N;
end;

-- signed difference a - b modulo the count space
function cnt_diff(a: cnt_t; b: cnt_t): -CNT_N..CNT_N;
var d: 0..CNT_N;
begin
  d := (a - b + CNT_N) % CNT_N;
  if d >= CNT_N / 2 then
    return d - CNT_N;
  else
    return d;
  endif;
end;

function outstanding(): 0..SEQ_N-1;
begin
  return seq_dist(hub_ns, hub_as);
end;

procedure push(var ch: chan_t; m: msg_t);
begin
  assert ch.count < CH_DEPTH "channel full";
  ch.msgs[ch.count] := m;
  ch.count := ch.count + 1;
end;

procedure pop(var ch: chan_t);
begin
  for i: 0..CH_DEPTH-2 do
    if i + 1 < ch.count then
      ch.msgs[i] := ch.msgs[i + 1];
    endif;
  endfor;
  ch.count := ch.count - 1;
  undefine ch.msgs[ch.count];
end;

procedure drop_at(var ch: chan_t; at: 0..CH_DEPTH-1);
begin
  for i: 0..CH_DEPTH-2 do
    if i >= at & i + 1 < ch.count then
      ch.msgs[i] := ch.msgs[i + 1];
    endif;
  endfor;
  ch.count := ch.count - 1;
  undefine ch.msgs[ch.count];
end;

procedure clear_chan(var ch: chan_t);
begin
  ch.count := 0;
  undefine ch.msgs;
end;

procedure start_init(var side: init_t; kept: boolean);
begin
  side.state := ST_INIT;
  side.epoch := (side.epoch + 1) % EPOCH_N;
  side.kept := kept;
  if !kept then
    side.has_state := false;
  endif;
  side.peer_valid := false;
  undefine side.peer_epoch;
  undefine side.peer_es;
  undefine side.peer_kept;
  side.answer := true;
end;

procedure free_hub_before(new_as: seq_t);
begin
  while hub_as != new_as do
    undefine hub_store[hub_as];
    hub_as := seq_add(hub_as, 1);
  endwhile;
end;

-- endpoint frees cells and grants them back
procedure ep_free(n: occ_t);
begin
  assert ep_occ >= n "endpoint frees more than it holds";
  ep_occ := ep_occ - n;
  ep_g := cnt_add(ep_g, n);
  -- pending returns are cleared while the link is not up, and the sync
  -- that follows a kept-state resume repairs them
  if ep.state = ST_UP then
    ep_return := ep_return + n;
  endif;
end;

-- a packet identity leaves the ghost window once the endpoint is past it
procedure deliver(p: pkt_t);
begin
  while expect < p & fate[expect] != F_LIVE do
    undefine fate[expect];
    expect := expect + 1;
  endwhile;
  assert expect = p "packet lost, duplicated or out of order";
  assert fate[p] != F_GONE "aborted packet delivered";
  undefine fate[p];
  expect := expect + 1;
end;

procedure hub_restart();
begin
  -- restart at zero: unacked frames may or may not have made it
  while hub_as != hub_ns do
    if hub_store[hub_as].last & !hub_store[hub_as].abort then
      if !isundefined(fate[hub_store[hub_as].pkt]) then
        if fate[hub_store[hub_as].pkt] = F_LIVE then
          fate[hub_store[hub_as].pkt] := F_MAYBE;
        endif;
      endif;
    endif;
    undefine hub_store[hub_as];
    hub_as := seq_add(hub_as, 1);
  endwhile;
  hub_cur_kill := false;
  if hub_cur_valid then
    fate[hub_cur_pkt] := F_GONE;
    hub_cur_valid := false;
    undefine hub_cur_pkt;
    undefine hub_cur_n;
    undefine hub_cur_sent;
  endif;
  -- a frame already complete but not yet acked may still be in flight
  for p: pkt_t do
    if !isundefined(fate[p]) then
      if fate[p] = F_LIVE then
        fate[p] := F_MAYBE;
      endif;
    endif;
  endfor;
  hub_ns := 0;
  hub_as := 0;
  hub_replay := false;
  undefine hub_rp;
  hub_rcount := 0;
  hub_g := 0;
  hub_c := 0;
end;

procedure hub_up();
var both: boolean;
begin
  both := hub.kept & hub.peer_kept;
  hub.state := ST_UP;
  hub.has_state := true;
  if both then
    assert seq_dist(hub.peer_es, hub_as) <= outstanding() "peer ES outside the window";
    free_hub_before(hub.peer_es);
    hub_rcount := 0;
    if hub_as != hub_ns then
      hub_rp := hub_as;
      hub_replay := true;
    else
      hub_replay := false;
      undefine hub_rp;
    endif;
  else
    hub_restart();
  endif;
end;

procedure ep_up();
var both: boolean;
begin
  both := ep.kept & ep.peer_kept;
  ep.state := ST_UP;
  ep.has_state := true;
  ep_nak_pending := false;
  ep_ack_pending := false;
  ep_ack_yield := false;
  ep_return := 0;
  ep_sync_pending := both;
  if !both then
    ep_es := 0;
    ep_nak_sent := false;
    ep_nak_pending := false;
    ep_ack_pending := false;
    if ep_open then
      ep_occ := ep_occ - ep_open_cells;
      ep_open := false;
      undefine ep_open_pkt;
      ep_open_cells := 0;
    endif;
    ep_dropping := false;
    ep_g := SPACE - ep_occ;
    ep_return := SPACE - ep_occ;
  endif;
end;

-- init block handling, shared by both sides
procedure take_init(var side: init_t; m: msg_t; my_es: seq_t; var went_up: boolean);
begin
  went_up := false;
  if side.state = ST_INIT & m.echo_valid & m.echo = side.epoch & !side.peer_valid then
    -- an acknowledge before any block of the peer in this epoch may be stale and
    -- echo an epoch number reused after a reset, so move to a fresh epoch first
    start_init(side, side.has_state);
    side.peer_valid := true;
    side.peer_epoch := m.epoch;
    side.peer_es := m.seq;
    side.peer_kept := m.kept;
    if !m.kept then
      side.has_state := false;
    endif;
  elsif side.state = ST_INIT then
    side.peer_valid := true;
    side.peer_epoch := m.epoch;
    side.peer_es := m.seq;
    side.peer_kept := m.kept;
    -- a restart is certain now, so the old state must never be offered again
    if !m.kept then
      side.has_state := false;
    endif;
    if m.echo_valid & m.echo = side.epoch then
      went_up := true;
      side.answer := true;
    else
      side.answer := true;
    endif;
  else
    -- an up side answers a peer that is still initializing and ignores one
    -- that is up, so answers never bounce between two up sides
    -- a block that echoes none of our epochs comes from a peer that restarted,
    -- possibly under an epoch number we already recorded (a link-domain reset)
    if side.peer_valid & m.epoch = side.peer_epoch & m.echo_valid then
      if !m.sender_up then
        side.answer := true;
      endif;
    else
      start_init(side, side.has_state);
      side.peer_valid := true;
      side.peer_epoch := m.epoch;
      side.peer_es := m.seq;
      side.peer_kept := m.kept;
      if !m.kept then
        side.has_state := false;
      endif;
    endif;
  endif;
end;

function init_msg(side: init_t; my_es: seq_t): msg_t;
var m: msg_t;
begin
  undefine m;
  m.kind := M_INIT;
  m.epoch := side.epoch;
  m.seq := my_es;
  m.kept := side.kept;
  m.sender_up := side.state = ST_UP;
  m.echo_valid := side.peer_valid;
  if side.peer_valid then
    m.echo := side.peer_epoch;
  endif;
  return m;
end;

procedure hub_start_replay(from: seq_t);
begin
  if hub_rcount = REPLAY_LIMIT then
    start_init(hub, false);
  else
    hub_rcount := hub_rcount + 1;
    hub_rp := from;
    hub_replay := true;
  endif;
end;

startstate
begin
  undefine down;
  undefine up;
  down.count := 0;
  up.count := 0;

  undefine hub;
  hub.state := ST_INIT;
  hub.epoch := 0;
  hub.kept := false;
  hub.has_state := false;
  hub.peer_valid := false;
  hub.answer := true;
  hub_ns := 0;
  hub_as := 0;
  undefine hub_rp;
  hub_replay := false;
  hub_rcount := 0;
  undefine hub_store;
  hub_g := 0;
  hub_c := 0;
  hub_cur_valid := false;
  undefine hub_cur_pkt;
  undefine hub_cur_n;
  undefine hub_cur_sent;
  hub_cur_kill := false;
  hub_next_pkt := 0;

  undefine ep;
  ep.state := ST_INIT;
  ep.epoch := 0;
  ep.kept := false;
  ep.has_state := false;
  ep.peer_valid := false;
  ep.answer := true;
  ep_es := 0;
  ep_nak_sent := false;
  ep_nak_pending := false;
  ep_ack_pending := false;
  ep_sync_pending := false;
  ep_ack_yield := false;
  ep_open := false;
  undefine ep_open_pkt;
  ep_open_cells := 0;
  ep_dropping := false;
  ep_app := 0;
  ep_occ := 0;
  ep_g := 0;
  ep_return := 0;

  undefine fate;
  expect := 0;
  faults := FAULTS;
end;

-- channel faults

ruleset i: 0..CH_DEPTH-1 do
  rule "lose control block, hub to endpoint"
    i < down.count & down.msgs[i].kind != M_FRAME & faults > 0
  ==>
  begin
    faults := faults - 1;
    drop_at(down, i);
  end;

  rule "lose control block, endpoint to hub"
    i < up.count & faults > 0
  ==>
  begin
    faults := faults - 1;
    drop_at(up, i);
  end;

  rule "corrupt link frame"
    i < down.count & down.msgs[i].kind = M_FRAME & !down.msgs[i].bad & faults > 0
  ==>
  begin
    faults := faults - 1;
    undefine down.msgs[i];
    down.msgs[i].kind := M_FRAME;
    down.msgs[i].bad := true;
  end;
endruleset;

rule "link loss"
  (hub.state = ST_UP | ep.state = ST_UP)
  & faults > 0
==>
begin
  faults := faults - 1;
  clear_chan(down);
  clear_chan(up);
  start_init(hub, hub.has_state);
  start_init(ep, ep.has_state);
end;

rule "endpoint reset"
  ep.state = ST_UP
  & faults > 0
==>
begin
  faults := faults - 1;
  clear_chan(down);
  clear_chan(up);
  start_init(hub, hub.has_state);
  start_init(ep, false);
  ep_occ := 0;
  ep_app := 0;
  ep_open := false;
  undefine ep_open_pkt;
  ep_open_cells := 0;
  ep_dropping := false;
  ep_return := 0;
  ep_g := 0;
  ep_es := 0;
  ep_nak_sent := false;
  ep_nak_pending := false;
  ep_ack_pending := false;
  ep_sync_pending := false;
  ep_ack_yield := false;
end;

rule "hub link reset"
  HUB_RESET = 1
  & hub.state = ST_UP
  & faults > 0
==>
begin
  faults := faults - 1;
  clear_chan(up);
  hub.epoch := 0;
  start_init(hub, false);
  hub_restart();
end;

-- init blocks

rule "hub sends init"
  hub.answer & down.count < CH_DEPTH
==>
begin
  push(down, init_msg(hub, 0));
  hub.answer := false;
end;

rule "hub repeats init"
  hub.state = ST_INIT & !hub.answer & down.count = 0
==>
begin
  hub.answer := true;
end;

rule "endpoint sends init"
  ep.answer & up.count < CH_DEPTH
==>
begin
  push(up, init_msg(ep, ep_es));
  ep.answer := false;
end;

rule "endpoint repeats init"
  ep.state = ST_INIT & !ep.answer & up.count = 0
==>
begin
  ep.answer := true;
end;

-- hub transmitter

ruleset n: 1..MAX_CELLS do
  rule "hub dispatches packet of n cells"
    hub.state = ST_UP & !hub_cur_valid
    & hub_next_pkt < PKTS
    & cnt_diff(hub_g, hub_c) >= n
  ==>
  begin
    hub_c := cnt_add(hub_c, n);
    hub_cur_valid := true;
    hub_cur_pkt := hub_next_pkt;
    hub_cur_n := n;
    hub_cur_sent := 0;
    fate[hub_next_pkt] := F_LIVE;
    hub_next_pkt := hub_next_pkt + 1;
  end;
endruleset;

rule "hub sends new link frame"
  hub.state = ST_UP & hub_cur_valid & !hub_replay & !hub_cur_kill
  & outstanding() < MAX_OUT & down.count < CH_DEPTH
==>
var m: msg_t;
begin
  undefine m;
  m.kind := M_FRAME;
  m.bad := false;
  m.seq := hub_ns;
  m.pkt := hub_cur_pkt;
  m.cells := 1;
  m.first := hub_cur_sent = 0;
  m.last := hub_cur_sent + 1 = hub_cur_n;
  m.abort := false;
  push(down, m);
  hub_store[hub_ns].pkt := m.pkt;
  hub_store[hub_ns].cells := 1;
  hub_store[hub_ns].first := m.first;
  hub_store[hub_ns].last := m.last;
  hub_store[hub_ns].abort := false;
  hub_ns := seq_add(hub_ns, 1);
  hub_cur_sent := hub_cur_sent + 1;
  if m.last then
    hub_cur_valid := false;
    undefine hub_cur_pkt;
    undefine hub_cur_n;
    undefine hub_cur_sent;
  endif;
end;

-- Poison (requeue false) or put-back of a preemptable packet (requeue true).
-- Between link frames the packet is closed by an empty abort frame, or by
-- none if it never started (a missed window). Inside a link frame that frame
-- carries its cell and ends with K_ABORT, and that cell counts as sent.
ruleset requeue: boolean; inside: boolean do
  rule "hub aborts packet in progress"
    hub.state = ST_UP & hub_cur_valid & !hub_replay
    & (inside -> (!hub_cur_kill & hub_cur_sent + 1 < hub_cur_n))
    & ((hub_cur_sent = 0 & !inside) | (outstanding() < MAX_OUT & down.count < CH_DEPTH))
    & (faults > 0 | (hub_cur_kill & !requeue))
  ==>
  var m: msg_t;
  var k: cells_t;
  begin
    if !hub_cur_kill then
      faults := faults - 1;
    endif;
    hub_cur_kill := false;
    k := hub_cur_sent;
    if hub_cur_sent > 0 | inside then
      undefine m;
      m.kind := M_FRAME;
      m.bad := false;
      m.seq := hub_ns;
      m.pkt := hub_cur_pkt;
      m.cells := inside ? 1 : 0;
      m.first := hub_cur_sent = 0;
      m.last := false;
      m.abort := true;
      push(down, m);
      hub_store[hub_ns].pkt := m.pkt;
      hub_store[hub_ns].cells := m.cells;
      hub_store[hub_ns].first := m.first;
      hub_store[hub_ns].last := false;
      hub_store[hub_ns].abort := true;
      hub_ns := seq_add(hub_ns, 1);
      k := k + m.cells;
    endif;
    hub_c := cnt_sub(hub_c, hub_cur_n - k);
    if requeue then
      hub_next_pkt := hub_cur_pkt;
    else
      fate[hub_cur_pkt] := F_GONE;
    endif;
    hub_cur_valid := false;
    undefine hub_cur_pkt;
    undefine hub_cur_n;
    undefine hub_cur_sent;
  end;
endruleset;

rule "hub replays link frame"
  hub.state = ST_UP & hub_replay & down.count < CH_DEPTH
==>
var m: msg_t;
begin
  undefine m;
  m.kind := M_FRAME;
  m.bad := false;
  m.seq := hub_rp;
  m.pkt := hub_store[hub_rp].pkt;
  m.cells := hub_store[hub_rp].cells;
  m.first := hub_store[hub_rp].first;
  m.last := hub_store[hub_rp].last;
  m.abort := hub_store[hub_rp].abort;
  push(down, m);
  hub_rp := seq_add(hub_rp, 1);
  if hub_rp = hub_ns then
    hub_replay := false;
    undefine hub_rp;
  endif;
end;

-- uncorrectable replay RAM word: the frame goes out aborted with its own
-- length, and the rest of its packet is given back
rule "hub replay RAM error"
  hub.state = ST_UP & hub_replay & down.count < CH_DEPTH
  & !hub_store[hub_rp].abort
  & faults > 0
==>
var m: msg_t;
var p: pkt_t;
begin
  faults := faults - 1;
  p := hub_store[hub_rp].pkt;
  hub_store[hub_rp].abort := true;
  hub_store[hub_rp].last := false;
  undefine m;
  m.kind := M_FRAME;
  m.bad := false;
  m.seq := hub_rp;
  m.pkt := p;
  m.cells := hub_store[hub_rp].cells;
  m.first := hub_store[hub_rp].first;
  m.last := false;
  m.abort := true;
  push(down, m);
  if !isundefined(fate[p]) then
    if fate[p] = F_LIVE then
      fate[p] := F_MAYBE;
    endif;
  endif;
  -- the receiver may hold the start of the packet from the original frame,
  -- so the packet is ended with an empty aborted frame once the replay is done
  if hub_cur_valid then
    if hub_cur_pkt = p then
      hub_cur_kill := true;
    endif;
  endif;
  hub_rp := seq_add(hub_rp, 1);
  if hub_rp = hub_ns then
    hub_replay := false;
    undefine hub_rp;
  endif;
end;

-- an expiry with blocks still in flight is premature and counts as a fault
rule "hub replay timer expires"
  hub.state = ST_UP & hub_as != hub_ns
  & ((up.count = 0 & down.count = 0 & !ep_ack_pending & !ep_nak_pending) | faults > 0)
==>
begin
  if up.count != 0 | down.count != 0 | ep_ack_pending | ep_nak_pending then
    faults := faults - 1;
  endif;
  hub_start_replay(hub_as);
end;

rule "hub receives block"
  up.count > 0
==>
var m: msg_t;
var went_up: boolean;
var d: -CNT_N..CNT_N;
begin
  m := up.msgs[0];
  pop(up);
  if m.kind = M_INIT then
    take_init(hub, m, 0, went_up);
    if went_up then
      hub_up();
    endif;
  elsif hub.state = ST_UP then
    switch m.kind
    case M_ACK:
      if seq_dist(m.seq, hub_as) < outstanding() then
        free_hub_before(seq_add(m.seq, 1));
        hub_rcount := 0;
        if hub_replay then
          if seq_dist(hub_rp, hub_as) >= SEQ_N / 2 | hub_rp = hub_ns then
            hub_rp := hub_as;
          endif;
          if hub_as = hub_ns then
            hub_replay := false;
            undefine hub_rp;
          endif;
        endif;
      else
        assert seq_add(m.seq, 1) = hub_as "ack out of range";
      endif;
    case M_NAK:
      assert seq_dist(m.seq, hub_as) <= outstanding() "nak out of range";
      if hub_as != m.seq then
        hub_rcount := 0;
      endif;
      free_hub_before(m.seq);
      if hub_as != hub_ns then
        hub_start_replay(hub_as);
      else
        hub_replay := false;
        undefine hub_rp;
      endif;
    case M_CREDIT:
      assert cnt_diff(cnt_add(hub_g, m.value), hub_c) <= SPACE "credit over-return";
      hub_g := cnt_add(hub_g, m.value);
    case M_SYNC:
      d := cnt_diff(m.value, hub_g);
      assert d >= 0 "credit-sync moves backwards";
      assert cnt_diff(m.value, hub_c) >= 0 "credit-sync below consumed";
      assert cnt_diff(m.value, hub_c) <= SPACE "credit-sync over space";
      hub_g := m.value;
    else
      error "unexpected block at hub";
    endswitch;
  endif;
end;

-- endpoint receiver

rule "endpoint receives"
  down.count > 0
==>
var m: msg_t;
var went_up: boolean;
begin
  m := down.msgs[0];
  pop(down);
  if m.kind = M_INIT then
    take_init(ep, m, ep_es, went_up);
    if went_up then
      ep_up();
    endif;
  elsif ep.state = ST_UP then
    assert m.kind = M_FRAME "unexpected block at endpoint";
    if m.bad then
      if !ep_nak_sent then
        ep_nak_sent := true;
        ep_nak_pending := true;
      endif;
    elsif m.seq = ep_es then
      ep_es := seq_add(ep_es, 1);
      ep_ack_pending := true;
      ep_nak_sent := false;
      ep_nak_pending := false;
      assert ep_occ + m.cells <= SPACE "endpoint receive space overrun";
      ep_occ := ep_occ + m.cells;

      -- reassembly
      if m.first then
        if ep_open then
          ep_free(ep_open_cells);
        endif;
        ep_open := true;
        ep_open_pkt := m.pkt;
        ep_open_cells := 0;
        ep_dropping := false;
      elsif !ep_open then
        ep_dropping := true;
      else
        assert m.pkt = ep_open_pkt "fragment of another packet";
      endif;
      if ep_dropping then
        ep_free(m.cells);
        if m.last | m.abort then
          ep_dropping := false;
        endif;
      elsif m.abort then
        ep_free(ep_open_cells + m.cells);
        ep_open := false;
        undefine ep_open_pkt;
        ep_open_cells := 0;
      elsif m.last then
        deliver(m.pkt);
        ep_app := ep_app + ep_open_cells + m.cells;
        ep_open := false;
        undefine ep_open_pkt;
        ep_open_cells := 0;
      else
        ep_open_cells := ep_open_cells + m.cells;
      endif;
    elsif seq_dist(ep_es, m.seq) < SEQ_N / 2 then
      ep_ack_pending := true;
    else
      if !ep_nak_sent then
        ep_nak_sent := true;
        ep_nak_pending := true;
      endif;
    endif;
  endif;
end;

-- A good link frame in sequence that finds the receive crossing full is
-- taken back and handled like a bad one, so it is replayed
rule "receive crossing refuses link frame"
  down.count > 0 & ep.state = ST_UP & faults > 0
  & down.msgs[0].kind = M_FRAME & !down.msgs[0].bad & down.msgs[0].seq = ep_es
==>
begin
  faults := faults - 1;
  pop(down);
  if !ep_nak_sent then
    ep_nak_sent := true;
    ep_nak_pending := true;
  endif;
end;

rule "endpoint application frees a cell"
  ep_app > 0
==>
begin
  ep_app := ep_app - 1;
  ep_free(1);
end;

-- The periodic sync, and the sync of the new total that follows every grant
rule "endpoint sync due"
  ep.state = ST_UP & !ep_sync_pending
==>
begin
  ep_sync_pending := true;
end;

-- One pending block of each kind, taken in the order nak, ack, credit, sync,
-- except that after an ack a pending credit or sync goes first once
rule "endpoint sends control block"
  ep.state = ST_UP & !ep.answer & up.count < CH_DEPTH
  & (ep_nak_pending | ep_ack_pending | ep_return > 0 | ep_sync_pending)
==>
var m: msg_t;
begin
  undefine m;
  if ep_nak_pending then
    m.kind := M_NAK;
    m.seq := ep_es;
    ep_nak_pending := false;
  elsif ep_ack_pending & !(ep_ack_yield & (ep_return > 0 | ep_sync_pending)) then
    m.kind := M_ACK;
    m.seq := seq_add(ep_es, SEQ_N - 1);
    ep_ack_pending := false;
    ep_ack_yield := true;
  elsif ep_return > 0 then
    m.kind := M_CREDIT;
    m.value := ep_return;
    ep_return := 0;
    ep_ack_yield := false;
  else
    -- the sync already counts any return still pending
    m.kind := M_SYNC;
    m.value := ep_g;
    ep_return := 0;
    ep_sync_pending := false;
    ep_ack_yield := false;
  endif;
  push(up, m);
end;

-- properties

invariant "endpoint holds at most its space"
  ep_occ <= SPACE;

invariant "hub credit in hand within space"
  hub.state = ST_INIT | (cnt_diff(hub_g, hub_c) >= 0 & cnt_diff(hub_g, hub_c) <= SPACE);

liveness "link drains with every packet delivered and all credit back"
  CHECK_DRAIN = 0 | hub.state = ST_UP & ep.state = ST_UP
  & hub_as = hub_ns & !hub_cur_valid & !hub_replay
  & down.count = 0 & up.count = 0
  & ep_occ = 0 & cnt_diff(hub_g, hub_c) = SPACE
  & hub_next_pkt = PKTS
  & (forall p: pkt_t do p < expect | isundefined(fate[p]) | fate[p] != F_LIVE endforall);
