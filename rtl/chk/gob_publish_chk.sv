// Side publication checks

module gob_publish_chk
  import gob_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Slot at S12
    input logic                        event_valid,
    input gob_slot_kind_e              event_kind,
    input logic           [       3:0] event_type,
    input gob_exc_e                    event_exc,
    input logic                        event_add_side,
    input logic                        event_order_side,
    input logic                        merge,
    input logic           [BOOK_W-1:0] book,
    input logic           [       1:0] publish_pre,
    input logic           [       1:0] publish,

    // Merge state
    input logic merge_side,
    input logic merge_changed,
    input logic merge_held,
    input logic merge_owed
);

  localparam int unsigned SIDES = 2;

  logic [NUM_BOOKS-1:0][SIDES-1:0] sent;
  logic                            named;
  logic                            both;
  logic                            own_side;
  logic [    SIDES-1:0]            event_sides;

  // Find the sides the slot is an event of
  assign both = event_type == EV_LIVE || event_type == EV_CLEAR;
  assign own_side = (event_kind == SLOT_EVENT && event_type == EV_ADD) ? event_add_side :
                    event_order_side;
  assign named = (event_kind == SLOT_REPLACE_ADD) ||
                 (event_exc != EXC_UNKNOWN_ID && event_exc != EXC_BAD_TYPE);

  always_comb begin
    event_sides = '0;
    if (event_valid) begin
      event_sides = publish_pre;
      if (both) begin
        event_sides = 2'b11;
      end
      if (named) begin
        event_sides[own_side] = 1'b1;
      end
    end
  end

  // Note a side published since its latest event
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= '0;
    end else if (init_done) begin
      for (int unsigned side = 0; side < SIDES; side++) begin
        if (event_sides[side]) begin
          sent[book][side] <= publish[side];
        end else if (publish[side]) begin
          sent[book][side] <= 1'b1;
        end
      end
    end
  end

  // A merge publishes a side only when an event of the side came after its last update
  a_merge_later_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_done && merge && publish[merge_side] |-> !sent[book][merge_side]);

  // A merge that changes the view of a side owes that view
  a_merge_change_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_done && merge && merge_changed |-> merge_held || merge_owed);

  // Only event slots and merges publish
  a_publish_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_done && publish != '0 |-> event_valid || merge);

endmodule
