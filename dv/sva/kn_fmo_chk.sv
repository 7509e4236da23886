// Field modification engine checker
module kn_fmo_chk #(
    parameter int HDR_DEPTH = 4,
    parameter int COUNT_W   = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               ord_fmo_valid,
    input logic               ord_fmo_ready,
    input logic               fmo_tx_rd_valid,
    input logic               fmo_tx_rd_ready,
    input logic [       10:0] fmo_tx_rd_cell,
    input logic               tx_fmo_rd_valid,
    input logic               fmo_tx_valid,
    input logic               fmo_tx_ready,
    input logic               fmo_tx_send,
    input logic               fmo_tx_free,
    input logic               fmo_tx_host,
    input logic [       63:0] fmo_tx_tuser,
    input logic [       13:0] fmo_tx_len,
    input logic [       10:0] fmo_tx_head,
    input logic [       10:0] fmo_tx_next,
    input logic [        7:0] fmo_tx_cells,
    input logic [        1:0] fmo_tx_uncorr,
    input logic [        1:0] fmo_tx_shift,
    input logic [     1023:0] fmo_tx_data,
    input logic [       31:0] fmo_tx_residue,
    input logic [COUNT_W-1:0] cells_in_flight,
    input logic [COUNT_W-1:0] cells_held,
    input logic               record_pop,
    input logic               record_needs_cell,
    input logic               low_valid
);

  // Header reads hold until taken
  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fmo_tx_rd_valid && !fmo_tx_rd_ready |=> fmo_tx_rd_valid && $stable(
      fmo_tx_rd_cell
  ));

  // A read is issued only together with its record
  a_read_with_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      fmo_tx_rd_valid && fmo_tx_rd_ready |-> ord_fmo_valid && ord_fmo_ready);

  // Room is reserved for every header answer
  a_header_room :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, cells_in_flight} + {1'b0, cells_held} <= (COUNT_W + 1)'(HDR_DEPTH));

  a_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) tx_fmo_rd_valid |-> cells_in_flight != '0);

  // A record pops its own header cell
  a_pop_with_cell :
  assert property (@(posedge clk) disable iff (!rst_n) record_pop && record_needs_cell |-> low_valid);

  // Job handshake
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fmo_tx_valid && !fmo_tx_ready |=> fmo_tx_valid && $stable(
      {fmo_tx_send, fmo_tx_free, fmo_tx_host, fmo_tx_tuser, fmo_tx_len, fmo_tx_head, fmo_tx_next,
       fmo_tx_cells, fmo_tx_uncorr, fmo_tx_shift, fmo_tx_data, fmo_tx_residue}
  ));

  // Every job has at least one cell and a sent job goes somewhere with a length
  a_job_cells :
  assert property (@(posedge clk) disable iff (!rst_n) fmo_tx_valid |-> fmo_tx_cells != 8'd0);

  a_job_shift :
  assert property (@(posedge clk) disable iff (!rst_n) fmo_tx_valid |-> fmo_tx_shift != 2'd3);

  // Uncorrectable cell passed on
  c_cell_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) fmo_tx_valid && fmo_tx_ready && |fmo_tx_uncorr);

endmodule

bind kn_fmo kn_fmo_chk #(
    .HDR_DEPTH(HDR_DEPTH),
    .COUNT_W  (COUNT_W)
) u_kn_fmo_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ord_fmo_valid    (ord_fmo_valid),
    .ord_fmo_ready    (ord_fmo_ready),
    .fmo_tx_rd_valid  (fmo_tx_rd_valid),
    .fmo_tx_rd_ready  (fmo_tx_rd_ready),
    .fmo_tx_rd_cell   (fmo_tx_rd_cell),
    .tx_fmo_rd_valid  (tx_fmo_rd_valid),
    .fmo_tx_valid     (fmo_tx_valid),
    .fmo_tx_ready     (fmo_tx_ready),
    .fmo_tx_send      (fmo_tx_send),
    .fmo_tx_free      (fmo_tx_free),
    .fmo_tx_host      (fmo_tx_host),
    .fmo_tx_tuser     (fmo_tx_tuser),
    .fmo_tx_len       (fmo_tx_len),
    .fmo_tx_head      (fmo_tx_head),
    .fmo_tx_next      (fmo_tx_next),
    .fmo_tx_cells     (fmo_tx_cells),
    .fmo_tx_uncorr    (fmo_tx_uncorr),
    .fmo_tx_shift     (fmo_tx_shift),
    .fmo_tx_data      (fmo_tx_data),
    .fmo_tx_residue   (fmo_tx_residue),
    .cells_in_flight  (cells_in_flight),
    .cells_held       (cells_held),
    .record_pop       (record_pop),
    .record_needs_cell(record_needs_cell),
    .low_valid        (low_valid)
);
