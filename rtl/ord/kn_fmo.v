// Field modification engine
module kn_fmo (
    clk,
    rst_n,
    ord_fmo_valid,
    ord_fmo_ready,
    ord_fmo_desc,
    ord_fmo_results,
    ord_fmo_result0,
    ord_fmo_result1,
    ord_fmo_edit,
    ord_fmo_hdr_info,
    ord_fmo_punt_reason,
    fmo_tx_rd_valid,
    fmo_tx_rd_ready,
    fmo_tx_rd_cell,
    tx_fmo_rd_valid,
    tx_fmo_rd_data,
    tx_fmo_rd_next,
    tx_fmo_rd_uncorr,
    fmo_tx_valid,
    fmo_tx_ready,
    fmo_tx_send,
    fmo_tx_free,
    fmo_tx_host,
    fmo_tx_tuser,
    fmo_tx_len,
    fmo_tx_head,
    fmo_tx_next,
    fmo_tx_cells,
    fmo_tx_uncorr,
    fmo_tx_seq,
    fmo_tx_shift,
    fmo_tx_data,
    fmo_tx_residue,
    cnt_event
);

  parameter integer HDR_DEPTH = 4;

  // The shared definitions serve every unit, so most of them are unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "kn_defs.vh"
  `include "kn_ord_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer EDIT_W = 16 * 32;
  localparam integer RECORD_W = KN_DESC_W + 2 + 32 + 32 + EDIT_W + 32 + 8 + 1;
  localparam integer HALF_W = KN_CELL_W / 2;
  localparam integer COUNT_W = $clog2(HDR_DEPTH) + 1;

  input wire clk;
  input wire rst_n;
  input wire ord_fmo_valid;
  output wire ord_fmo_ready;
  input wire [KN_DESC_W-1:0] ord_fmo_desc;
  input wire [1:0] ord_fmo_results;
  input wire [31:0] ord_fmo_result0;
  input wire [31:0] ord_fmo_result1;
  input wire [EDIT_W-1:0] ord_fmo_edit;
  input wire [31:0] ord_fmo_hdr_info;
  input wire [7:0] ord_fmo_punt_reason;
  output wire fmo_tx_rd_valid;
  input wire fmo_tx_rd_ready;
  output wire [KN_CELL_IDX_W-1:0] fmo_tx_rd_cell;
  input wire tx_fmo_rd_valid;
  input wire [KN_CELL_W-1:0] tx_fmo_rd_data;
  input wire [KN_CELL_IDX_W-1:0] tx_fmo_rd_next;
  input wire [1:0] tx_fmo_rd_uncorr;
  output wire fmo_tx_valid;
  input wire fmo_tx_ready;
  output wire fmo_tx_send;
  output wire fmo_tx_free;
  output wire fmo_tx_host;
  output wire [KN_TUSER_W-1:0] fmo_tx_tuser;
  output wire [KN_LEN_W-1:0] fmo_tx_len;
  output wire [KN_CELL_IDX_W-1:0] fmo_tx_head;
  output wire [KN_CELL_IDX_W-1:0] fmo_tx_next;
  output wire [7:0] fmo_tx_cells;
  output wire [1:0] fmo_tx_uncorr;
  output wire [KN_SEQ_W-1:0] fmo_tx_seq;
  output wire [1:0] fmo_tx_shift;
  output wire [KN_CELL_W-1:0] fmo_tx_data;
  output wire [31:0] fmo_tx_residue;
  output reg [KN_CNT_NUM-1:0] cnt_event;

  function sends;
    input [1:0] dest;
    sends = (dest == KN_DEST_MAC) || (dest == KN_DEST_HOST);
  endfunction

  // Decide whether the released packet needs its header cell
  wire incoming_punt = ord_fmo_punt_reason != 8'd0;
  wire incoming_needs_cell = incoming_punt | ((ord_fmo_results != 2'd0) & sends(
      ord_fmo_result0[KN_RES_DEST_LSB+:2]
  )) | (ord_fmo_results[1] & sends(
      ord_fmo_result1[KN_RES_DEST_LSB+:2]
  ));

  // Read the header cell with room reserved for its answer
  reg [COUNT_W-1:0] cells_in_flight;
  wire [COUNT_W-1:0] cells_held;
  wire record_in_ready;
  wire credit = cells_held + cells_in_flight < HDR_DEPTH[COUNT_W-1:0];
  wire cell_wait = incoming_needs_cell & ~(credit & fmo_tx_rd_ready);
  wire accept = ord_fmo_valid & record_in_ready & ~cell_wait;

  assign ord_fmo_ready   = record_in_ready & ~cell_wait;
  assign fmo_tx_rd_valid = ord_fmo_valid & incoming_needs_cell & record_in_ready & credit;
  assign fmo_tx_rd_cell  = ord_fmo_desc[KN_DESC_HEAD_LSB+:KN_CELL_IDX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells_in_flight <= {COUNT_W{1'b0}};
    end else if ((fmo_tx_rd_valid & fmo_tx_rd_ready) != tx_fmo_rd_valid) begin
      cells_in_flight <= tx_fmo_rd_valid ? cells_in_flight - 1'b1 : cells_in_flight + 1'b1;
    end
  end

  // Queue records and header cells
  wire record_needs_cell;
  wire [7:0] punt_reason;
  wire [31:0] hdr_info;
  wire [EDIT_W-1:0] edit;
  wire [31:0] result1;
  wire [31:0] result0;
  wire [1:0] results;
  wire [KN_DESC_W-1:0] desc;
  wire record_valid;
  wire [RECORD_W-1:0] record;
  wire record_pop;
  wire low_valid;
  wire high_valid;
  wire [HALF_W:0] low_half;
  wire [HALF_W+KN_CELL_IDX_W:0] high_half;
  wire [COUNT_W-1:0] record_count;
  wire [COUNT_W-1:0] high_count;
  wire low_in_ready;
  wire high_in_ready;

  kn_fifo #(
      .WIDTH  (RECORD_W),
      .DEPTH  (HDR_DEPTH),
      .USE_RAM(0)
  ) u_records (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(accept),
      .in_ready(record_in_ready),
      .in_data({
        incoming_needs_cell,
        ord_fmo_punt_reason,
        ord_fmo_hdr_info,
        ord_fmo_edit,
        ord_fmo_result1,
        ord_fmo_result0,
        ord_fmo_results,
        ord_fmo_desc
      }),
      .out_valid(record_valid),
      .out_ready(record_pop),
      .out_data(record),
      .count(record_count)
  );

  kn_fifo #(
      .WIDTH  (HALF_W + 1),
      .DEPTH  (HDR_DEPTH),
      .USE_RAM(0)
  ) u_low (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tx_fmo_rd_valid),
      .in_ready (low_in_ready),
      .in_data  ({tx_fmo_rd_uncorr[0], tx_fmo_rd_data[0+:HALF_W]}),
      .out_valid(low_valid),
      .out_ready(record_pop & record_needs_cell),
      .out_data (low_half),
      .count    (cells_held)
  );

  kn_fifo #(
      .WIDTH  (HALF_W + 1 + KN_CELL_IDX_W),
      .DEPTH  (HDR_DEPTH),
      .USE_RAM(0)
  ) u_high (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tx_fmo_rd_valid),
      .in_ready (high_in_ready),
      .in_data  ({tx_fmo_rd_next, tx_fmo_rd_uncorr[1], tx_fmo_rd_data[HALF_W+:HALF_W]}),
      .out_valid(high_valid),
      .out_ready(record_pop & record_needs_cell),
      .out_data (high_half),
      .count    (high_count)
  );

  // Unpack the oldest record
  assign {record_needs_cell, punt_reason, hdr_info, edit, result1, result0, results, desc} = record;

  wire [KN_LEN_W-1:0] frame_len = desc[KN_DESC_LEN_LSB+:KN_LEN_W];
  wire [KN_LEN_W:0] len_rounded = {1'b0, frame_len} + 15'd127;
  wire [7:0] frame_cells = len_rounded[14:7];
  wire hardware_punt = punt_reason != 8'd0;
  wire send_first = ~hardware_punt & (results != 2'd0) & sends(result0[KN_RES_DEST_LSB+:2]);
  wire send_second = ~hardware_punt & results[1] & sends(result1[KN_RES_DEST_LSB+:2]);
  wire two_jobs = send_first & send_second;

  // Step through the outputs of the oldest record
  reg second;
  wire edit_out_valid;
  wire advance = ~edit_out_valid | fmo_tx_ready;
  wire ready_to_issue = record_valid & (~record_needs_cell | (low_valid & high_valid));
  wire issue = advance & ready_to_issue;
  wire last_job = ~two_jobs | second;

  assign record_pop = issue & last_job;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second <= 1'b0;
    end else if (issue) begin
      second <= ~last_job;
    end
  end

  // Describe the job
  wire [31:0] job_result = (second | ~send_first) ? result1 : result0;
  wire job_send = hardware_punt | send_first | send_second;
  wire job_host = hardware_punt | (job_result[KN_RES_DEST_LSB+:2] == KN_DEST_HOST);
  wire [7:0] job_reason = hardware_punt ? punt_reason :
      {2'b00, job_result[KN_RES_REASON_LSB+:KN_RES_REASON_W]};
  wire [KN_TUSER_W-1:0] job_tuser;

  assign job_tuser[KN_TU_PORT_LSB+:KN_PORT_W] = job_host ? desc[KN_DESC_PORT_LSB+:KN_PORT_W] :
      {KN_PORT_W{1'b0}};
  assign job_tuser[KN_TU_ERROR] = 1'b0;
  assign job_tuser[KN_TU_REASON_LSB-1:KN_TU_ERROR+1] = 3'd0;
  assign job_tuser[KN_TU_REASON_LSB+:KN_TU_REASON_W] = job_host ? job_reason : 8'd0;
  assign job_tuser[KN_TU_TS_LSB+:KN_TS_W] = desc[KN_DESC_TS_LSB+:KN_TS_W];

  wire [KN_JOB_SIDE_W-1:0] job_side;

  assign job_side[KN_JOB_SEND] = job_send;
  assign job_side[KN_JOB_FREE] = last_job;
  assign job_side[KN_JOB_HOST] = job_host;
  assign job_side[KN_JOB_TUSER_LSB+:KN_TUSER_W] = job_tuser;
  assign job_side[KN_JOB_LEN_LSB+:KN_LEN_W] = frame_len;
  assign job_side[KN_JOB_HEAD_LSB+:KN_CELL_IDX_W] = desc[KN_DESC_HEAD_LSB+:KN_CELL_IDX_W];
  assign job_side[KN_JOB_NEXT_LSB+:KN_CELL_IDX_W] = high_half[HALF_W+1+:KN_CELL_IDX_W];
  assign job_side[KN_JOB_CELLS_LSB+:8] = frame_cells;
  assign job_side[KN_JOB_UNCORR_LSB+:2] = record_needs_cell ? {high_half[HALF_W], low_half[HALF_W]} :
      2'b00;
  assign job_side[KN_JOB_SEQ_LSB+:KN_SEQ_W] = desc[KN_DESC_SEQ_LSB+:KN_SEQ_W];

  // Edit the header
  wire [KN_JOB_SIDE_W-1:0] out_side;

  kn_fmo_edit #(
      .SIDE_W(KN_JOB_SIDE_W)
  ) u_edit (
      .clk        (clk),
      .rst_n      (rst_n),
      .advance    (advance),
      .in_valid   (issue),
      .in_side    (job_side),
      .in_len     (frame_len),
      .in_punt    (hardware_punt),
      .in_result  (job_result),
      .in_edit    (edit),
      .in_hdr_info(hdr_info),
      .in_cell    ({high_half[0+:HALF_W], low_half[0+:HALF_W]}),
      .out_valid  (edit_out_valid),
      .out_side   (out_side),
      .out_shift  (fmo_tx_shift),
      .out_data   (fmo_tx_data),
      .out_residue(fmo_tx_residue)
  );

  assign fmo_tx_valid = edit_out_valid;
  assign fmo_tx_send = out_side[KN_JOB_SEND];
  assign fmo_tx_free = out_side[KN_JOB_FREE];
  assign fmo_tx_host = out_side[KN_JOB_HOST];
  assign fmo_tx_tuser = out_side[KN_JOB_TUSER_LSB+:KN_TUSER_W];
  assign fmo_tx_len = out_side[KN_JOB_LEN_LSB+:KN_LEN_W];
  assign fmo_tx_head = out_side[KN_JOB_HEAD_LSB+:KN_CELL_IDX_W];
  assign fmo_tx_next = out_side[KN_JOB_NEXT_LSB+:KN_CELL_IDX_W];
  assign fmo_tx_cells = out_side[KN_JOB_CELLS_LSB+:8];
  assign fmo_tx_uncorr = out_side[KN_JOB_UNCORR_LSB+:2];
  assign fmo_tx_seq = out_side[KN_JOB_SEQ_LSB+:KN_SEQ_W];

  // Count packets that leave no output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_event <= {KN_CNT_NUM{1'b0}};
    end else begin
      cnt_event <= {KN_CNT_NUM{1'b0}};
      cnt_event[KN_CNT_OUT_DROPS] <= issue & ~job_send;
    end
  end

  wire unused_ok = ^{
    record_count,
    high_count,
    low_in_ready,
    high_in_ready,
    desc[KN_DESC_W-1:KN_DESC_SEQ_LSB+KN_SEQ_W],
    len_rounded[6:0]
  };

endmodule
