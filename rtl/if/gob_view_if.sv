// Book views from the side stage to conflation at S12

interface gob_view_if;
  import gob_pkg::*;

  // S12: views of the book in s[12] after its event
  logic                      valid;
  logic       [         1:0] side_mask;
  logic       [  BOOK_W-1:0] book;
  logic       [LOCATE_W-1:0] locate;
  gob_state_e                state;
  logic       [   SEQ_W-1:0] seq;
  logic       [    TS_W-1:0] timestamp;
  gob_view_t                 view      [2];

  modport topn(
      output valid,
      output side_mask,
      output book,
      output locate,
      output state,
      output seq,
      output timestamp,
      output view
  );

  modport conflate(
      input valid,
      input side_mask,
      input book,
      input locate,
      input state,
      input seq,
      input timestamp,
      input view
  );

  modport reader(input valid, input side_mask, input book);
endinterface
