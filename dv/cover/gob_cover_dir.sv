// Cover points of the directory window

module gob_cover_dir (
    input logic clk,
    input logic rst_n,

    input logic req,
    input logic we,
    input logic ack,
    input logic refused
);

  covergroup cp26_dir_refused with function sample (logic hit);
    hit_cp: coverpoint hit {bins second_locate = {1'b1};}
  endgroup

  cp26_dir_refused cp26 = new();

  // Sample each refused write
  always @(posedge clk) begin
    if (rst_n && req && we && ack && refused) begin
      cp26.sample(1'b1);
    end
  end

endmodule
