// Engine, claim and release stand-ins

module gob_hazard_owners
  import gob_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    gob_eng_if.engine   eng,
    gob_claim_if.engine claim,
    gob_clear_if.snap   clear,
    gob_pipe_if.unit    pipe,

    // Traffic knobs
    input int unsigned              engine_percent,
    input int unsigned              claim_percent,
    input int unsigned              release_delay,
    input logic                     hold_release,
    input logic        [BOOK_W-1:0] claim_books   [4],

    // Directed claim on the first claimant, seen by the grant in the same cycle
    input logic              force_claim,
    input logic [BOOK_W-1:0] force_book,

    output int unsigned claims_granted,
    output int unsigned claim_releases,
    output int unsigned clear_releases
);

  localparam int unsigned CLAIMANTS = 2;

  logic         [    ENGINES-1:0] eng_req_q;
  gob_eng_cmd_t                   eng_cmd_q       [    ENGINES];
  logic         [  CLAIMANTS-1:0] claim_req_q;
  logic         [     BOOK_W-1:0] claim_book_q    [  CLAIMANTS];
  logic         [  CLAIMANTS-1:0] claim_held_q;
  logic         [   PARK_Q_W-1:0] claim_queue_q   [  CLAIMANTS];
  int unsigned                    claim_wait_q    [  CLAIMANTS];
  logic         [PARK_QUEUES-1:0] clear_owned_q;
  int unsigned                    clear_wait_q    [PARK_QUEUES];
  logic         [PARK_QUEUES-1:0] claim_release_q;
  logic         [PARK_QUEUES-1:0] clear_release_q;

  // Count across resets
  initial begin
    claims_granted = 0;
    claim_releases = 0;
    clear_releases = 0;
  end

  // Build a random engine command
  function automatic gob_eng_cmd_t random_cmd();
    gob_eng_cmd_t cmd;
    cmd          = gob_eng_cmd_t'({$urandom, $urandom});
    cmd.book     = claim_books[$urandom_range(3)];
    // Keep the level rows out of it, because the level store acts on these and the testbench
    // models its rows for the main slots only
    cmd.lvl_re   = 1'b0;
    cmd.lvl_we   = 1'b0;
    cmd.lvl_zero = 1'b0;
    cmd.fill_re  = 1'b0;
    return cmd;
  endfunction

  // Request engine slots, holding each request and command until its grant
  always @(posedge clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      if (!rst_n || !init_done) begin
        eng_req_q[e] <= 1'b0;
        eng_cmd_q[e] <= '0;
      end else if (!eng_req_q[e] || eng.gnt[e]) begin
        eng_req_q[e] <= $urandom_range(99) < engine_percent;
        eng_cmd_q[e] <= random_cmd();
      end
    end
  end

  assign eng.req = eng_req_q;
  assign eng.cmd = eng_cmd_q;

  // Claim books, then release each queue some cycles after it is quiet
  always @(posedge clk) begin
    claim_release_q <= '0;
    for (int c = 0; c < CLAIMANTS; c++) begin
      if (!rst_n || !init_done) begin
        claim_req_q[c]  <= 1'b0;
        claim_held_q[c] <= 1'b0;
        claim_wait_q[c] <= 0;
      end else if (claim.claim_req[c] && claim.claim_gnt[c]) begin
        claim_req_q[c]   <= 1'b0;
        claim_held_q[c]  <= 1'b1;
        claim_queue_q[c] <= claim.claim_queue[c];
        claim_wait_q[c]  <= $urandom_range(release_delay);
        claims_granted   <= claims_granted + 1;
      end else if (claim_held_q[c]) begin
        if (claim.quiet[claim_queue_q[c]] && !hold_release) begin
          if (claim_wait_q[c] == 0) begin
            claim_held_q[c]                   <= 1'b0;
            claim_release_q[claim_queue_q[c]] <= 1'b1;
            claim_releases                    <= claim_releases + 1;
          end else begin
            claim_wait_q[c] <= claim_wait_q[c] - 1;
          end
        end
      end else if (!claim_req_q[c] && !(c == 0 && force_claim)) begin
        claim_req_q[c]  <= $urandom_range(999) < claim_percent;
        claim_book_q[c] <= claim_books[$urandom_range(3)];
      end
    end
  end

  always_comb begin
    claim.claim_req  = claim_req_q;
    claim.claim_book = claim_book_q;
    if (force_claim && !claim_held_q[0]) begin
      claim.claim_req[0]  = 1'b1;
      claim.claim_book[0] = force_book;
    end
  end

  assign claim.release_queue = claim_release_q;

  // Release a CLEAR's queue some cycles after the CLEAR has left and the book is quiet
  always @(posedge clk) begin
    clear_release_q <= '0;
    for (int q = 0; q < PARK_QUEUES; q++) begin
      if (!rst_n) begin
        clear_owned_q[q] <= 1'b0;
        clear_wait_q[q]  <= 0;
      end else if (clear_owned_q[q] && clear.quiet[q] && !hold_release) begin
        if (clear_wait_q[q] == 0) begin
          clear_owned_q[q]   <= 1'b0;
          clear_release_q[q] <= 1'b1;
          clear_releases     <= clear_releases + 1;
        end else begin
          clear_wait_q[q] <= clear_wait_q[q] - 1;
        end
      end
    end
    if (rst_n && pipe.s[12].valid && pipe.s[12].kind == SLOT_EVENT
        && pipe.s[12].evt.etype == EV_CLEAR && pipe.s[12].tracked) begin
      clear_owned_q[pipe.s[12].park_queue] <= 1'b1;
      clear_wait_q[pipe.s[12].park_queue]  <= $urandom_range(release_delay);
    end
  end

  assign clear.release_queue = clear_release_q;

endmodule
