// Packet buffer checker
module kn_pbuf_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        pbuf_rx_alloc_valid,
    input logic [10:0] pbuf_rx_alloc_cell,
    input logic        rx_pbuf_alloc_ready,
    input logic        rx_pbuf_wr_valid,
    input logic [10:0] rx_pbuf_wr_cell,
    input logic        rx_pbuf_free_valid,
    input logic        rx_pbuf_free_ready,
    input logic [10:0] rx_pbuf_free_head,
    input logic [ 7:0] rx_pbuf_free_cells,
    input logic        tx_pbuf_rd_valid,
    input logic        tx_pbuf_rd_ready,
    input logic [10:0] tx_pbuf_rd_cell,
    input logic        pbuf_tx_rd_valid,
    input logic        fex_pbuf_rd_valid,
    input logic        fex_pbuf_rd_ready,
    input logic [10:0] fex_pbuf_rd_cell,
    input logic        pbuf_fex_rd_valid,
    input logic        tx_pbuf_free_valid,
    input logic        tx_pbuf_free_ready,
    input logic [10:0] tx_pbuf_free_head,
    input logic [ 7:0] tx_pbuf_free_cells,
    input logic        pbuf_init_done,
    input logic [11:0] pbuf_free_count,
    input logic [11:0] lost_count,
    input logic        release_valid,
    input logic [10:0] release_cell,
    input logic        ram_write,
    input logic        ram_read,
    input logic        rx_write,
    input logic [10:0] rx_write_cell,
    input logic        fix_valid,
    input logic [10:0] fix_row,
    input logic [ 3:0] queue_valid,
    input logic [43:0] queue_row,
    input logic [11:0] list_count,
    input logic [ 7:0] corrected_pending,
    input logic [ 7:0] uncorrected_pending,
    input logic        age_pbuf_scrub_valid,
    input logic        age_pbuf_scrub_ready,
    input logic [11:0] age_pbuf_scrub_row,
    input logic        walk_read,
    input logic        list_read,
    input logic        link_wr_valid,
    input logic [10:0] link_wr_cell,
    input logic        push_valid,
    input logic [10:0] list_tail,
    input logic        walk_fix_valid,
    input logic [10:0] walk_fix_row,
    input logic        list_fix_valid,
    input logic [10:0] list_fix_row
);

  localparam int CELLS = 2048;

  // Requesters hold a refused request
  a_tx_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_pbuf_rd_valid && !tx_pbuf_rd_ready |=> tx_pbuf_rd_valid && $stable(
      tx_pbuf_rd_cell
  ));

  a_fex_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fex_pbuf_rd_valid && !fex_pbuf_rd_ready |=> fex_pbuf_rd_valid && $stable(
      fex_pbuf_rd_cell
  ));

  a_tx_free_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_pbuf_free_valid && !tx_pbuf_free_ready |=> tx_pbuf_free_valid && $stable(
      tx_pbuf_free_head
  ) && $stable(
      tx_pbuf_free_cells
  ));

  a_rx_free_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_pbuf_free_valid && !rx_pbuf_free_ready |=> rx_pbuf_free_valid && $stable(
      rx_pbuf_free_head
  ) && $stable(
      rx_pbuf_free_cells
  ));

  // Allocation buffer keeps its head cell until taken
  a_alloc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pbuf_rx_alloc_valid && !rx_pbuf_alloc_ready |=> pbuf_rx_alloc_valid && $stable(
      pbuf_rx_alloc_cell
  ));

  // Fixed read latency, answers only for accepted reads
  a_tx_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_pbuf_rd_valid && tx_pbuf_rd_ready |-> ##3 pbuf_tx_rd_valid);

  a_tx_answer_asked :
  assert property (@(posedge clk) disable iff (!rst_n) pbuf_tx_rd_valid |-> $past(
      tx_pbuf_rd_valid && tx_pbuf_rd_ready, 3
  ));

  a_fex_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      fex_pbuf_rd_valid && fex_pbuf_rd_ready |-> ##3 pbuf_fex_rd_valid);

  a_fex_answer_asked :
  assert property (@(posedge clk) disable iff (!rst_n) pbuf_fex_rd_valid |-> $past(
      fex_pbuf_rd_valid && fex_pbuf_rd_ready, 3
  ));

  a_transmit_first :
  assert property (@(posedge clk) disable iff (!rst_n) tx_pbuf_rd_valid |-> !fex_pbuf_rd_ready);

  // Writes win the array
  a_write_blocks_reads :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> !ram_read);

  a_receive_write_first :
  assert property (@(posedge clk) disable iff (!rst_n) rx_write |-> !tx_pbuf_rd_ready && !fex_pbuf_rd_ready);

  // Nothing is served before initialization ends
  a_quiet_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pbuf_init_done |-> !tx_pbuf_rd_ready && !fex_pbuf_rd_ready && !tx_pbuf_free_ready
      && !rx_pbuf_free_ready && !pbuf_rx_alloc_valid);

  // Cell ownership: no double allocation, no double free, nothing leaks
  logic [CELLS-1:0] owned;
  logic [     11:0] in_use;
  wire              alloc_fire = pbuf_rx_alloc_valid && rx_pbuf_alloc_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned  <= '0;
      in_use <= '0;
    end else begin
      if (alloc_fire) owned[pbuf_rx_alloc_cell] <= 1'b1;
      if (release_valid && pbuf_init_done) owned[release_cell] <= 1'b0;
      in_use <= in_use + 12'(alloc_fire) - 12'(release_valid && pbuf_init_done);
    end
  end

  a_alloc_free_cell :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> !owned[pbuf_rx_alloc_cell]);

  a_release_owned_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && pbuf_init_done |-> owned[release_cell]);

  a_cells_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      pbuf_init_done |-> 13'(in_use) + 13'(pbuf_free_count) + 13'(lost_count) == 13'(CELLS));

  a_write_owned_cell :
  assert property (@(posedge clk) disable iff (!rst_n) rx_pbuf_wr_valid |-> owned[rx_pbuf_wr_cell]
      || (alloc_fire && pbuf_rx_alloc_cell == rx_pbuf_wr_cell));

  a_list_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) list_count <= 12'(CELLS));

  // Every write of a row cancels its queued rewrite
  function automatic logic queued(input logic [3:0] valid, input logic [43:0] rows,
                                  input logic [10:0] row);
    queued = 1'b0;
    for (int slot = 0; slot < 4; slot++) begin
      if (valid[slot] && rows[slot*11+:11] == row) queued = 1'b1;
    end
  endfunction

  a_write_cancels_rewrite :
  assert property (@(posedge clk) disable iff (!rst_n) rx_write |=> !queued(
      queue_valid, queue_row, $past(rx_write_cell)
  ));

  a_write_cancels_fix :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_write && fix_valid && rx_write_cell == fix_row |=> !fix_valid);

  a_rewrite_rows_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(queue_valid[0] && queue_valid[1] && queue_row[0+:11] == queue_row[11+:11]));

  // Event counters never wrap
  a_pending_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) corrected_pending != 8'hFF && uncorrected_pending != 8'hFF);

  c_fix_write :
  cover property (@(posedge clk) disable iff (!rst_n) fix_valid && !rx_write);

  c_fix_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) rx_write && fix_valid && rx_write_cell == fix_row);

  // Scrub requests hold, and are taken only when the port is idle
  a_scrub_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_pbuf_scrub_valid && !age_pbuf_scrub_ready |=> age_pbuf_scrub_valid && $stable(
      age_pbuf_scrub_row
  ));

  a_scrub_cells_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_pbuf_scrub_ready && !age_pbuf_scrub_row[11] |-> !tx_pbuf_rd_valid && !fex_pbuf_rd_valid && !rx_write
      && !ram_write && pbuf_init_done);

  a_scrub_links_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      age_pbuf_scrub_ready && age_pbuf_scrub_row[11] |-> !walk_read && !list_read && pbuf_init_done);

  // Every write of a link row cancels its queued rewrite
  a_link_write_cancels_fix :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_wr_valid && walk_fix_valid && link_wr_cell == walk_fix_row |=> !walk_fix_valid);

  a_list_write_cancels_fix :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid && list_fix_valid && list_tail == list_fix_row |=> !list_fix_valid);

  c_walk_fix_write :
  cover property (@(posedge clk) disable iff (!rst_n) walk_fix_valid && !link_wr_valid);

  c_list_fix_write :
  cover property (@(posedge clk) disable iff (!rst_n) list_fix_valid && !push_valid);

endmodule

bind kn_pbuf kn_pbuf_chk u_kn_pbuf_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .pbuf_rx_alloc_valid(pbuf_rx_alloc_valid),
    .pbuf_rx_alloc_cell (pbuf_rx_alloc_cell),
    .rx_pbuf_alloc_ready(rx_pbuf_alloc_ready),
    .rx_pbuf_wr_valid   (rx_pbuf_wr_valid),
    .rx_pbuf_wr_cell    (rx_pbuf_wr_cell),
    .rx_pbuf_free_valid (rx_pbuf_free_valid),
    .rx_pbuf_free_ready (rx_pbuf_free_ready),
    .rx_pbuf_free_head  (rx_pbuf_free_head),
    .rx_pbuf_free_cells (rx_pbuf_free_cells),
    .tx_pbuf_rd_valid   (tx_pbuf_rd_valid),
    .tx_pbuf_rd_ready   (tx_pbuf_rd_ready),
    .tx_pbuf_rd_cell    (tx_pbuf_rd_cell),
    .pbuf_tx_rd_valid   (pbuf_tx_rd_valid),
    .fex_pbuf_rd_valid  (fex_pbuf_rd_valid),
    .fex_pbuf_rd_ready  (fex_pbuf_rd_ready),
    .fex_pbuf_rd_cell   (fex_pbuf_rd_cell),
    .pbuf_fex_rd_valid  (pbuf_fex_rd_valid),
    .tx_pbuf_free_valid (tx_pbuf_free_valid),
    .tx_pbuf_free_ready (tx_pbuf_free_ready),
    .tx_pbuf_free_head  (tx_pbuf_free_head),
    .tx_pbuf_free_cells (tx_pbuf_free_cells),
    .pbuf_init_done     (pbuf_init_done),
    .pbuf_free_count    (pbuf_free_count),
    .lost_count         (lost_count),
    .release_valid      (release_valid),
    .release_cell       (release_cell),
    .ram_write          (u_cells.ram_write),
    .ram_read           (u_cells.ram_read),
    .rx_write           (u_cells.write_valid),
    .rx_write_cell      (u_cells.write_cell),
    .fix_valid          (u_cells.fix_valid),
    .fix_row            (u_cells.fix_row),
    .queue_valid        (u_cells.queue_valid),
    .queue_row          (u_cells.queue_row),
    .list_count         (u_free.list_count),
    .corrected_pending  (u_err.corrected_pending),
    .uncorrected_pending(u_err.uncorrected_pending),
    .age_pbuf_scrub_valid(age_pbuf_scrub_valid),
    .age_pbuf_scrub_ready(age_pbuf_scrub_ready),
    .age_pbuf_scrub_row (age_pbuf_scrub_row),
    .walk_read          (u_free.walk_read),
    .list_read          (u_free.list_read),
    .link_wr_valid      (u_free.link_wr_valid),
    .link_wr_cell       (u_free.link_wr_cell),
    .push_valid         (u_free.push_valid),
    .list_tail          (u_free.list_tail),
    .walk_fix_valid     (u_free.walk_fix_valid),
    .walk_fix_row       (u_free.walk_fix_row),
    .list_fix_valid     (u_free.list_fix_valid),
    .list_fix_row       (u_free.list_fix_row)
);
