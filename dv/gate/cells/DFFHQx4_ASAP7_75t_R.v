// Flip-flop cell for Verilator
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input wire D;
  input wire CLK;

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
