// FIFO checker
module kn_fifo_chk #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 16,
    parameter COUNT_W = $clog2(DEPTH) + 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Occupancy
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) count == COUNT_W'(DEPTH) |-> !in_ready);

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !out_valid);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count
  ) + COUNT_W'($past(
      push
  )) - COUNT_W'($past(
      pop
  )));

  // Output handshake
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

endmodule
