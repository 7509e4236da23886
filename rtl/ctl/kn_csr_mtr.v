// Meter configuration window
module kn_csr_mtr (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        reg_write,
    input  wire [ 3:0] reg_index,
    input  wire [31:0] reg_wdata,
    output reg  [31:0] reg_rdata,
    output reg         busy,
    output reg         csr_mtr_valid,
    input  wire        csr_mtr_ready,
    output reg         csr_mtr_write,
    output reg         csr_mtr_aware,
    output reg  [13:0] csr_mtr_index,
    output reg  [23:0] csr_mtr_cir,
    output reg  [23:0] csr_mtr_cbs,
    output reg  [23:0] csr_mtr_ebs,
    input  wire        mtr_csr_rvalid,
    input  wire [39:0] mtr_csr_tc,
    input  wire [39:0] mtr_csr_te,
    input  wire [47:0] mtr_csr_last
);

  `include "kn_defs.vh"

  localparam integer TIMEOUT_LAST = 1023;

  // Byte offsets in the window
  localparam [19:0] R_INDEX = KN_REG_MTR_INDEX - KN_REG_MTR_INDEX;
  localparam [19:0] R_CIR = KN_REG_MTR_CIR - KN_REG_MTR_INDEX;
  localparam [19:0] R_CBS = KN_REG_MTR_CBS - KN_REG_MTR_INDEX;
  localparam [19:0] R_EBS = KN_REG_MTR_EBS - KN_REG_MTR_INDEX;
  localparam [19:0] R_CMD = KN_REG_MTR_CMD - KN_REG_MTR_INDEX;
  localparam [19:0] R_TC_LO = KN_REG_MTR_TC_LO - KN_REG_MTR_INDEX;
  localparam [19:0] R_TC_HI = KN_REG_MTR_TC_HI - KN_REG_MTR_INDEX;
  localparam [19:0] R_TE_LO = KN_REG_MTR_TE_LO - KN_REG_MTR_INDEX;
  localparam [19:0] R_TE_HI = KN_REG_MTR_TE_HI - KN_REG_MTR_INDEX;
  localparam [19:0] R_LAST_LO = KN_REG_MTR_LAST_LO - KN_REG_MTR_INDEX;
  localparam [19:0] R_LAST_HI = KN_REG_MTR_LAST_HI - KN_REG_MTR_INDEX;

  reg [2:0] command;
  reg [9:0] wait_count;
  reg [39:0] tc;
  reg [39:0] te;
  reg [47:0] last;

  wire        issue = reg_write && reg_index == R_CMD[5:2] &&
      (reg_wdata[KN_MTR_CMD_WRITE] || reg_wdata[KN_MTR_CMD_READ]);
  wire answer = busy && mtr_csr_rvalid && (!csr_mtr_valid || csr_mtr_ready);
  wire timeout = busy && !csr_mtr_valid && wait_count == TIMEOUT_LAST[9:0];

  // Read data
  always @(*) begin
    case (reg_index)
      R_INDEX[5:2]: reg_rdata = {18'd0, csr_mtr_index};
      R_CIR[5:2]: reg_rdata = {8'd0, csr_mtr_cir};
      R_CBS[5:2]: reg_rdata = {8'd0, csr_mtr_cbs};
      R_EBS[5:2]: reg_rdata = {8'd0, csr_mtr_ebs};
      R_CMD[5:2]: reg_rdata = {busy, 28'd0, command};
      R_TC_LO[5:2]: reg_rdata = tc[31:0];
      R_TC_HI[5:2]: reg_rdata = {24'd0, tc[39:32]};
      R_TE_LO[5:2]: reg_rdata = te[31:0];
      R_TE_HI[5:2]: reg_rdata = {24'd0, te[39:32]};
      R_LAST_LO[5:2]: reg_rdata = last[31:0];
      R_LAST_HI[5:2]: reg_rdata = {16'd0, last[47:32]};
      default: reg_rdata = 32'd0;
    endcase
  end

  // Register writes and commands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_mtr_index <= 14'd0;
      csr_mtr_cir <= 24'd0;
      csr_mtr_cbs <= 24'd0;
      csr_mtr_ebs <= 24'd0;
      command <= 3'd0;
      busy <= 1'b0;
      wait_count <= 10'd0;
      tc <= 40'd0;
      te <= 40'd0;
      last <= 48'd0;
      csr_mtr_valid <= 1'b0;
      csr_mtr_write <= 1'b0;
      csr_mtr_aware <= 1'b0;
    end else begin
      if (reg_write) begin
        case (reg_index)
          R_INDEX[5:2]: csr_mtr_index <= reg_wdata[13:0];
          R_CIR[5:2]: csr_mtr_cir <= reg_wdata[23:0];
          R_CBS[5:2]: csr_mtr_cbs <= reg_wdata[23:0];
          R_EBS[5:2]: csr_mtr_ebs <= reg_wdata[23:0];
          R_CMD[5:2]: command <= reg_wdata[2:0];
          R_TC_LO[5:2]: tc[31:0] <= reg_wdata;
          R_TC_HI[5:2]: tc[39:32] <= reg_wdata[7:0];
          R_TE_LO[5:2]: te[31:0] <= reg_wdata;
          R_TE_HI[5:2]: te[39:32] <= reg_wdata[7:0];
          R_LAST_LO[5:2]: last[31:0] <= reg_wdata;
          R_LAST_HI[5:2]: last[47:32] <= reg_wdata[15:0];
          default: begin
          end
        endcase
      end

      // Offer a command until the meter unit takes it
      if (issue) begin
        busy <= 1'b1;
        csr_mtr_valid <= 1'b1;
        csr_mtr_write <= reg_wdata[KN_MTR_CMD_WRITE];
        csr_mtr_aware <= reg_wdata[KN_MTR_CMD_AWARE];
      end else if (csr_mtr_valid && csr_mtr_ready) begin
        csr_mtr_valid <= 1'b0;
      end

      // Count from acceptance to the answer
      if (issue || csr_mtr_valid) begin
        wait_count <= 10'd0;
      end else if (busy) begin
        wait_count <= wait_count + 1'b1;
      end

      // Take the answer
      if (answer || timeout) begin
        busy <= 1'b0;
      end
      if (answer && !csr_mtr_write) begin
        tc   <= mtr_csr_tc;
        te   <= mtr_csr_te;
        last <= mtr_csr_last;
      end
    end
  end

endmodule
