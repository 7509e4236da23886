// AXI4-Lite slave front end
module kn_csr_axil (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    req_valid,
    req_write,
    req_addr,
    req_wdata,
    req_wstrb,
    rsp_valid,
    rsp_slverr,
    rsp_rdata
);

  `include "kn_defs.vh"
  `include "kn_ctl_defs.vh"

  localparam integer ADDR_W = KN_CSR_ADDR_W;
  localparam integer DATA_W = KN_CTL_DATA_W;
  localparam integer STRB_W = KN_CTL_STRB_W;
  localparam integer RESP_W = KN_CTL_RESP_W;

  input wire clk;
  input wire rst_n;
  input wire [ADDR_W-1:0] s_axil_awaddr;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [DATA_W-1:0] s_axil_wdata;
  input wire [STRB_W-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output reg [RESP_W-1:0] s_axil_bresp;
  output reg s_axil_bvalid;
  input wire s_axil_bready;
  input wire [ADDR_W-1:0] s_axil_araddr;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output reg [DATA_W-1:0] s_axil_rdata;
  output reg [RESP_W-1:0] s_axil_rresp;
  output reg s_axil_rvalid;
  input wire s_axil_rready;
  output reg req_valid;
  output reg req_write;
  output reg [ADDR_W-1:0] req_addr;
  output reg [DATA_W-1:0] req_wdata;
  output reg [STRB_W-1:0] req_wstrb;
  input wire rsp_valid;
  input wire rsp_slverr;
  input wire [DATA_W-1:0] rsp_rdata;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_BUSY = 2'd1;
  localparam [1:0] ST_RESP = 2'd2;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  reg  [1:0] state;
  reg        aw_have;
  reg        w_have;
  reg        ar_have;

  wire       idle = rst_n && (state == ST_IDLE);

  // Channel readies
  // A read is taken only when no part of a write is held or offered, so a read and a
  // write presented together are served write first.
  assign s_axil_awready = idle && !aw_have && !ar_have;
  assign s_axil_wready = idle && !w_have && !ar_have;
  assign s_axil_arready = idle && !aw_have && !w_have && !ar_have && !s_axil_awvalid &&
      !s_axil_wvalid;

  wire aw_fire = s_axil_awvalid && s_axil_awready;
  wire w_fire = s_axil_wvalid && s_axil_wready;
  wire ar_fire = s_axil_arvalid && s_axil_arready;

  // Capture the channels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_addr  <= {ADDR_W{1'b0}};
      req_wdata <= {DATA_W{1'b0}};
      req_wstrb <= {STRB_W{1'b0}};
    end else begin
      if (aw_fire) begin
        req_addr <= s_axil_awaddr;
      end else if (ar_fire) begin
        req_addr <= s_axil_araddr;
      end
      if (w_fire) begin
        req_wdata <= s_axil_wdata;
        req_wstrb <= s_axil_wstrb;
      end
    end
  end

  // Transaction sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      aw_have <= 1'b0;
      w_have <= 1'b0;
      ar_have <= 1'b0;
      req_valid <= 1'b0;
      req_write <= 1'b0;
    end else begin
      req_valid <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (aw_fire) begin
            aw_have <= 1'b1;
          end
          if (w_fire) begin
            w_have <= 1'b1;
          end
          if (ar_fire) begin
            ar_have <= 1'b1;
          end
          if (aw_have && w_have) begin
            req_valid <= 1'b1;
            req_write <= 1'b1;
            state <= ST_BUSY;
          end else if (ar_have) begin
            req_valid <= 1'b1;
            req_write <= 1'b0;
            state <= ST_BUSY;
          end
        end
        ST_BUSY: begin
          if (rsp_valid) begin
            state <= ST_RESP;
          end
        end
        default: begin
          if ((req_write && s_axil_bready) || (!req_write && s_axil_rready)) begin
            aw_have <= 1'b0;
            w_have  <= 1'b0;
            ar_have <= 1'b0;
            state   <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // Responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
      s_axil_rvalid <= 1'b0;
      s_axil_rresp  <= RESP_OKAY;
      s_axil_rdata  <= {DATA_W{1'b0}};
    end else begin
      if (state == ST_BUSY && rsp_valid) begin
        if (req_write) begin
          s_axil_bvalid <= 1'b1;
          s_axil_bresp  <= rsp_slverr ? RESP_SLVERR : RESP_OKAY;
        end else begin
          s_axil_rvalid <= 1'b1;
          s_axil_rresp  <= rsp_slverr ? RESP_SLVERR : RESP_OKAY;
          s_axil_rdata  <= rsp_slverr ? {DATA_W{1'b0}} : rsp_rdata;
        end
      end
      if (s_axil_bvalid && s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

endmodule
