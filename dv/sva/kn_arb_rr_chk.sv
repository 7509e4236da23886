// Round-robin arbiter checker
module kn_arb_rr_chk #(
    parameter N       = 16,
    parameter INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [      N-1:0] req,
    input logic               advance,
    input logic [      N-1:0] grant,
    input logic [INDEX_W-1:0] grant_index
);

  // Grant shape
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_only_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) req != '0 |-> grant != '0);

  a_index :
  assert property (@(posedge clk) disable iff (!rst_n) grant != '0 |-> grant[grant_index]);

  // Count accepted grants that pass over each held request
  genvar requester;
  generate
    for (requester = 0; requester < N; requester++) begin : g_fair
      logic [$clog2(N+1)-1:0] passed_over;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          passed_over <= '0;
        end else if (!req[requester] || (advance && grant[requester])) begin
          passed_over <= '0;
        end else if (advance && grant != '0) begin
          passed_over <= passed_over + 1'b1;
        end
      end

      a_fair :
      assert property (@(posedge clk) disable iff (!rst_n) passed_over < N);
    end
  endgenerate

endmodule
