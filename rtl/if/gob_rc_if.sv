// Recenter triggers from the side stage and window updates back

interface gob_rc_if;
  import gob_pkg::*;

  // S11: best price left the inner buckets, or the side needs a jump
  logic                trig;
  logic [BOOK_W-1:0]   trig_book;
  logic                trig_side;
  logic                trig_jump;

  // Engine slot: new window base bucket and bitmap row
  logic                win_we;
  logic [BOOK_W-1:0]   win_book;
  logic                win_side;
  logic [7:0]          win_bucket;
  logic [BM_ROW_W-1:0] win_bitmap;

  modport side (
    output trig,
    output trig_book,
    output trig_side,
    output trig_jump,
    input  win_we,
    input  win_book,
    input  win_side,
    input  win_bucket,
    input  win_bitmap
  );

  modport recenter (
    input  trig,
    input  trig_book,
    input  trig_side,
    input  trig_jump,
    output win_we,
    output win_book,
    output win_side,
    output win_bucket,
    output win_bitmap
  );
endinterface
