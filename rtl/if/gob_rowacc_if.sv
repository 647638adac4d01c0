// Engine access to a row store during an engine slot

interface gob_rowacc_if #(
  parameter int unsigned ADDR_W = 8,
  parameter int unsigned DATA_W = 8,
  parameter int unsigned LANES  = 1
);
  // Read returns two cycles later, write is masked by lane
  logic              re;
  logic              we;
  logic              side;
  logic [ADDR_W-1:0] addr;
  logic [DATA_W-1:0] wdata;
  logic [LANES-1:0]  wmask;
  logic [DATA_W-1:0] rdata;

  modport engine (
    output re,
    output we,
    output side,
    output addr,
    output wdata,
    output wmask,
    input  rdata
  );

  modport store (
    input  re,
    input  we,
    input  side,
    input  addr,
    input  wdata,
    input  wmask,
    output rdata
  );
endinterface
