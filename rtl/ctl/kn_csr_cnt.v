// Event counters
module kn_csr_cnt #(
    parameter SOURCES = 12
) (
    clk,
    rst_n,
    events,
    counters
);

  `include "kn_defs.vh"
  `include "kn_ctl_defs.vh"

  localparam integer SUM_W = $clog2(SOURCES + 1);

  input wire clk;
  input wire rst_n;
  input wire [SOURCES*KN_CNT_NUM-1:0] events;
  output wire [KN_CNT_NUM*KN_CNT_W-1:0] counters;

  // Register the events of every source
  reg [SOURCES*KN_CNT_NUM-1:0] events_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= {(SOURCES * KN_CNT_NUM) {1'b0}};
    end else begin
      events_q <= events;
    end
  end

  // Add the events of one counter in a stage of their own, then add the sum to the count,
  // so the 32-bit add has a whole cycle
  genvar counter_index;
  generate
    for (
        counter_index = 0; counter_index < KN_CNT_NUM; counter_index = counter_index + 1
    ) begin : g_counter
      reg [SUM_W-1:0] sum;
      reg [SUM_W-1:0] sum_q;
      reg [KN_CNT_W-1:0] count;
      integer source;

      always @(*) begin
        sum = {SUM_W{1'b0}};
        for (source = 0; source < SOURCES; source = source + 1) begin
          sum = sum + {{(SUM_W - 1) {1'b0}}, events_q[source*KN_CNT_NUM+counter_index]};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sum_q <= {SUM_W{1'b0}};
          count <= {KN_CNT_W{1'b0}};
        end else begin
          sum_q <= sum;
          count <= count + {{(KN_CNT_W - SUM_W) {1'b0}}, sum_q};
        end
      end

      assign counters[counter_index*KN_CNT_W+:KN_CNT_W] = count;
    end
  endgenerate

endmodule
