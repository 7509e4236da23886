// Meter configuration window
module kn_csr_mtr (
    clk,
    rst_n,
    reg_write,
    reg_index,
    reg_wdata,
    reg_rdata,
    busy,
    csr_mtr_valid,
    csr_mtr_ready,
    csr_mtr_write,
    csr_mtr_aware,
    csr_mtr_index,
    csr_mtr_cir,
    csr_mtr_cbs,
    csr_mtr_ebs,
    mtr_csr_rvalid,
    mtr_csr_tc,
    mtr_csr_te,
    mtr_csr_last
);

  `include "kn_defs.vh"
  `include "kn_ctl_defs.vh"

  localparam integer DATA_W = KN_CTL_DATA_W;
  localparam integer REG_W = 4;
  localparam integer COMMAND_W = KN_MTR_CMD_AWARE + 1;
  localparam integer TIMEOUT_CYCLES = 1024;
  localparam integer WAIT_W = $clog2(TIMEOUT_CYCLES);
  localparam integer TIMEOUT_LAST = TIMEOUT_CYCLES - 1;
  localparam integer TOKEN_HI_W = KN_TOKEN_W - DATA_W;
  localparam integer LAST_HI_W = KN_TS_W - DATA_W;

  input wire clk;
  input wire rst_n;
  input wire reg_write;
  input wire [REG_W-1:0] reg_index;
  input wire [DATA_W-1:0] reg_wdata;
  output reg [DATA_W-1:0] reg_rdata;
  output reg busy;
  output reg csr_mtr_valid;
  input wire csr_mtr_ready;
  output reg csr_mtr_write;
  output reg csr_mtr_aware;
  output reg [KN_METER_W-1:0] csr_mtr_index;
  output reg [KN_RATE_W-1:0] csr_mtr_cir;
  output reg [KN_BURST_W-1:0] csr_mtr_cbs;
  output reg [KN_BURST_W-1:0] csr_mtr_ebs;
  input wire mtr_csr_rvalid;
  input wire [KN_TOKEN_W-1:0] mtr_csr_tc;
  input wire [KN_TOKEN_W-1:0] mtr_csr_te;
  input wire [KN_TS_W-1:0] mtr_csr_last;

  // Word offsets in the window
  localparam [KN_CSR_ADDR_W-1:0] R_INDEX = KN_REG_MTR_INDEX - KN_REG_MTR_INDEX;
  localparam [KN_CSR_ADDR_W-1:0] R_CIR = KN_REG_MTR_CIR - KN_REG_MTR_INDEX;
  localparam [KN_CSR_ADDR_W-1:0] R_CBS = KN_REG_MTR_CBS - KN_REG_MTR_INDEX;
  localparam [KN_CSR_ADDR_W-1:0] R_EBS = KN_REG_MTR_EBS - KN_REG_MTR_INDEX;
  localparam [KN_CSR_ADDR_W-1:0] R_CMD = KN_REG_MTR_CMD - KN_REG_MTR_INDEX;
  localparam [KN_CSR_ADDR_W-1:0] R_TC_LO = KN_REG_MTR_TC_LO - KN_REG_MTR_INDEX;
  localparam [KN_CSR_ADDR_W-1:0] R_TC_HI = KN_REG_MTR_TC_HI - KN_REG_MTR_INDEX;
  localparam [KN_CSR_ADDR_W-1:0] R_TE_LO = KN_REG_MTR_TE_LO - KN_REG_MTR_INDEX;
  localparam [KN_CSR_ADDR_W-1:0] R_TE_HI = KN_REG_MTR_TE_HI - KN_REG_MTR_INDEX;
  localparam [KN_CSR_ADDR_W-1:0] R_LAST_LO = KN_REG_MTR_LAST_LO - KN_REG_MTR_INDEX;
  localparam [KN_CSR_ADDR_W-1:0] R_LAST_HI = KN_REG_MTR_LAST_HI - KN_REG_MTR_INDEX;
  localparam [REG_W-1:0] W_INDEX = R_INDEX[REG_W+1:2];
  localparam [REG_W-1:0] W_CIR = R_CIR[REG_W+1:2];
  localparam [REG_W-1:0] W_CBS = R_CBS[REG_W+1:2];
  localparam [REG_W-1:0] W_EBS = R_EBS[REG_W+1:2];
  localparam [REG_W-1:0] W_CMD = R_CMD[REG_W+1:2];
  localparam [REG_W-1:0] W_TC_LO = R_TC_LO[REG_W+1:2];
  localparam [REG_W-1:0] W_TC_HI = R_TC_HI[REG_W+1:2];
  localparam [REG_W-1:0] W_TE_LO = R_TE_LO[REG_W+1:2];
  localparam [REG_W-1:0] W_TE_HI = R_TE_HI[REG_W+1:2];
  localparam [REG_W-1:0] W_LAST_LO = R_LAST_LO[REG_W+1:2];
  localparam [REG_W-1:0] W_LAST_HI = R_LAST_HI[REG_W+1:2];

  reg [COMMAND_W-1:0] command;
  reg [WAIT_W-1:0] wait_count;
  reg [KN_TOKEN_W-1:0] tc;
  reg [KN_TOKEN_W-1:0] te;
  reg [KN_TS_W-1:0] last;

  wire issue = reg_write && reg_index == W_CMD &&
      (reg_wdata[KN_MTR_CMD_WRITE] || reg_wdata[KN_MTR_CMD_READ]);
  wire answer = busy && mtr_csr_rvalid && (!csr_mtr_valid || csr_mtr_ready);
  wire timeout = busy && !csr_mtr_valid && wait_count == TIMEOUT_LAST[WAIT_W-1:0];

  // Select the read data
  always @(*) begin
    reg_rdata = {DATA_W{1'b0}};
    case (reg_index)
      W_INDEX: reg_rdata[KN_METER_W-1:0] = csr_mtr_index;
      W_CIR: reg_rdata[KN_RATE_W-1:0] = csr_mtr_cir;
      W_CBS: reg_rdata[KN_BURST_W-1:0] = csr_mtr_cbs;
      W_EBS: reg_rdata[KN_BURST_W-1:0] = csr_mtr_ebs;
      W_CMD: begin
        reg_rdata[COMMAND_W-1:0] = command;
        reg_rdata[KN_MTR_CMD_BUSY] = busy;
      end
      W_TC_LO: reg_rdata = tc[DATA_W-1:0];
      W_TC_HI: reg_rdata[TOKEN_HI_W-1:0] = tc[KN_TOKEN_W-1:DATA_W];
      W_TE_LO: reg_rdata = te[DATA_W-1:0];
      W_TE_HI: reg_rdata[TOKEN_HI_W-1:0] = te[KN_TOKEN_W-1:DATA_W];
      W_LAST_LO: reg_rdata = last[DATA_W-1:0];
      W_LAST_HI: reg_rdata[LAST_HI_W-1:0] = last[KN_TS_W-1:DATA_W];
      default: reg_rdata = {DATA_W{1'b0}};
    endcase
  end

  // Write the registers and issue commands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_mtr_index <= {KN_METER_W{1'b0}};
      csr_mtr_cir <= {KN_RATE_W{1'b0}};
      csr_mtr_cbs <= {KN_BURST_W{1'b0}};
      csr_mtr_ebs <= {KN_BURST_W{1'b0}};
      command <= {COMMAND_W{1'b0}};
      busy <= 1'b0;
      wait_count <= {WAIT_W{1'b0}};
      tc <= {KN_TOKEN_W{1'b0}};
      te <= {KN_TOKEN_W{1'b0}};
      last <= {KN_TS_W{1'b0}};
      csr_mtr_valid <= 1'b0;
      csr_mtr_write <= 1'b0;
      csr_mtr_aware <= 1'b0;
    end else begin
      if (reg_write) begin
        case (reg_index)
          W_INDEX: csr_mtr_index <= reg_wdata[KN_METER_W-1:0];
          W_CIR: csr_mtr_cir <= reg_wdata[KN_RATE_W-1:0];
          W_CBS: csr_mtr_cbs <= reg_wdata[KN_BURST_W-1:0];
          W_EBS: csr_mtr_ebs <= reg_wdata[KN_BURST_W-1:0];
          W_CMD: command <= reg_wdata[COMMAND_W-1:0];
          W_TC_LO: tc[DATA_W-1:0] <= reg_wdata;
          W_TC_HI: tc[KN_TOKEN_W-1:DATA_W] <= reg_wdata[TOKEN_HI_W-1:0];
          W_TE_LO: te[DATA_W-1:0] <= reg_wdata;
          W_TE_HI: te[KN_TOKEN_W-1:DATA_W] <= reg_wdata[TOKEN_HI_W-1:0];
          W_LAST_LO: last[DATA_W-1:0] <= reg_wdata;
          W_LAST_HI: last[KN_TS_W-1:DATA_W] <= reg_wdata[LAST_HI_W-1:0];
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
        wait_count <= {WAIT_W{1'b0}};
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
