// Far store reference model

package far_ref_pkg;
  import gob_pkg::*;

  localparam int KEY_BITS = 24;

  // One candidate slot as the specification places levels
  typedef struct {
    bit         valid;
    int         book;
    bit         side;
    int         offset;
    int         epoch;
    gob_level_t level;
  } ref_slot_t;

  // Plan of the slot in S11, seen by the slot behind it
  typedef struct {
    bit         valid;
    int         bank;
    int         row;
    int         way;
    longint     key;
    gob_level_t level;
  } ref_plan_t;

  function automatic longint key_of(int book, bit side, int offset);
    return (longint'(book) << 15) | (longint'(side) << 14) | longint'(offset);
  endfunction

  function automatic int key_book(longint key);
    return int'(key >> 15);
  endfunction

  function automatic bit key_side(longint key);
    return key[14];
  endfunction

  function automatic int key_offset(longint key);
    return int'(key & 16'h3FFF);
  endfunction

  function automatic bit [KEY_BITS-1:0] rotate(bit [KEY_BITS-1:0] value, int amount);
    return {value, value} >> (KEY_BITS - amount);
  endfunction

  // Row of a key in a bank, as the design document gives it
  function automatic int far_row(int bank, longint key);
    bit [KEY_BITS-1:0] salt  [4] = '{24'h9E3779, 24'h7F4A7C, 24'hC2B2AE, 24'h27D4EB};
    int                first [4] = '{5, 7, 11, 13};
    int                second[4] = '{9, 15, 17, 19};
    bit [KEY_BITS-1:0] state;
    bit [KEY_BITS-1:0] chunk;
    int                width;
    int                row;

    state = KEY_BITS'(key) ^ salt[bank];
    state = state ^ (~rotate(state, 1) & rotate(state, 2));
    state = state ^ rotate(state, first[bank]) ^ rotate(state, second[bank]);

    width = $clog2(FAR_ROWS);
    row   = 0;
    for (int lsb = 0; lsb < KEY_BITS; lsb += width) begin
      chunk = state >> lsb;
      row   = row ^ int'(chunk & ((1 << width) - 1));
    end
    return row;
  endfunction

  class far_ref;
    ref_slot_t  slots           [FAR_BANKS] [FAR_ROWS] [FAR_WAYS];
    int         epoch           [NUM_BOOKS];
    gob_level_t levels[longint];
    int         counts[longint];
    int         row_users       [FAR_BANKS] [FAR_ROWS];
    int         used;
    bit         exact;

    function new();
      exact = 1'b1;
      foreach (epoch[book]) epoch[book] = 0;
      clear();
    endfunction

    // Everything empty, as after the reset walk
    function void clear();
      foreach (slots[bank, row, way]) slots[bank][row][way].valid = 1'b0;
      foreach (row_users[bank, row]) row_users[bank][row] = 0;
      used = 0;
      levels.delete();
      counts.delete();
      exact = 1'b1;
    endfunction

    function longint count_key(int book, bit side, int bucket);
      return (longint'(book) << 9) | (longint'(side) << 8) | longint'(bucket);
    endfunction

    function int get_count(int book, bit side, int bucket);
      longint index = count_key(book, side, bucket);
      return counts.exists(index) ? counts[index] : 0;
    endfunction

    function void add_count(longint key, int change);
      longint index = count_key(key_book(key), key_side(key), key_offset(key) >> 6);
      counts[index] = get_count(key_book(key), key_side(key), key_offset(key) >> 6) + change;
    endfunction

    // Users of the candidate rows, an upper bound on their taken slots
    function void add_users(longint key, int change);
      for (int bank = 0; bank < FAR_BANKS; bank++) begin
        row_users[bank][far_row(bank, key)] += change;
      end
    endfunction

    function int row_bound(longint key);
      int total = 0;
      for (int bank = 0; bank < FAR_BANKS; bank++) begin
        total += row_users[bank][far_row(bank, key)];
      end
      return total;
    endfunction

    function gob_level_t value(longint key);
      return levels.exists(key) ? levels[key] : '0;
    endfunction

    // Slot of a live key among its candidates
    function bit find(longint key, ref_plan_t plan, output int bank, output int row,
                      output int way);
      if (plan.valid && plan.key == key) begin
        bank = plan.bank;
        row  = plan.row;
        way  = plan.way;
        return plan.level.count != 0;
      end
      for (int b = 0; b < FAR_BANKS; b++) begin
        int r = far_row(b, key);
        for (int w = 0; w < FAR_WAYS; w++) begin
          ref_slot_t entry = slots[b][r][w];
          if (entry.valid && key_of(
                  entry.book, entry.side, entry.offset
              ) == key && entry.epoch == epoch[key_book(
                  key
              )] && !(plan.valid && plan.bank == b && plan.row == r && plan.way == w)) begin
            bank = b;
            row  = r;
            way  = w;
            return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction

    // Free slot of the least loaded candidate row, lowest bank, then lowest way
    function bit choose(longint key, ref_plan_t plan, output int bank, output int row,
                        output int way);
      int best = 0;
      bank = 0;
      row  = 0;
      way  = 0;
      for (int b = 0; b < FAR_BANKS; b++) begin
        int r = far_row(b, key);
        int free = 0;
        int first = -1;
        for (int w = 0; w < FAR_WAYS; w++) begin
          ref_slot_t entry = slots[b][r][w];
          bit        open;
          open = !entry.valid ||
              (entry.book == key_book(key) && entry.epoch != epoch[key_book(key)]);
          if (plan.valid && plan.bank == b && plan.row == r && plan.way == w) open = 1'b0;
          if (open) begin
            free++;
            if (first < 0) first = w;
          end
        end
        if (free > best) begin
          best = free;
          bank = b;
          row  = r;
          way  = first;
        end
      end
      return best > 0;
    endfunction

    // Store, replace or remove a level in a known slot
    function void place(longint key, int bank, int row, int way, gob_level_t level);
      ref_slot_t entry;
      entry.valid  = 1'b1;
      entry.book   = key_book(key);
      entry.side   = key_side(key);
      entry.offset = key_offset(key);
      entry.epoch  = epoch[key_book(key)];
      entry.level  = level;
      if (!slots[bank][row][way].valid) used++;
      slots[bank][row][way] = entry;
    endfunction

    function void remove_slot(int bank, int row, int way);
      if (slots[bank][row][way].valid) used--;
      slots[bank][row][way].valid = 1'b0;
    endfunction

    // Live levels only, with counts and row users
    function void set_level(longint key, gob_level_t level);
      if (level.count == 0) begin
        if (levels.exists(key)) begin
          levels.delete(key);
          add_count(key, -1);
          add_users(key, -1);
        end
      end else begin
        if (!levels.exists(key)) begin
          add_count(key, 1);
          add_users(key, 1);
        end
        levels[key] = level;
      end
    endfunction

    // New epoch of a book: its levels are gone and its counts zero, its slots stale
    function void new_epoch(int book);
      longint doomed[$];
      epoch[book] = (epoch[book] + 1) % 16;
      foreach (levels[key]) begin
        if (key_book(key) == book) doomed.push_back(key);
      end
      foreach (doomed[index]) begin
        levels.delete(doomed[index]);
        add_users(doomed[index], -1);
      end
      foreach (counts[index]) begin
        if (int'(index >> 9) == book) counts[index] = 0;
      end
    endfunction

    // Stale slots freed once the sweeper has passed
    function void swept();
      foreach (slots[bank, row, way]) begin
        ref_slot_t entry = slots[bank][row][way];
        if (entry.valid && entry.epoch != epoch[entry.book]) remove_slot(bank, row, way);
      end
    endfunction

    function int free_slots();
      return FAR_BANKS * FAR_ROWS * FAR_WAYS - used;
    endfunction

    // First empty slot, as bank and row
    function bit first_free(output int bank, output int row);
      for (int b = 0; b < FAR_BANKS; b++) begin
        for (int r = 0; r < FAR_ROWS; r++) begin
          for (int w = 0; w < FAR_WAYS; w++) begin
            if (!slots[b][r][w].valid) begin
              bank = b;
              row  = r;
              return 1'b1;
            end
          end
        end
      end
      return 1'b0;
    endfunction

    // Nearest bucket with levels at or beyond the start bucket
    function bit nearest(int book, bit side, int start, bit high, output int bucket,
                         output int count);
      bucket = 0;
      count  = 0;
      if (high) begin
        for (int index = start; index < FAR_BUCKETS; index++) begin
          if (get_count(book, side, index) != 0) begin
            bucket = index;
            count  = get_count(book, side, index);
            return 1'b1;
          end
        end
      end else begin
        for (int index = start; index >= 0; index--) begin
          if (get_count(book, side, index) != 0) begin
            bucket = index;
            count  = get_count(book, side, index);
            return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction
  endclass

endpackage
