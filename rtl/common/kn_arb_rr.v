// Round-robin arbiter
module kn_arb_rr #(
    parameter N       = 16,
    parameter INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [      N-1:0] req,
    input  wire               advance,
    output wire [      N-1:0] grant,
    output wire [INDEX_W-1:0] grant_index
);

  // Set every bit at or above the lowest set bit, in log2(N) OR levels
  function [N-1:0] fill_up;
    input [N-1:0] value;
    integer shift;
    begin
      fill_up = value;
      for (shift = 1; shift < N; shift = shift * 2) begin
        fill_up = fill_up | (fill_up << shift);
      end
    end
  endfunction

  reg  [N-1:0] mask_q;
  wire [N-1:0] masked_req = req & mask_q;
  wire [N-1:0] masked_grant = masked_req & ~(fill_up(masked_req) << 1);
  wire [N-1:0] plain_grant = req & ~(fill_up(req) << 1);
  genvar index_bit;

  assign grant = (|masked_req) ? masked_grant : plain_grant;

  // Encode the grant
  generate
    for (index_bit = 0; index_bit < INDEX_W; index_bit = index_bit + 1) begin : g_index
      wire [N-1:0] select;
      genvar position;
      for (position = 0; position < N; position = position + 1) begin : g_position
        assign select[position] = ((position >> index_bit) & 1) == 1;
      end
      assign grant_index[index_bit] = |(grant & select);
    end
  endgenerate

  // Move priority past the winner once it is accepted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= {N{1'b1}};
    end else if (advance && (|req)) begin
      mask_q <= fill_up(grant) << 1;
    end
  end

endmodule
