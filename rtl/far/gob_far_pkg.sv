// Far store internal types

package gob_far_pkg;
  import gob_pkg::*;

  localparam int unsigned FAR_BANK_W = 2;
  localparam int unsigned FAR_WAY_W = 2;
  localparam int unsigned FAR_SLOTS = FAR_BANKS * FAR_WAYS;
  localparam int unsigned FAR_KEY_W = 24;
  localparam int unsigned FAR_BKT_W = 8;
  localparam int unsigned FAR_DELTA_W = 8;
  localparam int unsigned FAR_PORTS = 3;

  // Engine writes waiting for a free cycle of their bank
  localparam int unsigned WBUF_DEPTH = 8;
  localparam int unsigned WBUF_CNT_W = $clog2(WBUF_DEPTH + 1);

  // Count deltas of the engines waiting for the count pipeline
  localparam int unsigned FLUSH_DEPTH = 8;
  localparam int unsigned FLUSH_CNT_W = $clog2(FLUSH_DEPTH + 1);

  // Request fields of one engine port, for the handshake check
  localparam int unsigned FAR_REQ_W = 2 + BOOK_W + 1 + EPOCH_W + OFFSET_W + LEVEL_W + 1;

  // One stored level
  typedef struct packed {
    logic                valid;
    logic [EPOCH_W-1:0]  epoch;
    logic [BOOK_W-1:0]   book;
    logic                side;
    logic [OFFSET_W-1:0] offset;
    gob_level_t          level;
  } gob_far_entry_t;

  localparam int unsigned FAR_ENTRY_W = $bits(gob_far_entry_t);
  localparam int unsigned FAR_ROW_W = FAR_WAYS * FAR_ENTRY_W;

  typedef logic [FAR_ROW_AW-1:0] far_row_t;
  typedef logic [FAR_BANK_W+FAR_WAY_W-1:0] far_slot_t;

  // One row write of one bank, the entry repeated on every masked way
  typedef struct packed {
    logic                valid;
    far_row_t            row;
    logic [FAR_WAYS-1:0] mask;
    gob_far_entry_t      entry;
  } gob_far_write_t;

  // One write to a given bank, waiting or planned
  typedef struct packed {
    logic                  valid;
    logic [FAR_BANK_W-1:0] bank;
    far_row_t              row;
    logic [FAR_WAYS-1:0]   mask;
    gob_far_entry_t        entry;
  } gob_far_claim_t;

  // Place of a planned write, without its entry
  typedef struct packed {
    logic                  valid;
    logic [FAR_BANK_W-1:0] bank;
    far_row_t              row;
    logic [FAR_WAYS-1:0]   mask;
  } gob_far_loc_t;

  // Count change of one coarse bucket
  typedef struct packed {
    logic                   valid;
    logic [BOOK_W-1:0]      book;
    logic                   side;
    logic [FAR_BKT_W-1:0]   bucket;
    logic [FAR_DELTA_W-1:0] delta;
  } gob_far_delta_t;

  // Key as hashed: offset in bits 13:0, side in bit 14, book from bit 15
  function automatic logic [FAR_KEY_W-1:0] far_key(input logic [BOOK_W-1:0] book, input logic side,
                                                   input logic [OFFSET_W-1:0] offset);
    logic [FAR_KEY_W-1:0] key;
    key                     = '0;
    key[OFFSET_W-1:0]       = offset;
    key[OFFSET_W]           = side;
    key[OFFSET_W+1+:BOOK_W] = book;
    return key;
  endfunction

  function automatic logic [FAR_KEY_W-1:0] far_rotl(input logic [FAR_KEY_W-1:0] value,
                                                    input int unsigned amount);
    return (value << amount) | (value >> (FAR_KEY_W - amount));
  endfunction

  // Row of a key in one bank: salt, chi step, two rotations, XOR fold
  function automatic far_row_t far_hash(input logic [FAR_BANK_W-1:0] bank,
                                        input logic [FAR_KEY_W-1:0] key);
    localparam logic [FAR_KEY_W-1:0] SALT[FAR_BANKS] = '{
        24'h9E3779,
        24'h7F4A7C,
        24'hC2B2AE,
        24'h27D4EB
    };
    localparam int unsigned ROT_A[FAR_BANKS] = '{5, 7, 11, 13};
    localparam int unsigned ROT_B[FAR_BANKS] = '{9, 15, 17, 19};
    logic     [FAR_KEY_W-1:0] mixed;
    logic     [FAR_KEY_W-1:0] spread;
    far_row_t                 row;

    mixed = key ^ SALT[bank];
    mixed = mixed ^ (~far_rotl(mixed, 1) & far_rotl(mixed, 2));
    spread = mixed ^ far_rotl(mixed, ROT_A[bank]) ^ far_rotl(mixed, ROT_B[bank]);

    row = '0;
    for (int unsigned bit_index = 0; bit_index < FAR_KEY_W; bit_index++) begin
      row[bit_index%FAR_ROW_AW] = row[bit_index%FAR_ROW_AW] ^ spread[bit_index];
    end
    return row;
  endfunction

  // Entry of one way of a row word
  function automatic gob_far_entry_t far_way(input logic [FAR_ROW_W-1:0] word,
                                             input int unsigned way);
    return word[way*FAR_ENTRY_W+:FAR_ENTRY_W];
  endfunction

  // Whether a waiting or planned write covers one way of a row of a bank
  function automatic logic far_covers(input gob_far_claim_t claim, input int unsigned bank,
                                      input far_row_t row, input int unsigned way);
    return claim.valid && claim.bank == FAR_BANK_W'(bank) && claim.row == row && claim.mask[way];
  endfunction

  // Entry holds this key in the current epoch
  function automatic logic far_match(input gob_far_entry_t entry, input logic [BOOK_W-1:0] book,
                                     input logic side, input logic [OFFSET_W-1:0] offset,
                                     input logic [EPOCH_W-1:0] epoch);
    return entry.valid && entry.book == book && entry.side == side && entry.offset == offset
        && entry.epoch == epoch;
  endfunction

  // Entry free for a key of this book: empty, or stale in the same book
  function automatic logic far_free(input gob_far_entry_t entry, input logic [BOOK_W-1:0] book,
                                    input logic [EPOCH_W-1:0] epoch);
    return !entry.valid || (entry.book == book && entry.epoch != epoch);
  endfunction

  // Number of free ways of a row
  function automatic logic [2:0] far_free_count(input logic [FAR_WAYS-1:0] free);
    logic [2:0] total;
    total = '0;
    for (int unsigned way = 0; way < FAR_WAYS; way++) begin
      total = total + 3'(free[way]);
    end
    return total;
  endfunction

  // Insert choice: the bank with most free ways, lowest bank on a tie, then its lowest free way
  function automatic logic [FAR_BANK_W+FAR_WAY_W:0] far_choose(input logic [FAR_SLOTS-1:0] free);
    logic [           2:0] best_count;
    logic [FAR_BANK_W-1:0] best_bank;
    logic [ FAR_WAY_W-1:0] best_way;
    logic [           2:0] count;
    logic [  FAR_WAYS-1:0] best_free;
    best_count = '0;
    best_bank  = '0;
    for (int unsigned step = 0; step < FAR_BANKS; step++) begin
      count = far_free_count(free[(FAR_BANKS-1-step)*FAR_WAYS+:FAR_WAYS]);
      if (count != 0 && count >= best_count) begin
        best_count = count;
        best_bank  = FAR_BANK_W'(FAR_BANKS - 1 - step);
      end
    end
    best_free = free[32'(best_bank)*FAR_WAYS+:FAR_WAYS];
    best_way  = '0;
    for (int unsigned step = 0; step < FAR_WAYS; step++) begin
      if (best_free[FAR_WAYS-1-step]) begin
        best_way = FAR_WAY_W'(FAR_WAYS - 1 - step);
      end
    end
    return {best_count != 0, best_bank, best_way};
  endfunction

  // Matching slot of a key, the last one if several match
  function automatic logic [FAR_BANK_W+FAR_WAY_W:0] far_find(input logic [FAR_SLOTS-1:0] match);
    logic [FAR_BANK_W+FAR_WAY_W:0] found;
    found = '0;
    for (int unsigned slot = 0; slot < FAR_SLOTS; slot++) begin
      if (match[slot]) begin
        found = {1'b1, FAR_BANK_W'(slot / FAR_WAYS), FAR_WAY_W'(slot % FAR_WAYS)};
      end
    end
    return found;
  endfunction

  // Coarse bucket of an offset
  function automatic logic [FAR_BKT_W-1:0] far_bucket(input logic [OFFSET_W-1:0] offset);
    return offset[OFFSET_W-1-:FAR_BKT_W];
  endfunction

endpackage
