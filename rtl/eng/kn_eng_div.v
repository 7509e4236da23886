// Engine iterative divider
module kn_eng_div (
    clk,
    rst_n,
    start,
    start_tid,
    op,
    dividend,
    divisor,
    release_result,
    busy,
    done,
    wake,
    owner,
    result
);

  `include "kn_defs.vh"
  `include "kn_eng_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [KN_TID_W-1:0] start_tid;
  input wire [ENG_OP_W-1:0] op;
  input wire [ENG_WORD_W-1:0] dividend;
  input wire [ENG_WORD_W-1:0] divisor;
  input wire release_result;
  output wire busy;
  output wire done;
  output wire wake;
  output reg [KN_TID_W-1:0] owner;
  output reg [ENG_WORD_W-1:0] result;

  localparam [2:0] DIV_IDLE = 3'd0;
  localparam [2:0] DIV_PREPARE = 3'd1;
  localparam [2:0] DIV_ITERATE = 3'd2;
  localparam [2:0] DIV_FINISH = 3'd3;
  localparam [2:0] DIV_DONE = 3'd4;

  reg  [ 2:0] state;
  reg  [ 4:0] count;
  reg         is_signed;
  reg         want_remainder;
  reg         negate_quotient;
  reg         negate_remainder;
  reg         by_zero;
  reg  [31:0] quotient;
  reg  [31:0] remainder;
  reg  [31:0] divisor_q;

  // Take one restoring step per cycle
  wire [32:0] shifted = {remainder, quotient[31]};
  wire [32:0] difference = shifted - {1'b0, divisor_q};
  wire        fits = ~difference[32];

  // Control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= DIV_IDLE;
      count <= 5'd0;
      owner <= 2'd0;
    end else begin
      case (state)
        DIV_IDLE: begin
          if (start) begin
            state <= DIV_PREPARE;
            owner <= start_tid;
          end
        end
        DIV_PREPARE: begin
          state <= DIV_ITERATE;
          count <= 5'd31;
        end
        DIV_ITERATE: begin
          count <= count - 5'd1;
          if (count == 5'd0) begin
            state <= DIV_FINISH;
          end
        end
        DIV_FINISH: state <= DIV_DONE;
        default: begin
          if (release_result) begin
            state <= DIV_IDLE;
          end
        end
      endcase
    end
  end

  // Datapath
  always @(posedge clk) begin
    case (state)
      DIV_IDLE: begin
        if (start) begin
          is_signed      <= ~op[0];
          want_remainder <= op[1];
          quotient       <= dividend;
          divisor_q      <= divisor;
        end
      end
      DIV_PREPARE: begin
        negate_quotient  <= is_signed & (quotient[31] ^ divisor_q[31]);
        negate_remainder <= is_signed & quotient[31];
        by_zero          <= divisor_q == 32'd0;
        remainder        <= 32'd0;
        if (is_signed & quotient[31]) begin
          quotient <= -quotient;
        end
        if (is_signed & divisor_q[31]) begin
          divisor_q <= -divisor_q;
        end
      end
      DIV_ITERATE: begin
        remainder <= fits ? difference[31:0] : shifted[31:0];
        quotient  <= {quotient[30:0], fits};
      end
      DIV_FINISH: begin
        if (want_remainder) begin
          result <= negate_remainder ? -remainder : remainder;
        end else if (by_zero) begin
          result <= 32'hFFFF_FFFF;
        end else begin
          result <= negate_quotient ? -quotient : quotient;
        end
      end
      default: ;
    endcase
  end

  assign busy = state != DIV_IDLE;
  assign done = state == DIV_DONE;

  // Wake the owner three cycles before the result, which is in time for its memory stage
  assign wake = (state == DIV_ITERATE) & (count == 5'd1);

endmodule
