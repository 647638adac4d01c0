// Cover points of the far store rows

module gob_cover_far
  import gob_pkg::*;
  import gob_far_pkg::*;
(
  input logic           clk,
  input logic           rst_n,

  input gob_far_claim_t main_write,
  input gob_far_claim_t eng_write
);

  localparam int unsigned NEAR_CYCLES = 4;

  logic                  run_valid;
  logic [FAR_BANK_W-1:0] run_bank;
  far_row_t              run_row;
  logic [FAR_WAYS-1:0]   run_ways;
  int unsigned           run_length;

  gob_far_claim_t        main_last;
  gob_far_claim_t        eng_last;
  int unsigned           main_age;
  int unsigned           eng_age;

  covergroup cp27_far_row_four with function sample (logic hit);
    hit_cp: coverpoint hit {
      bins four_levels = {1'b1};
    }
  endgroup

  covergroup cp28_engine_meets_main with function sample (logic hit);
    hit_cp: coverpoint hit {
      bins one_row = {1'b1};
    }
  endgroup

  cp27_far_row_four      cp27 = new();
  cp28_engine_meets_main cp28 = new();

  // Follow back-to-back main writes of one row
  always @(posedge clk) begin
    if (!rst_n) begin
      run_valid  <= 1'b0;
      run_length <= 0;
    end else if (main_write.valid && run_valid && main_write.bank == run_bank
                 && main_write.row == run_row) begin
      run_length <= run_length + 1;
      run_ways   <= run_ways | main_write.mask;
      if (run_length + 1 >= FAR_WAYS && (run_ways | main_write.mask) == '1) begin
        cp27.sample(1'b1);
      end
    end else begin
      run_valid  <= main_write.valid;
      run_bank   <= main_write.bank;
      run_row    <= main_write.row;
      run_ways   <= main_write.mask;
      run_length <= 1;
    end
  end

  // Pair engine inserts with main inserts of the same row
  always @(posedge clk) begin
    if (!rst_n) begin
      main_last <= '0;
      eng_last  <= '0;
      main_age  <= 0;
      eng_age   <= 0;
    end else begin
      main_age <= main_age + 1;
      eng_age  <= eng_age + 1;
      if (main_write.valid && main_write.entry.valid) begin
        main_last <= main_write;
        main_age  <= 0;
        if (eng_last.valid && eng_age < NEAR_CYCLES && eng_last.bank == main_write.bank
            && eng_last.row == main_write.row) begin
          cp28.sample(1'b1);
        end
      end
      if (eng_write.valid && eng_write.entry.valid) begin
        eng_last <= eng_write;
        eng_age  <= 0;
        if (main_last.valid && main_age < NEAR_CYCLES && main_last.bank == eng_write.bank
            && main_last.row == eng_write.row) begin
          cp28.sample(1'b1);
        end
      end
    end
  end

endmodule
