// Queue model of the uncross: a book of price-time queues, the scan rules and the pairing rules.
// The including testbench declares the book RAMs and the command inputs.

typedef struct {
  handle_t    handle;
  order_rec_t rec;
  qty_t       qty;
  qty_t       filled;
  bit         pending;
  bit         gone;
} model_order_t;

typedef struct {
  book_out_t               items[$];
  commit_status_e          status;
  bit                      ref_valid;
  price_t                  ref_price;
  logic [MatchIdWidth-1:0] match_id;
  int unsigned             fills;
  int unsigned             cancels;
  model_order_t            removed[$];
} model_result_t;

model_order_t book[2][NumLevels][$];
model_order_t start_book[2][NumLevels][$];
bit handle_used[handle_t];
longint next_entry_seq;
int unsigned total_fills;
int unsigned total_cancels;
int unsigned total_keeps;
int unsigned total_passes;
int unsigned status_seen[commit_status_e];

function automatic qty_t open_qty(input model_order_t order);
  return order.qty - order.filled;
endfunction

function automatic price_t level_price(input int level);
  return price_t'(longint'(cfg.band_low) + longint'(level) * longint'(cfg.tick));
endfunction

// ---------------------------------------------------------------------------
// BOOKS
// ---------------------------------------------------------------------------
function automatic void clear_book();
  for (int side = 0; side < 2; side++) begin
    for (int level = 0; level < NumLevels; level++) book[side][level].delete();
  end
  handle_used.delete();
  next_entry_seq = 1000 + $urandom_range(1000);
endfunction

function automatic void add_order(input int side, input int level, input qty_t qty,
                                  input account_t account, input longint entry_seq,
                                  input ts_t entry_ts, input qty_t filled = 0);
  model_order_t order;
  handle_t      handle;
  do handle = handle_t'($urandom()); while (handle_used.exists(handle));
  handle_used[handle]  = 1'b1;
  order.handle         = handle;
  order.rec            = '0;
  order.rec.instrument = instrument;
  order.rec.side       = side[0];
  order.rec.level      = level_t'(level);
  order.rec.order_type = ORD_LIMIT;
  order.rec.lane       = lane_t'($urandom());
  order.rec.session    = session_t'($urandom());
  order.rec.account    = account;
  order.rec.coid       = {$urandom(), $urandom()};
  order.rec.entry_ts   = entry_ts;
  order.rec.entry_seq  = seq_t'(entry_seq);
  order.qty            = qty;
  order.filled         = filled;
  order.pending        = $urandom_range(9) == 0;
  order.gone           = 1'b0;
  book[side][level].push_back(order);
endfunction

function automatic void random_cfg(input stp_mode_e mode);
  instrument     = instr_t'($urandom_range(NumInstruments - 1));
  cfg            = '0;
  cfg.state      = TS_AUCTION;
  cfg.band_low   = price_t'(longint'($urandom_range(0, 1 << 30)) - (1 << 29));
  cfg.tick       = price_t'($urandom_range(1) ? $urandom_range(1, 5) : $urandom_range(1, 1 << 20));
  cfg.top_level  = level_t'(NumLevels - 1);
  cfg.mrt_mode   = mrt_mode_e'($urandom_range(2));
  cfg.dwell      = dwell_t'($urandom_range(1, 15_000));
  cfg.stp_mode   = mode;
  ts             = ts_t'({$urandom_range(1, 255), $urandom()});
  seq            = seq_t'({$urandom(), $urandom()});
  match_id_start = $urandom_range(3) == 0 ? '1 - MatchIdWidth'($urandom_range(5)) : $urandom();
  ref_price      = level_price($urandom_range(NumLevels - 1)) + price_t'($urandom_range(2));
endfunction

// Orders around a center level, so that the sides overlap by about width levels.
function automatic void random_book(input int orders, input int width, input int accounts,
                                    input int young);
  int center = $urandom_range(width + 1, NumLevels - width - 2);
  clear_book();
  for (int k = 0; k < orders; k++) begin
    int side = $urandom_range(1);
    int level = center + $urandom_range(
        0, width
    ) - (side == 0 ? 0 : width / 2) - (side == 0 ? width / 2 : 0);
    qty_t qty = $urandom_range(3) == 0 ? $urandom_range(1, 1 << 30) : $urandom_range(1, 20);
    qty_t filled = $urandom_range(3) == 0 ? $urandom_range(0, qty - 1) : 0;
    bit young_order = young == 2 ? $urandom_range(1) : young == 1 ? $urandom_range(4) == 0 : 0;
    ts_t entry_ts = young_order ? ts - ts_t'($urandom_range(
        0, cfg.dwell - 1
    )) : ts - ts_t'(cfg.dwell) - ts_t'($urandom_range(
        0, 1000
    ));
    add_order(side, level, qty, account_t'($urandom_range(accounts - 1)), next_entry_seq, entry_ts,
              filled);
    next_entry_seq += $urandom_range(1, 3);
  end
endfunction

// Loads the book as it stood before the model ran, over stale contents elsewhere.
task automatic load_rams();
  for (int side = 0; side < 2; side++) begin
    for (int level = 0; level < NumLevels; level++) begin
      level_addr_t address = {instrument, side[0], level_t'(level)};
      model_order_t orders[$] = start_book[side][level];
      ram_ptr[address]      = level_ptr_t'({$urandom(), $urandom()});
      ram_agg[address]      = agg_qty_t'({$urandom(), $urandom()});
      ram_occupied[address] = orders.size() != 0;
      if (orders.size() != 0) begin
        ram_ptr[address] = '{
            head: orders[0].handle,
            tail: orders[$].handle,
            count: count_t'(orders.size())
        };
        ram_agg[address] = '0;
      end
      foreach (orders[k]) begin
        handle_t handle = orders[k].handle;
        ram_agg[address] += agg_qty_t'(open_qty(orders[k]));
        ram_rec[handle]  = orders[k].rec;
        ram_qty[handle]  = '{orders[k].qty, orders[k].filled, orders[k].pending};
        ram_next[handle] = k + 1 < orders.size() ? '{1'b1, orders[k+1].handle} : '0;
        ram_prev[handle] = k > 0 ? '{1'b1, orders[k-1].handle} : '0;
      end
    end
  end
  best_dirty = 1'b1;
endtask

// ---------------------------------------------------------------------------
// ITEMS
// ---------------------------------------------------------------------------
function automatic book_out_t model_report(input model_order_t order, input report_type_e rtype);
  book_out_t value = '0;
  value.report.rtype      = rtype;
  value.report.side       = {1'b0, order.rec.side};
  value.report.order_type = order.rec.order_type;
  value.report.instrument = instr_field_t'(instrument);
  value.report.lane       = order.rec.lane;
  value.report.session    = order.rec.session;
  value.report.event_seq  = seq;
  value.report.ts         = ts;
  value.report.coid       = order.rec.coid;
  return value;
endfunction

function automatic book_out_t model_md(input md_type_e mtype, input int side, input price_t price,
                                       input agg_qty_t qty, input logic [31:0] count);
  book_out_t value = '0;
  value.is_md         = 1'b1;
  value.md.mtype      = mtype;
  value.md.side       = side[0];
  value.md.instrument = instr_field_t'(instrument);
  value.md.event_seq  = seq;
  value.md.price      = price;
  value.md.qty        = qty;
  value.md.count      = count;
  return value;
endfunction

function automatic book_out_t level_item(input int side, input int level);
  agg_qty_t    sum = '0;
  int unsigned count = 0;
  for (int k = 0; k < book[side][level].size(); k++) begin
    if (!book[side][level][k].gone) begin
      sum += agg_qty_t'(open_qty(book[side][level][k]));
      count++;
    end
  end
  return model_md(MD_LEVEL, side, level_price(level), sum, count);
endfunction

// ---------------------------------------------------------------------------
// SCAN
// ---------------------------------------------------------------------------
function automatic int best_level(input int side);
  if (side == 0) begin
    for (int level = NumLevels - 1; level >= 0; level--)
    if (book[0][level].size() != 0) return level;
  end else begin
    for (int level = 0; level < NumLevels; level++) if (book[1][level].size() != 0) return level;
  end
  return -1;
endfunction

function automatic agg_qty_t level_sum(input int side, input int level);
  agg_qty_t sum = '0;
  for (int k = 0; k < book[side][level].size(); k++)
  sum += agg_qty_t'(open_qty(book[side][level][k]));
  return sum;
endfunction

function automatic void model_scan(input int low, input int high, output int chosen,
                                   output agg_qty_t volume);
  agg_qty_t bid_sum[NumLevels];
  agg_qty_t ask_sum[NumLevels];
  agg_qty_t best_gap;
  longint best_distance;
  for (int level = low; level <= high; level++) begin
    ask_sum[level] = level_sum(1, level) + (level > low ? ask_sum[level-1] : '0);
  end
  for (int level = high; level >= low; level--) begin
    bid_sum[level] = level_sum(0, level) + (level < high ? bid_sum[level+1] : '0);
  end
  chosen = -1;
  for (int level = low; level <= high; level++) begin
    agg_qty_t level_volume = bid_sum[level] < ask_sum[level] ? bid_sum[level] : ask_sum[level];
    agg_qty_t gap = bid_sum[level] > ask_sum[level] ? bid_sum[level] - ask_sum[level]
                                                    : ask_sum[level] - bid_sum[level];
    longint distance = longint'(level_price(level)) - longint'(ref_price);
    if (distance < 0) distance = -distance;
    if (chosen < 0 || level_volume > volume ||
        (level_volume == volume && (gap < best_gap ||
                                    (gap == best_gap && distance < best_distance)))) begin
      chosen        = level;
      volume        = level_volume;
      best_gap      = gap;
      best_distance = distance;
    end
  end
endfunction

// ---------------------------------------------------------------------------
// PAIRING
// ---------------------------------------------------------------------------
function automatic bit eligible(input model_order_t order);
  if (cfg.mrt_mode == MRT_OFF) return 1'b1;
  return ts >= ts_t'(cfg.dwell) && order.rec.entry_ts <= ts - ts_t'(cfg.dwell);
endfunction

// Moves a side's cursor past its current order; true when that order was the level's last.
function automatic bit step_past(input int side, input int limit, inout int level, inout int index,
                                 inout bit valid);
  index++;
  if (index < book[side][level].size()) return 1'b0;
  valid = 1'b0;
  if (side == 0) begin
    for (int next = level - 1; next >= limit; next--) begin
      if (book[0][next].size() != 0) begin
        level = next;
        valid = 1'b1;
        break;
      end
    end
  end else begin
    for (int next = level + 1; next <= limit; next++) begin
      if (book[1][next].size() != 0) begin
        level = next;
        valid = 1'b1;
        break;
      end
    end
  end
  index = 0;
  return 1'b1;
endfunction

function automatic model_result_t model_uncross();
  model_result_t                    result;
  logic          [MatchIdWidth-1:0] match = match_id_start;
  bit                               changed = 1'b1;
  start_book       = book;
  result.status    = CMT_OK;
  result.ref_valid = 1'b0;
  result.fills     = 0;
  result.cancels   = 0;
  forever begin
    int       high = best_level(0);
    int       low = best_level(1);
    int       chosen;
    agg_qty_t volume;
    agg_qty_t done_volume = '0;
    price_t   price;
    int       level                [2];
    int       index                [2];
    bit       valid                [2];
    bit       touched              [2] [NumLevels];
    bit       traded = 1'b0;
    if (high < 0 || low < 0 || high < low) begin
      result.status = CMT_OK;
      break;
    end
    if (!changed) begin
      result.status = CMT_BOOK_CROSSED;
      break;
    end
    total_passes++;
    touched = '{default: 1'b0};
    model_scan(low, high, chosen, volume);
    price    = level_price(chosen);
    changed  = 1'b0;
    level[0] = high;
    level[1] = low;
    index    = '{0, 0};
    valid    = '{1'b1, 1'b1};
    while (done_volume < volume && valid[0] && valid[1]) begin
      model_order_t bid = book[0][level[0]][index[0]];
      model_order_t ask = book[1][level[1]][index[1]];
      int           later = bid.rec.entry_seq > ask.rec.entry_seq ? 0 : 1;
      bit           advance                                               [2] = '{1'b0, 1'b0};
      bit           left                                                  [2] = '{1'b0, 1'b0};
      if (cfg.stp_mode != STP_OFF && bid.rec.account == ask.rec.account) begin
        model_order_t pair                                 [2] = '{bid, ask};
        bit           later_ok = eligible(pair[later]);
        bit           earlier_ok = eligible(pair[1-later]);
        bit           cancel                               [2] = '{1'b0, 1'b0};
        case (cfg.stp_mode)
          STP_RESTING: begin
            cancel[1-later] = earlier_ok;
            cancel[later]   = !earlier_ok && later_ok;
          end
          STP_AGGRESSOR: begin
            cancel[later]   = later_ok;
            cancel[1-later] = !later_ok && earlier_ok;
          end
          default: begin
            cancel[1-later] = earlier_ok;
            cancel[later]   = later_ok;
          end
        endcase
        for (int turn = 0; turn < 2; turn++) begin
          int side = turn == 0 ? 1 - later : later;
          if (cancel[side]) begin
            book_out_t cancelled = model_report(pair[side], RPT_CANCELLED);
            cancelled.report.reason = RSN_STP;
            cancelled.report.price  = level_price(level[side]);
            cancelled.report.qty    = open_qty(pair[side]);
            cancelled.report.filled = pair[side].filled;
            result.items.push_back(cancelled);
            book[side][level[side]][index[side]].gone = 1'b1;
            result.removed.push_back(pair[side]);
            touched[side][level[side]] = 1'b1;
            advance[side] = 1'b1;
            changed = 1'b1;
            result.cancels++;
            total_cancels++;
          end
        end
        if (!cancel[0] && !cancel[1]) begin
          advance[later] = 1'b1;
          total_keeps++;
        end
      end else begin
        qty_t fill = open_qty(bid) < open_qty(ask) ? open_qty(bid) : open_qty(ask);
        model_order_t pair[2] = '{bid, ask};
        match++;
        for (int turn = 0; turn < 2; turn++) begin
          int        side = turn == 0 ? later : 1 - later;
          book_out_t filled = model_report(pair[side], RPT_FILL);
          pair[side].filled += fill;
          filled.report.price    = price;
          filled.report.qty      = fill;
          filled.report.leaves   = open_qty(pair[side]);
          filled.report.filled   = pair[side].filled;
          filled.report.match_id = match;
          result.items.push_back(filled);
        end
        result.items.push_back(model_md(MD_TRADE, later, price, agg_qty_t'(fill), match));
        for (int side = 0; side < 2; side++) begin
          book[side][level[side]][index[side]].filled = pair[side].filled;
          touched[side][level[side]] = 1'b1;
          if (open_qty(pair[side]) == 0) begin
            book[side][level[side]][index[side]].gone = 1'b1;
            pair[side].pending = 1'b0;
            result.removed.push_back(pair[side]);
            advance[side] = 1'b1;
          end
        end
        done_volume += agg_qty_t'(fill);
        changed = 1'b1;
        traded  = 1'b1;
        result.fills++;
        total_fills++;
      end
      for (int side = 0; side < 2; side++) begin
        if (advance[side]) begin
          int old_level = level[side];
          left[side] = step_past(side, chosen, level[side], index[side], valid[side]);
          if (left[side] && touched[side][old_level]) begin
            result.items.push_back(level_item(side, old_level));
          end
        end
      end
    end
    for (int side = 0; side < 2; side++) begin
      if (valid[side] && touched[side][level[side]]) begin
        result.items.push_back(level_item(side, level[side]));
      end
    end
    for (int side = 0; side < 2; side++) begin
      for (int at = 0; at < NumLevels; at++) begin
        for (int k = book[side][at].size() - 1; k >= 0; k--) begin
          if (book[side][at][k].gone) book[side][at].delete(k);
        end
      end
    end
    if (traded) begin
      result.ref_valid = 1'b1;
      result.ref_price = price;
    end
  end
  result.match_id = match;
  status_seen[result.status]++;
  return result;
endfunction
