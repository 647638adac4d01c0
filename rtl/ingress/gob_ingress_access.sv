// Register access to one ingress RAM

module gob_ingress_access #(
    parameter int unsigned STEAL_AFTER = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic enable,
    input  logic write_wait,
    input  logic req,
    input  logic we,
    output logic ack,

    output logic write_go,
    output logic re2,
    input  logic gnt2,
    output logic steal,
    input  logic steal_taken
);

  localparam int unsigned TRY_W = $clog2(STEAL_AFTER + 1);

  typedef enum logic [2:0] {
    ACC_IDLE,
    ACC_READ,
    ACC_WAIT,
    ACC_DATA,
    ACC_WACK
  } gob_acc_state_e;

  gob_acc_state_e state_q;
  logic [TRY_W-1:0] tries_q;
  logic start;

  // Start a write at once unless told to wait, a read on the second port
  assign start    = enable && req && !(we && write_wait);
  assign write_go = (state_q == ACC_IDLE) && start && we;
  assign re2      = (state_q == ACC_READ);
  assign ack      = (state_q == ACC_DATA) || (state_q == ACC_WACK);
  assign steal    = (state_q == ACC_READ) && (tries_q == TRY_W'(STEAL_AFTER));

  // Step the access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ACC_IDLE;
    end else begin
      case (state_q)
        ACC_IDLE: begin
          if (start) begin
            state_q <= we ? ACC_WACK : ACC_READ;
          end
        end
        ACC_READ: begin
          if (gnt2) begin
            state_q <= ACC_WAIT;
          end
        end
        ACC_WAIT: state_q <= ACC_DATA;
        ACC_DATA: state_q <= ACC_IDLE;
        ACC_WACK: state_q <= ACC_IDLE;
        default:  state_q <= ACC_IDLE;
      endcase
    end
  end

  // Count refused grants, start again once a free cycle is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tries_q <= '0;
    end else if (state_q != ACC_READ || gnt2 || steal_taken) begin
      tries_q <= '0;
    end else if (tries_q != TRY_W'(STEAL_AFTER)) begin
      tries_q <= tries_q + 1'b1;
    end
  end

endmodule
