// Scrub row requests of one array
module kn_age_scrub_port #(
    parameter integer ROWS  = 4096,
    parameter integer ROW_W = 12
) (
    clk,
    rst_n,
    scrub_enable,
    scrub_interval,
    pass_restart,
    scrub_valid,
    scrub_ready,
    scrub_row,
    pass_done
);

  `include "kn_defs.vh"
  `include "kn_age_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire scrub_enable;
  input wire [AGE_INTERVAL_W-1:0] scrub_interval;
  input wire pass_restart;
  output reg scrub_valid;
  input wire scrub_ready;
  output reg [ROW_W-1:0] scrub_row;
  output reg pass_done;

  // Space the requests by the interval, counted up from each raise so a new interval applies at once
  reg  [AGE_INTERVAL_W-1:0] elapsed;
  wire                      wait_over = elapsed >= scrub_interval;
  wire                      taken = scrub_valid & scrub_ready;
  wire                      last_row = scrub_row == ROWS[ROW_W-1:0] - 1'b1;
  wire                      raise = scrub_enable & ~pass_done & wait_over & (~scrub_valid | taken)
      & ~(taken & last_row);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_valid <= 1'b0;
      scrub_row   <= {ROW_W{1'b0}};
      pass_done   <= 1'b0;
      elapsed     <= {AGE_INTERVAL_W{1'b1}};
    end else begin
      if (raise) begin
        scrub_valid <= 1'b1;
      end else if (taken) begin
        scrub_valid <= 1'b0;
      end

      if (taken) begin
        scrub_row <= last_row ? {ROW_W{1'b0}} : scrub_row + 1'b1;
      end

      if (taken & last_row) begin
        pass_done <= 1'b1;
      end else if (pass_restart) begin
        pass_done <= 1'b0;
      end

      if (raise) begin
        elapsed <= {{(AGE_INTERVAL_W - 1) {1'b0}}, 1'b1};
      end else if (elapsed != {AGE_INTERVAL_W{1'b1}}) begin
        elapsed <= elapsed + 1'b1;
      end
    end
  end

endmodule
