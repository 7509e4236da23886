// One fakeram macro by shape index
module kn_ram_sp_macro #(
    parameter MACRO  = 0,
    parameter WIDTH  = 64,
    parameter ADDR_W = 7
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wr_data,
    output wire [ WIDTH-1:0] rd_data
);

  generate
    case (MACRO)
      0: begin : g_fakeram7_128x64
        fakeram7_128x64 u_fakeram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wr_data),
            .rd_out (rd_data)
        );
      end
      1: begin : g_fakeram7_2048x39
        fakeram7_2048x39 u_fakeram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wr_data),
            .rd_out (rd_data)
        );
      end
      2: begin : g_fakeram7_256x256
        fakeram7_256x256 u_fakeram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wr_data),
            .rd_out (rd_data)
        );
      end
      3: begin : g_fakeram7_256x32
        fakeram7_256x32 u_fakeram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wr_data),
            .rd_out (rd_data)
        );
      end
      4: begin : g_fakeram7_256x34
        fakeram7_256x34 u_fakeram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wr_data),
            .rd_out (rd_data)
        );
      end
      5: begin : g_fakeram7_64x21
        fakeram7_64x21 u_fakeram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wr_data),
            .rd_out (rd_data)
        );
      end
      6: begin : g_fakeram7_64x25
        fakeram7_64x25 u_fakeram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wr_data),
            .rd_out (rd_data)
        );
      end
      7: begin : g_fakeram7_64x256
        fakeram7_64x256 u_fakeram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wr_data),
            .rd_out (rd_data)
        );
      end
      8: begin : g_fakeram7_64x28
        fakeram7_64x28 u_fakeram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wr_data),
            .rd_out (rd_data)
        );
      end
      9: begin : g_fakeram_256x128
        fakeram_256x128 u_fakeram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wr_data),
            .rd_out (rd_data)
        );
      end
      10: begin : g_fakeram_256x64
        fakeram_256x64 u_fakeram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wr_data),
            .rd_out (rd_data)
        );
      end
      11: begin : g_fakeram_32x46
        fakeram_32x46 u_fakeram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wr_data),
            .rd_out (rd_data)
        );
      end
      12: begin : g_fakeram_512x8
        fakeram_512x8 u_fakeram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wr_data),
            .rd_out (rd_data)
        );
      end
      13: begin : g_fakeram_64x20
        fakeram_64x20 u_fakeram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wr_data),
            .rd_out (rd_data)
        );
      end
      default:
      begin : g_fakeram_64x22
        fakeram_64x22 u_fakeram (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wr_data),
            .rd_out (rd_data)
        );
      end
    endcase
  endgenerate

endmodule
