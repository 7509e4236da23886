// Aging and scrub
module kn_age (
    clk,
    rst_n,
    cfg_age_ctrl,
    cfg_scrub_ctrl,
    cfg_bucket_log2,
    cfg_seed,
    table_init_busy,
    rx_age_now,
    age_flk_rd_valid,
    age_flk_rd_ready,
    age_flk_rd_kind,
    age_flk_rd_index,
    flk_age_rd_valid,
    flk_age_rd_ready,
    flk_age_rd_line,
    flk_age_rd_error,
    age_dsp_valid,
    age_dsp_ready,
    age_dsp_hash,
    age_dsp_key,
    age_dsp_entry,
    age_dsp_now,
    dsp_age_valid,
    dsp_age_result,
    age_pbuf_scrub_valid,
    age_pbuf_scrub_ready,
    age_pbuf_scrub_row,
    age_fsc_scrub_valid,
    age_fsc_scrub_ready,
    age_fsc_scrub_row,
    age_mtr_scrub_valid,
    age_mtr_scrub_ready,
    age_mtr_scrub_row,
    age_busy,
    cnt_event
);

  `include "kn_defs.vh"
  `include "kn_age_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [AGE_CTRL_W-1:0] cfg_age_ctrl;
  input wire [AGE_CTRL_W-1:0] cfg_scrub_ctrl;
  input wire [AGE_LOG2_W-1:0] cfg_bucket_log2;
  input wire [KN_HASH_W-1:0] cfg_seed;
  input wire table_init_busy;
  input wire [KN_STAMP_W-1:0] rx_age_now;
  output wire age_flk_rd_valid;
  input wire age_flk_rd_ready;
  output wire age_flk_rd_kind;
  output wire [KN_ENTRY_W-1:0] age_flk_rd_index;
  input wire flk_age_rd_valid;
  output wire flk_age_rd_ready;
  input wire [KN_LINE_W-1:0] flk_age_rd_line;
  input wire flk_age_rd_error;
  output wire age_dsp_valid;
  input wire age_dsp_ready;
  output wire [KN_HASH_W-1:0] age_dsp_hash;
  output wire [KN_KEY_W-1:0] age_dsp_key;
  output wire [KN_ENTRY_W-1:0] age_dsp_entry;
  output wire [KN_STAMP_W-1:0] age_dsp_now;
  input wire dsp_age_valid;
  input wire [AGE_RESULT_W-1:0] dsp_age_result;
  output wire age_pbuf_scrub_valid;
  input wire age_pbuf_scrub_ready;
  output wire [AGE_PBUF_ROW_W-1:0] age_pbuf_scrub_row;
  output wire age_fsc_scrub_valid;
  input wire age_fsc_scrub_ready;
  output wire [AGE_FSC_ROW_W-1:0] age_fsc_scrub_row;
  output wire age_mtr_scrub_valid;
  input wire age_mtr_scrub_ready;
  output wire [AGE_MTR_ROW_W-1:0] age_mtr_scrub_row;
  output wire age_busy;
  output reg [KN_CNT_NUM-1:0] cnt_event;

  // Register fields
  wire                      walk_enable = cfg_age_ctrl[KN_AGE_CTRL_ENABLE] & ~table_init_busy;
  wire [AGE_INTERVAL_W-1:0] walk_interval = cfg_age_ctrl[AGE_INTERVAL_W-1:0];
  wire                      scrub_enable = cfg_scrub_ctrl[KN_SCRUB_CTRL_ENABLE];
  wire [AGE_INTERVAL_W-1:0] scrub_interval = cfg_scrub_ctrl[AGE_INTERVAL_W-1:0];

  // Walk of the flow table
  wire                      walk_busy;

  kn_age_walk u_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .walk_enable     (walk_enable),
      .walk_interval   (walk_interval),
      .bucket_log2     (cfg_bucket_log2),
      .seed            (cfg_seed),
      .now             (rx_age_now),
      .age_flk_rd_valid(age_flk_rd_valid),
      .age_flk_rd_ready(age_flk_rd_ready),
      .age_flk_rd_kind (age_flk_rd_kind),
      .age_flk_rd_index(age_flk_rd_index),
      .flk_age_rd_valid(flk_age_rd_valid),
      .flk_age_rd_ready(flk_age_rd_ready),
      .flk_age_rd_line (flk_age_rd_line),
      .flk_age_rd_error(flk_age_rd_error),
      .age_dsp_valid   (age_dsp_valid),
      .age_dsp_ready   (age_dsp_ready),
      .age_dsp_hash    (age_dsp_hash),
      .age_dsp_key     (age_dsp_key),
      .age_dsp_entry   (age_dsp_entry),
      .age_dsp_now     (age_dsp_now),
      .walk_busy       (walk_busy)
  );

  // Checks taken by the dispatcher and not yet answered
  reg  [AGE_INFLIGHT_W-1:0] checks_open;
  wire                      check_sent = age_dsp_valid & age_dsp_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_open <= {AGE_INFLIGHT_W{1'b0}};
    end else if (check_sent != dsp_age_valid) begin
      checks_open <= check_sent ? checks_open + 1'b1 : checks_open - 1'b1;
    end
  end

  assign age_busy = walk_busy | (checks_open != {AGE_INFLIGHT_W{1'b0}});

  // Scrub rows of the three arrays
  wire pbuf_done;
  wire fsc_done;
  wire mtr_done;
  wire pass_end = pbuf_done & fsc_done & mtr_done;

  kn_age_scrub_port #(
      .ROWS (AGE_PBUF_ROWS),
      .ROW_W(AGE_PBUF_ROW_W)
  ) u_scrub_pbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .scrub_enable  (scrub_enable),
      .scrub_interval(scrub_interval),
      .pass_restart  (pass_end),
      .scrub_valid   (age_pbuf_scrub_valid),
      .scrub_ready   (age_pbuf_scrub_ready),
      .scrub_row     (age_pbuf_scrub_row),
      .pass_done     (pbuf_done)
  );

  kn_age_scrub_port #(
      .ROWS (AGE_FSC_ROWS),
      .ROW_W(AGE_FSC_ROW_W)
  ) u_scrub_fsc (
      .clk           (clk),
      .rst_n         (rst_n),
      .scrub_enable  (scrub_enable),
      .scrub_interval(scrub_interval),
      .pass_restart  (pass_end),
      .scrub_valid   (age_fsc_scrub_valid),
      .scrub_ready   (age_fsc_scrub_ready),
      .scrub_row     (age_fsc_scrub_row),
      .pass_done     (fsc_done)
  );

  kn_age_scrub_port #(
      .ROWS (AGE_MTR_ROWS),
      .ROW_W(AGE_MTR_ROW_W)
  ) u_scrub_mtr (
      .clk           (clk),
      .rst_n         (rst_n),
      .scrub_enable  (scrub_enable),
      .scrub_interval(scrub_interval),
      .pass_restart  (pass_end),
      .scrub_valid   (age_mtr_scrub_valid),
      .scrub_ready   (age_mtr_scrub_ready),
      .scrub_row     (age_mtr_scrub_row),
      .pass_done     (mtr_done)
  );

  // Counter events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_event <= {KN_CNT_NUM{1'b0}};
    end else begin
      cnt_event <= {KN_CNT_NUM{1'b0}};
      cnt_event[KN_CNT_AGED] <= dsp_age_valid & (dsp_age_result == KN_AGE_EXPIRED);
      cnt_event[KN_CNT_AGE_CHECKS] <= dsp_age_valid & (dsp_age_result != KN_AGE_SKIPPED);
      cnt_event[KN_CNT_AGE_SKIPPED] <= dsp_age_valid & (dsp_age_result == KN_AGE_SKIPPED);
      cnt_event[KN_CNT_SCRUB_PASSES] <= pass_end;
    end
  end

endmodule
