-- Message protocol of the fair sequencer at the smallest colliding size.
--
-- Left out to stay under five minutes: the checker's own rejects (every message
-- sent here is one the checker accepted), session and instrument fields, the
-- lane stall input (a stalled lane simply sends nothing), the timeout counters
-- (a live lane with an empty buffer may time out at any step, which covers both
-- timeout rules), and lane enables. Timestamps run from 1 to TsMax, so the
-- start value 0 of a watermark and of the last released timestamp sits below
-- every message.

const
  NumLanes: 2;
  TsMax: 4;
  Hold: 1;
  TimeMax: 5;  -- TsMax + Hold
  BufDepth: 2;
  BucketSize: 2;
  NumAdmin: 1;
  TimeoutOn: true;

type
  lane_t: 0..NumLanes-1;
  lane_or_none_t: 0..NumLanes;
  ts_t: 0..TsMax;
  time_t: 0..TimeMax;
  rank_t: 0..7;
  count_t: 0..BufDepth;
  kind_t: enum { ORDER, HEARTBEAT };
  event_kind_t: enum { EV_MESSAGE, EV_ADMIN, EV_LANE_DOWN, EV_TIME };

  channel_t: record
    full: boolean;
    kind: kind_t;
    ts: ts_t;
  end;

  lane_state_t: record
    sent: ts_t;  -- last timestamp the checker passed on
    channel: channel_t;
    buffer: array [0..BufDepth-1] of ts_t;
    count: count_t;
    watermark: ts_t;
    live: boolean;
    heard: boolean;  -- something arrived since the lane died
    down_pending: boolean;
    last_out: ts_t;  -- book side: last released or rejected timestamp of the lane
  end;

var
  lane: array [lane_t] of lane_state_t;
  time_bus: time_t;
  admin_left: 0..NumAdmin;
  admin_queued: 0..NumAdmin;
  idle_phase: boolean;

  -- sequencer release state
  last_released: ts_t;
  base: rank_t;
  first_lane: rank_t;
  group_active: boolean;
  group_multi: boolean;

  -- book side, computed from the released stream alone
  book_time: ts_t;
  book_last_ts: ts_t;
  book_last_lane: lane_t;
  book_base: rank_t;
  book_first: rank_t;
  book_active: boolean;
  book_multi: boolean;

-- RANK

function rank_of(l: lane_t; b: rank_t): rank_t;
begin
  return (l + 8 - b) % 8;
end;

-- base that ranks a head of timestamp t in the next release
function base_for(t: ts_t): rank_t;
begin
  if group_active & t = last_released then
    return base;
  elsif group_multi then
    return (first_lane + 1) % 8;
  else
    return base;
  endif;
end;

function beats(a: lane_t; b: lane_t): boolean;
var ta: ts_t; tb: ts_t;
begin
  ta := lane[a].buffer[0];
  tb := lane[b].buffer[0];
  if ta != tb then
    return ta < tb;
  endif;
  return rank_of(a, base_for(ta)) < rank_of(b, base_for(tb));
end;

-- CANDIDATE AND RELEASE TEST

function candidate(): lane_or_none_t;
var best: lane_or_none_t;
begin
  best := NumLanes;
  for l: lane_t do
    if lane[l].count > 0 then
      if best = NumLanes then
        best := l;
      elsif beats(l, best) then
        best := l;
      endif;
    endif;
  endfor;
  return best;
end;

function releasable(c: lane_t): boolean;
var t: ts_t;
begin
  t := lane[c].buffer[0];
  if time_bus < t + Hold then
    return false;
  endif;
  for l: lane_t do
    if l != c & lane[l].live & lane[l].count = 0 & lane[l].watermark < t then
      return false;
    endif;
  endfor;
  return true;
end;

function is_late(c: lane_t): boolean;
begin
  return !lane[c].live & lane[c].buffer[0] <= last_released;
end;

-- the watermark of lane l is below a candidate that only watermarks hold back
function holds_back(l: lane_t): boolean;
var c: lane_or_none_t;
begin
  c := candidate();
  return c != NumLanes & c != l & !is_late(c) & time_bus >= lane[c].buffer[0] + Hold &
    lane[l].watermark < lane[c].buffer[0];
end;


-- releasable point, -1 when the time bus is still inside the first hold window
function release_point(): -1..TimeMax;
var p: -1..TimeMax;
begin
  p := time_bus - Hold;
  for l: lane_t do
    if lane[l].count > 0 then
      if lane[l].buffer[0] - 1 < p then
        p := lane[l].buffer[0] - 1;
      endif;
    elsif lane[l].live then
      if lane[l].watermark < p then
        p := lane[l].watermark;
      endif;
    endif;
  endfor;
  return p;
end;

function time_event_due(): boolean;
var p: -1..TimeMax;
begin
  p := release_point();
  return p >= 0 & p / BucketSize > last_released / BucketSize;
end;

function any_down(): boolean;
begin
  return exists l: lane_t do lane[l].down_pending endexists;
end;

function slot_ready(): boolean;
var c: lane_or_none_t;
begin
  if any_down() | admin_queued > 0 then
    return true;
  endif;
  c := candidate();
  if c != NumLanes then
    if is_late(c) | releasable(c) then
      return true;
    endif;
  endif;
  return time_event_due();
end;

-- BOOK SIDE CHECKS

procedure book_receive(kind: event_kind_t; l: lane_t; t: ts_t);
begin
  assert t >= book_time "engine time decreased";
  book_time := t;
  if kind = EV_MESSAGE then
    assert t > lane[l].last_out "message of a lane duplicated or reordered";
    assert !lane[l].down_pending "message overtook its lane-down event";
    if book_active & t = book_last_ts then
      assert rank_of(l, book_base) > rank_of(book_last_lane, book_base) "tie released out of rank order";
      book_multi := true;
    else
      assert t > book_last_ts "message timestamps out of order";
      if book_multi then
        book_base := (book_first + 1) % 8;
      endif;
      book_first := l;
      book_multi := false;
      book_active := true;
    endif;
    book_last_ts := t;
    book_last_lane := l;
  elsif kind = EV_TIME then
    book_active := false;
  endif;
end;

procedure pop(l: lane_t);
begin
  lane[l].last_out := lane[l].buffer[0];
  for i := 0 to BufDepth - 2 do
    if i + 1 < lane[l].count then
      lane[l].buffer[i] := lane[l].buffer[i + 1];
    else
      undefine lane[l].buffer[i];
    endif;
  endfor;
  undefine lane[l].buffer[BufDepth - 1];
  lane[l].count := lane[l].count - 1;
end;

-- GATEWAYS AND CHECKERS

ruleset l: lane_t; k: kind_t; t: ts_t do
  rule "lane sends"
    !lane[l].channel.full & t > lane[l].sent
  ==>
    lane[l].channel.full := true;
    lane[l].channel.kind := k;
    lane[l].channel.ts := t;
    lane[l].sent := t;
  endrule;
endruleset;

-- SEQUENCER

ruleset l: lane_t do
  rule "accept"
    lane[l].channel.full & lane[l].count < BufDepth
  ==>
    if lane[l].channel.ts <= lane[l].watermark then
      error "lane timestamp not increasing";
    endif;
    lane[l].watermark := lane[l].channel.ts;
    if !lane[l].live then
      lane[l].heard := true;
    endif;
    if lane[l].channel.kind = ORDER then
      lane[l].buffer[lane[l].count] := lane[l].channel.ts;
      lane[l].count := lane[l].count + 1;
    endif;
    lane[l].channel.full := false;
    undefine lane[l].channel.kind;
    undefine lane[l].channel.ts;
  endrule;

  rule "timeout"
    TimeoutOn & lane[l].live & lane[l].count = 0
  ==>
    lane[l].live := false;
    lane[l].down_pending := true;
  endrule;

  -- a dead lane's head, or its watermark when it has none, against the last released
  -- timestamp; the watermark must also leave a timely candidate free
  rule "rejoin"
    !lane[l].live & lane[l].heard &
    ((lane[l].count > 0 & lane[l].buffer[0] > last_released) |
     (lane[l].count = 0 & lane[l].watermark > last_released & !holds_back(l)))
  ==>
    lane[l].live := true;
    lane[l].heard := false;
  endrule;
endruleset;

rule "admin command"
  admin_left > 0 & admin_queued = 0
==>
  admin_left := admin_left - 1;
  admin_queued := admin_queued + 1;
endrule;

rule "time bus"
  time_bus < TimeMax
==>
  time_bus := time_bus + 1;
endrule;

-- A drained state at the end of time toggles this bit, so that the deadlock
-- check reports only states that are stuck with work left.
rule "idle"
  time_bus = TimeMax & admin_queued = 0 &
  forall l: lane_t do
    lane[l].count = 0 & !lane[l].channel.full & !lane[l].down_pending
  endforall
==>
  idle_phase := !idle_phase;
endrule;

rule "release slot"
  slot_ready()
==>
var
  c: lane_or_none_t;
  t: ts_t;
  p: -1..TimeMax;
begin
    c := candidate();
    if any_down() then
      c := NumLanes;
      for l: lane_t do
        if lane[l].down_pending & c = NumLanes then
          c := l;
        endif;
      endfor;
      book_receive(EV_LANE_DOWN, c, last_released);
      lane[c].down_pending := false;
    elsif admin_queued > 0 then
      book_receive(EV_ADMIN, 0, last_released);
      admin_queued := admin_queued - 1;
    elsif c != NumLanes & is_late(c) then
      pop(c);
    elsif c != NumLanes & releasable(c) then
      t := lane[c].buffer[0];
      assert lane[c].live | t > last_released "late message released";
      if !lane[c].live then
        lane[c].live := true;
        lane[c].heard := false;
      endif;
      book_receive(EV_MESSAGE, c, t);
      pop(c);
      if group_active & t = last_released then
        group_multi := true;
      else
        if group_multi then
          base := (first_lane + 1) % 8;
        endif;
        first_lane := c;
        group_multi := false;
        group_active := true;
      endif;
      last_released := t;
    else
      p := release_point();
      assert p > last_released "time event below the last released timestamp";
      book_receive(EV_TIME, 0, p);
      last_released := p;
      group_active := false;
    endif;
endrule;

-- START

startstate "reset"
  for l: lane_t do
    lane[l].sent := 0;
    lane[l].channel.full := false;
    undefine lane[l].channel.kind;
    undefine lane[l].channel.ts;
    undefine lane[l].buffer;
    lane[l].count := 0;
    lane[l].watermark := 0;
    lane[l].live := true;
    lane[l].heard := false;
    lane[l].down_pending := false;
    lane[l].last_out := 0;
  endfor;
  time_bus := 0;
  admin_left := NumAdmin;
  admin_queued := 0;
  idle_phase := false;
  last_released := 0;
  base := 0;
  first_lane := 0;
  group_active := false;
  group_multi := false;
  book_time := 0;
  book_last_ts := 0;
  book_last_lane := 0;
  book_base := 0;
  book_first := 0;
  book_active := false;
  book_multi := false;
endstartstate;

-- PROPERTIES

invariant "book rank state follows the sequencer"
  book_base = base & book_multi = group_multi & book_active = group_active;

invariant "buffers hold increasing timestamps under the watermark"
  forall l: lane_t do
    forall i: 0..BufDepth-1 do
      i < lane[l].count ->
        (lane[l].buffer[i] <= lane[l].watermark &
         lane[l].buffer[i] > lane[l].last_out &
         (i = 0 | lane[l].buffer[i] > lane[l].buffer[i - 1]))
    endforall
  endforall;

invariant "a live lane sorts after the released stream"
  forall l: lane_t do
    lane[l].live ->
      ((lane[l].count > 0 & lane[l].buffer[0] >= last_released) |
       (lane[l].count = 0 & lane[l].watermark >= last_released))
  endforall;

liveness "everything accepted drains"
  admin_queued = 0 &
  forall l: lane_t do
    lane[l].count = 0 & !lane[l].channel.full & !lane[l].down_pending
  endforall;

cover "tie group of two lanes"
  book_multi;

cover "time event then message"
  !group_active & book_last_ts > 0;
