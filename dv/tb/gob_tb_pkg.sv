// Gairdner-OBE testbench classes

package gob_tb_pkg;

  import gob_pkg::*;
  import gob_ref_model_pkg::*;

  // Register header through DPI-C
  import "DPI-C" function int gob_reg_known(input string name);
  import "DPI-C" function int gob_reg_value(input string name);
  import "DPI-C" function int gob_counter_index(input string name);
  import "DPI-C" function int gob_counter_lo(input int index);
  import "DPI-C" function int gob_counter_hi(input int index);
  import "DPI-C" function string gob_getenv(input string name);

  // Bound assertions and error reports through VPI
  import "DPI-C" function int gob_assert_count();
  import "DPI-C" function int gob_assert_watch();
  import "DPI-C" function int gob_assert_failures();

  // Test result
  string test_name = "tb";
  int error_count;
  int max_errors = 1;

  function automatic void tb_finish_fail(string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1, "test %s failed", test_name);
  endfunction

  function automatic void tb_error(string message);
    error_count++;
    $display("ERROR [%0t] %s", $time, message);
    if (error_count >= max_errors) tb_finish_fail(message);
  endfunction

  function automatic int unsigned reg_addr(string name);
    if (gob_reg_known(name) == 0) tb_finish_fail({"register not in the header: ", name});
    return gob_reg_value(name);
  endfunction

  // Output ready modes
  typedef enum int {
    READY_HIGH   = 0,
    READY_HOLD   = 1,
    READY_RANDOM = 2
  } gob_ready_mode_e;

  // Feed items
  typedef enum int {
    ITEM_BEAT  = 0,
    ITEM_IDLE  = 1,
    ITEM_READY = 2,
    ITEM_DRAIN = 3
  } gob_item_kind_e;

  typedef struct {
    gob_item_kind_e kind;
    gob_event_t     beat;
    int             amount;
  } gob_feed_item_t;

  // One received update
  typedef struct {
    gob_update_t update;
    longint      cycle;
    bit          idle;
  } gob_received_t;

  // A CLEAR taken while views of one side of its book were still due
  typedef struct {
    longint      index;
    int unsigned seq;
    int          records;
    longint      cycle;
  } gob_clear_mark_t;

  // Book of a both-sides event, looked at when the event reaches the conflation stage
  typedef struct {
    longint      index;
    int unsigned book;
    int          last_bid;
    int          last_ask;
    longint      due;
  } gob_both_check_t;

  // Register write kept for a replay
  typedef enum int {
    REG_DIRECTORY = 0,
    REG_BASE      = 1,
    REG_STALE     = 2
  } gob_register_kind_e;

  typedef struct {
    gob_register_kind_e kind;
    int unsigned        first;
    int unsigned        second;
    bit                 valid;
    int                 beats_before;
  } gob_register_op_t;

  // Pending latency measurement
  typedef struct {
    int     position;
    longint cycle;
    bit     replace;
    bit     direct;
    bit     may_hold;
    longint index;
    bit     known;
  } gob_latency_entry_t;

  // Recentering limits of the specification, and the stage at which a trigger arrives
  localparam int unsigned RC_SLIDE_LIMIT = 400;
  localparam int unsigned RC_JUMP_LIMIT = 1200;
  localparam real RC_OTHER_RATE = 0.9;
  localparam int unsigned RC_TRIGGER_STAGE = 12;

  // Recentering times seen by the claim timer, indexed by jump
  int unsigned rc_moves[2];
  longint rc_claim_longest[2];
  int unsigned rc_trigger_longest[2];
  int unsigned rc_waited[2];
  int unsigned rc_waited_longest[2];
  int unsigned rc_unmoved;
  longint rc_wait_longest;

  // Claims of books by the engines: the last claim of each book, the books claimed since the feed
  // last looked, and the engines holding a book now
  longint rc_last_claim[int unsigned];
  int unsigned rc_claimed[$];
  int unsigned rc_busy;
  int rc_held_book[2] = '{-1, -1};

  // Fail an engine that holds its book past the jump limit while it still holds it
  bit rc_hold_check;

  // Releases, with the move that each made when one engine alone released in that cycle
  typedef struct {
    int unsigned book;
    longint      claimed;
    longint      released;
    int          slides;
    int          jumps;
    bit          single;
  } gob_release_t;
  gob_release_t rc_released[$];

  `include "gob_csr_driver.svh"
  `include "gob_update_checker.svh"
  `include "gob_latency_monitor.svh"
  `include "gob_strategy.svh"
  `include "gob_exc_checker.svh"
  `include "gob_feed.svh"
  `include "gob_env.svh"
  `include "gob_clear_watch.svh"
  `include "gob_case_runner.svh"
  `include "gob_traffic.svh"
  `include "gob_refill_tests.svh"
  `include "gob_checker_tests.svh"
  `include "gob_rc_tests.svh"
  `include "gob_probe_tests.svh"
  `include "gob_read_tests.svh"
  `include "gob_short_tests.svh"
  `include "gob_above_tests.svh"
  `include "gob_churn_tests.svh"

endpackage
