// Level rows moved by the recentering engines

interface gob_lvleng_if;
  import gob_pkg::*;

  // S10 of an engine slot with lvl_re: the row it read
  logic                 rvalid;
  logic [LVL_ROW_W-1:0] rdata;

  // S11 of an engine slot with lvl_we and no lvl_zero: the row to write
  logic [LVL_ROW_W-1:0] wdata;

  modport level(output rvalid, output rdata, input wdata);

  modport engine(input rvalid, input rdata, output wdata);
endinterface
