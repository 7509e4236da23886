// Flow lookup read slots
module kn_flk_slots #(
    parameter SLOTS   = 128,
    parameter SLOT_W  = 7,
    parameter COUNT_W = 8,
    parameter ID_W    = 9,
    parameter ADDR_W  = 34
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              issue,
    input  wire [  ID_W-1:0] issue_ctx,
    input  wire              issue_bucket,
    input  wire [ADDR_W-1:0] issue_addr,
    output wire              slot_found,
    output wire [SLOT_W-1:0] free_slot,
    output reg  [SLOTS-1:0]  slot_busy_q,
    output reg  [COUNT_W-1:0] free_count,
    input  wire              take,
    input  wire [SLOT_W-1:0] take_slot,
    output wire [  ID_W-1:0] take_ctx,
    output wire              take_bucket,
    output reg               m_axi_arvalid,
    input  wire              m_axi_arready,
    output reg  [SLOT_W-1:0] m_axi_arid,
    output reg  [ADDR_W+5:0] m_axi_araddr
);
  reg [ID_W-1:0] ctx_q[0:SLOTS-1];
  reg [SLOTS-1:0] bucket_q;

  // Pick the lowest free slot
  kn_pick #(
      .WIDTH  (SLOTS),
      .INDEX_W(SLOT_W),
      .HIGHEST(0)
  ) u_free_pick (
      .flags(~slot_busy_q),
      .found(slot_found),
      .index(free_slot)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      slot_busy_q   <= {SLOTS{1'b0}};
    end else begin
      if (issue) begin
        m_axi_arvalid <= 1'b1;
      end else if (m_axi_arready) begin
        m_axi_arvalid <= 1'b0;
      end
      if (take) begin
        slot_busy_q[take_slot] <= 1'b0;
      end
      if (issue) begin
        slot_busy_q[free_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      m_axi_arid          <= free_slot;
      m_axi_araddr        <= {issue_addr, 6'd0};
      ctx_q[free_slot]    <= issue_ctx;
      bucket_q[free_slot] <= issue_bucket;
    end
  end

  assign take_ctx    = ctx_q[take_slot];
  assign take_bucket = bucket_q[take_slot];

  // Count free slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count <= SLOTS[COUNT_W-1:0];
    end else if (issue && !take) begin
      free_count <= free_count - 1'b1;
    end else if (take && !issue) begin
      free_count <= free_count + 1'b1;
    end
  end
endmodule
