-- Link transmitter replay pointers and replay RAM, link clock, cycle by cycle

const
  SEQ_N: 8;
  MAX_OUT: 3;
  SLOTS: 4;
  MAX_LEN: 2;
  FRAMES: 6;
  FAULTS: 3;

type
  seq_t: 0..SEQ_N-1;
  slot_t: 0..SLOTS-1;
  len_t: 1..MAX_LEN;
  word_t: 0..MAX_LEN-1;
  blk_kind_t: enum { B_NONE, B_ACK, B_NAK };

  tag_t: record
    seq: seq_t;
    word: word_t;
  end;

  side_t: record
    start: slot_t;
    len: len_t;
  end;

  -- frame on the wire: new (words from the egress FIFO) or replayed (from RAM)
  cur_t: record
    valid: boolean;
    replay: boolean;
    seq: seq_t;
    len: len_t;
    word: 0..MAX_LEN;
    start: slot_t;
  end;

  wire_t: record
    valid: boolean;
    seq: seq_t;
    word: word_t;
    last: boolean;
    bad: boolean;
  end;

  blk_t: record
    kind: blk_kind_t;
    seq: seq_t;
  end;

var
  -- transmitter
  ns: seq_t;
  as_: seq_t;
  rp: seq_t;
  replay: boolean;
  side: array [seq_t] of side_t;
  ram: array [slot_t] of tag_t;
  wp: slot_t;
  cur: cur_t;
  rd: tag_t;
  rd_valid: boolean;
  frames_left: 0..FRAMES;
  new_len: 0..MAX_LEN;

  -- wire, receiver and the reverse path
  wire: wire_t;
  es: seq_t;
  nak_sent: boolean;
  frame_bad: boolean;
  rx_seq: seq_t;
  blk: blk_t;
  faults: 0..FAULTS;

function seq_add(a: seq_t; n: 0..SEQ_N): seq_t;
begin
  return (a + n) % SEQ_N;
end;

function seq_dist(a: seq_t; b: seq_t): 0..SEQ_N-1;
begin
  return (a + SEQ_N - b) % SEQ_N;
end;

function outstanding(): 0..SEQ_N-1;
begin
  return seq_dist(ns, as_);
end;

-- slots taken by outstanding frames and the frame being written
function used_slots(): 0..SLOTS + MAX_LEN * (SEQ_N + 1);
var n: 0..SLOTS + MAX_LEN * (SEQ_N + 1);
var s: seq_t;
begin
  n := 0;
  s := as_;
  while s != ns do
    n := n + side[s].len;
    s := seq_add(s, 1);
  endwhile;
  if cur.valid & !cur.replay then
    n := n + cur.word;
  endif;
  return n;
end;

function slot_owned(sl: slot_t): boolean;
var s: seq_t;
begin
  s := as_;
  while s != ns do
    if (sl + SLOTS - side[s].start) % SLOTS < side[s].len then
      return true;
    endif;
    s := seq_add(s, 1);
  endwhile;
  return false;
end;

procedure free_before(new_as: seq_t);
begin
  while as_ != new_as do
    undefine side[as_];
    as_ := seq_add(as_, 1);
  endwhile;
end;

procedure start_replay(from: seq_t);
begin
  rp := from;
  replay := true;
end;

startstate
begin
  ns := 0;
  as_ := 0;
  undefine rp;
  replay := false;
  undefine side;
  undefine ram;
  wp := 0;
  undefine cur;
  cur.valid := false;
  undefine rd;
  rd_valid := false;
  frames_left := FRAMES;
  new_len := 0;
  undefine wire;
  wire.valid := false;
  es := 0;
  nak_sent := false;
  frame_bad := false;
  undefine rx_seq;
  undefine blk;
  blk.kind := B_NONE;
  faults := FAULTS;
end;

-- One link clock. Free inputs: the length of the next new frame, corruption of
-- the word on the wire, loss of the block on the reverse path, and a timer
-- expiry. The order inside the cycle is the one the specification fixes: the
-- received ack or nak first, then the timer, then the selection of the next
-- frame, then the word on the wire.
ruleset offer: 0..MAX_LEN;
        corrupt: boolean;
        lose: boolean;
        expire: boolean do
  rule "link clock"
    (offer = 0 | (new_len = 0 & frames_left > 0))
    & (!corrupt | !lose) & (!expire | (!corrupt & !lose))
    & (!corrupt | (faults > 0 & wire.valid))
    & (!lose | (faults > 0 & blk.kind != B_NONE))
    & (!expire | (as_ != ns & (faults > 0 | (blk.kind = B_NONE & !wire.valid & !cur.valid))))
  ==>
  var k: blk_t;
  var sent: wire_t;
  var premature: boolean;
  begin
    -- ack or nak received this cycle
    k := blk;
    undefine blk;
    blk.kind := B_NONE;
    if lose then
      faults := faults - 1;
      k.kind := B_NONE;
    endif;
    if k.kind = B_ACK then
      if seq_dist(k.seq, as_) < outstanding() then
        free_before(seq_add(k.seq, 1));
        if replay then
          if seq_dist(rp, as_) > outstanding() then
            rp := as_;
          endif;
          if rp = ns then
            replay := false;
            undefine rp;
          endif;
        endif;
      else
        assert seq_add(k.seq, 1) = as_ "ack out of range";
      endif;
    elsif k.kind = B_NAK then
      assert seq_dist(k.seq, as_) <= outstanding() "nak out of range";
      free_before(k.seq);
      if as_ != ns then
        start_replay(as_);
      else
        replay := false;
        undefine rp;
      endif;
    endif;

    -- timer
    if expire then
      premature := blk.kind != B_NONE | wire.valid | cur.valid;
      if premature then
        faults := faults - 1;
      endif;
      if as_ != ns then
        start_replay(as_);
      endif;
    endif;

    -- word on the wire this cycle
    undefine sent;
    sent.valid := false;
    if cur.valid then
      if cur.replay then
        -- replayed word comes from the RAM read issued last cycle
        assert rd_valid "replay word not read";
        assert rd.seq = cur.seq & rd.word = cur.word "replay RAM word overwritten or misread";
      else
        assert !slot_owned(wp) "new frame overwrites a stored frame";
        ram[wp].seq := cur.seq;
        ram[wp].word := cur.word;
        wp := (wp + 1) % SLOTS;
      endif;
      sent.valid := true;
      sent.seq := cur.seq;
      sent.word := cur.word;
      sent.last := cur.word + 1 = cur.len;
      sent.bad := false;
      cur.word := cur.word + 1;
      if cur.word = cur.len then
        if !cur.replay then
          side[cur.seq].len := cur.len;
          ns := seq_add(ns, 1);
        endif;
        undefine cur;
        cur.valid := false;
      endif;
    endif;

    -- RAM read for the next replayed word
    rd_valid := false;
    undefine rd;
    if cur.valid & cur.replay then
      rd := ram[(cur.start + cur.word) % SLOTS];
      rd_valid := true;
    endif;

    -- select the next frame once the wire is free
    if !cur.valid & !sent.valid then
      if replay then
        cur.valid := true;
        cur.replay := true;
        cur.seq := rp;
        cur.len := side[rp].len;
        cur.start := side[rp].start;
        cur.word := 0;
        rd := ram[cur.start];
        rd_valid := true;
        rp := seq_add(rp, 1);
        if rp = ns then
          replay := false;
          undefine rp;
        endif;
      elsif new_len != 0 & outstanding() < MAX_OUT
            & used_slots() + new_len <= SLOTS then
        cur.valid := true;
        cur.replay := false;
        cur.seq := ns;
        cur.len := new_len;
        cur.start := wp;
        cur.word := 0;
        side[ns].start := wp;
        new_len := 0;
      endif;
    endif;

    -- receiver sees last cycle's word
    if wire.valid then
      if corrupt then
        faults := faults - 1;
        wire.bad := true;
      endif;
      if wire.word = 0 then
        frame_bad := false;
        rx_seq := wire.seq;
      endif;
      if wire.bad then
        frame_bad := true;
      endif;
      if wire.last then
        if frame_bad then
          if !nak_sent then
            nak_sent := true;
            blk.kind := B_NAK;
            blk.seq := es;
          endif;
        elsif rx_seq = es then
          es := seq_add(es, 1);
          nak_sent := false;
          blk.kind := B_ACK;
          blk.seq := rx_seq;
        elsif seq_dist(es, rx_seq) < SEQ_N / 2 then
          blk.kind := B_ACK;
          blk.seq := seq_add(es, SEQ_N - 1);
        elsif !nak_sent then
          nak_sent := true;
          blk.kind := B_NAK;
          blk.seq := es;
        endif;
        undefine rx_seq;
        frame_bad := false;
      endif;
    endif;
    wire := sent;
    if !wire.valid then
      undefine wire;
      wire.valid := false;
    endif;

    if offer != 0 then
      new_len := offer;
      frames_left := frames_left - 1;
    endif;
  end;
endruleset;

liveness "every frame is delivered and acknowledged"
  frames_left = 0 & new_len = 0 & as_ = ns & !cur.valid & es = ns;
