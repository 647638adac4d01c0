// Far levels above the window

// Run only the release scenario in every far line, and the others from lines of their own
localparam logic [10:1] ABOVE_DEFAULT = 10'b0000010000;
localparam int ABOVE_LEVELS_MAX = 24;

logic above_checks = 1'b0;
logic above_trace = 1'b0;
int above_merges_among;
int above_waits;

function automatic int above_spacing(input int index);
  int spacings[3];
  spacings = '{1, int'(LVL_PER_ROW), int'(LVL_PER_ROW) + 1};
  return spacings[index];
endfunction

function automatic int above_low(input logic side, input int book_id);
  return window[side][book_id] * int'(BUCKET_TICKS);
endfunction

// Offset past the better end of the window
function automatic logic above_window(input logic side, input int book_id, input int offset);
  return (side == SIDE_ASK) ? offset < above_low(side, book_id) :
      offset >= above_low(side, book_id) + int'(WIN_TICKS);
endfunction

// Offset at a distance past the better end, -1 outside the range
function automatic int above_tick(input logic side, input int book_id, input int distance);
  int offset;
  offset = (side == SIDE_ASK) ? above_low(side, book_id) - distance :
      above_low(side, book_id) + int'(WIN_TICKS) - 1 + distance;
  return (offset >= 0 && offset < int'(RANGE_TICKS)) ? offset : -1;
endfunction

function automatic int above_distance(input logic side, input int book_id, input int offset);
  return (side == SIDE_ASK) ? above_low(side, book_id) - offset :
      offset - above_low(side, book_id) - int'(WIN_TICKS) + 1;
endfunction

// Count planned levels above the window
function automatic int above_planned(input logic side, input int book_id);
  int count;
  count = 0;
  while (count < planned_levels(
      book_id, side
  ) && above_window(
      side, book_id, planned_level(book_id, side, count)
  )) begin
    count++;
  end
  return count;
endfunction

// Count planned window levels
function automatic int above_window_levels(input logic side, input int book_id);
  int count;
  count = 0;
  for (int nth = above_planned(side, book_id); nth < planned_levels(book_id, side); nth++) begin
    if (!above_window(
            side, book_id, planned_level(book_id, side, nth)
        ) && planned_level(
            book_id, side, nth
        ) >= above_low(
            side, book_id
        ) && planned_level(
            book_id, side, nth
        ) < above_low(
            side, book_id
        ) + int'(WIN_TICKS)) begin
      count++;
    end
  end
  return count;
endfunction

// Pick a free offset above the window, -1 if none
function automatic int above_free(input logic side, input int book_id, input int near,
                                  input int far);
  int offset;
  if (near < 1) begin
    near = 1;
  end
  if (far < near) begin
    far = near;
  end
  for (int attempt = 0; attempt < 16; attempt++) begin
    offset = above_tick(side, book_id, $urandom_range(far, near));
    if (offset >= 0 && !planned[side][book_id].exists(offset)) begin
      return offset;
    end
  end
  return -1;
endfunction

// Pick a free window offset near the better end, -1 if none
function automatic int above_window_free(input logic side, input int book_id, input int depth);
  int offset;
  if (depth > int'(WIN_TICKS) - 1) begin
    depth = int'(WIN_TICKS) - 1;
  end
  for (int attempt = 0; attempt < 16; attempt++) begin
    offset = (side == SIDE_ASK) ? above_low(side, book_id) + $urandom_range(depth) :
        above_low(side, book_id) + int'(WIN_TICKS) - 1 - $urandom_range(depth);
    if (!planned[side][book_id].exists(offset)) begin
      return offset;
    end
  end
  return -1;
endfunction

// Distance of the head above the window, 0 without one
function automatic int above_head(input logic side, input int book_id);
  if (above_planned(side, book_id) == 0) begin
    return 0;
  end
  return above_distance(side, book_id, planned_level(book_id, side, 0));
endfunction

// Add a far level ahead of the head, among them or next to the window
task automatic above_add(input logic side, input int book_id, input int where);
  int head;
  int offset;
  head = above_head(side, book_id);
  case (where)
    0: offset = above_free(side, book_id, head + 1, head + 6);
    1: offset = above_free(side, book_id, 1, head);
    default: offset = above_free(side, book_id, 1, 3);
  endcase
  if (offset >= 0) begin
    push_add(book_id, side, offset, $urandom_range(60, 20));
  end
endtask

// Remove the best level
task automatic above_remove_best(input logic side, input int book_id);
  push_remove(book_id, side, planned_level(book_id, side, 0));
endtask

// Remove the far level nearest to the window
task automatic above_remove_nearest(input logic side, input int book_id);
  int count;
  count = above_planned(side, book_id);
  if (count != 0) begin
    push_remove(book_id, side, planned_level(book_id, side, count - 1));
  end
endtask

// Remove one of the first window levels
task automatic above_remove_window(input logic side, input int book_id);
  int count;
  count = above_planned(side, book_id);
  if (above_window_levels(side, book_id) > 2) begin
    push_remove(book_id, side, planned_level(book_id, side, count + $urandom_range(3)));
  end
endtask

// Fill a window at a spacing on a cleared book. With outer set the levels start in the outer
// bucket, where the best window level needs a slide.
task automatic above_fill(input logic side, input int book_id, input int spacing,
                          input logic outer = 1'b0);
  int low;
  int anchor;
  int first;
  int count;
  int offset;
  hold_free_book = -1;
  clear_book(book_id);
  trigger_wait_book = book_id;
  low = (5000 / int'(BUCKET_TICKS)) * int'(BUCKET_TICKS);

  // Place the window at low
  anchor = (side == SIDE_ASK) ? low + int'(BUCKET_TICKS) : low + 3 * int'(BUCKET_TICKS) - 1;
  first = anchor;
  if (outer) begin
    first = (side == SIDE_ASK) ? low : low + int'(WIN_TICKS) - 1;
  end
  push_add(book_id, side, anchor, 30);

  // Add the levels from the best inward
  count = (side == SIDE_ASK) ? (low + int'(WIN_TICKS) - 1 - first) / spacing + 1
                               : (first - low) / spacing + 1;
  if (count > ABOVE_LEVELS_MAX) begin
    count = ABOVE_LEVELS_MAX;
  end
  for (int k = 0; k < count; k++) begin
    offset = (side == SIDE_ASK) ? first + k * spacing : first - k * spacing;
    if (offset != anchor) begin
      push_add(book_id, side, offset, 10 + k);
    end
  end
  scenario($sformatf("side %0d window levels every %0d ticks", side, spacing));
endtask

// Add far levels above the window in a random order. A full cache leaves out the nearest ones.
task automatic above_fill_far(input logic side, input int book_id, input int count);
  int distances[$];
  for (int k = 0; k < count; k++) begin
    distances.push_back(3 * k + 2);
  end
  distances.shuffle();
  foreach (distances[k]) begin
    push_add(book_id, side, above_tick(side, book_id, distances[k]), 20 + k);
  end
  scenario($sformatf("side %0d with %0d far levels above the window", side, count));
endtask

// Run the held jump and drain the book
task automatic above_done(input int book_id);
  pull_delay = 0;
  hold_free_book = -1;
  run_held_jump(book_id);
  drain_book(book_id);
endtask

// Last uncached far level removed behind an empty cache (scenario 1)
task automatic above_last_far(input logic side, input int book_id, input int spacing,
                              input int removals, input logic settle, input logic outer = 1'b0);
  above_fill(side, book_id, spacing, outer);
  above_fill_far(side, book_id, 9);
  pull_delay = 300;
  repeat (8) above_remove_best(side, book_id);

  // Remove the last far level with no slot of the side in flight
  push_idle(STAGES + 2);
  above_remove_best(side, book_id);

  // Remove the best right behind it, or once the pulls have merged
  if (settle) begin
    scenario($sformatf("side %0d every %0d ticks: last far level removed", side, spacing));
  end
  repeat (removals) above_remove_best(side, book_id);
  scenario(
      $sformatf(
      "side %0d every %0d ticks: last far level removed, then %0d removals", side, spacing, removals
      ));
  above_done(book_id);
endtask

// Far levels above crossing eight both ways, then a drain (scenario 2)
task automatic above_cross(input logic side, input int book_id, input int spacing, input int delay);
  above_fill(side, book_id, spacing);
  above_fill_far(side, book_id, 9 + $urandom_range(1));
  pull_delay = delay;

  // Cross eight far levels down and up, back to back
  for (int round = 0; round < 4; round++) begin
    int low;
    int high;
    low  = 6 + round % 2;
    high = 9 + round % 2;
    for (int step = 0; step < 24 && above_planned(side, book_id) > low; step++) begin
      if ($urandom_range(4) == 0) begin
        above_add(side, book_id, $urandom_range(2));
      end else if ($urandom_range(3) == 0) begin
        above_remove_nearest(side, book_id);
      end else begin
        above_remove_best(side, book_id);
      end
    end
    for (int step = 0; step < 24 && above_planned(side, book_id) < high; step++) begin
      if ($urandom_range(4) == 0) begin
        above_remove_best(side, book_id);
      end else begin
        above_add(side, book_id, $urandom_range(2));
      end
    end
  end

  // Drain the side, mostly from the best
  while (planned_levels(
      book_id, side
  ) != 0) begin
    if ($urandom_range(5) == 0) begin
      push_remove(book_id, side, planned_level(
                  book_id, side, $urandom_range(planned_levels(book_id, side) - 1)));
    end else begin
      above_remove_best(side, book_id);
    end
  end
  scenario($sformatf(
           "side %0d every %0d ticks: far levels above crossing eight, pulls after %0d",
           side,
           spacing,
           delay
           ));
  above_done(book_id);
endtask

// Drain from the best with merges among the removals (scenario 3)
task automatic above_drain(input logic side, input int book_id, input int spacing,
                           input int far_count, input int removals);
  above_fill(side, book_id, spacing);
  above_fill_far(side, book_id, far_count);
  repeat (removals) above_remove_best(side, book_id);
  scenario($sformatf(
           "side %0d every %0d ticks: %0d far levels above the window, %0d removals",
           side,
           spacing,
           far_count,
           removals
           ));
  above_done(book_id);
endtask

// Merges among bursts of removals and new far levels (scenario 3)
task automatic above_merge_burst(input logic side, input int book_id, input int spacing);
  int merges_before;
  above_fill(side, book_id, spacing);
  above_fill_far(side, book_id, 10);
  merges_before = above_merges_among;

  // Burst until a merge has met slots of its side, six bursts at least
  for (
      int burst = 0; burst < 6 || (burst < 12 && above_merges_among == merges_before); burst++
  ) begin

    // Leave far levels uncached and ask for a pull early in the burst
    for (int step = 0; step < 8 && above_planned(side, book_id) < 10; step++) begin
      above_add(side, book_id, $urandom_range(2));
    end
    repeat (3) above_remove_best(side, book_id);
    repeat (40) begin
      int choice;
      choice = $urandom_range(99);
      if (above_planned(side, book_id) < 4) begin
        above_add(side, book_id, $urandom_range(2));
      end else if (above_window_levels(side, book_id) < 4) begin
        push_add(book_id, side, above_window_free(side, book_id, 6 * spacing + 6), 9);
      end else if (choice < 32) begin
        above_remove_best(side, book_id);
      end else if (choice < 46) begin
        above_add(side, book_id, 0);
      end else if (choice < 60) begin
        above_add(side, book_id, 1 + $urandom_range(1));
      end else if (choice < 80) begin
        above_remove_window(side, book_id);
      end else if (choice < 86) begin
        above_remove_nearest(side, book_id);
      end else if (choice < 92) begin
        push_reduce(book_id, side, planned_level(
                    book_id, side, $urandom_range(above_planned(side, book_id) - 1)));
      end else begin
        push_add(book_id, side, above_window_free(side, book_id, 6 * spacing + 6), 9);
      end
    end
    scenario($sformatf("side %0d every %0d ticks: merge burst %0d", side, spacing, burst));
  end
  if (above_merges_among == merges_before) begin
    report($sformatf("side %0d every %0d ticks: no merge met a slot of its side", side, spacing));
  end
  above_done(book_id);
endtask

// REPLACEs across the better end and partial CANCELs among removals (scenario 4)
task automatic above_replace(input logic side, input int book_id, input int spacing);
  above_fill(side, book_id, spacing);
  above_fill_far(side, book_id, 10);

  // Give every second far level a second order
  for (int k = 0; k < 10; k += 2) begin
    push_add(book_id, side, planned_level(book_id, side, k), 7);
  end
  scenario("second orders on far levels");
  for (int round = 0; round < 6; round++) begin
    int offset;
    pull_delay = (round % 2 == 0) ? 0 : 300;

    // Move the best far level into the window
    offset = above_window_free(side, book_id, 3 * spacing + 3);
    if (offset >= 0) begin
      push_replace(book_id, side, planned_level(book_id, side, 0), offset, 11);
    end
    repeat (2) above_remove_best(side, book_id);
    push_reduce(book_id, side, planned_level(
                book_id,
                side,
                $urandom_range(
                    above_planned(side, book_id) > 0 ? above_planned(side, book_id) - 1 : 0)
                ));

    // Move the first window level above the window
    offset = above_free(side, book_id, 1, above_head(side, book_id) + 4);
    if (offset >= 0) begin
      push_replace(book_id, side, planned_level(book_id, side, above_planned(side, book_id)),
                   offset, 12);
    end
    above_remove_best(side, book_id);
    push_reduce(book_id, side, planned_level(book_id, side, 0));

    // Move the nearest far level in and another level out
    offset = above_window_free(side, book_id, 2 * spacing + 2);
    if (offset >= 0 && above_planned(side, book_id) != 0) begin
      push_replace(book_id, side, planned_level(book_id, side, above_planned(side, book_id) - 1),
                   offset, 13);
    end
    repeat (2) above_remove_best(side, book_id);
    offset = above_free(side, book_id, 1, 3);
    if (offset >= 0) begin
      push_replace(book_id, side, planned_level(
                   book_id, side, $urandom_range(planned_levels(book_id, side) - 1) % 6), offset,
                   14);
    end
    repeat ($urandom_range(3)) above_remove_best(side, book_id);
    scenario($sformatf("side %0d every %0d ticks: replace round %0d", side, spacing, round));

    // Restore the far levels above the window
    while (above_planned(
        side, book_id
    ) < 8) begin
      above_add(side, book_id, $urandom_range(2));
    end
  end

  // Drain from the best
  pull_delay = 0;
  while (planned_levels(
      book_id, side
  ) != 0) begin
    above_remove_best(side, book_id);
  end
  scenario("drain after the replaces");
  above_done(book_id);
endtask

// Release fill of a jump past uncached far levels, slots parked behind it (scenario 5)
task automatic above_release(input logic side, input int book_id, input int spacing,
                             input int variant);
  above_fill(side, book_id, spacing);
  above_fill_far(side, book_id, 9 + (variant % 2));
  if (variant == 2) begin
    repeat (3) above_remove_best(side, book_id);
    push_idle(STAGES + 2);
    scenario("three cached far levels removed");
  end

  // Start the held jump and park the next slots behind it
  trigger_wait_book = -1;
  if (rc_again[book_id]) begin
    rc_again[book_id] = 1'b0;
    rc_state[book_id] = RC_WAIT_QUIET;
  end else begin
    report($sformatf("book %0d: no jump held back above the window", book_id));
  end
  repeat (6) above_remove_best(side, book_id);
  if (variant != 0) begin
    push_add(book_id, side, above_tick(side, book_id, 4 * int'(WIN_TICKS)), 15);
    push_add(book_id, side, above_tick(side, book_id, 4 * int'(WIN_TICKS) + 2), 16);
    repeat (3) above_remove_best(side, book_id);
  end
  scenario($sformatf(
           "side %0d every %0d ticks: release fill %0d, then removals", side, spacing, variant));
  above_done(book_id);
endtask

// Triggers behind a cache that waits for far levels above the window (scenario 7). The second
// case is a reduced run of scenario 2, given as distances past the better end, negative ones
// added.
task automatic above_trigger(input logic side, input int book_id, input int spacing,
                             input int variant);
  int distances[$];
  above_fill(side, book_id, spacing, variant == 0);
  above_fill_far(side, book_id, 9);
  pull_delay = 300;
  if (variant == 0) begin
    repeat (8) above_remove_best(side, book_id);
    push_idle(STAGES + 2);
    repeat (2) above_remove_best(side, book_id);
  end else begin
    distances = '{5, 26, 23, 20, 2, 17, 14, 11, -4, -6, 8, 4};
    foreach (distances[k]) begin
      if (distances[k] < 0) begin
        push_add(book_id, side, above_tick(side, book_id, -distances[k]), 30);
      end else begin
        push_remove(book_id, side, above_tick(side, book_id, distances[k]));
      end
      queue[$].state         = ST_LIVE;
      queue[$].state_changed = 1'b0;
    end
  end
  scenario($sformatf("side %0d every %0d ticks: trigger case %0d", side, spacing, variant));
  above_done(book_id);
endtask

// Second orders at cached far levels above the window among removals of the first window
// levels, five far levels and one window level a row (scenario 8). Each order added was taken
// for a new level, which pushed the refill chain back, and the last removal published the four
// far levels alone.
task automatic above_added_far(input logic side, input int book_id, input int spacing);
  above_fill(side, book_id, spacing, 1'b1);
  above_fill_far(side, book_id, 5);
  push_add(book_id, side, above_tick(side, book_id, 8), 5);
  push_add(book_id, side, above_tick(side, book_id, 11), 5);
  repeat (2) push_remove(book_id, side, planned_level(book_id, side, 5));
  push_add(book_id, side, above_tick(side, book_id, 11), 5);
  push_add(book_id, side, above_tick(side, book_id, 8), 5);
  push_remove(book_id, side, above_tick(side, book_id, 14));
  push_add(book_id, side, above_tick(side, book_id, 11), 5);
  push_remove(book_id, side, planned_level(book_id, side, 4));
  push_remove(book_id, side, planned_level(book_id, side, 6));
  push_add(book_id, side, planned_level(book_id, side, 12), 5);
  repeat (2) push_remove(book_id, side, planned_level(book_id, side, 4));
  scenario($sformatf("side %0d every %0d ticks: orders added at cached far levels", side, spacing));
  above_done(book_id);
endtask

// Second orders at the uncached far levels above the window that keep reserved places, among
// removals of the first window levels, and then removals of those far levels
task automatic above_added_uncached(input logic side, input int book_id, input int spacing,
                                    input int adds, input int removals);
  above_fill(side, book_id, spacing, 1'b1);
  above_fill_far(side, book_id, 10);
  pull_delay = 300;
  repeat (6) above_remove_best(side, book_id);
  for (int round = 0; round < 4; round++) begin
    repeat (adds) push_add(book_id, side, planned_level(book_id, side, 2 + $urandom_range(1)), 5);
    repeat (removals) push_remove(book_id, side, planned_level(book_id, side, 4));
  end
  while (planned[side][book_id][planned_level(
      book_id, side, 2
  )].count > 1) begin
    push_remove(book_id, side, planned_level(book_id, side, 2));
  end
  push_remove(book_id, side, planned_level(book_id, side, 2));
  while (planned[side][book_id][planned_level(
      book_id, side, 2
  )].count > 1) begin
    push_remove(book_id, side, planned_level(book_id, side, 2));
  end
  push_remove(book_id, side, planned_level(book_id, side, 2));
  scenario($sformatf(
           "side %0d every %0d ticks: %0d orders added at uncached far levels, %0d removals each",
           side,
           spacing,
           adds,
           removals
           ));
  above_done(book_id);
endtask

// Random bursts of orders added at far levels above the window, removals of the first window
// levels and of single orders, on a side kept deep (scenario 8)
task automatic above_added_random(input logic side, input int book_id, input int spacing,
                                  input int bursts);
  above_fill(side, book_id, spacing, 1'b1);
  above_fill_far(side, book_id, 1 + $urandom_range(7));
  for (int burst = 0; burst < bursts; burst++) begin
    repeat ($urandom_range(
        12, 4
    )) begin
      int choice;
      int far_count;
      choice = $urandom_range(99);
      far_count = above_planned(side, book_id);
      if (above_window_levels(side, book_id) < 10) begin
        push_add(book_id, side, above_window_free(side, book_id, int'(WIN_TICKS) - 1), 9);
      end else if (far_count == 0 || (far_count < 3 && choice < 10)) begin
        above_add(side, book_id, $urandom_range(2));
      end else if (choice < 35) begin
        push_add(book_id, side, planned_level(book_id, side, $urandom_range(far_count - 1)), 5);
      end else if (choice < 70) begin
        push_remove(book_id, side, planned_level(book_id, side, far_count));
      end else if (choice < 78) begin
        push_remove(book_id, side, planned_level(book_id, side, $urandom_range(far_count - 1)));
      end else if (choice < 84) begin
        push_remove(book_id, side, planned_level(book_id, side, far_count + $urandom_range(8)));
      end else if (choice < 90) begin
        push_add(book_id, side, planned_level(book_id, side, far_count + $urandom_range(9)), 4);
      end else if (choice < 93) begin
        push_reduce(book_id, side, planned_level(book_id, side, $urandom_range(far_count + 3)));
      end else if (choice < 97) begin
        push_add(book_id, side, above_window_free(side, book_id, 3 * spacing + 3), 6);
      end else begin
        above_add(side, book_id, $urandom_range(2));
      end
    end
    if ($urandom_range(2) == 0) begin
      push_idle($urandom_range(STAGES + 2, 1));
    end
  end
  scenario($sformatf(
           "side %0d every %0d ticks: random bursts of orders added at far levels", side, spacing));
  above_done(book_id);
endtask

// One order of two removed at a cached window level and added again at its tick, right ahead of
// removals of the best that stop short of that level (scenario 9)
task automatic above_same_tick(input logic side, input int book_id, input int spacing,
                               input int removals);
  above_fill(side, book_id, spacing, 1'b1);
  for (int round = 0; round < 3; round++) begin
    push_add(book_id, side, planned_level(book_id, side, removals), 5);
    push_idle(STAGES + 2);
    push_remove(book_id, side, planned_level(book_id, side, removals));
    push_add(book_id, side, planned_level(book_id, side, removals), 5);
    repeat (removals) push_remove(book_id, side, planned_level(book_id, side, 0));
  end
  scenario($sformatf(
           "side %0d every %0d ticks: orders removed and added again at one tick, %0d removals each",
           side,
           spacing,
           removals
           ));
  above_done(book_id);
endtask

// More new window levels ahead of the tail of a full cache than its window part holds, behind
// five cached far levels above the window, then removals of the first window levels
task automatic above_push_past(input logic side, input int book_id, input int spacing,
                               input int pushes, input int removals);
  above_fill(side, book_id, spacing);
  above_fill_far(side, book_id, 5);
  repeat (pushes) push_add(book_id, side, above_window_free(side, book_id, 60), 7);
  repeat (removals) push_remove(book_id, side, planned_level(book_id, side, 5));
  scenario($sformatf(
           "side %0d every %0d ticks: %0d pushes past the window part, %0d removals",
           side,
           spacing,
           pushes,
           removals
           ));
  above_done(book_id);
endtask

// Runs of removals of the best with gaps of one to five slots of the other side, so that the
// writer of the side is in S12 at the S7 of the next removal
task automatic above_writer_gap(input logic side, input int book_id, input int spacing,
                                input int bursts);
  above_fill(side, book_id, spacing, 1'b1);
  for (int k = 0; k < 8; k++) begin
    push_add(book_id, !side, (side == SIDE_BID) ? above_low(side, book_id
             ) + int'(WIN_TICKS) + k : above_low(side, book_id) - 1 - k, 40);
  end
  for (int burst = 0; burst < bursts; burst++) begin
    while (above_window_levels(
        side, book_id
    ) < 14) begin
      push_add(book_id, side, above_window_free(side, book_id, int'(WIN_TICKS) - 1), 9);
    end
    repeat ($urandom_range(
        4
    )) begin
      repeat ($urandom_range(
          6, 1
      )) begin
        if ($urandom_range(4) == 0) begin
          push_add(book_id, side, above_window_free(side, book_id, 4 * spacing + 4), 8);
        end else begin
          push_remove(book_id, side, planned_level(book_id, side, 0));
        end
      end
      repeat ($urandom_range(
          5, 1
      )) begin
        push_reduce(book_id, !side, planned_level(book_id, !side, $urandom_range(3)));
      end
    end
    push_idle($urandom_range(STAGES + 2, 1));
  end
  scenario($sformatf(
           "side %0d every %0d ticks: runs of removals with gaps of the other side", side, spacing
           ));
  above_done(book_id);
endtask

// Nth cached level of a side with the given order count, -1 if none among the first eight
function automatic int above_cached_with(input logic side, input int book_id, input int count,
                                         input int skip);
  int seen;
  seen = 0;
  for (int nth = 0; nth < 8 && nth < planned_levels(book_id, side); nth++) begin
    if ((count == 1) == (planned[side][book_id][planned_level(
            book_id, side, nth
        )].count == 1)) begin
      if (seen == skip) begin
        return planned_level(book_id, side, nth);
      end
      seen++;
    end
  end
  return -1;
endfunction

// Random bursts of orders removed and added again at cached levels of two orders among removals
// of cached single-order levels, on a deep window-only side (scenario 10)
task automatic above_same_tick_random(input logic side, input int book_id, input int spacing,
                                      input int bursts);
  above_fill(side, book_id, spacing, 1'b1);
  for (int nth = 0; nth < 16; nth += 2) begin
    push_add(book_id, side, planned_level(book_id, side, nth), 4);
  end
  for (int burst = 0; burst < bursts; burst++) begin
    repeat ($urandom_range(
        10, 4
    )) begin
      int choice;
      int offset;
      choice = $urandom_range(99);
      if (above_window_levels(side, book_id) < 14) begin
        offset = above_window_free(side, book_id, int'(WIN_TICKS) - 1);
        push_add(book_id, side, offset, 9);
        if ($urandom_range(1) == 0) begin
          push_add(book_id, side, offset, 3);
        end
      end else if (choice < 40) begin
        offset = above_cached_with(side, book_id, 2, $urandom_range(2));
        if (offset >= 0) begin
          push_remove(book_id, side, offset);
          push_add(book_id, side, offset, 5);
        end
      end else if (choice < 90) begin
        push_remove(book_id, side, above_cached_with(side, book_id, 1, $urandom_range(1)));
      end else begin
        push_add(book_id, side, above_window_free(side, book_id, 3 * spacing + 3), 6);
      end
    end
    if ($urandom_range(3) == 0) begin
      push_idle($urandom_range(STAGES + 2, 1));
    end
  end
  scenario(
      $sformatf(
      "side %0d every %0d ticks: random bursts of orders removed and added again", side, spacing));
  above_done(book_id);
endtask

// Random bursts on levels of several orders: single orders removed at cached and uncached
// levels, at far levels above the window and past the cache tail, a level emptied and added
// again at one tick, and far counts around eight (scenario 9)
task automatic above_orders_random(input logic side, input int book_id, input int spacing,
                                   input int bursts);
  int delays[4];
  delays = '{0, 0, 40, 300};
  above_fill(side, book_id, spacing, 1'b1);
  above_fill_far(side, book_id, 1 + $urandom_range(9));
  for (int k = 0; k < 8; k++) begin
    push_add(book_id, !side, (side == SIDE_BID) ? above_low(side, book_id
             ) + int'(WIN_TICKS) + k : above_low(side, book_id) - 1 - k, 40);
  end
  for (int nth = 0; nth < 14; nth++) begin
    push_add(book_id, side, planned_level(book_id, side, nth), 3);
  end
  for (int burst = 0; burst < bursts; burst++) begin
    pull_delay = delays[$urandom_range(3)];
    repeat ($urandom_range(
        12, 4
    )) begin
      int choice;
      int far_count;
      int offset;
      choice = $urandom_range(99);
      far_count = above_planned(side, book_id);
      if (above_window_levels(side, book_id) < 10) begin
        offset = above_window_free(side, book_id, int'(WIN_TICKS) - 1);
        push_add(book_id, side, offset, 9);
        push_add(book_id, side, offset, 2);
      end else if (far_count < 2 || (far_count < 10 && choice < 8)) begin
        above_add(side, book_id, $urandom_range(2));
      end else if (choice < 20) begin
        push_add(book_id, side, planned_level(book_id, side, $urandom_range(far_count + 9)), 5);
      end else if (choice < 45) begin
        push_remove(book_id, side, planned_level(book_id, side, far_count + $urandom_range(1)));
      end else if (choice < 60) begin
        push_remove(book_id, side, planned_level(book_id, side, $urandom_range(far_count - 1)));
      end else if (choice < 72) begin
        push_remove(book_id, side, planned_level(book_id, side, far_count + 4 + $urandom_range(4)));
      end else if (choice < 80) begin
        offset = planned_level(book_id, side, $urandom_range(far_count + 6));
        push_remove(book_id, side, offset);
        push_add(book_id, side, offset, 4);
      end else if (choice < 86) begin
        push_reduce(book_id, side, planned_level(book_id, side, $urandom_range(far_count + 6)));
      end else if (choice < 92) begin
        repeat ($urandom_range(6, 2)) begin
            push_remove(book_id, side, planned_level(book_id, side, 0));
            end
      end else if (choice < 95) begin
        push_add(book_id, side, above_window_free(side, book_id, 3 * spacing + 3), 6);
      end else if (choice < 99) begin
        repeat ($urandom_range(4, 1)) begin
            push_reduce(book_id, !side, planned_level(book_id, !side, $urandom_range(3)));
            end
      end else begin
        push_idle(STAGES + 2);
      end
    end
    if ($urandom_range(2) == 0) begin
      push_idle($urandom_range(STAGES + 2, 1));
    end
  end
  scenario($sformatf(
           "side %0d every %0d ticks: random bursts on levels of several orders", side, spacing));
  above_done(book_id);
endtask

// Weighted random bursts of all of the above on both sides (scenario 6)
task automatic above_random(input int book_id, input int spacing, input int bursts);
  hold_free_book = -1;
  above_fill(SIDE_BID, book_id, spacing);
  above_fill_far(SIDE_BID, book_id, 9);
  for (int k = 0; k < 12; k++) begin
    push_add(book_id, SIDE_ASK, above_low(SIDE_BID, book_id) + int'(WIN_TICKS) + k * spacing,
             10 + k);
  end
  scenario("asks of the random bursts");
  above_fill_far(SIDE_ASK, book_id, 9);

  // Draw bursts, keeping both sides deep
  for (int burst = 0; burst < bursts; burst++) begin
    logic side;
    int   delays[4];
    side = 1'($urandom_range(1));
    delays = '{0, 0, 40, 300};
    pull_delay = delays[$urandom_range(3)];
    repeat ($urandom_range(
        12, 3
    )) begin
      int choice;
      choice = $urandom_range(99);
      if (planned_levels(book_id, side) < 8 || above_window_levels(side, book_id) < 3) begin
        push_add(book_id, side, above_window_free(side, book_id, 8 * spacing + 8), 9);
        above_add(side, book_id, $urandom_range(2));
      end else if (choice < 25) begin
        above_remove_best(side, book_id);
      end else if (choice < 33) begin
        above_remove_nearest(side, book_id);
      end else if (choice < 41) begin
        above_add(side, book_id, 0);
      end else if (choice < 49) begin
        above_add(side, book_id, 1 + $urandom_range(1));
      end else if (choice < 59) begin
        above_remove_window(side, book_id);
      end else if (choice < 65) begin
        push_add(book_id, side, above_window_free(side, book_id, 4 * spacing + 4), 9);
      end else if (choice < 70) begin
        int offset;
        offset = above_window_free(side, book_id, 3 * spacing + 3);
        if (offset >= 0) begin
          push_replace(book_id, side, planned_level(book_id, side, 0), offset, 11);
        end
      end else if (choice < 75) begin
        int offset;
        offset = above_free(side, book_id, 1, above_head(side, book_id) + 4);
        if (offset >= 0) begin
          push_replace(book_id, side, planned_level(book_id, side, above_planned(side, book_id)),
                       offset, 12);
        end
      end else if (choice < 80) begin
        push_reduce(book_id, side, planned_level(book_id, side, $urandom_range(4)));
      end else if (choice < 85) begin
        push_reduce(book_id, !side, planned_level(book_id, !side, $urandom_range(6)));
      end else if (choice < 88) begin
        push_idle(STAGES + 2);
      end else if (choice < 92) begin
        repeat ($urandom_range(10, 3)) above_remove_best(side, book_id);
      end else if (choice < 95) begin
        push_remove(book_id, side, planned_level(
                    book_id, side, $urandom_range(planned_levels(book_id, side) - 1)));
      end else begin
        push_add(book_id, side, planned_level(book_id, side, $urandom_range(7)), 4);
      end
    end
    if ($urandom_range(3) == 0) begin
      push_idle($urandom_range(STAGES + 2, 1));
    end

    // Run the held jump now and then
    if (burst % 25 == 24) begin
      scenario($sformatf("random bursts every %0d ticks, %0d done", spacing, burst + 1));
      run_held_jump(book_id);
      trigger_wait_book = book_id;
    end
  end
  scenario($sformatf("random bursts every %0d ticks", spacing));
  above_done(book_id);
endtask

// Check a held view from its tail. The first level past pull_from must lie outside the window,
// also for a view that was owed already.
task automatic check_above_wait(input int side, input int book_id, input int from);
  int   shown;
  int   missing;
  int   offset;
  int   needed;
  logic empty;
  logic more;
  above_waits++;
  empty = from == ((side == SIDE_ASK) ? 0 : int'(RANGE_TICKS) - 1) &&
      !store[side][book_id].exists(from);
  shown = 0;
  missing = -1;
  if (side == SIDE_ASK) begin
    more = store[side][book_id].first(offset);
  end else begin
    more = store[side][book_id].last(offset);
  end
  while (more && missing < 0) begin
    if (!empty && !better(side, from, offset)) begin
      shown++;
    end else begin
      missing = offset;
    end
    if (side == SIDE_ASK) begin
      more = store[side][book_id].next(offset);
    end else begin
      more = store[side][book_id].prev(offset);
    end
  end
  needed = (store[side][book_id].size() < int'(TOPN_LEVELS)) ? store[side][book_id].size()
                                                               : int'(TOPN_LEVELS);
  if (shown >= needed) begin
    report(
        $sformatf(
        "book %0d side %0d: view held with %0d of %0d levels cached", book_id, side, shown, needed
        ));
  end else if (in_window_of(side, book_id, missing)) begin
    report($sformatf(
           "book %0d side %0d: view held for window level %0d past tail %0d",
           book_id,
           side,
           missing,
           from
           ));
  end
endtask

// Trace the S12 slot, far levels above the window starred
task automatic trace_above();
  tb_slot_t entry;
  string    levels;
  int       side;
  int       book_id;
  int       offset;
  int       count;
  logic     more;
  entry = stage[12];
  if (!entry.slot.valid) begin
    return;
  end
  if (entry.slot.kind == SLOT_ENGINE) begin
    $display(
        "trace cycle %0d: engine book %0d side %0d we %b merge %b, pull %b wait %b from %0d, mask %b",
        cycles, entry.slot.eng.book, entry.slot.eng.side, entry.slot.eng.side_we,
        entry.slot.eng.pull_merge, rc_bus.pull_req, rc_bus.pull_wait, rc_bus.pull_from,
        view_bus.valid ? view_bus.side_mask : 2'b00);
    return;
  end
  side = int'(entry.slot.side);
  book_id = int'(entry.slot.book);
  levels = "";
  count = 0;
  more = (side == SIDE_ASK) ? store[side][book_id].first(offset) :
      store[side][book_id].last(offset);
  while (more && count < 12) begin
    levels = {levels, $sformatf(" %0d%s", offset, above_window(side, book_id, offset) ? "*" : "")};
    count++;
    more = (side == SIDE_ASK) ? store[side][book_id].next(offset) :
        store[side][book_id].prev(offset);
  end
  $display(
      "trace cycle %0d: book %0d side %0d %s %0d, trigger %b jump %b (expected %b %b), pull %b wait %b from %0d, mask %b, levels%s",
      cycles, book_id, side, entry.slot.lvl_add ? "add" : "remove", entry.slot.offset, rc_bus.trig,
      rc_bus.trig_jump, entry.trig, entry.trig_jump, rc_bus.pull_req, rc_bus.pull_wait,
      rc_bus.pull_from, view_bus.valid ? view_bus.side_mask : 2'b00, levels);
endtask

// Check the S12 holds before check_s12 marks them owed, and count merges among slots
task automatic check_above_hold();
  tb_slot_t merge;
  if (!above_checks) begin
    return;
  end
  if (rc_bus.pull_wait === 1'b1) begin
    check_above_wait(int'(rc_bus.pull_side), int'(rc_bus.pull_book), int'(rc_bus.pull_from));
  end
  if (rc_bus.pull_second_req === 1'b1) begin
    check_above_wait(1 - int'(rc_bus.pull_side), int'(rc_bus.pull_book),
                     int'(rc_bus.pull_second_from));
  end
  merge = stage[12];
  if (above_trace) begin
    trace_above();
  end
  if (merge.slot.valid && merge.slot.kind == SLOT_ENGINE && merge.slot.eng.pull_merge) begin
    for (int n = 8; n <= int'(STAGES); n++) begin
      if (n != 12 && stage[n].slot.valid && stage[n].slot.kind != SLOT_ENGINE
            && stage[n].slot.lvl_valid && stage[n].slot.book == merge.slot.eng.book
            && stage[n].slot.side == merge.slot.eng.side) begin
        above_merges_among++;
        break;
      end
    end
  end
endtask

// Run the selected scenarios on both sides at each spacing
task automatic above_scenarios(input logic [10:1] selected = ABOVE_DEFAULT);
  int book_id;
  if (!FAR_LEVELS) begin
    return;
  end
  book_id = (NUM_BOOKS > 12) ? 12 : 3;
  above_checks = 1'b1;
  above_merges_among = 0;
  above_waits = 0;
  for (int index = 0; index < 3; index++) begin
    int spacing;
    spacing = above_spacing(index);
    for (int side = 0; side < 2; side++) begin
      if (selected[1]) begin
        for (int removals = 1; removals <= 6; removals++) begin
          above_last_far(1'(side), book_id, spacing, removals, 1'b0);
          above_last_far(1'(side), book_id, spacing, removals, 1'b1);
        end
      end
      if (selected[2]) begin
        above_cross(1'(side), book_id, spacing, 0);
        above_cross(1'(side), book_id, spacing, 300);
      end
      if (selected[3]) begin
        for (int far_count = 9; far_count <= 10; far_count++) begin
          for (int removals = far_count; removals <= far_count + 6; removals++) begin
            above_drain(1'(side), book_id, spacing, far_count, removals);
          end
        end
        above_merge_burst(1'(side), book_id, spacing);
      end
      if (selected[4]) begin
        above_replace(1'(side), book_id, spacing);
      end
      if (selected[5]) begin
        for (int variant = 0; variant < 3; variant++) begin
          above_release(1'(side), book_id, spacing, variant);
        end
      end
      if (selected[7]) begin
        above_trigger(1'(side), book_id, spacing, 0);
        above_trigger(1'(side), book_id, spacing, 1);
      end
      if (selected[8]) begin
        above_added_far(1'(side), book_id, spacing);
        for (int adds = 1; adds <= 2; adds++) begin
          for (int removals = 1; removals <= 3; removals++) begin
            above_added_uncached(1'(side), book_id, spacing, adds, removals);
          end
        end
        above_added_random(1'(side), book_id, spacing, 200);
      end
      if (selected[9]) begin
        for (int removals = 2; removals <= 6; removals++) begin
          above_same_tick(1'(side), book_id, spacing, removals);
        end
        above_orders_random(1'(side), book_id, spacing, 200);
      end
      if (selected[10]) begin
        for (int pushes = 3; pushes <= 5; pushes++) begin
          above_push_past(1'(side), book_id, spacing, pushes, 6);
        end
        above_same_tick_random(1'(side), book_id, spacing, 300);
        above_writer_gap(1'(side), book_id, spacing, 300);
      end
    end
    if (selected[6]) begin
      above_random(book_id, spacing, 400);
    end
  end
  above_checks = 1'b0;
  $display("[%0t] far levels above the window: %0d held views, %0d merges among slots", $time,
           above_waits, above_merges_among);
endtask

// Run scenario N alone with +above=N and end the test
task automatic above_alone();
  int choice;
  if (!$value$plusargs("above=%d", choice)) begin
    return;
  end
  above_trace = $test$plusargs("above_trace");
  above_scenarios(10'b1 << (choice - 1));
  if (errors == 0 && checked_views != 0 && FAR_LEVELS) begin
    $display("PASS: %0d updates, %0d views checked, %0d cycles", published, checked_views, cycles);
  end else begin
    $display("FAIL: %0d errors, %0d views checked", errors, checked_views);
    $fatal(1, "side stage testbench failed");
  end
  $finish;
endtask
