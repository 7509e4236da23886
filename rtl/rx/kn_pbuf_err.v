// Packet buffer ECC event merge
module kn_pbuf_err (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 2:0] source_valid,
    input  wire [ 2:0] source_uncorr,
    input  wire [32:0] source_row,
    input  wire [95:0] source_syndrome,
    output reg         err_valid,
    output reg  [ 4:0] err_code,
    output reg  [10:0] err_row,
    output reg  [31:0] err_syndrome,
    output reg         corrected_pulse,
    output reg         uncorrected_pulse
);

  // The shared definitions serve every unit, so most of them are unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "kn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SOURCES = 3;
  localparam integer PENDING_W = 8;

  reg     [   SOURCES-1:0] held;
  reg     [   SOURCES-1:0] held_uncorr;
  reg     [SOURCES*11-1:0] held_row;
  reg     [SOURCES*32-1:0] held_syndrome;
  reg     [ PENDING_W-1:0] corrected_pending;
  reg     [ PENDING_W-1:0] uncorrected_pending;

  // Send the lowest held source first
  wire    [   SOURCES-1:0] send = held & ~(held - 1'b1);
  reg     [          10:0] send_row;
  reg     [          31:0] send_syndrome;
  reg                      send_uncorr;
  integer                  index;

  always @(*) begin
    send_row = 11'd0;
    send_syndrome = 32'd0;
    send_uncorr = 1'b0;
    for (index = 0; index < SOURCES; index = index + 1) begin
      send_row = send_row | ({11{send[index]}} & held_row[index*11+:11]);
      send_syndrome = send_syndrome | ({32{send[index]}} & held_syndrome[index*32+:32]);
      send_uncorr = send_uncorr | (send[index] & held_uncorr[index]);
    end
  end

  // Hold one event per source, and keep the older one when a source reports again
  wire [SOURCES-1:0] load = source_valid & (~held | send);

  genvar source;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= {SOURCES{1'b0}};
    end else begin
      held <= (held & ~send) | load;
    end
  end

  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_source
      always @(posedge clk) begin
        if (load[source]) begin
          held_uncorr[source] <= source_uncorr[source];
          held_row[source*11+:11] <= source_row[source*11+:11];
          held_syndrome[source*32+:32] <= source_syndrome[source*32+:32];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_code <= 5'd0;
      err_row <= 11'd0;
      err_syndrome <= 32'd0;
    end else begin
      err_valid <= |held;
      if (|held) begin
        err_code <= send_uncorr ? KN_EV_ECC_UNCORR : KN_EV_ECC_CORR;
        err_row <= send_row;
        err_syndrome <= send_syndrome;
      end
    end
  end

  // Count every event, one pulse per cycle
  wire [1:0] corrected_new = {1'b0, source_valid[0] & ~source_uncorr[0]}
      + {1'b0, source_valid[1] & ~source_uncorr[1]} + {1'b0, source_valid[2] & ~source_uncorr[2]};
  wire [1:0] uncorrected_new = {1'b0, source_valid[0] & source_uncorr[0]}
      + {1'b0, source_valid[1] & source_uncorr[1]} + {1'b0, source_valid[2] & source_uncorr[2]};
  wire corrected_send = corrected_pending != {PENDING_W{1'b0}};
  wire uncorrected_send = uncorrected_pending != {PENDING_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_pending <= {PENDING_W{1'b0}};
      uncorrected_pending <= {PENDING_W{1'b0}};
      corrected_pulse <= 1'b0;
      uncorrected_pulse <= 1'b0;
    end else begin
      corrected_pending <= corrected_pending + {{(PENDING_W - 2) {1'b0}}, corrected_new}
          - {{(PENDING_W - 1) {1'b0}}, corrected_send};
      uncorrected_pending <= uncorrected_pending + {{(PENDING_W - 2) {1'b0}}, uncorrected_new}
          - {{(PENDING_W - 1) {1'b0}}, uncorrected_send};
      corrected_pulse <= corrected_send;
      uncorrected_pulse <= uncorrected_send;
    end
  end

endmodule
