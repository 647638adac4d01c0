// Book claims by the recentering engines

interface gob_claim_if;
  import gob_pkg::*;

  localparam int unsigned CLAIMANTS = 2;

  // Claim of a book by each engine, held until granted with the queue bound to it
  logic [CLAIMANTS-1:0] claim_req;
  logic [BOOK_W-1:0]    claim_book  [CLAIMANTS];
  logic [CLAIMANTS-1:0] claim_gnt;
  logic [PARK_Q_W-1:0]  claim_queue [CLAIMANTS];

  // No slot of the queue's book is in S4 to S14
  logic [PARK_QUEUES-1:0] quiet;

  // Owner's release of a bound queue, one pulse
  logic [PARK_QUEUES-1:0] release_queue;

  modport hazard(
      input claim_req,
      input claim_book,
      output claim_gnt,
      output claim_queue,
      output quiet,
      input release_queue
  );

  modport engine(
      output claim_req,
      output claim_book,
      input claim_gnt,
      input claim_queue,
      input quiet,
      output release_queue
  );
endinterface
