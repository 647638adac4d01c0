// Order key hash for one bank

module gob_ordtab_hash
  import gob_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input  logic [  LOCATE_W-1:0] locate,
    input  logic [ORDER_ID_W-1:0] order_id,
    output logic [ORD_ROW_AW-1:0] row
);

  localparam int unsigned ROUNDS = 2;

  // Salts and spread rotations, one set per round, rotated across the banks
  localparam logic [ORDER_ID_W-1:0] SALT[ORD_BANKS] = '{
      64'h9E37_79B9_7F4A_7C15,
      64'hC2B2_AE3D_27D4_EB4F,
      64'h1656_67B1_9E37_79F9,
      64'h85EB_CA77_C2B2_AE63
  };
  localparam int unsigned ROT_A[ORD_BANKS] = '{7, 13, 19, 29};
  localparam int unsigned ROT_B[ORD_BANKS] = '{23, 41, 53, 37};

  // Each bank places the locate at its own offset, so two keys that merge into one state in
  // one bank stay apart in the other three. It enters after the first round, which spreads
  // sequential order IDs better than mixing it in at the start and keeps the late locate of
  // the engine's rehash off the first round.
  localparam int unsigned LOCATE_AT[ORD_BANKS] = '{48, 5, 27, 39};

  function automatic logic [ORDER_ID_W-1:0] rotl(input logic [ORDER_ID_W-1:0] value,
                                                 input int unsigned amount);
    return (value << amount) | (value >> (ORDER_ID_W - amount));
  endfunction

  // Keccak-style chi gives the non-linear step, the rotations spread it
  always_comb begin
    logic [ORDER_ID_W-1:0] state;
    state = order_id ^ SALT[BANK];
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      if (round == 1) begin
        state = state ^ rotl(ORDER_ID_W'(locate), LOCATE_AT[BANK]);
      end
      state = state ^ (~rotl(state, 1) & rotl(state, 2));
      state = state ^ rotl(state, ROT_A[(BANK+round)%ORD_BANKS]) ^
          rotl(state, ROT_B[(BANK+round)%ORD_BANKS]);
      state = state ^ SALT[(BANK+round+1)%ORD_BANKS];
    end

    row = '0;
    for (int unsigned bit_index = 0; bit_index < ORDER_ID_W; bit_index++) begin
      row[bit_index%ORD_ROW_AW] = row[bit_index%ORD_ROW_AW] ^ state[bit_index];
    end
  end

endmodule
