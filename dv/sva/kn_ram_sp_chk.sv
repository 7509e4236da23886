// One-port RAM checker
module kn_ram_sp_chk #(
    parameter DEPTH  = 64,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              rd_en,
    input logic              wr_en,
    input logic [ADDR_W-1:0] addr
);

  a_one_access :
  assert property (@(posedge clk) !(rd_en && wr_en));

  a_addr_range :
  assert property (@(posedge clk) rd_en || wr_en |-> 32'(addr) < DEPTH);

endmodule
