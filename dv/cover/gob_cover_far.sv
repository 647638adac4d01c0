// Cover points of the far store rows

module gob_cover_far
  import gob_pkg::*;
  import gob_far_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input gob_far_claim_t main_write,
    input logic           main_read,
    input far_row_t       main_rows [FAR_BANKS],
    input gob_far_claim_t eng_write
);

  localparam int unsigned NEAR_CYCLES = 4;

  logic                            run_valid;
  logic           [FAR_BANK_W-1:0] run_bank;
  far_row_t                        run_row;
  logic           [  FAR_WAYS-1:0] run_ways;
  int unsigned                     run_length;

  logic                            read_q;
  far_row_t                        read_rows_q  [FAR_BANKS];
  logic                            insert_valid;
  far_row_t                        insert_rows  [FAR_BANKS];
  int unsigned                     insert_age;
  gob_far_claim_t                  eng_last;
  int unsigned                     eng_age;

  covergroup cp27_far_row_four with function sample (logic hit);
    hit_cp: coverpoint hit {bins four_levels = {1'b1};}
  endgroup

  covergroup cp28_engine_meets_main with function sample (logic hit);
    hit_cp: coverpoint hit {bins one_row = {1'b1};}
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

  // Pair engine inserts with main inserts that read the same row
  // A main slot reads its candidate rows at S10 and writes at S11, so the rows read one cycle
  // before a main write of a valid entry are the rows of that insert.
  always @(posedge clk) begin
    if (!rst_n) begin
      read_q       <= 1'b0;
      insert_valid <= 1'b0;
      insert_age   <= 0;
      eng_last     <= '0;
      eng_age      <= 0;
    end else begin
      read_q      <= main_read;
      read_rows_q <= main_rows;
      insert_age  <= insert_age + 1;
      eng_age     <= eng_age + 1;
      if (read_q && main_write.valid && main_write.entry.valid) begin
        insert_valid <= 1'b1;
        insert_rows  <= read_rows_q;
        insert_age   <= 0;
        if (eng_last.valid && eng_age < NEAR_CYCLES
            && read_rows_q[eng_last.bank] == eng_last.row) begin
          cp28.sample(1'b1);
        end
      end
      if (eng_write.valid && eng_write.entry.valid) begin
        eng_last <= eng_write;
        eng_age  <= 0;
        if (insert_valid && insert_age < NEAR_CYCLES
            && insert_rows[eng_write.bank] == eng_write.row) begin
          cp28.sample(1'b1);
        end
      end
    end
  end

endmodule
