// One fakeregfile macro by shape index
module kn_ram_1r1w_macro #(
    parameter MACRO  = 0,
    parameter WIDTH  = 64,
    parameter ADDR_W = 7
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  generate
    case (MACRO)
      0: begin : g_fakeregfile_128x64
        fakeregfile_128x64 u_fakeregfile (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(rd_data),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (wr_data),
            .wmask_in ({WIDTH{1'b1}})
        );
      end
      1: begin : g_fakeregfile_32x46
        fakeregfile_32x46 u_fakeregfile (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(rd_data),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (wr_data),
            .wmask_in ({WIDTH{1'b1}})
        );
      end
      default:
      begin : g_fakeregfile_64x64
        fakeregfile_64x64 u_fakeregfile (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(rd_data),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (wr_data),
            .wmask_in ({WIDTH{1'b1}})
        );
      end
    endcase
  endgenerate

endmodule
