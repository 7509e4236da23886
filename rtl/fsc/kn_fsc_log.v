// Cache error log queue
module kn_fsc_log (
    clk,
    rst_n,
    report,
    report_ue,
    tag_set,
    tag_seq,
    scrub_set,
    line_index,
    line_seq,
    data_syndrome,
    stamp_syndrome,
    class_syndrome,
    busy,
    overflow,
    ev_valid,
    ev_code,
    ev_addr,
    ev_syndrome,
    ev_seq
);
  `include "kn_defs.vh"
  `include "kn_fsc_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [FS_LOG_SOURCES-1:0] report;
  input wire [FS_LOG_SOURCES-1:0] report_ue;
  input wire [KN_FSC_SET_W-1:0] tag_set;
  input wire [KN_SEQ_W-1:0] tag_seq;
  input wire [KN_FSC_SET_W-1:0] scrub_set;
  input wire [FS_LINE_INDEX_W-1:0] line_index;
  input wire [KN_SEQ_W-1:0] line_seq;
  input wire [FS_CHECK_W-1:0] data_syndrome;
  input wire [FS_CHECK_W-1:0] stamp_syndrome;
  input wire [FS_CHECK_W-1:0] class_syndrome;
  output wire busy;
  output wire overflow;
  output reg ev_valid;
  output reg [FS_EV_CODE_W-1:0] ev_code;
  output reg [FS_EV_WORD_W-1:0] ev_addr;
  output reg [FS_EV_WORD_W-1:0] ev_syndrome;
  output reg [KN_SEQ_W-1:0] ev_seq;

  localparam integer LINE_PAD_W = FS_EV_WORD_W - FS_LINE_INDEX_W;
  localparam integer SET_PAD_W = FS_EV_WORD_W - 1 - KN_FSC_SET_W;
  localparam integer SYNDROME_PAD_W = FS_EV_WORD_W - FS_CHECK_W;

  integer source;

  // One slot holds every report of one cycle
  reg [FS_LOG_SOURCES-1:0] left_q[0:FS_LOG_DEPTH-1];
  reg [FS_LOG_SOURCES-1:0] ue_q[0:FS_LOG_DEPTH-1];
  reg [KN_FSC_SET_W-1:0] tag_set_q[0:FS_LOG_DEPTH-1];
  reg [KN_SEQ_W-1:0] tag_seq_q[0:FS_LOG_DEPTH-1];
  reg [KN_FSC_SET_W-1:0] scrub_set_q[0:FS_LOG_DEPTH-1];
  reg [FS_LINE_INDEX_W-1:0] line_index_q[0:FS_LOG_DEPTH-1];
  reg [KN_SEQ_W-1:0] line_seq_q[0:FS_LOG_DEPTH-1];
  reg [FS_CHECK_W-1:0] data_syndrome_q[0:FS_LOG_DEPTH-1];
  reg [FS_CHECK_W-1:0] stamp_syndrome_q[0:FS_LOG_DEPTH-1];
  reg [FS_CHECK_W-1:0] class_syndrome_q[0:FS_LOG_DEPTH-1];
  reg [FS_LOG_PTR_W-1:0] head_q;
  reg [FS_LOG_PTR_W-1:0] tail_q;
  reg [FS_LOG_PTR_W:0] count_q;

  wire push = |report;
  wire empty = count_q == {(FS_LOG_PTR_W + 1) {1'b0}};
  wire full = count_q == FS_LOG_DEPTH[FS_LOG_PTR_W:0];

  // Pick the lowest report left in the oldest slot
  wire [FS_LOG_SOURCES-1:0] head_left = left_q[head_q];
  reg [FS_LOG_SOURCES-1:0] pick;
  reg picked;

  always @(*) begin
    pick   = {FS_LOG_SOURCES{1'b0}};
    picked = 1'b0;
    for (source = 0; source < FS_LOG_SOURCES; source = source + 1) begin
      if (head_left[source] && !picked) begin
        pick[source] = 1'b1;
        picked = 1'b1;
      end
    end
  end

  wire [FS_LOG_SOURCES-1:0] head_rest = head_left & ~pick;
  wire pop = !empty && head_rest == {FS_LOG_SOURCES{1'b0}};

  assign busy = !empty;
  assign overflow = push && full && !pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= {FS_LOG_PTR_W{1'b0}};
      tail_q  <= {FS_LOG_PTR_W{1'b0}};
      count_q <= {(FS_LOG_PTR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + {{FS_LOG_PTR_W{1'b0}}, push} - {{FS_LOG_PTR_W{1'b0}}, pop};
    end
  end

  // Fill the tail slot and retire the head slot's report. They are one slot only when the
  // queue is empty, and then nothing is retired.
  always @(posedge clk) begin
    if (!empty) begin
      left_q[head_q] <= head_rest;
    end
    if (push) begin
      left_q[tail_q]           <= report;
      ue_q[tail_q]             <= report_ue;
      tag_set_q[tail_q]        <= tag_set;
      tag_seq_q[tail_q]        <= tag_seq;
      scrub_set_q[tail_q]      <= scrub_set;
      line_index_q[tail_q]     <= line_index;
      line_seq_q[tail_q]       <= line_seq;
      data_syndrome_q[tail_q]  <= data_syndrome;
      stamp_syndrome_q[tail_q] <= stamp_syndrome;
      class_syndrome_q[tail_q] <= class_syndrome;
    end
  end

  // Drive one event a cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid <= 1'b0;
    end else begin
      ev_valid <= !empty;
    end
  end

  always @(posedge clk) begin
    ev_code <= |(pick & ue_q[head_q]) ? KN_EV_ECC_UNCORR : KN_EV_ECC_CORR;
    if (pick[FS_LOG_TAG] || pick[FS_LOG_SCRUB]) begin
      ev_addr     <= {1'b1, {SET_PAD_W{1'b0}}, pick[FS_LOG_TAG] ? tag_set_q[head_q] : scrub_set_q[head_q]};
      ev_syndrome <= {FS_EV_WORD_W{1'b0}};
      ev_seq      <= pick[FS_LOG_TAG] ? tag_seq_q[head_q] : {KN_SEQ_W{1'b0}};
    end else begin
      ev_addr <= {{LINE_PAD_W{1'b0}}, line_index_q[head_q]};
      ev_seq  <= line_seq_q[head_q];
      if (pick[FS_LOG_DATA]) begin
        ev_syndrome <= {{SYNDROME_PAD_W{1'b0}}, data_syndrome_q[head_q]};
      end else if (pick[FS_LOG_STAMP]) begin
        ev_syndrome <= {{SYNDROME_PAD_W{1'b0}}, stamp_syndrome_q[head_q]};
      end else begin
        ev_syndrome <= {{SYNDROME_PAD_W{1'b0}}, class_syndrome_q[head_q]};
      end
    end
  end

endmodule
