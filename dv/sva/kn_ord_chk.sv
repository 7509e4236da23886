// Reorder buffer checker
module kn_ord_chk #(
    parameter int SEQ_W   = 9,
    parameter int DESC_W  = 103,
    parameter int SEQ_LSB = 77,
    parameter int EDIT_W  = 512
) (
    input logic              clk,
    input logic              rst_n,
    input logic              dsp_ord_valid,
    input logic [ SEQ_W-1:0] dsp_ord_seq,
    input logic [      31:0] dsp_ord_result0,
    input logic              ord_rx_release,
    input logic              ord_fmo_valid,
    input logic              ord_fmo_ready,
    input logic [DESC_W-1:0] ord_fmo_desc,
    input logic [       1:0] ord_fmo_results,
    input logic [      31:0] ord_fmo_result0,
    input logic [      31:0] ord_fmo_result1,
    input logic [EDIT_W-1:0] ord_fmo_edit,
    input logic [      31:0] ord_fmo_hdr_info,
    input logic [       7:0] ord_fmo_punt_reason
);

  localparam int SLOTS = 1 << SEQ_W;

  // Shadow of the slots that hold a record not yet released
  logic [SLOTS-1:0] written;
  logic [SEQ_W-1:0] release_seq;
  logic [SEQ_W-1:0] out_seq;
  logic [      1:0] wait_cycles;
  logic             out_fire;
  logic             head_written;
  logic [     31:0] written_result0  [SLOTS];
  logic [     31:0] released_result0 [    $];
  logic [     31:0] expected_result0;

  // Keep released data apart, because a slot can be written again before its record leaves
  assign expected_result0 = released_result0.size() != 0 ? released_result0[0] : 32'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_result0.delete();
    end else begin
      if (out_fire && released_result0.size() != 0) void'(released_result0.pop_front());
      if (ord_rx_release) released_result0.push_back(written_result0[release_seq]);
    end
  end

  assign out_fire = ord_fmo_valid && ord_fmo_ready;
  assign head_written = written[release_seq];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
      release_seq <= '0;
      out_seq <= '0;
      wait_cycles <= '0;
    end else begin
      if (dsp_ord_valid) begin
        written[dsp_ord_seq] <= 1'b1;
        written_result0[dsp_ord_seq] <= dsp_ord_result0;
      end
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

  // A record only goes to a slot that is free
  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) dsp_ord_valid |-> !written[dsp_ord_seq]);

  // Every release is of the next slot in order and that slot was written
  a_release_written :
  assert property (@(posedge clk) disable iff (!rst_n) ord_rx_release |-> head_written);

  // Records leave in sequence order
  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire |-> ord_fmo_desc[SEQ_LSB+:SEQ_W] == out_seq);

  // Each record leaves with the data written to its slot
  a_out_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire |-> ord_fmo_result0 == expected_result0);

  // Nothing leaves before its release
  a_out_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> out_seq != release_seq);

  // A written head slot is released within two qualifying cycles
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cycles <= 2'd2);

  // Output handshake
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ord_fmo_valid && !ord_fmo_ready |=> ord_fmo_valid && $stable(
      {ord_fmo_desc, ord_fmo_results, ord_fmo_result0, ord_fmo_result1, ord_fmo_edit,
       ord_fmo_hdr_info, ord_fmo_punt_reason}
  ));

endmodule

bind kn_ord kn_ord_chk #(
    .SEQ_W  (SEQ_W),
    .DESC_W (KN_DESC_W),
    .SEQ_LSB(KN_DESC_SEQ_LSB)
) u_kn_ord_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .dsp_ord_valid      (dsp_ord_valid),
    .dsp_ord_seq        (dsp_ord_seq),
    .dsp_ord_result0    (dsp_ord_result0),
    .ord_rx_release     (ord_rx_release),
    .ord_fmo_valid      (ord_fmo_valid),
    .ord_fmo_ready      (ord_fmo_ready),
    .ord_fmo_desc       (ord_fmo_desc),
    .ord_fmo_results    (ord_fmo_results),
    .ord_fmo_result0    (ord_fmo_result0),
    .ord_fmo_result1    (ord_fmo_result1),
    .ord_fmo_edit       (ord_fmo_edit),
    .ord_fmo_hdr_info   (ord_fmo_hdr_info),
    .ord_fmo_punt_reason(ord_fmo_punt_reason)
);
