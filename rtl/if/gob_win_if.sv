// Window decisions of the side stage for the level path

interface gob_win_if;
  // S7: stores to read for the slot in s[7]; both while the window may still be placed
  logic rd_level;
  logic rd_far;

  // S10: the store whose value counts when both were read, from the window before the slot in
  // s[11]
  logic pick_far;

  // S11: the level of the slot in s[11] lives in the far store, from the exact window
  logic in_far;

  modport side(output rd_level, output rd_far, output pick_far, output in_far);

  modport reader(input rd_level, input rd_far, input pick_far, input in_far);
endinterface
