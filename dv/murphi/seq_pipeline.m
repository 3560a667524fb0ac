-- Release pipeline of the fair sequencer, one rule firing per clock cycle.
--
-- Registers follow the RTL: per-lane head register, buffer RAM with one cycle
-- of read latency, watermark and live flag, the compare stage that holds one
-- snapshot of every lane, the decision stage and the time-event stage. A
-- decision is skipped in the two cycles after any event or late reject,
-- because the popped lane's head and the rank registers are rewritten during
-- those cycles. Each cycle is split into a "decide" firing, which depends on
-- the registers only, and a "cycle" firing that chooses the inputs.
--
-- Left out to stay under five minutes: two lanes only, timestamps 1 to TsMax,
-- a buffer of two messages, an order moves the watermark by one or two and a
-- heartbeat by one, the timeout counters are replaced by a free choice to time
-- out in any cycle where a counter could expire (one lane a cycle), the
-- time-event tree is one stage deep, the time bus minus the hold window is not
-- registered, and admin commands are left to the protocol model because they
-- take the same path as lane-down events. Both outputs are always ready, so
-- egress backpressure is left to the testbench. The book keeps no per-lane
-- history, so duplicates are caught by the buffer invariant instead.

const
  NumLanes: 2;
  TsMax: 3;
  Hold: 1;
  TimeMax: 4;
  BufDepth: 2;  -- head register, read in flight and RAM together
  RamDepth: 1;
  BucketSize: 2;

type
  lane_t: 0..NumLanes-1;
  lane_or_none_t: 0..NumLanes;
  ts_t: 0..TsMax;
  point_t: -1..TimeMax;
  time_t: 0..TimeMax;
  rank_t: 0..7;
  arrival_t: 0..3;  -- none, order +1, order +2, heartbeat +1
  other_t: 0..2;  -- none, lane 0 times out, lane 1 times out
  event_kind_t: enum { EV_MESSAGE, EV_ADMIN, EV_LANE_DOWN, EV_TIME };

  lane_state_t: record
    head_valid: boolean;
    head_ts: ts_t;
    read_pending: boolean;  -- RAM read issued last cycle
    read_ts: ts_t;  -- RAM output register
    ram: array [0..RamDepth-1] of ts_t;
    ram_count: 0..RamDepth;
    watermark: ts_t;
    live: boolean;
    heard: boolean;  -- something arrived since the lane died
    down_pending: boolean;
    rank_base: rank_t;  -- rank registers, rewritten every cycle
    rank_next: rank_t;
  end;

  snap_lane_t: record
    present: boolean;
    ts: ts_t;
    watermark: ts_t;
    live: boolean;
    heard: boolean;
    rank: rank_t;
    above_last: boolean;  -- head above the last released timestamp
    watermark_above_last: boolean;
  end;

var
  lane: array [lane_t] of lane_state_t;
  time_bus: time_t;

  -- release state
  last_released: ts_t;
  boundary: 0..TimeMax+BucketSize;  -- first timestamp of the bucket after last_released
  base: rank_t;
  first_lane: rank_t;
  group_active: boolean;
  group_multi: boolean;
  event_last_cycle: boolean;

  -- compare stage
  snap_valid: boolean;
  snap: array [lane_t] of snap_lane_t;
  snap_time: point_t;

  -- time-event stage
  point_valid: boolean;
  point: point_t;

  -- decision of the current cycle, worked out once before the inputs are chosen
  decided: boolean;
  decided_action: 0..5;  -- none, lane down, unused (admin), late reject, release, time event
  decided_winner: lane_or_none_t;
  decided_down: lane_or_none_t;
  decided_rejoin: array [lane_t] of boolean;


  -- book side
  book_time: point_t;
  book_last_ts: ts_t;
  book_last_lane: lane_t;
  book_base: rank_t;
  book_first: rank_t;
  book_active: boolean;
  book_multi: boolean;

-- HELPERS

function rank_of(l: lane_t; b: rank_t): rank_t;
begin
  return (l + 8 - b) % 8;
end;

function held(l: lane_t): 0..BufDepth;
var n: 0..BufDepth;
begin
  n := lane[l].ram_count;
  if lane[l].head_valid then n := n + 1; endif;
  if lane[l].read_pending then n := n + 1; endif;
  return n;
end;

-- base the book will apply to a message of timestamp t
function book_base_for(t: point_t): rank_t;
begin
  if book_active & t = book_last_ts then
    return book_base;
  elsif book_multi then
    return (book_first + 1) % 8;
  else
    return book_base;
  endif;
end;

procedure book_receive(kind: event_kind_t; l: lane_t; t: point_t);
begin
  assert t >= book_time "engine time decreased";
  book_time := t;
  if kind = EV_MESSAGE then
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

function step(a: arrival_t): 1..2;
begin
  if a = 2 then return 2; else return 1; endif;
end;

-- DECISION STAGE (reads only the compare stage)

function snap_beats(a: lane_t; b: lane_t): boolean;
begin
  if snap[a].ts != snap[b].ts then
    return snap[a].ts < snap[b].ts;
  endif;
  return snap[a].rank < snap[b].rank;
end;

function winner(): lane_or_none_t;
var best: lane_or_none_t;
begin
  best := NumLanes;
  for l: lane_t do
    if snap[l].present then
      if best = NumLanes then
        best := l;
      elsif snap_beats(l, best) then
        best := l;
      endif;
    endif;
  endfor;
  return best;
end;

-- a headless dead lane may not come back on a watermark that holds back a timely winner
function rejoin_test(l: lane_t; w: lane_or_none_t): boolean;
var holds_back: boolean;
begin
  holds_back := false;
  if w != NumLanes & w != l then
    holds_back := snap[w].ts <= snap_time & (snap[w].live | snap[w].above_last) &
      snap[l].watermark < snap[w].ts;
  endif;
  return snap_valid & !snap[l].live & snap[l].heard &
    ((snap[l].present & snap[l].above_last) |
     (!snap[l].present & snap[l].watermark_above_last & !holds_back));
end;

function blocked(w: lane_t): boolean;
begin
  return exists l: lane_t do
    l != w & (snap[l].live | decided_rejoin[l]) & !snap[l].present & snap[l].watermark < snap[w].ts
  endexists;
end;

-- the released message must sort ahead of everything buffered and of every
-- later arrival of a live lane
procedure check_not_overtaken(w: lane_t; t: ts_t);
var r: rank_t;
begin
  r := rank_of(w, book_base_for(t));
  for l: lane_t do
    if l != w then
      if lane[l].head_valid then
        assert lane[l].head_ts > t | (lane[l].head_ts = t & rank_of(l, book_base_for(t)) > r) | !lane[l].live
          "buffered head overtaken";
      endif;
      if lane[l].read_pending then
        assert lane[l].read_ts > t "buffered message overtaken";
      endif;
      if lane[l].ram_count > 0 then
        assert lane[l].ram[0] > t "buffered message overtaken";
      endif;
      if (lane[l].live | decided_rejoin[l]) & held(l) = 0 then
        assert lane[l].watermark >= t "arrival can still sort ahead";
      endif;
    endif;
  endfor;
end;

-- ONE CLOCK CYCLE

rule "decide"
  !decided
==>
var
  w: lane_or_none_t;
  any_rejoin: boolean;
begin
  decided := true;
  decided_action := 0;
  decided_down := NumLanes;
  any_rejoin := false;
  w := NumLanes;
  if snap_valid then
    w := winner();
  endif;
  for l: lane_t do
    decided_rejoin[l] := rejoin_test(l, w);
  endfor;
  if snap_valid then
    for l: lane_t do
      if decided_rejoin[l] then any_rejoin := true; endif;
      if lane[l].down_pending & decided_down = NumLanes then decided_down := l; endif;
    endfor;
    if decided_down != NumLanes then
      decided_action := 1;
    elsif w != NumLanes & !snap[w].live & !snap[w].above_last then
      decided_action := 3;
    elsif w != NumLanes & snap[w].ts <= snap_time & !blocked(w) then
      decided_action := 4;
    elsif w = NumLanes | snap[w].ts > snap_time | blocked(w) then
      -- a rejoin in this decision makes the point stale
      if point_valid & !any_rejoin & point >= boundary then
        decided_action := 5;
      endif;
    endif;
  endif;
  decided_winner := w;
endrule;

ruleset a0: arrival_t; a1: arrival_t; other: other_t; tick: boolean do
rule "cycle"
  decided &
  -- arrivals only while the lane has room and stay inside the time domain
  (a0 = 0 | (held(0) < BufDepth & lane[0].watermark + step(a0) <= TsMax)) &
  (a1 = 0 | (held(1) < BufDepth & lane[1].watermark + step(a1) <= TsMax)) &
  (other != 1 | lane[0].live) & (other != 2 | lane[1].live) &
  (!tick | time_bus < TimeMax)
==>
var
  arrival: array [lane_t] of arrival_t;
  timeout: array [lane_t] of boolean;
  w: lane_or_none_t;
  t: ts_t;
  action: 0..5;
  pop_lane: lane_or_none_t;
  down_lane: lane_or_none_t;
  any_rejoin: boolean;
  new_ts: ts_t;
  p: point_t;
  head_was: boolean;
  read_was: boolean;
  count_was: 0..RamDepth;
  next_snap_valid: boolean;
begin
  arrival[0] := a0;
  arrival[1] := a1;
  timeout[0] := other = 1;
  timeout[1] := other = 2;
  action := decided_action;
  w := decided_winner;
  down_lane := decided_down;
  pop_lane := NumLanes;
  any_rejoin := exists l: lane_t do decided_rejoin[l] endexists;

  -- a lane that times out in the cycle of its own rejoin stays live
  for l: lane_t do
    if timeout[l] & decided_rejoin[l] then
      timeout[l] := false;
    endif;
  endfor;

  -- event output and book side
  switch action
  case 1:
    book_receive(EV_LANE_DOWN, down_lane, last_released);
    lane[down_lane].down_pending := false;
  case 3:
    assert snap[w].ts <= last_released "late reject above the last released timestamp";
    assert lane[w].head_valid & lane[w].head_ts = snap[w].ts "late reject of a changed head";
    pop_lane := w;
  case 4:
    t := snap[w].ts;
    assert lane[w].head_valid & lane[w].head_ts = t "release of a changed head";
    assert lane[w].live | decided_rejoin[w] "release from a dead lane";
    check_not_overtaken(w, t);
    book_receive(EV_MESSAGE, w, t);
    pop_lane := w;
    if group_active & t = last_released then
      group_multi := true;
    else
      if group_multi then
        base := (first_lane + 1) % 8;
      endif;
      first_lane := w;
      group_multi := false;
      group_active := true;
    endif;
    last_released := t;
  case 5:
    assert point > last_released "time event below the last released timestamp";
    for l: lane_t do
      if (lane[l].live | decided_rejoin[l]) & held(l) = 0 then
        assert lane[l].watermark >= point "time event ahead of a live lane";
      endif;
      if lane[l].head_valid then
        assert lane[l].head_ts > point | !lane[l].live "time event ahead of a head";
      endif;
    endfor;
    book_receive(EV_TIME, 0, point);
    last_released := point;
    group_active := false;
  endswitch;

  -- time-event stage: a point taken from a settled snapshot, dropped by any
  -- event or rejoin
  next_snap_valid := action = 0 & !event_last_cycle;
  if action != 0 | any_rejoin | !next_snap_valid then
    point_valid := false;
    undefine point;
  else
    p := time_bus - Hold;
    for l: lane_t do
      if lane[l].head_valid then
        if lane[l].head_ts - 1 < p then p := lane[l].head_ts - 1; endif;
      elsif lane[l].live & held(l) = 0 then
        if lane[l].watermark < p then p := lane[l].watermark; endif;
      endif;
    endfor;
    point_valid := true;
    point := p;
  endif;

  -- compare stage: one snapshot of every lane
  snap_valid := next_snap_valid;
  snap_time := time_bus - Hold;
  for l: lane_t do
    snap[l].present := lane[l].head_valid;
    -- a rejoin of this cycle's decision is in the snapshot, because the next decision may no
    -- longer find the lane eligible to rejoin
    snap[l].live := lane[l].live | decided_rejoin[l];
    snap[l].heard := lane[l].heard;
    snap[l].watermark := lane[l].watermark;
    snap[l].watermark_above_last := lane[l].watermark > last_released;
    if lane[l].head_valid then
      snap[l].ts := lane[l].head_ts;
      snap[l].above_last := lane[l].head_ts > last_released;
      if group_active & lane[l].head_ts = last_released then
        snap[l].rank := lane[l].rank_base;
      else
        snap[l].rank := lane[l].rank_next;
      endif;
    else
      undefine snap[l].ts;
      undefine snap[l].above_last;
      undefine snap[l].rank;
    endif;
  endfor;
  if !snap_valid then
    undefine snap;
    undefine snap_time;
  endif;

  -- lanes: live flag, pop, refill, arrival
  for l: lane_t do
    -- an arrival in the cycle of the death counts as heard after it
    if lane[l].live & !(timeout[l] & held(l) = 0) then
      lane[l].heard := false;
    elsif arrival[l] != 0 then
      lane[l].heard := true;
    endif;
    if decided_rejoin[l] then
      lane[l].live := true;
    endif;
    if timeout[l] then
      -- the counters run only while the lane holds nothing
      if held(l) = 0 then
        lane[l].live := false;
        lane[l].down_pending := true;
      endif;
    endif;

    -- every condition below reads the registers as they were at the clock edge
    head_was := lane[l].head_valid;
    read_was := lane[l].read_pending;
    count_was := lane[l].ram_count;
    if read_was then
      assert !head_was "RAM data for an occupied head";
      assert pop_lane != l "pop during refill";
      lane[l].head_valid := true;
      lane[l].head_ts := lane[l].read_ts;
      lane[l].read_pending := false;
      undefine lane[l].read_ts;
    endif;
    if pop_lane = l then
      assert head_was "pop of an empty head";
      lane[l].head_valid := false;
      undefine lane[l].head_ts;
      if count_was > 0 then
        lane[l].read_pending := true;
        lane[l].read_ts := lane[l].ram[0];
        for i := 0 to RamDepth - 1 do
          if i + 1 < count_was then
            lane[l].ram[i] := lane[l].ram[i + 1];
          else
            undefine lane[l].ram[i];
          endif;
        endfor;
        lane[l].ram_count := count_was - 1;
      endif;
    endif;

    if arrival[l] != 0 then
      new_ts := lane[l].watermark + step(arrival[l]);
      lane[l].watermark := new_ts;
      if arrival[l] <= 2 then
        -- straight into a free head when nothing is queued ahead
        if (!head_was | pop_lane = l) & !read_was & count_was = 0 then
          assert !lane[l].head_valid "arrival into an occupied head";
          lane[l].head_valid := true;
          lane[l].head_ts := new_ts;
        else
          assert lane[l].ram_count < RamDepth "buffer RAM overflow";
          lane[l].ram[lane[l].ram_count] := new_ts;
          lane[l].ram_count := lane[l].ram_count + 1;
        endif;
      endif;
    endif;
  endfor;

  -- rank registers follow the base one cycle later
  for l: lane_t do
    lane[l].rank_base := rank_of(l, base);
    if group_multi then
      lane[l].rank_next := rank_of(l, (first_lane + 1) % 8);
    else
      lane[l].rank_next := rank_of(l, base);
    endif;
  endfor;

  boundary := (last_released / BucketSize + 1) * BucketSize;
  event_last_cycle := action != 0;
  if tick then
    time_bus := time_bus + 1;
  endif;
  decided := false;
  undefine decided_action;
  undefine decided_winner;
  undefine decided_down;
  undefine decided_rejoin;
endrule;
endruleset;

-- START

startstate "reset"
  for l: lane_t do
    lane[l].head_valid := false;
    undefine lane[l].head_ts;
    lane[l].read_pending := false;
    undefine lane[l].read_ts;
    undefine lane[l].ram;
    lane[l].ram_count := 0;
    lane[l].watermark := 0;
    lane[l].live := true;
    lane[l].heard := false;
    lane[l].down_pending := false;
    lane[l].rank_base := rank_of(l, 0);
    lane[l].rank_next := rank_of(l, 0);
  endfor;
  time_bus := 0;
  last_released := 0;
  boundary := BucketSize;
  base := 0;
  first_lane := 0;
  group_active := false;
  group_multi := false;
  event_last_cycle := false;
  snap_valid := false;
  undefine snap;
  undefine snap_time;
  point_valid := false;
  undefine point;
  decided := false;
  undefine decided_action;
  undefine decided_winner;
  undefine decided_down;
  undefine decided_rejoin;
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

invariant "a live lane sorts after the released stream"
  forall l: lane_t do
    lane[l].live ->
      ((lane[l].head_valid & lane[l].head_ts >= last_released) |
       lane[l].read_pending |
       (!lane[l].head_valid & lane[l].ram_count = 0 & lane[l].watermark >= last_released))
  endforall;

invariant "a lane buffer holds increasing timestamps under the watermark"
  forall l: lane_t do
    (lane[l].head_valid -> lane[l].head_ts <= lane[l].watermark) &
    (lane[l].read_pending -> lane[l].read_ts <= lane[l].watermark) &
    (lane[l].ram_count > 0 -> lane[l].ram[0] <= lane[l].watermark) &
    ((lane[l].head_valid & lane[l].ram_count > 0) -> lane[l].head_ts < lane[l].ram[0]) &
    ((lane[l].read_pending & lane[l].ram_count > 0) -> lane[l].read_ts < lane[l].ram[0]) &
    !(lane[l].head_valid & lane[l].read_pending)
  endforall;

liveness "everything accepted drains"
  forall l: lane_t do
    held(l) = 0 & !lane[l].down_pending
  endforall;

cover "tie group of two lanes"
  book_multi;
