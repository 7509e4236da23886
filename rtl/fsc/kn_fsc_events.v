// Cache event counters
module kn_fsc_events (
    clk,
    rst_n,
    hit,
    miss,
    corrected,
    uncorrected,
    cnt_event
);
  `include "kn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire hit;
  input wire miss;
  input wire [2:0] corrected;
  input wire [2:0] uncorrected;
  output reg [KN_CNT_NUM-1:0] cnt_event;

  reg [3:0] corrected_q;
  reg [3:0] uncorrected_q;
  wire [1:0] corrected_now = {1'b0, corrected[0]} + {1'b0, corrected[1]} + {1'b0, corrected[2]};
  wire [1:0] uncorrected_now = {1'b0, uncorrected[0]} + {1'b0, uncorrected[1]} +
      {1'b0, uncorrected[2]};

  // Spread events that meet in one cycle over the following cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_q   <= 4'd0;
      uncorrected_q <= 4'd0;
      cnt_event     <= {KN_CNT_NUM{1'b0}};
    end else begin
      corrected_q <= corrected_q + {2'b00, corrected_now} - {3'd0, corrected_q != 4'd0};
      uncorrected_q <= uncorrected_q + {2'b00, uncorrected_now} - {3'd0, uncorrected_q != 4'd0};
      cnt_event <= {KN_CNT_NUM{1'b0}};
      cnt_event[KN_CNT_CACHE_HITS] <= hit;
      cnt_event[KN_CNT_CACHE_MISSES] <= miss;
      cnt_event[KN_CNT_ECC_CORRECTED] <= corrected_q != 4'd0;
      cnt_event[KN_CNT_ECC_UNCORRECTED] <= uncorrected_q != 4'd0;
    end
  end
endmodule
