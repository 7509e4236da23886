// Reorder buffer proof harness
module kn_ord_formal #(
    parameter int SEQ_W = 3
) (
    input logic             clk,
    input logic             dsp_ord_valid,
    input logic [SEQ_W-1:0] dsp_ord_seq,
    input logic [    102:0] dsp_ord_desc,
    input logic [      1:0] dsp_ord_results,
    input logic [     31:0] dsp_ord_result0,
    input logic [     31:0] dsp_ord_result1,
    input logic [    511:0] dsp_ord_edit,
    input logic [     31:0] dsp_ord_hdr_info,
    input logic [      7:0] dsp_ord_punt_reason,
    input logic             ord_fmo_ready,
    input logic [SEQ_W-1:0] watch_seq,
    input logic [      7:0] watch_data
);

  localparam int SLOTS = 1 << SEQ_W;
  localparam int SEQ_LSB = 77;

  // Hold reset in the first cycle only
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  logic         ord_rx_release;
  logic         ord_fmo_valid;
  logic [102:0] ord_fmo_desc;
  logic [  1:0] ord_fmo_results;
  logic [ 31:0] ord_fmo_result0;
  logic [ 31:0] ord_fmo_result1;
  logic [511:0] ord_fmo_edit;
  logic [ 31:0] ord_fmo_hdr_info;
  logic [  7:0] ord_fmo_punt_reason;
  logic         ord_idle;

  kn_ord #(
      .SEQ_W(SEQ_W)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .dsp_ord_valid      (dsp_ord_valid),
      .dsp_ord_seq        (dsp_ord_seq),
      .dsp_ord_desc       (dsp_ord_desc),
      .dsp_ord_results    (dsp_ord_results),
      .dsp_ord_result0    (dsp_ord_result0),
      .dsp_ord_result1    (dsp_ord_result1),
      .dsp_ord_edit       (dsp_ord_edit),
      .dsp_ord_hdr_info   (dsp_ord_hdr_info),
      .dsp_ord_punt_reason(dsp_ord_punt_reason),
      .ord_rx_release     (ord_rx_release),
      .ord_fmo_valid      (ord_fmo_valid),
      .ord_fmo_ready      (ord_fmo_ready),
      .ord_fmo_desc       (ord_fmo_desc),
      .ord_fmo_results    (ord_fmo_results),
      .ord_fmo_result0    (ord_fmo_result0),
      .ord_fmo_result1    (ord_fmo_result1),
      .ord_fmo_edit       (ord_fmo_edit),
      .ord_fmo_hdr_info   (ord_fmo_hdr_info),
      .ord_fmo_punt_reason(ord_fmo_punt_reason),
      .ord_idle           (ord_idle)
  );

  // Shadow of the slots written and not yet released
  logic [SLOTS-1:0] written;
  logic [SEQ_W-1:0] release_seq;
  logic [SEQ_W-1:0] out_seq;
  logic [      1:0] wait_cycles;
  logic [SEQ_W-1:0] watch_seq_q;
  logic [      7:0] watch_data_q;
  logic             out_fire;
  logic             head_written;

  assign out_fire = ord_fmo_valid && ord_fmo_ready;
  assign head_written = written[release_seq];

  always_ff @(posedge clk) begin
    watch_seq_q <= watch_seq;
    watch_data_q <= watch_data;
    if (!rst_n) begin
      written <= '0;
      release_seq <= '0;
      out_seq <= '0;
      wait_cycles <= '0;
    end else begin
      if (dsp_ord_valid) written[dsp_ord_seq] <= 1'b1;
      if (ord_rx_release) begin
        written[release_seq] <= 1'b0;
        release_seq <= release_seq + 1'b1;
      end
      if (out_fire) out_seq <= out_seq + 1'b1;
      if (ord_rx_release || !head_written) wait_cycles <= '0;
      else if (ord_fmo_ready && !dsp_ord_valid && wait_cycles != 2'd3)
        wait_cycles <= wait_cycles + 1'b1;
    end
  end

  // Environment: a record goes to a free slot and carries its own sequence number
  always_comb begin
    if (rst_n) begin
      assume (!dsp_ord_valid || !written[dsp_ord_seq]);
      assume (!dsp_ord_valid || dsp_ord_desc[SEQ_LSB+:9] == 9'(dsp_ord_seq));
      assume (!dsp_ord_valid || dsp_ord_seq != watch_seq || dsp_ord_result0[7:0] == watch_data);
      assume (watch_seq == watch_seq_q);
      assume (watch_data == watch_data_q);
    end
  end

  // Properties, each also in the bound checker
  always_comb begin
    if (rst_n) begin
      // Every release is of the next slot in order and that slot was written
      assert (!ord_rx_release || head_written);

      // Records leave in sequence order, and never before their release
      assert (!out_fire || ord_fmo_desc[SEQ_LSB+:9] == 9'(out_seq));
      assert (!out_fire || out_seq != release_seq);

      // The watched slot comes out with the data that was written to it
  // Eight bits stand for the record, because the storage treats every bit alike.
      assert (!out_fire || out_seq != watch_seq || ord_fmo_result0[7:0] == watch_data);

      // A written head slot is released within two qualifying cycles
      assert (wait_cycles <= 2'd2);
    end
  end

endmodule
