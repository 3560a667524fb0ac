// Directed and random scenarios of the engine bring-up testbench.

// every instrument: band 1000 up to BandHigh, tick 1, lot 1
localparam int BandHigh = 1000 + NumLevels - 1;
localparam int Mid = 1000 + NumLevels / 2;

task automatic setup_books(int instruments, int dwell = 0, mrt_mode_e mode = MRT_OFF);
  for (int i = 0; i < instruments && i < NumInstruments; i++) begin
    configure(i, 1, 1, 1000, BandHigh, 1000000, dwell, mode);
  end
  for (int lane = 0; lane < 2; lane++) begin
    for (int session = 0; session < 2; session++) begin
      open_session(lane, session);
    end
  end
endtask

task automatic test_basic();
  ts_t t;
  setup_books(2);
  t = last_ts;
  add(0, 0, 64'h11, 0, 0, ORD_LIMIT, 1100, 10, t + 10);
  add(0, 0, 64'h12, 0, 0, ORD_LIMIT, 1100, 20, t + 20);
  add(1, 0, 64'h13, 0, 1, ORD_LIMIT, 1200, 5, t + 30);
  add(0, 1, 64'h14, 1, 0, ORD_LIMIT, 1050, 7, t + 40);
  add(0, 0, 64'h11, 0, 0, ORD_LIMIT, 1101, 10, t + 50);  // duplicate
  cancel(0, 0, 64'h12, 0, 0, t + 60);
  cancel(0, 0, 64'h12, 0, 0, t + 70);  // unknown
  cancel(0, 0, 64'h11, 0, 1, t + 80);  // mismatch
  replace(0, 0, 64'h11, 0, 0, 1100, 4, t + 90);  // keeps its place
  replace(0, 1, 64'h14, 1, 0, 1060, 7, t + 100);  // moves
  add(3, 0, 64'h15, 0, 0, ORD_LIMIT, 1100, 10, t + 110);  // closed session
  add(0, 0, 64'h16, 0, 0, ORD_LIMIT, 999, 10, t + 120);  // band
  add(0, 0, 64'h17, 0, 0, ORD_LIMIT, 1100, 0, t + 130);  // zero
  cancel(0, 0, 64'h11, 0, 0, t + 140);
  cancel(1, 0, 64'h13, 0, 1, t + 150);
  cancel(0, 1, 64'h14, 1, 0, t + 160);
  admin(ADM_SESSION_DOWN, 0, TS_HALTED, 1, 1, 0);
  add(1, 1, 64'h18, 0, 0, ORD_LIMIT, 1100, 10, t + 170);
endtask

task automatic test_fills();
  ts_t t;
  setup_books(1);
  t = last_ts;
  // asks at 1200 (3 orders) and 1201, 1203
  add(1, 0, 64'h21, 0, 1, ORD_LIMIT, 1200, 10, t + 1);
  add(1, 1, 64'h22, 0, 1, ORD_LIMIT, 1200, 20, t + 2);
  add(1, 0, 64'h23, 0, 1, ORD_LIMIT, 1200, 30, t + 3);
  add(1, 0, 64'h24, 0, 1, ORD_LIMIT, 1201, 5, t + 4);
  add(1, 0, 64'h25, 0, 1, ORD_LIMIT, 1203, 50, t + 5);
  // partial fill of the first order
  add(0, 0, 64'h31, 0, 0, ORD_LIMIT, 1200, 4, t + 6);
  // takes the rest of 1200 and part of 1201, rests nothing
  add(0, 0, 64'h32, 0, 0, ORD_LIMIT, 1201, 60, t + 7);
  // sweeps 1201 and 1203 and rests at 1205
  add(0, 1, 64'h33, 0, 0, ORD_LIMIT, 1205, 100, t + 8);
  // sell into the resting bid
  add(1, 1, 64'h34, 0, 1, ORD_LIMIT, 1100, 30, t + 9);
  cancel(0, 1, 64'h33, 0, 0, t + 10);
endtask

task automatic test_types();
  ts_t t;
  setup_books(1);
  t = last_ts;
  add(1, 0, 64'h41, 0, 1, ORD_LIMIT, 1200, 10, t + 1);
  add(1, 0, 64'h42, 0, 1, ORD_LIMIT, 1202, 10, t + 2);
  add(0, 0, 64'h51, 0, 0, ORD_IOC, 1201, 15, t + 3);  // fills 10, cancels 5
  add(0, 0, 64'h52, 0, 0, ORD_IOC, 1100, 15, t + 4);  // cancelled whole
  add(0, 0, 64'h53, 0, 0, ORD_FOK, 1202, 15, t + 5);  // killed, only 10 there
  add(1, 0, 64'h43, 0, 1, ORD_LIMIT, 1203, 10, t + 6);
  add(0, 0, 64'h54, 0, 0, ORD_FOK, 1203, 15, t + 7);  // fills 10 + 5
  add(0, 0, 64'h55, 0, 0, ORD_MARKET, 0, 20, t + 8);  // 5 left, rest cancelled
  add(0, 0, 64'h56, 0, 0, ORD_MARKET, 0, 20, t + 9);  // empty side
  add(0, 0, 64'h57, 0, 0, ORD_LIMIT, 1150, 20, t + 10);
  add(1, 1, 64'h44, 0, 1, ORD_MARKET, 0, 5, t + 11);
  add(1, 1, 64'h45, 0, 1, ORD_FOK, 1150, 15, t + 12);
  add(1, 1, 64'h46, 0, 1, ORD_FOK, 1140, 16, t + 13);  // killed
endtask

task automatic test_replace();
  ts_t t;
  setup_books(1);
  t = last_ts;
  add(0, 0, 64'h61, 0, 0, ORD_LIMIT, 1100, 10, t + 1);
  add(0, 0, 64'h62, 0, 0, ORD_LIMIT, 1100, 10, t + 2);
  add(0, 0, 64'h63, 0, 0, ORD_LIMIT, 1100, 10, t + 3);
  replace(0, 0, 64'h61, 0, 0, 1100, 20, t + 4);  // larger, to the tail
  replace(0, 0, 64'h63, 0, 0, 1100, 30, t + 5);  // already the tail
  replace(0, 0, 64'h62, 0, 0, 1101, 10, t + 6);  // moves up
  add(1, 0, 64'h71, 0, 1, ORD_LIMIT, 1100, 25, t + 7);  // takes 1101 then part of 1100
  replace(0, 0, 64'h63, 0, 0, 1100, 5, t + 8);  // below what has filled
  replace(0, 0, 64'h61, 0, 0, 1100, 12, t + 9);  // lower, keeps its place
  add(1, 0, 64'h72, 0, 1, ORD_LIMIT, 1150, 30, t + 10);
  replace(0, 0, 64'h61, 0, 0, 1160, 12, t + 11);  // crosses, fills fully
  add(0, 1, 64'h64, 0, 0, ORD_LIMIT, 1100, 40, t + 12);
  add(1, 0, 64'h73, 0, 1, ORD_LIMIT, 1100, 15, t + 13);
  replace(0, 1, 64'h64, 0, 0, 1155, 60, t + 14);  // crosses, part fills, rests
  replace(1, 0, 64'h72, 0, 1, 1140, 40, t + 15);  // unknown now
  cancel(0, 1, 64'h64, 0, 0, t + 16);
endtask

// a cancel at exactly the dwell and one nanosecond before
task automatic test_mrt();
  ts_t t;
  setup_books(1, 1536, MRT_REJECT);
  t = 64'd1_000_000;
  add(0, 0, 64'h81, 0, 0, ORD_LIMIT, 1100, 10, t);
  add(0, 0, 64'h82, 0, 0, ORD_LIMIT, 1100, 10, t + 100);
  cancel(0, 0, 64'h81, 0, 0, t + 1535);
  cancel(0, 0, 64'h81, 0, 0, t + 1536);
  replace(0, 0, 64'h82, 0, 0, 1101, 10, t + 1635);
  replace(0, 0, 64'h82, 0, 0, 1101, 10, t + 1636);
  // entry in the last nanosecond of a bucket, an older order cancelled two
  // buckets later must leave the young order's bit set
  add(0, 1, 64'h80, 0, 0, ORD_LIMIT, 1120, 10, t + 1700);
  t = 64'd1024 * 2000 + 1023;
  add(0, 1, 64'h83, 0, 0, ORD_LIMIT, 1120, 10, t);
  cancel(0, 1, 64'h80, 0, 0, t + 1025);
  cancel(0, 1, 64'h83, 0, 0, t + 1025);
  cancel(0, 1, 64'h83, 0, 0, t + 1535);
  add(0, 1, 64'h84, 0, 0, ORD_LIMIT, 1120, 10, t + 1535);
  cancel(0, 1, 64'h83, 0, 0, t + 1536);
  // fills ignore the dwell
  add(0, 0, 64'h85, 0, 0, ORD_LIMIT, 1130, 10, t + 2700);
  add(1, 0, 64'h91, 0, 1, ORD_LIMIT, 1130, 4, t + 2701);
  cancel(0, 0, 64'h85, 0, 0, t + 2702);
  cancel(0, 0, 64'h85, 0, 0, t + 2700 + 1536);
  cancel(0, 0, 64'h82, 0, 0, t + 5000);
  cancel(0, 1, 64'h84, 0, 0, t + 5000);
endtask

// the level stamp crosses the 16-bit wrap between entry and cancel
task automatic test_wrap();
  ts_t t;
  setup_books(1, 1500, MRT_REJECT);
  t = (64'd65536 << 10) - 700;
  add(0, 0, 64'ha1, 0, 0, ORD_LIMIT, 1100, 10, t);
  add(0, 0, 64'ha2, 0, 0, ORD_LIMIT, 1100, 10, t + 600);
  cancel(0, 0, 64'ha1, 0, 0, t + 1499);
  add(0, 0, 64'ha3, 0, 0, ORD_LIMIT, 1100, 10, t + 1499);
  cancel(0, 0, 64'ha1, 0, 0, t + 1500);
  cancel(0, 0, 64'ha2, 0, 0, t + 2099);
  cancel(0, 0, 64'ha2, 0, 0, t + 2100);
  // a second wrap much later, far beyond the bitmap span
  t = (64'd131072 << 10) + 5;
  cancel(0, 0, 64'ha3, 0, 0, t);
  add(0, 0, 64'ha4, 0, 0, ORD_LIMIT, 1100, 10, t + 1);
  cancel(0, 0, 64'ha4, 0, 0, t + 1501);
endtask

// an MRT-rejected cancel keeps the directory entry for a later one
task automatic test_dr3();
  ts_t t;
  setup_books(1, 4000, MRT_REJECT);
  t = last_ts + 100;
  for (int n = 0; n < 6; n++) begin
    add(0, 0, 64'hb0 + n, 0, 0, ORD_LIMIT, 1100 + n, 10, t + n);
  end
  add(1, 0, 64'hc1, 0, 1, ORD_LIMIT, 1101, 10, t + 10);  // fill deletes one entry
  for (int n = 0; n < 6; n++) begin
    cancel(0, 0, 64'hb0 + n, 0, 0, t + 20 + n);
  end
  for (int n = 0; n < 6; n++) begin
    cancel(0, 0, 64'hb0 + n, 0, 0, t + 4100 + n);
  end
endtask

// adjacent orders of one session taken back to back on different instruments
task automatic test_dr7();
  ts_t t;
  setup_books(4);
  t = last_ts + 100;
  // session list O, X, Q, R of lane 0 session 0
  add(0, 0, 64'hd0, 0, 0, ORD_LIMIT, 1100, 10, t + 1);
  add(0, 0, 64'hd1, 1, 0, ORD_LIMIT, 1100, 10, t + 2);
  add(0, 0, 64'hd2, 2, 0, ORD_LIMIT, 1100, 10, t + 3);
  add(0, 0, 64'hd3, 3, 0, ORD_LIMIT, 1100, 10, t + 4);
  cancel(0, 0, 64'hd1, 1, 0, t + 5);
  cancel(0, 0, 64'hd2, 2, 0, t + 6);
  add(0, 0, 64'hd4, 1, 0, ORD_LIMIT, 1100, 10, t + 7);
  cancel(0, 0, 64'hd3, 3, 0, t + 8);
  cancel(0, 0, 64'hd4, 1, 0, t + 9);
  // fill sweep over adjacent orders of one session
  for (int n = 0; n < 6; n++) begin
    add(1, 1, 64'he0 + n, 0, 1, ORD_LIMIT, 1200 + n / 2, 5, t + 10 + n);
  end
  add(0, 1, 64'hf0, 0, 0, ORD_LIMIT, 1210, 100, t + 20);
  add(1, 1, 64'he8, 1, 1, ORD_LIMIT, 1200, 5, t + 21);
  cancel(0, 0, 64'hd0, 0, 0, t + 22);
  cancel(1, 1, 64'he8, 1, 1, t + 23);
  cancel(0, 1, 64'hf0, 0, 0, t + 24);
endtask

// Market orders for the whole of each side take every order in priority
// order. Every new order needs a handle and a directory place, so a few
// cancels go first, and at the smallest size every order is cancelled.
task automatic sweep_books(int instruments, ts_t t);
  int ids[$];
  int cancels;
  foreach (model.orders[id]) ids.push_back(id);
  ids.shuffle();
  cancels = NumOrders <= 64 ? ids.size() : 2 * instruments;
  for (int n = 0; n < ids.size() && n < cancels; n++) begin
    order_t o;
    o = model.orders[ids[n]];
    cancel(o.lane, o.session, o.coid, o.instrument, o.side, t);
  end
  for (int i = 0; i < instruments && i < NumInstruments; i++) begin
    for (int side = 0; side < 2; side++) begin
      add(1, 1, 64'hffff_0000 + 64'(2 * i + side), i, side, ORD_MARKET, 0, 1000000, t);
    end
  end
endtask

// random mix with crossing orders on a few instruments
// random orders, cancels and replaces that often cross, on a few instruments
task automatic random_traffic(int n_events, int instruments);
  ts_t t;
  int  spread;
  spread = NumLevels < 32 ? NumLevels / 2 : 30;
  t = last_ts + 100;
  for (int n = 0; n < n_events; n++) begin
    int kind;
    int lane;
    int session;
    int instrument;
    int side;
    int price;
    coid_t coid;
    t = t + ts_t'($urandom_range(3));
    kind = $urandom_range(99);
    lane = $urandom_range(1);
    session = $urandom_range(1);
    instrument = $urandom_range(instruments - 1);
    side = $urandom_range(1);
    price = Mid - spread / 2 + $urandom_range(spread) + (side ? 2 : -2);
    if (price < 1000) price = 1000;
    if (price > BandHigh) price = BandHigh;
    if (kind < 50 || model.orders.size() == 0) begin
      order_type_e order_type;
      int r;
      r = $urandom_range(99);
      order_type = r < 80 ? ORD_LIMIT : r < 88 ? ORD_IOC : r < 95 ? ORD_FOK : ORD_MARKET;
      coid = {16'(lane), 16'(session), 8'(instrument), 1'(side), 23'($urandom_range(n_events))};
      add(lane, session, coid, instrument, side, order_type, price, 1 + $urandom_range(30), t);
    end else begin
      // a resting order of the model, or now and then one that is gone
      int ids[$];
      order_t o;
      foreach (model.orders[id]) ids.push_back(id);
      o = model.orders[ids[$urandom_range(ids.size()-1)]];
      if ($urandom_range(19) == 0) o.coid = o.coid ^ 64'h1;
      if (kind < 80) begin
        cancel(o.lane, o.session, o.coid, o.instrument, o.side, t);
      end else begin
        replace(o.lane, o.session, o.coid, o.instrument, o.side, price, 1 + $urandom_range(40), t);
      end
    end
  end
endtask

task automatic test_random();
  int n_events;
  int instruments;
  int dwell;
  instruments = NumInstruments < 3 ? NumInstruments : 3;
  if (!$value$plusargs("events=%d", n_events)) n_events = 3000;
  if (!$value$plusargs("dwell=%d", dwell)) dwell = 0;
  setup_books(instruments, dwell, dwell == 0 ? MRT_OFF : MRT_REJECT);
  random_traffic(n_events, instruments);
  sweep_books(instruments, last_ts + 10);
  $display("random: %0d events, %0d fills", n_events, model.fills);
  if (model.live_count != 0) fail($sformatf("%0d orders left after the sweep", model.live_count));
endtask

// reset while events are in flight, then start again from the first cycle it allows
task automatic test_reset();
  setup_books(2);
  random_traffic(400, 2);
  repeat (6) @(posedge clk);
  restart();
  setup_books(2);
  random_traffic(600, 2);
  sweep_books(2, last_ts + 10);
  if (model.live_count != 0) fail($sformatf("%0d orders left after the sweep", model.live_count));
endtask

// back-to-back events whose keys share a bank 0 set, on different instruments
task automatic test_sets();
  ts_t      t;
  coid_t    same   [$];
  dir_set_t target;
  setup_books(4);
  t = last_ts + 100;
  target = dir_hash(dir_key(3'd0, '0, 64'h5e70), DirHashPoly0);
  for (coid_t coid = 64'h5e70; same.size() < 8; coid++) begin
    if (dir_hash(dir_key(3'd0, '0, coid), DirHashPoly0) == target) same.push_back(coid);
  end
  foreach (same[n]) add(0, 0, same[n], n % 4, 0, ORD_LIMIT, 1100 + n, 10, t + n);
  foreach (same[n]) replace(0, 0, same[n], n % 4, 0, 1100 + n, 5, t + 10 + n);
  foreach (same[n]) if (n % 2 == 0) cancel(0, 0, same[n], n % 4, 0, t + 20 + n);
  foreach (same[n]) if (n % 2 == 0) add(0, 0, same[n], n % 4, 0, ORD_LIMIT, 1200 + n, 3, t + 30);
  foreach (same[n]) add(1, 0, 64'h7000 + n, n % 4, 1, ORD_LIMIT, 1000, 10, t + 40);
endtask

// A crossing order right behind a cancel or replace on its instrument, at
// every gap up to the length of the book stages. It rests at the level that
// the cancel or replace left or changed, so it reads that level's record
// while the older event may still be writing it.
task automatic test_cross_after();
  ts_t t;
  int  instruments;
  int  n;
  instruments = NumInstruments < 4 ? NumInstruments : 4;
  setup_books(instruments);
  t = last_ts + 100;
  n = 0;
  for (int kind = 0; kind < 5; kind++) begin
    for (int gap = 0; gap < 12; gap++) begin
      int    instrument;
      int    side;
      int    step;
      coid_t best;
      coid_t behind;
      int    ids[$];
      instrument = n % instruments;
      side = (kind + gap) % 2;
      step = side ? 1 : -1;
      best = 64'h1000 + 64'(4 * n);
      behind = best + 1;
      n++;

      // one resting order at the best level and one a level behind it
      add(0, 0, best, instrument, side, ORD_LIMIT, Mid + step, 10, t + 1);
      add(0, 0, behind, instrument, side, ORD_LIMIT, Mid + 2 * step, 10, t + 2);
      drain();

      case (kind)
        0: cancel(0, 0, best, instrument, side, t + 3);
        1: cancel(0, 0, behind, instrument, side, t + 3);
        2: replace(0, 0, behind, instrument, side, Mid + step, 10, t + 3);
        3: replace(0, 0, best, instrument, side, Mid + 3 * step, 10, t + 3);
        default: replace(0, 0, behind, instrument, side, Mid + 2 * step, 3, t + 3);
      endcase
      repeat (gap) @(posedge clk);
      add(1, 0, best + 2, instrument, 1 - side, ORD_LIMIT, Mid + 2 * step, 40, t + 4);
      drain();

      // leave the instrument empty for its next turn
      foreach (model.orders[id]) if (model.orders[id].instrument == instrument) ids.push_back(id);
      foreach (ids[k]) begin
        order_t o;
        o = model.orders[ids[k]];
        cancel(o.lane, o.session, o.coid, o.instrument, o.side, t + 5);
      end
      drain();
      t = t + 10;
    end
  end
  if (model.live_count != 0) fail($sformatf("%0d orders left at the end", model.live_count));
endtask

// non-crossing mix of 60% add, 30% cancel and 10% replace on every instrument
task automatic mix(int n_events, int crossing_percent, int pace, ref longint first_core,
                   ref longint last_core, ref seq_t first_seq, ref seq_t last_seq,
                   ref seq_t crossing[$]);
  ts_t    t;
  coid_t  live[$];
  longint due;
  t = last_ts + 100;
  first_seq = next_seq;
  due = cycle;
  for (int n = 0; n < n_events; n++) begin
    int kind;
    int lane;
    int session;
    int instrument;
    int side;
    coid_t coid;
    t = t + 1;
    while (cycle < due) @(posedge clk);
    due = cycle + pace;
    kind = $urandom_range(99);
    lane = $urandom_range(1);
    session = $urandom_range(1);
    instrument = $urandom_range(NumInstruments - 1);
    side = $urandom_range(1);
    if ($urandom_range(99) < crossing_percent && live.size() > 0) begin
      crossing.push_back(next_seq);
      add(lane, session, {16'(lane), 16'(session), 8'(instrument), 1'(side), 23'(n)}, instrument,
          side, ORD_IOC, side ? 1000 : BandHigh, 1, t);
    end else if (kind < 60 || live.size() < 64) begin
      coid = {16'(lane), 16'(session), 8'(instrument), 1'(side), 23'(n)};
      add(lane, session, coid, instrument, side, ORD_LIMIT, side ? 1300 + $urandom_range(200
          ) : 1000 + $urandom_range(200), 1 + $urandom_range(50), t);
      live.push_back(coid);
    end else begin
      int pick;
      pick = $urandom_range(live.size() - 1);
      coid = live[pick];
      lane = int'(coid[63:48]);
      session = int'(coid[47:32]);
      instrument = int'(coid[31:24]);
      side = int'(coid[23]);
      if (kind < 90) begin
        cancel(lane, session, coid, instrument, side, t);
        live.delete(pick);
      end else begin
        replace(lane, session, coid, instrument, side, side ? 1300 + $urandom_range(200
                ) : 1000 + $urandom_range(200), 1 + $urandom_range(50), t);
      end
    end
  end
  last_seq = next_seq - 1;
  drain();
  first_core = core_cycle[first_seq];
  last_core  = core_cycle[last_seq];
endtask

task automatic test_throughput();
  longint first_core;
  longint last_core;
  seq_t first_seq;
  seq_t last_seq;
  seq_t crossing[$];
  real per_event;
  int n_events;
  backpressure = 0;  // the measurements assume a consumer that is always ready
  setup_books(NumInstruments);
  if (!$value$plusargs("events=%d", n_events)) n_events = 4000;
  mix(n_events, 0, 0, first_core, last_core, first_seq, last_seq, crossing);
  per_event = real'(last_core - first_core) / real'(last_seq - first_seq);
  $display("throughput: %0d events, %0.2f cycles per event at the core input", n_events, per_event);
  if (per_event > 8.0) fail($sformatf("throughput %0.2f cycles per event, target 8", per_event));
endtask

// one crossing order against an idle book, then under the mix
task automatic test_latency();
  ts_t t;
  longint first_core;
  longint last_core;
  seq_t first_seq;
  seq_t last_seq;
  seq_t crossing[$];
  seq_t seq;
  longint worst;
  longint worst_core;
  longint gap;
  longint worst_gap;
  int fill_index;
  backpressure = 0;  // the measurements assume a consumer that is always ready
  setup_books(NumInstruments);
  t = last_ts + 100;
  add(1, 0, 64'h1, 0, 1, ORD_LIMIT, 1200, 10, t + 1);
  drain();
  seq = next_seq;
  add(0, 0, 64'h2, 0, 0, ORD_LIMIT, 1200, 10, t + 2);
  drain();
  $display(
      "latency idle: engine input to first report %0d, to first fill %0d, core input to first fill %0d cycles",
      first_item_cycle[seq] - sent_cycle[seq], first_fill_cycle[seq] - sent_cycle[seq],
      first_fill_cycle[seq] - core_cycle[seq]);

  // sweep 8 orders at one level, then 8 levels of one order
  for (int n = 0; n < 8; n++) add(1, 0, 64'h100 + n, 1, 1, ORD_LIMIT, 1200, 10, t + 10 + n);
  for (int n = 0; n < 8; n++) add(1, 0, 64'h200 + n, 1, 1, ORD_LIMIT, 1210 + 3 * n, 10, t + 20 + n);
  drain();
  seq = next_seq;
  fill_index = fill_cycles.size();
  add(0, 0, 64'h3, 1, 0, ORD_LIMIT, 1300, 160, t + 30);
  drain();
  worst_gap = 0;
  for (int n = fill_index + 2; n < fill_cycles.size(); n += 2) begin
    gap = fill_cycles[n] - fill_cycles[n-2];
    if (gap > worst_gap) worst_gap = gap;
  end
  $display(
      "fills: 16 fills, first fill %0d cycles after the core input, %0.2f cycles per further fill on average, %0d at most",
      first_fill_cycle[seq] - core_cycle[seq],
      real'(fill_cycles[fill_cycles.size()-2] - fill_cycles[fill_index]) / 15.0, worst_gap);
  if (worst_gap > 6) fail($sformatf("%0d cycles between fills, target 6", worst_gap));

  // crossing orders inside the mix, at full rate and at the target rate of one
  // event in 8 cycles
  for (int pace = 0; pace <= 8; pace += 8) begin
    crossing.delete();
    mix(3000, 5, pace, first_core, last_core, first_seq, last_seq, crossing);
    worst = 0;
    worst_core = 0;
    foreach (crossing[n]) begin
      if (first_fill_cycle.exists(crossing[n])) begin
        if (first_fill_cycle[crossing[n]] - sent_cycle[crossing[n]] > worst)
          worst = first_fill_cycle[crossing[n]] - sent_cycle[crossing[n]];
        if (first_fill_cycle[crossing[n]] - core_cycle[crossing[n]] > worst_core)
          worst_core = first_fill_cycle[crossing[n]] - core_cycle[crossing[n]];
      end
    end
    $display(
        "latency under the mix, one event in %0d cycles or faster: %0d crossing orders, worst engine input to first fill %0d, core input to first fill %0d cycles",
        pace, crossing.size(), worst, worst_core);
  end
endtask

task automatic run_test(string name);
  case (name)
    "basic":      test_basic();
    "fills":      test_fills();
    "types":      test_types();
    "replace":    test_replace();
    "mrt":        test_mrt();
    "wrap":       test_wrap();
    "dr3":        test_dr3();
    "dr7":        test_dr7();
    "random":     test_random();
    "reset":      test_reset();
    "sets":       test_sets();
    "cross_after": test_cross_after();
    "throughput": test_throughput();
    "latency":    test_latency();
    default:      fail($sformatf("unknown test %s", name));
  endcase
endtask
