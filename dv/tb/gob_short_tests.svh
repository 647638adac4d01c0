// Random traffic around moving mids

class gob_short_tests extends gob_tests;

  // Books in use, their bases and the offset of each mid
  int unsigned book_ids                [$];
  int          book_base[int unsigned];
  int          mid[int unsigned];
  int unsigned book_cap;
  int unsigned near_ticks;
  int unsigned far_percent;
  int unsigned move_permille;
  int unsigned same_percent;
  int unsigned best_percent;
  int unsigned ready_percent;

  function new(gob_env env);
    super.new(env);
    book_cap      = 24;
    near_ticks    = 200;
    far_percent   = 5;
    move_permille = 30;
    same_percent  = 50;
    best_percent  = 30;
    ready_percent = 60;
  endfunction

  // Read the traffic shape from plusargs
  function void read_options();
    void'($value$plusargs("book_cap=%d", book_cap));
    void'($value$plusargs("near_ticks=%d", near_ticks));
    void'($value$plusargs("far_percent=%d", far_percent));
    void'($value$plusargs("move_permille=%d", move_permille));
    void'($value$plusargs("same_percent=%d", same_percent));
    void'($value$plusargs("best_percent=%d", best_percent));
    void'($value$plusargs("ready=%d", ready_percent));
  endfunction

  // Draw distinct books with random bases and mids
  task set_up_books(int unsigned count);
    bit taken[int unsigned];
    int unsigned book;
    book_ids.delete();
    while (book_ids.size() < count) begin
      book = $urandom_range(NUM_BOOKS - 1);
      if (taken.exists(book)) continue;
      taken[book] = 1;
      book_ids.push_back(book);
    end
    foreach (book_ids[index]) begin
      book = book_ids[index];
      book_base[book] = int'($urandom_range(80000)) - 40000;
      mid[book] = 1000 + int'($urandom_range(RANGE_TICKS - 2000));
      env.set_directory(locate_of(book), book, 1);
      env.set_base(book, book_base[book]);
      $display("short_random: book %0d base %0d mid offset %0d", book, book_base[book], mid[book]);
    end
  endtask

  function int unsigned pick_book();
    if ($urandom_range(99) >= same_percent) last_book = book_ids[$urandom_range(book_ids.size()-1)];
    return last_book;
  endfunction

  // Step the mid by one bucket, kept away from the ends of the range
  function void move_mid(int unsigned book);
    mid[book] += $urandom_range(1) ? 64 : -64;
    if (mid[book] < int'(near_ticks) + 64) mid[book] = near_ticks + 64;
    if (mid[book] > RANGE_TICKS - 65 - int'(near_ticks)) mid[book] = RANGE_TICKS - 65 - near_ticks;
  endfunction

  // Bids below the mid, asks at or above it, and a few anywhere in the range
  function int new_price(int unsigned book, bit side);
    int offset;
    if ($urandom_range(99) < far_percent) offset = $urandom_range(RANGE_TICKS - 1);
    else if (side == SIDE_BID) offset = mid[book] - 1 - int'($urandom_range(near_ticks - 1));
    else offset = mid[book] + int'($urandom_range(near_ticks - 1));
    return book_base[book] + offset;
  endfunction

  // Better of two prices on a side
  function bit better(bit side, int price, int than);
    return (side == SIDE_BID) ? price > than : price < than;
  endfunction

  // Best or second best order of a side, or a random one
  function longint unsigned pick_order(int unsigned book);
    longint unsigned ranked[$];
    longint unsigned id;
    bit              side;
    if ($urandom_range(99) >= best_percent) return shadow.pick(book);
    side = $urandom_range(1);

    // Keep the two best orders of the side, best first
    foreach (shadow.ids[book][index]) begin
      id = shadow.ids[book][index];
      if (shadow.order[book][id].side != side) continue;
      if (ranked.size() == 0 || better(
              side, shadow.order[book][id].price, shadow.order[book][ranked[0]].price
          )) begin
        ranked.push_front(id);
      end else if (ranked.size() == 1 || better(
              side, shadow.order[book][id].price, shadow.order[book][ranked[1]].price
          )) begin
        ranked.insert(1, id);
      end
      if (ranked.size() > 2) void'(ranked.pop_back());
    end
    if (ranked.size() == 0) return shadow.pick(book);
    if (ranked.size() == 2 && $urandom_range(1)) return ranked[1];
    return ranked[0];
  endfunction

  function gob_event_t short_add(int unsigned book);
    longint unsigned id;
    bit              side;
    int              price;
    int unsigned     qty;
    id    = new_id();
    side  = $urandom_range(1);
    price = new_price(book, side);
    qty   = 1 + $urandom_range(999);
    shadow.add(book, id, side, price, qty);
    return beat(EV_ADD, book, side, id, price, qty);
  endfunction

  function gob_event_t short_reduce(int etype, int unsigned book);
    longint unsigned  id;
    gob_model_order_t entry;
    int unsigned      qty;
    id    = pick_order(book);
    entry = shadow.order[book][id];
    if (etype == EV_DELETE) begin
      shadow.remove(book, id);
      return beat(EV_DELETE, book, 0, id, 0, 0);
    end
    if (entry.qty == 1 || $urandom_range(1) == 0) qty = entry.qty;
    else qty = 1 + $urandom_range(entry.qty - 2);
    if (qty == entry.qty) shadow.remove(book, id);
    else shadow.order[book][id].qty = entry.qty - qty;
    return beat(etype, book, 0, id, 0, qty);
  endfunction

  function gob_event_t short_replace(int unsigned book);
    longint unsigned id;
    int              price;
    int unsigned     qty;
    id    = pick_order(book);
    price = new_price(book, shadow.order[book][id].side);
    qty   = 1 + $urandom_range(999);
    shadow.order[book][id].price = price;
    shadow.order[book][id].qty   = qty;
    return beat(EV_REPLACE, book, 0, id, price, qty);
  endfunction

  // A rejected event that changes no live order
  function gob_event_t short_error(int unsigned book);
    gob_event_t result;
    case ($urandom_range(
        4
    ))
      0: result = beat(EV_CANCEL, book, 0, new_id(), 0, 5);
      1: result = beat(EV_DELETE, book, 0, new_id(), 0, 0);
      2:
      result =
          beat(EV_ADD, book, 0, new_id(), book_base[book] + RANGE_TICKS + $urandom_range(99), 5);
      3: result = beat(EV_ADD, book, 1, new_id(), book_base[book] - 1 - $urandom_range(99), 5);
      default: result = beat(8 + $urandom_range(7), book, 0, new_id(), 0, 1);
    endcase
    return result;
  endfunction

  // Mix of 45% ADD, 30% DELETE and the rest CANCEL, EXECUTE, REPLACE and faults
  function gob_event_t make_short();
    int unsigned book;
    int          draw;
    gob_event_t  result;
    book = pick_book();
    if ($urandom_range(999) < move_permille) move_mid(book);
    draw = $urandom_range(999);

    // Untracked and rejected beats
    if (draw < 5) begin
      result = beat(EV_ADD, book, 0, new_id(), new_price(book, 0), 5);
      result.locate = untracked_locate();
      return result;
    end
    if (draw < 20) return short_error(book);

    // Keep each book under its cap, with ADDs turned into DELETEs there
    if (shadow.count(book) == 0) return short_add(book);
    if (draw < 470 && shadow.count(book) < book_cap && shadow.total < load_cap)
      return short_add(book);
    if (draw < 770) return short_reduce(EV_DELETE, book);
    if (draw < 850) return short_reduce(EV_CANCEL, book);
    if (draw < 930) return short_reduce(EV_EXECUTE, book);
    return short_replace(book);
  endfunction

  task run_short_random(int events, int book_count);
    int remaining;
    int shown;
    books = book_count;
    noise = 1;
    read_options();
    set_up_books(books);
    last_book = book_ids[0];
    fork
      env.exceptions.run_background(64);
    join_none

    // Send the whole run with the output ready at random
    $display("short_random: %0d events over %0d books, output ready %0d%%", events, books,
             ready_percent);
    env.feed.push_ready(ready_percent);
    remaining = events;
    shown     = events;
    while (remaining > 0) begin
      while (remaining > 0 && env.feed.items.size() < 16) begin
        env.feed.push_beat(make_short());
        remaining--;
      end
      @(posedge env.vif.clk);
      if (shown - remaining >= 5000) begin
        shown = remaining;
        $display("short_random: %0d beats left, %0d updates, %0d orders live", remaining,
                 env.strategy.received, shadow.total);
      end
    end
    env.feed.wait_done();
    env.feed.push_ready(100);
    env.exceptions.stop_background();
    $display("short_random: %0d beats sent, %0d updates", events, env.strategy.received);
  endtask

endclass
