// Slot pipeline and forwarding selects

interface gob_pipe_if;
  import gob_pkg::*;

  // Slot in each stage; s[1] is the issue mux, later stages are registers
  gob_slot_t s[1:STAGES];

  // S4: older slots on the same order, bit k is stage S5+k
  logic [3:0] ord_fwd_sel;

  // S10: newest older slot on the same level, bit k is stage S11+k
  logic [2:0] lvl_fwd_sel;

  // S7: older slots on the same book side, bit k is stage S8+k
  logic [2:0] side_older;

  modport hazard(output s, output ord_fwd_sel, output lvl_fwd_sel, output side_older);

  modport unit(input s, input ord_fwd_sel, input lvl_fwd_sel, input side_older);
endinterface
