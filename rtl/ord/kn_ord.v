// Reorder buffer
module kn_ord (
    clk,
    rst_n,
    dsp_ord_valid,
    dsp_ord_seq,
    dsp_ord_desc,
    dsp_ord_results,
    dsp_ord_result0,
    dsp_ord_result1,
    dsp_ord_edit,
    dsp_ord_hdr_info,
    dsp_ord_punt_reason,
    ord_rx_release,
    ord_fmo_valid,
    ord_fmo_ready,
    ord_fmo_desc,
    ord_fmo_results,
    ord_fmo_result0,
    ord_fmo_result1,
    ord_fmo_edit,
    ord_fmo_hdr_info,
    ord_fmo_punt_reason,
    ord_idle,
    ord_free_slots
);

  parameter integer SEQ_W = 9;

  // The shared definitions serve every unit, so most of them are unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "kn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS = 1 << SEQ_W;
  localparam integer EDIT_W = 16 * 32;
  localparam integer RECORD_W = KN_DESC_W + 2 + 32 + 32 + EDIT_W + 32 + 8;

  input wire clk;
  input wire rst_n;
  input wire dsp_ord_valid;
  input wire [SEQ_W-1:0] dsp_ord_seq;
  input wire [KN_DESC_W-1:0] dsp_ord_desc;
  input wire [1:0] dsp_ord_results;
  input wire [31:0] dsp_ord_result0;
  input wire [31:0] dsp_ord_result1;
  input wire [EDIT_W-1:0] dsp_ord_edit;
  input wire [31:0] dsp_ord_hdr_info;
  input wire [7:0] dsp_ord_punt_reason;
  output reg ord_rx_release;
  output wire ord_fmo_valid;
  input wire ord_fmo_ready;
  output wire [KN_DESC_W-1:0] ord_fmo_desc;
  output wire [1:0] ord_fmo_results;
  output wire [31:0] ord_fmo_result0;
  output wire [31:0] ord_fmo_result1;
  output wire [EDIT_W-1:0] ord_fmo_edit;
  output wire [31:0] ord_fmo_hdr_info;
  output wire [7:0] ord_fmo_punt_reason;
  output reg ord_idle;
  output reg [SEQ_W:0] ord_free_slots;

  reg [SLOTS-1:0] slot_valid;
  reg [SEQ_W-1:0] head_seq;
  reg read_pending;
  wire [1:0] out_count;
  wire out_in_ready;
  wire [RECORD_W-1:0] write_record;
  wire [RECORD_W-1:0] read_record;
  wire [RECORD_W-1:0] out_record;

  // Pack the retire record
  assign write_record = {
    dsp_ord_punt_reason,
    dsp_ord_hdr_info,
    dsp_ord_edit,
    dsp_ord_result1,
    dsp_ord_result0,
    dsp_ord_results,
    dsp_ord_desc
  };

  // Share the RAM port
  // Retire never waits, so a write takes the port and the head read tries again next cycle.
  wire head_ready = slot_valid[head_seq];
  wire room = {1'b0, out_count} + {2'b00, read_pending} < 3'd2;
  wire issue = head_ready & room & ~dsp_ord_valid;

  kn_ram_sp #(
      .WIDTH(RECORD_W),
      .DEPTH(SLOTS)
  ) u_slots (
      .clk    (clk),
      .rd_en  (issue),
      .wr_en  (dsp_ord_valid),
      .addr   (dsp_ord_valid ? dsp_ord_seq : head_seq),
      .wr_data(write_record),
      .rd_data(read_record)
  );

  // Track slot state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= {SLOTS{1'b0}};
      head_seq <= {SEQ_W{1'b0}};
      read_pending <= 1'b0;
      ord_rx_release <= 1'b0;
    end else begin
      if (dsp_ord_valid) begin
        slot_valid[dsp_ord_seq] <= 1'b1;
      end
      if (issue) begin
        slot_valid[head_seq] <= 1'b0;
        head_seq <= head_seq + 1'b1;
      end
      read_pending   <= issue;
      ord_rx_release <= issue;
    end
  end

  // Report an empty buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_idle <= 1'b1;
    end else begin
      ord_idle <= ~(|slot_valid) & ~read_pending & (out_count == 2'd0) & ~dsp_ord_valid;
    end
  end

  // Count the slots written and not yet released
  reg [SEQ_W:0] held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= {(SEQ_W + 1) {1'b0}};
      ord_free_slots <= SLOTS[SEQ_W:0];
    end else begin
      held <= held + {{SEQ_W{1'b0}}, dsp_ord_valid} - {{SEQ_W{1'b0}}, issue};
      ord_free_slots <= SLOTS[SEQ_W:0] - held;
    end
  end

  // Hold released records for the editor
  kn_fifo #(
      .WIDTH  (RECORD_W),
      .DEPTH  (2),
      .USE_RAM(0)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending),
      .in_ready (out_in_ready),
      .in_data  (read_record),
      .out_valid(ord_fmo_valid),
      .out_ready(ord_fmo_ready),
      .out_data (out_record),
      .count    (out_count)
  );

  assign {
    ord_fmo_punt_reason,
    ord_fmo_hdr_info,
    ord_fmo_edit,
    ord_fmo_result1,
    ord_fmo_result0,
    ord_fmo_results,
    ord_fmo_desc
  } = out_record;

  wire unused_ok = out_in_ready;

endmodule
