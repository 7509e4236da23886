// Flip-flop cell with asynchronous reset and set for Verilator

// Update the flop with a nonblocking assignment. Verilator evaluates the platform's
// table-based flop models in the same step as their loads, so a flop fed straight from another
// flop takes the new value instead of the old one.
module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);
  output reg QN;
  input wire D;
  input wire RESETN;
  input wire SETN;
  input wire CLK;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!RESETN) begin
      QN <= 1'b1;
    end else if (!SETN) begin
      QN <= 1'b0;
    end else begin
      QN <= ~D;
    end
  end

endmodule
