// Far-level access from the level path

interface gob_far_if;
  import gob_pkg::*;

  // S7: read the far level of the slot in s[7] (book, side, offset and epoch of the slot)
  logic       rd;

  // S10: far level of the slot in s[10], zero when absent
  logic       hit;
  gob_level_t value;

  // S11: write the new level of the slot in s[11], zero removes it
  logic       wr;
  gob_level_t new_level;

  // S11: no free slot for a new level, which is dropped
  logic       full;

  modport level(output rd, input hit, input value, output wr, output new_level, input full);

  modport far(input rd, output hit, output value, input wr, input new_level, output full);

  modport monitor(input wr, input new_level, input full);
endinterface
