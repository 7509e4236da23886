// Cache event counters
module kn_fsc_events #(
    parameter SOURCES   = 4,
    parameter BACKLOG_W = 6,
    parameter THROTTLE  = 32
) (
    clk,
    rst_n,
    hit,
    miss,
    corrected,
    uncorrected,
    cnt_event,
    throttle,
    overflow
);
  `include "kn_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire hit;
  input wire miss;
  input wire [SOURCES-1:0] corrected;
  input wire [SOURCES-1:0] uncorrected;
  output reg [KN_CNT_NUM-1:0] cnt_event;
  output wire throttle;
  output wire overflow;

  reg [BACKLOG_W-1:0] corrected_q;
  reg [BACKLOG_W-1:0] uncorrected_q;
  reg [BACKLOG_W:0] corrected_next;
  reg [BACKLOG_W:0] uncorrected_next;
  integer source;

  // Add this cycle's reports and take one out
  always @(*) begin
    corrected_next   = {1'b0, corrected_q} - {{BACKLOG_W{1'b0}}, corrected_q != {BACKLOG_W{1'b0}}};
    uncorrected_next = {1'b0, uncorrected_q} -
        {{BACKLOG_W{1'b0}}, uncorrected_q != {BACKLOG_W{1'b0}}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      corrected_next   = corrected_next + {{BACKLOG_W{1'b0}}, corrected[source]};
      uncorrected_next = uncorrected_next + {{BACKLOG_W{1'b0}}, uncorrected[source]};
    end
  end

  // Stop new reads while a backlog is deep, so that the reads in flight always fit
  assign throttle = corrected_q >= THROTTLE[BACKLOG_W-1:0] || uncorrected_q >= THROTTLE[BACKLOG_W-1:0];
  assign overflow = corrected_next[BACKLOG_W] || uncorrected_next[BACKLOG_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_q   <= {BACKLOG_W{1'b0}};
      uncorrected_q <= {BACKLOG_W{1'b0}};
      cnt_event     <= {KN_CNT_NUM{1'b0}};
    end else begin
      corrected_q <= corrected_next[BACKLOG_W-1:0];
      uncorrected_q <= uncorrected_next[BACKLOG_W-1:0];
      cnt_event <= {KN_CNT_NUM{1'b0}};
      cnt_event[KN_CNT_CACHE_HITS] <= hit;
      cnt_event[KN_CNT_CACHE_MISSES] <= miss;
      cnt_event[KN_CNT_ECC_CORRECTED] <= corrected_q != {BACKLOG_W{1'b0}};
      cnt_event[KN_CNT_ECC_UNCORRECTED] <= uncorrected_q != {BACKLOG_W{1'b0}};
    end
  end
endmodule
