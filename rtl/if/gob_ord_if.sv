// Order resolve from the order table into the slot pipeline

interface gob_ord_if;
  import gob_pkg::*;

  // S5: outcome of the slot in s[5], registered into s[6]
  gob_exc_e                    exc;
  logic                        ord_hit;
  gob_ord_loc_t                ord_loc;
  logic                        repl_ok;
  logic                        lvl_valid;
  logic                        side;
  logic         [OFFSET_W-1:0] offset;
  logic                        lvl_add;
  logic         [   QTY_W-1:0] lvl_qty;
  logic                        lvl_cnt;

  modport ordtab(
      output exc,
      output ord_hit,
      output ord_loc,
      output repl_ok,
      output lvl_valid,
      output side,
      output offset,
      output lvl_add,
      output lvl_qty,
      output lvl_cnt
  );

  modport reader(
      input exc,
      input ord_hit,
      input ord_loc,
      input repl_ok,
      input lvl_valid,
      input side,
      input offset,
      input lvl_add,
      input lvl_qty,
      input lvl_cnt
  );
endinterface
