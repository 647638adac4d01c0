// Register access to the directory and book bases

interface gob_cfg_if;
  import gob_pkg::*;

  // Directory entry access, held until ack
  logic                          dir_req;
  logic                          dir_we;
  logic           [LOCATE_W-1:0] dir_locate;
  gob_dir_entry_t                dir_wdata;
  gob_dir_entry_t                dir_rdata;
  logic                          dir_ack;

  // Book base access, held until ack
  logic                          base_req;
  logic                          base_we;
  logic           [  BOOK_W-1:0] base_book;
  logic           [ PRICE_W-1:0] base_wdata;
  logic           [ PRICE_W-1:0] base_rdata;
  logic                          base_ack;

  modport csr(
      output dir_req,
      output dir_we,
      output dir_locate,
      output dir_wdata,
      input dir_rdata,
      input dir_ack,
      output base_req,
      output base_we,
      output base_book,
      output base_wdata,
      input base_rdata,
      input base_ack
  );

  modport ingress(
      input dir_req,
      input dir_we,
      input dir_locate,
      input dir_wdata,
      output dir_rdata,
      output dir_ack,
      input base_req,
      input base_we,
      input base_book,
      input base_wdata,
      output base_rdata,
      output base_ack
  );
endinterface
