// Recentering claim timer

module gob_rc_timer
  import gob_pkg::*;
  import gob_tb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [            1:0] claim_req,
    input logic [     BOOK_W-1:0] claim_book   [2],
    input logic [            1:0] claim_gnt,
    input logic [   PARK_Q_W-1:0] claim_queue  [2],
    input logic [PARK_QUEUES-1:0] release_queue,
    input logic                   trig_wait,
    input logic                   slide_done,
    input logic                   jump_done,
    input logic [           15:0] rc_cycles
);

  // Trigger-wait counts of the last cycles, as far back as a trigger-to-release figure reaches
  localparam int unsigned WAIT_HISTORY = 65536;

  longint            cycle;
  bit                trace;
  bit          [1:0] holding;
  int unsigned       held_queue[           2];
  int unsigned       held_book [           2];
  longint            claimed_at[           2];
  longint            waits;
  longint            waits_at  [WAIT_HISTORY];
  bit                released;

  initial begin
    cycle = 0;
    trace = $test$plusargs("rc_trace");
    waits = 0;
    foreach (waits_at[index]) waits_at[index] = 0;
  end

  // Check one move against the limits, from the claim and from the trigger
  function automatic void check_move(int unsigned engine, bit jump, longint held,
                                     int unsigned trigger_cycles);
    string       kind;
    int unsigned limit;
    longint      waited;
    kind   = jump ? "jump" : "slide";
    waited = waits - waits_at[(cycle-trigger_cycles-1)%WAIT_HISTORY];
    limit  = jump ? RC_JUMP_LIMIT : RC_SLIDE_LIMIT;
    rc_moves[jump]++;
    if (held > rc_claim_longest[jump]) rc_claim_longest[jump] = held;
    if (trace) begin
      $display("rc timer: cycle %0d, %s of book %0d, engine %0d, %0d from claim, %0d from trigger",
               cycle, kind, held_book[engine], engine, held, trigger_cycles);
    end
    if (held > limit) begin
      tb_error($sformatf(
               "%s of book %0d held it %0d cycles from claim to release, limit %0d",
               kind,
               held_book[engine],
               held,
               limit
               ));
    end

    // Leave out the trigger-to-release figure of a move during whose time a trigger waited
    if (waited > rc_wait_longest) rc_wait_longest = waited;
    if (waited != 0) begin
      rc_waited[jump]++;
      if (trigger_cycles > rc_waited_longest[jump]) rc_waited_longest[jump] = trigger_cycles;
      return;
    end
    if (trigger_cycles > rc_trigger_longest[jump]) rc_trigger_longest[jump] = trigger_cycles;
    if (trigger_cycles > limit) begin
      tb_error($sformatf(
               "%s of book %0d took %0d cycles from trigger to release, limit %0d",
               kind,
               held_book[engine],
               trigger_cycles,
               limit
               ));
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      holding = '0;
      rc_busy = 0;
      rc_held_book = '{-1, -1};
    end else begin
      // Count trigger waits
      if (trig_wait) waits++;
      waits_at[cycle%WAIT_HISTORY] = waits;

      // Time each engine from its claim to the release of its queue. The slide and jump counts
      // move in the cycle of the release, and a release without either moved nothing.
      released = 1'b0;
      for (int unsigned engine = 0; engine < 2; engine++) begin
        if (holding[engine] && release_queue[held_queue[engine]]) begin
          gob_release_t freed;
          freed.book     = held_book[engine];
          freed.claimed  = claimed_at[engine];
          freed.released = cycle;
          freed.slides   = slide_done;
          freed.jumps    = jump_done;
          freed.single   = !released && !(holding[1-engine] && release_queue[held_queue[1-engine]]);
          rc_released.push_back(freed);
          rc_held_book[engine] = -1;
          holding[engine]      = 1'b0;
          released             = 1'b1;
          if (slide_done || jump_done) begin
            check_move(engine, jump_done, cycle - claimed_at[engine], rc_cycles);
          end else begin
            rc_unmoved++;
            if (trace)
              $display(
                  "rc timer: cycle %0d, release of book %0d with no move, engine %0d",
                  cycle,
                  held_book[engine],
                  engine
              );
          end
        end
        if (claim_req[engine] && claim_gnt[engine]) begin
          holding[engine]    = 1'b1;
          held_queue[engine] = claim_queue[engine];
          held_book[engine]  = claim_book[engine];
          claimed_at[engine] = cycle;
          rc_last_claim[claim_book[engine]] = cycle;
          rc_held_book[engine] = claim_book[engine];
          if (trace)
            $display(
                "rc timer: cycle %0d, claim of book %0d, engine %0d",
                cycle,
                claim_book[engine],
                engine
            );
          rc_claimed.push_back(claim_book[engine]);
        end
      end
      rc_busy = holding[0] + holding[1];

      // Report a hold past every limit in the cycle it passes, because its book stays parked
      for (int unsigned engine = 0; engine < 2; engine++) begin
        if (rc_hold_check && holding[engine] && cycle - claimed_at[engine] == RC_JUMP_LIMIT + 1) begin
          tb_error($sformatf(
                   "engine %0d has held book %0d for %0d cycles from its claim at cycle %0d, limit %0d",
                   engine,
                   held_book[engine],
                   RC_JUMP_LIMIT + 1,
                   claimed_at[engine],
                   RC_JUMP_LIMIT
                   ));
        end
      end
      if ((slide_done || jump_done) && !released) begin
        tb_error(
            $sformatf(
            "%s counted in cycle %0d with no book released", slide_done ? "slide" : "jump", cycle));
      end
    end
  end

endmodule
