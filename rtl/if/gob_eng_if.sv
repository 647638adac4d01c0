// Engine slot requests and grants

interface gob_eng_if;
  import gob_pkg::*;

  // Request and its work, held until granted; the grant marks the slot in s[1]
  logic         [ENGINES-1:0] req;
  gob_eng_cmd_t               cmd [ENGINES];
  logic         [ENGINES-1:0] gnt;

  modport hazard(input req, input cmd, output gnt);

  modport engine(output req, output cmd, input gnt);
endinterface
