// Meter front stages
module kn_mtr_front (
    clk,
    kind,
    ts,
    request_cfg,
    source_cfg,
    source_last,
    config_bad,
    state_bad,
    cfg_out,
    last_out,
    dt,
    newer,
    restart
);

  `include "kn_defs.vh"
  `include "kn_mtr_defs.vh"

  localparam integer HALF_W = KN_TS_W / 2;
  localparam [MTR_CFG_W-1:0] LOST_CFG = {1'b1, {(MTR_CFG_W - 1) {1'b0}}};

  input wire clk;
  input wire [1:0] kind;
  input wire [KN_TS_W-1:0] ts;
  input wire [MTR_CFG_W-1:0] request_cfg;
  input wire [MTR_CFG_W-1:0] source_cfg;
  input wire [KN_TS_W-1:0] source_last;
  input wire config_bad;
  input wire state_bad;
  output reg [MTR_CFG_W-1:0] cfg_out;
  output reg [KN_TS_W-1:0] last_out;
  output reg [KN_METER_DT_W-1:0] dt;
  output reg newer;
  output reg restart;

  // First stage: configuration, error policy and half-width differences
  reg  [MTR_CFG_W-1:0] cfg_first;
  reg  [  KN_TS_W-1:0] last_first;
  reg                  restart_first;
  wire                 command = kind == MTR_OP_CONFIG || kind == MTR_OP_INIT;

  always @(*) begin
    cfg_first = source_cfg;
    last_first = source_last;
    restart_first = 1'b0;

    // Replace a configuration lost to an uncorrectable error
    if (config_bad) begin
      cfg_first = LOST_CFG;
    end

    // Restart the buckets after a lost state or configuration
    if (config_bad || state_bad) begin
      restart_first = 1'b1;
      last_first = (kind == MTR_OP_METER) ? ts : {KN_TS_W{1'b0}};
    end

    // Load a new configuration with full buckets
    if (command) begin
      cfg_first = request_cfg;
      last_first = {KN_TS_W{1'b0}};
      restart_first = 1'b1;
    end
  end

  // Split t - last into halves, with the upper half ready for either borrow
  wire [HALF_W:0] low_diff = {1'b0, ts[HALF_W-1:0]} - {1'b0, last_first[HALF_W-1:0]};
  wire [HALF_W:0] high_diff = {1'b0, ts[KN_TS_W-1:HALF_W]} - {1'b0, last_first[KN_TS_W-1:HALF_W]};
  wire [HALF_W:0] high_diff_borrow = {1'b0, ts[KN_TS_W-1:HALF_W]} +
      {1'b1, ~last_first[KN_TS_W-1:HALF_W]};

  reg [MTR_CFG_W-1:0] cfg_second;
  reg [KN_TS_W-1:0] last_second;
  reg [KN_TS_W-1:0] ts_second;
  reg [HALF_W:0] low_second;
  reg [HALF_W:0] high_second;
  reg [HALF_W:0] high_borrow_second;
  reg meter_second;
  reg restart_second;

  always @(posedge clk) begin
    cfg_second <= cfg_first;
    last_second <= last_first;
    ts_second <= ts;
    low_second <= low_diff;
    high_second <= high_diff;
    high_borrow_second <= high_diff_borrow;
    meter_second <= kind == MTR_OP_METER;
    restart_second <= restart_first;
  end

  // Second stage: newer test, saturated dt and the new last update
  wire [HALF_W:0] high = low_second[HALF_W] ? high_borrow_second : high_second;
  wire elapsed = meter_second && !high[HALF_W] && (|high[HALF_W-1:0] || |low_second[HALF_W-1:0]);
  wire dt_saturated = |high[HALF_W-1:KN_METER_DT_W-HALF_W];

  always @(posedge clk) begin
    cfg_out <= cfg_second;
    last_out <= elapsed ? ts_second : last_second;
    newer <= elapsed;
    restart <= restart_second;
    if (!elapsed) begin
      dt <= {KN_METER_DT_W{1'b0}};
    end else if (dt_saturated) begin
      dt <= {KN_METER_DT_W{1'b1}};
    end else begin
      dt <= {high[KN_METER_DT_W-HALF_W-1:0], low_second[HALF_W-1:0]};
    end
  end

endmodule
