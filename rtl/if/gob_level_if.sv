// Level read-modify-write result at S11

interface gob_level_if;
  import gob_pkg::*;

  // S11: level of the slot in s[11] before and after its operation
  logic       valid;
  gob_level_t old_level;
  gob_level_t new_level;
  logic       overflow;
  logic       far_full;

  modport level(output valid, output old_level, output new_level, output overflow, output far_full);

  modport reader(input valid, input old_level, input new_level, input overflow, input far_full);
endinterface
