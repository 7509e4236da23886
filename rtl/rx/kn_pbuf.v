// Packet buffer
module kn_pbuf (
    clk,
    rst_n,
    rx_pbuf_wr_valid,
    rx_pbuf_wr_cell,
    rx_pbuf_wr_data,
    rx_pbuf_wr_next,
    pbuf_rx_alloc_valid,
    pbuf_rx_alloc_cell,
    rx_pbuf_alloc_ready,
    rx_pbuf_free_valid,
    rx_pbuf_free_ready,
    rx_pbuf_free_head,
    rx_pbuf_free_cells,
    tx_pbuf_rd_valid,
    tx_pbuf_rd_ready,
    tx_pbuf_rd_cell,
    pbuf_tx_rd_valid,
    pbuf_tx_rd_data,
    pbuf_tx_rd_next,
    pbuf_tx_rd_uncorr,
    fex_pbuf_rd_valid,
    fex_pbuf_rd_ready,
    fex_pbuf_rd_cell,
    pbuf_fex_rd_valid,
    pbuf_fex_rd_data,
    pbuf_fex_rd_next,
    pbuf_fex_rd_uncorr,
    tx_pbuf_free_valid,
    tx_pbuf_free_ready,
    tx_pbuf_free_head,
    tx_pbuf_free_cells,
    age_pbuf_scrub_valid,
    age_pbuf_scrub_ready,
    age_pbuf_scrub_row,
    pbuf_init_done,
    pbuf_free_count,
    pbuf_err_valid,
    pbuf_err_code,
    pbuf_err_row,
    pbuf_err_syndrome,
    cnt_event
);

  // The shared definitions serve every unit, so most of them are unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "kn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer FREE_CELLS_W = 8;
  localparam integer HALVES = 2;
  localparam integer EV_CODE_W = 5;
  localparam integer SYNDROME_W = 32;

  input wire clk;
  input wire rst_n;
  input wire rx_pbuf_wr_valid;
  input wire [KN_CELL_IDX_W-1:0] rx_pbuf_wr_cell;
  input wire [KN_CELL_W-1:0] rx_pbuf_wr_data;
  input wire [KN_CELL_IDX_W-1:0] rx_pbuf_wr_next;
  output wire pbuf_rx_alloc_valid;
  output wire [KN_CELL_IDX_W-1:0] pbuf_rx_alloc_cell;
  input wire rx_pbuf_alloc_ready;
  input wire rx_pbuf_free_valid;
  output wire rx_pbuf_free_ready;
  input wire [KN_CELL_IDX_W-1:0] rx_pbuf_free_head;
  input wire [FREE_CELLS_W-1:0] rx_pbuf_free_cells;
  input wire tx_pbuf_rd_valid;
  output wire tx_pbuf_rd_ready;
  input wire [KN_CELL_IDX_W-1:0] tx_pbuf_rd_cell;
  output wire pbuf_tx_rd_valid;
  output wire [KN_CELL_W-1:0] pbuf_tx_rd_data;
  output wire [KN_CELL_IDX_W-1:0] pbuf_tx_rd_next;
  output wire [HALVES-1:0] pbuf_tx_rd_uncorr;
  input wire fex_pbuf_rd_valid;
  output wire fex_pbuf_rd_ready;
  input wire [KN_CELL_IDX_W-1:0] fex_pbuf_rd_cell;
  output wire pbuf_fex_rd_valid;
  output wire [KN_CELL_W-1:0] pbuf_fex_rd_data;
  output wire [KN_CELL_IDX_W-1:0] pbuf_fex_rd_next;
  output wire [HALVES-1:0] pbuf_fex_rd_uncorr;
  input wire tx_pbuf_free_valid;
  output wire tx_pbuf_free_ready;
  input wire [KN_CELL_IDX_W-1:0] tx_pbuf_free_head;
  input wire [FREE_CELLS_W-1:0] tx_pbuf_free_cells;
  input wire age_pbuf_scrub_valid;
  output wire age_pbuf_scrub_ready;
  input wire [KN_CELL_IDX_W:0] age_pbuf_scrub_row;
  output wire pbuf_init_done;
  output wire [KN_CELL_IDX_W:0] pbuf_free_count;
  output wire pbuf_err_valid;
  output wire [EV_CODE_W-1:0] pbuf_err_code;
  output wire [KN_CELL_IDX_W-1:0] pbuf_err_row;
  output wire [SYNDROME_W-1:0] pbuf_err_syndrome;
  output reg [KN_CNT_NUM-1:0] cnt_event;

  localparam integer IDX_W = KN_CELL_IDX_W;

  // Fill every row and the free list after reset
  reg             init_valid;
  reg [IDX_W-1:0] init_row;
  reg             init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_valid <= 1'b1;
      init_row   <= {IDX_W{1'b0}};
      init_done  <= 1'b0;
    end else if (init_valid) begin
      init_row <= init_row + 1'b1;
      if (init_row == KN_CELLS[IDX_W-1:0] - 1'b1) begin
        init_valid <= 1'b0;
        init_done  <= 1'b1;
      end
    end
  end

  assign pbuf_init_done = init_done;

  // Scrub rows, cells first and then links
  wire scrub_link = age_pbuf_scrub_row[IDX_W];
  wire cells_scrub_ready;
  wire links_scrub_ready;

  assign age_pbuf_scrub_ready = scrub_link ? links_scrub_ready : cells_scrub_ready;

  // Cell array and read ports
  wire          tx_answer_valid;
  wire          fex_answer_valid;
  wire [1023:0] answer_data;
  wire [  10:0] answer_next;
  wire [   1:0] answer_uncorr;
  wire          link_wr_valid;
  wire [  10:0] link_wr_cell;
  wire [  18:0] link_wr_code;
  wire          row_event_valid;
  wire          row_event_uncorr;
  wire [  10:0] row_event_row;
  wire [  31:0] row_event_syndrome;

  kn_pbuf_cells u_cells (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_valid      (init_valid),
      .init_row        (init_row),
      .init_done       (init_done),
      .wr_valid        (rx_pbuf_wr_valid),
      .wr_cell         (rx_pbuf_wr_cell),
      .wr_data         (rx_pbuf_wr_data),
      .wr_next         (rx_pbuf_wr_next),
      .tx_rd_valid     (tx_pbuf_rd_valid),
      .tx_rd_ready     (tx_pbuf_rd_ready),
      .tx_rd_cell      (tx_pbuf_rd_cell),
      .fex_rd_valid    (fex_pbuf_rd_valid),
      .fex_rd_ready    (fex_pbuf_rd_ready),
      .fex_rd_cell     (fex_pbuf_rd_cell),
      .scrub_valid     (age_pbuf_scrub_valid & ~scrub_link),
      .scrub_ready     (cells_scrub_ready),
      .scrub_cell      (age_pbuf_scrub_row[IDX_W-1:0]),
      .tx_answer_valid (tx_answer_valid),
      .fex_answer_valid(fex_answer_valid),
      .answer_data     (answer_data),
      .answer_next     (answer_next),
      .answer_uncorr   (answer_uncorr),
      .link_wr_valid   (link_wr_valid),
      .link_wr_cell    (link_wr_cell),
      .link_wr_code    (link_wr_code),
      .event_valid     (row_event_valid),
      .event_uncorr    (row_event_uncorr),
      .event_row       (row_event_row),
      .event_syndrome  (row_event_syndrome)
  );

  assign pbuf_tx_rd_valid   = tx_answer_valid;
  assign pbuf_tx_rd_data    = answer_data;
  assign pbuf_tx_rd_next    = answer_next;
  assign pbuf_tx_rd_uncorr  = answer_uncorr;
  assign pbuf_fex_rd_valid  = fex_answer_valid;
  assign pbuf_fex_rd_data   = answer_data;
  assign pbuf_fex_rd_next   = answer_next;
  assign pbuf_fex_rd_uncorr = answer_uncorr;

  // Free list and frees
  wire [11:0] lost_count;
  wire        release_valid;
  wire [10:0] release_cell;
  wire        walk_event_valid;
  wire        walk_event_uncorr;
  wire [10:0] walk_event_row;
  wire [31:0] walk_event_syndrome;
  wire        list_event_valid;
  wire        list_event_uncorr;
  wire [10:0] list_event_row;
  wire [31:0] list_event_syndrome;

  kn_pbuf_free u_free (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_valid         (init_valid),
      .init_row           (init_row),
      .init_done          (init_done),
      .link_wr_valid      (link_wr_valid),
      .link_wr_cell       (link_wr_cell),
      .link_wr_code       (link_wr_code),
      .alloc_valid        (pbuf_rx_alloc_valid),
      .alloc_cell         (pbuf_rx_alloc_cell),
      .alloc_ready        (rx_pbuf_alloc_ready),
      .rx_free_valid      (rx_pbuf_free_valid),
      .rx_free_ready      (rx_pbuf_free_ready),
      .rx_free_head       (rx_pbuf_free_head),
      .rx_free_cells      (rx_pbuf_free_cells),
      .tx_free_valid      (tx_pbuf_free_valid),
      .tx_free_ready      (tx_pbuf_free_ready),
      .tx_free_head       (tx_pbuf_free_head),
      .tx_free_cells      (tx_pbuf_free_cells),
      .scrub_valid        (age_pbuf_scrub_valid & scrub_link),
      .scrub_ready        (links_scrub_ready),
      .scrub_cell         (age_pbuf_scrub_row[IDX_W-1:0]),
      .free_count         (pbuf_free_count),
      .lost_count         (lost_count),
      .release_valid      (release_valid),
      .release_cell       (release_cell),
      .walk_event_valid   (walk_event_valid),
      .walk_event_uncorr  (walk_event_uncorr),
      .walk_event_row     (walk_event_row),
      .walk_event_syndrome(walk_event_syndrome),
      .list_event_valid   (list_event_valid),
      .list_event_uncorr  (list_event_uncorr),
      .list_event_row     (list_event_row),
      .list_event_syndrome(list_event_syndrome)
  );

  // ECC events and counters
  wire corrected_pulse;
  wire uncorrected_pulse;

  kn_pbuf_err u_err (
      .clk              (clk),
      .rst_n            (rst_n),
      .source_valid     ({list_event_valid, walk_event_valid, row_event_valid}),
      .source_uncorr    ({list_event_uncorr, walk_event_uncorr, row_event_uncorr}),
      .source_row       ({list_event_row, walk_event_row, row_event_row}),
      .source_syndrome  ({list_event_syndrome, walk_event_syndrome, row_event_syndrome}),
      .err_valid        (pbuf_err_valid),
      .err_code         (pbuf_err_code),
      .err_row          (pbuf_err_row),
      .err_syndrome     (pbuf_err_syndrome),
      .corrected_pulse  (corrected_pulse),
      .uncorrected_pulse(uncorrected_pulse)
  );

  always @(*) begin
    cnt_event = {KN_CNT_NUM{1'b0}};
    cnt_event[KN_CNT_ECC_CORRECTED] = corrected_pulse;
    cnt_event[KN_CNT_ECC_UNCORRECTED] = uncorrected_pulse;
  end

  wire unused_status = ^{lost_count, release_valid, release_cell};

endmodule
