-- Credit counter pipeline of one endpoint, core clock, cycle by cycle

const
  CLASSES: 2;
  SPACE: 2;
  CNT_N: 8;
  MAX_CELLS: 2;
  PKTS: 4;
  LOSSES: 2;
  ABORTS: 1;
  EVT_DEPTH: 3;
  PORT_DEPTH: 3;
  -- set to 0 to see the overrun the in-flight term prevents
  BYPASS: 1;

type
  cls_t: 0..CLASSES-1;
  cnt_t: 0..CNT_N-1;
  cells_t: 0..MAX_CELLS;
  occ_t: 0..SPACE + MAX_CELLS;
  evt_kind_t: enum { E_RETURN, E_SYNC, E_GIVEBACK };

  evt_t: record
    kind: evt_kind_t;
    cls: cls_t;
    value: cnt_t;
  end;

  stage_t: record
    valid: boolean;
    cls: cls_t;
    cells: cells_t;
  end;

  pkt_t: record
    cls: cls_t;
    cells: cells_t;
  end;

  -- the port sends the cells of its oldest dispatched packet, one per cycle
  port_t: record
    count: 0..PORT_DEPTH;
    pkts: array [0..PORT_DEPTH-1] of pkt_t;
    sent: cells_t;
  end;

var
  -- core counters and scheduler stages
  g: array [cls_t] of cnt_t;
  c: array [cls_t] of cnt_t;
  s2: stage_t;
  s3: stage_t;
  head_valid: boolean;
  head: pkt_t;
  pkts_left: 0..PKTS;

  -- port and endpoint
  port: port_t;
  evq_count: 0..EVT_DEPTH;
  evq: array [0..EVT_DEPTH-1] of evt_t;
  wire_valid: boolean;
  wire_cls: cls_t;
  ep_occ: array [cls_t] of occ_t;
  ep_g: array [cls_t] of cnt_t;
  ep_return: array [cls_t] of occ_t;
  losses: 0..LOSSES;
  aborts: 0..ABORTS;

function cnt_diff(a: cnt_t; b: cnt_t): -CNT_N..CNT_N;
var d: 0..CNT_N;
begin
  d := (a + CNT_N - b) % CNT_N;
  if d >= CNT_N / 2 then
    return d - CNT_N;
  else
    return d;
  endif;
end;

procedure ev_push(k: evt_kind_t; cl: cls_t; v: cnt_t);
begin
  assert evq_count < EVT_DEPTH "event FIFO overflow";
  evq[evq_count].kind := k;
  evq[evq_count].cls := cl;
  evq[evq_count].value := v;
  evq_count := evq_count + 1;
end;

procedure ev_pop();
begin
  for i: 0..EVT_DEPTH-2 do
    if i + 1 < evq_count then
      evq[i] := evq[i + 1];
    endif;
  endfor;
  evq_count := evq_count - 1;
  undefine evq[evq_count];
end;

procedure port_pop();
begin
  for i: 0..PORT_DEPTH-2 do
    if i + 1 < port.count then
      port.pkts[i] := port.pkts[i + 1];
    endif;
  endfor;
  port.count := port.count - 1;
  undefine port.pkts[port.count];
  port.sent := 0;
end;

startstate
begin
  for k: cls_t do
    g[k] := SPACE;
    c[k] := 0;
    ep_occ[k] := 0;
    ep_g[k] := SPACE;
    ep_return[k] := 0;
  endfor;
  undefine s2;
  undefine s3;
  s2.valid := false;
  s3.valid := false;
  head_valid := false;
  undefine head;
  pkts_left := PKTS;
  undefine port;
  port.count := 0;
  evq_count := 0;
  undefine evq;
  wire_valid := false;
  undefine wire_cls;
  losses := LOSSES;
  aborts := ABORTS;
end;

-- One core clock. The rule parameters are this cycle's free inputs: a new head
-- packet and its class, which class the endpoint frees a cell of, whether it
-- returns or syncs and for which class, whether that block is lost on the way,
-- and whether the port aborts its packet.
ruleset new_cells: 0..MAX_CELLS;
        new_cls: cls_t;
        frees: 0..CLASSES;
        sends: 0..2;
        send_cls: cls_t;
        lose: boolean;
        abort: boolean do
  rule "core clock"
    (new_cells = 0 | (!head_valid & pkts_left > 0))
    & (new_cells != 0 | new_cls = 0)
    & (sends != 0 | (send_cls = 0 & !lose))
    & (!lose | losses > 0)
    & (!abort | (aborts > 0 & port.count > 0))
    & (frees = 0 | ep_occ[frees - 1] > 0)
    & (sends != 1 | ep_return[send_cls] > 0)
    & (sends = 0 | lose | evq_count < EVT_DEPTH - 1)
  ==>
  var avail: -2 * CNT_N..CNT_N;
  var pending: 0..2 * MAX_CELLS;
  var dispatch: boolean;
  var consume: array [cls_t] of cells_t;
  var give: array [cls_t] of cells_t;
  var ev: evt_t;
  var k: cls_t;
  begin
    -- S1: credit in hand of the head's class, less that class's dispatches in flight
    dispatch := false;
    if head_valid then
      k := head.cls;
      pending := 0;
      if BYPASS = 1 then
        if s2.valid then
          if s2.cls = k then pending := pending + s2.cells; endif;
        endif;
        if s3.valid then
          if s3.cls = k then pending := pending + s3.cells; endif;
        endif;
      endif;
      avail := cnt_diff(g[k], c[k]) - pending;
      dispatch := avail >= head.cells;
    endif;

    -- one credit event a cycle from the port, applied with the S3 write
    for j: cls_t do
      consume[j] := 0;
      give[j] := 0;
    endfor;
    if s3.valid then
      consume[s3.cls] := s3.cells;
    endif;
    if evq_count > 0 then
      ev := evq[0];
      ev_pop();
      k := ev.cls;
      switch ev.kind
      case E_RETURN:
        assert cnt_diff((g[k] + ev.value) % CNT_N, (c[k] + consume[k]) % CNT_N) <= SPACE "credit over-return";
        g[k] := (g[k] + ev.value) % CNT_N;
      case E_SYNC:
        assert cnt_diff(ev.value, g[k]) >= 0 "credit-sync moves backwards";
        assert cnt_diff(ev.value, c[k]) >= 0 "credit-sync below consumed";
        assert cnt_diff(ev.value, (c[k] + consume[k]) % CNT_N) <= SPACE "credit-sync over space";
        g[k] := ev.value;
      case E_GIVEBACK:
        give[k] := ev.value;
      endswitch;
    endif;
    for j: cls_t do
      c[j] := (c[j] + CNT_N + consume[j] - give[j]) % CNT_N;
    endfor;

    -- endpoint takes last cycle's cell
    if wire_valid then
      ep_occ[wire_cls] := ep_occ[wire_cls] + 1;
      assert ep_occ[wire_cls] <= SPACE "endpoint receive space overrun";
      wire_valid := false;
      undefine wire_cls;
    endif;

    -- port sends one cell or aborts; the packet leaving S3 joins its queue
    if port.count > 0 then
      if abort then
        ev_push(E_GIVEBACK, port.pkts[0].cls, port.pkts[0].cells - port.sent);
        aborts := aborts - 1;
        port_pop();
      else
        wire_valid := true;
        wire_cls := port.pkts[0].cls;
        port.sent := port.sent + 1;
        if port.sent = port.pkts[0].cells then
          port_pop();
        endif;
      endif;
    endif;
    if s3.valid then
      assert port.count < PORT_DEPTH "port queue full";
      port.pkts[port.count].cls := s3.cls;
      port.pkts[port.count].cells := s3.cells;
      port.count := port.count + 1;
    endif;
    if port.count = 0 then
      undefine port.sent;
    elsif isundefined(port.sent) then
      port.sent := 0;
    endif;

    -- endpoint frees, returns and syncs
    if frees != 0 then
      k := frees - 1;
      ep_occ[k] := ep_occ[k] - 1;
      ep_g[k] := (ep_g[k] + 1) % CNT_N;
      ep_return[k] := ep_return[k] + 1;
    endif;
    if sends = 1 then
      if lose then
        losses := losses - 1;
      else
        ev_push(E_RETURN, send_cls, ep_return[send_cls]);
      endif;
      ep_return[send_cls] := 0;
    elsif sends = 2 then
      -- a sync carries the pending return, so that return is never sent
      if lose then
        losses := losses - 1;
      else
        ev_push(E_SYNC, send_cls, ep_g[send_cls]);
      endif;
      ep_return[send_cls] := 0;
    endif;

    -- pipeline advance
    s3 := s2;
    if dispatch then
      s2.valid := true;
      s2.cls := head.cls;
      s2.cells := head.cells;
      head_valid := false;
      undefine head;
    else
      undefine s2;
      s2.valid := false;
    endif;
    if !s3.valid then
      undefine s3;
      s3.valid := false;
    endif;
    if new_cells != 0 then
      head_valid := true;
      head.cls := new_cls;
      head.cells := new_cells;
      pkts_left := pkts_left - 1;
    endif;
  end;
endruleset;

liveness "every packet leaves and all credit comes back"
  pkts_left = 0 & !head_valid & !s2.valid & !s3.valid & port.count = 0
  & !wire_valid & evq_count = 0
  & (forall k: cls_t do ep_occ[k] = 0 & cnt_diff(g[k], c[k]) = SPACE endforall);
