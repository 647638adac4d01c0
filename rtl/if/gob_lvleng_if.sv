// Level rows moved by the recentering engines

interface gob_lvleng_if;
  import gob_pkg::*;

  // S10 of an engine slot with lvl_re: the row it read
  logic                 rvalid;
  logic [LVL_ROW_W-1:0] rdata;

  // S11 of an engine slot with lvl_we and no lvl_zero: the row to write
  logic [LVL_ROW_W-1:0] wdata;

  // S10 of an engine slot with fill_re: the row read on the second port
  logic                 fill_valid;
  logic [LVL_ROW_W-1:0] fill_data;

  modport level(output rvalid, output rdata, input wdata, output fill_valid, output fill_data);

  modport engine(input rvalid, input rdata, output wdata, input fill_valid, input fill_data);
endinterface
