// Synchronous FIFO
module kn_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 16,
    parameter USE_RAM = 1,
    parameter COUNT_W = $clog2(DEPTH) + 1
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    output wire               in_ready,
    input  wire [  WIDTH-1:0] in_data,
    output wire               out_valid,
    input  wire               out_ready,
    output wire [  WIDTH-1:0] out_data,
    output reg  [COUNT_W-1:0] count
);

  localparam PTR_W = $clog2(DEPTH);
  localparam FLOP_MAX_BITS = 4096;
  localparam RAM_STORAGE = USE_RAM && (WIDTH * DEPTH > FLOP_MAX_BITS);

  wire push = in_valid & in_ready;
  wire pop = out_valid & out_ready;
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] rd_ptr;
  reg active_q;

  // Hold off pushes in reset and in the first cycle after it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign in_ready = active_q && (count != DEPTH[COUNT_W-1:0]);

  // Occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {COUNT_W{1'b0}};
    end else if (push != pop) begin
      count <= push ? count + 1'b1 : count - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
    end else if (push) begin
      wr_ptr <= wr_ptr + 1'b1;
    end
  end

  generate
    if (RAM_STORAGE) begin : g_ram
      localparam PREFETCH_DEPTH = 3;

      reg  [COUNT_W-1:0] ram_count;
      reg                read_pending;
      reg  [        1:0] prefetch_count;
      reg  [        1:0] prefetch_wr_ptr;
      reg  [        1:0] prefetch_rd_ptr;
      reg  [  WIDTH-1:0] prefetch        [0:PREFETCH_DEPTH-1];
      wire [  WIDTH-1:0] ram_rd_data;
      wire               ram_rd_en;

      // Read ahead only while the prefetch buffer has room for the read in flight
      assign ram_rd_en = (ram_count != {COUNT_W{1'b0}}) &&
          ({1'b0, prefetch_count} + {2'b00, read_pending} < PREFETCH_DEPTH);

      kn_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(PTR_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (push),
          .wr_addr(wr_ptr),
          .wr_data(in_data),
          .rd_en  (ram_rd_en),
          .rd_addr(rd_ptr),
          .rd_data(ram_rd_data)
      );

      // RAM side
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ram_count <= {COUNT_W{1'b0}};
          rd_ptr <= {PTR_W{1'b0}};
          read_pending <= 1'b0;
        end else begin
          if (push != ram_rd_en) begin
            ram_count <= push ? ram_count + 1'b1 : ram_count - 1'b1;
          end
          if (ram_rd_en) begin
            rd_ptr <= rd_ptr + 1'b1;
          end
          read_pending <= ram_rd_en;
        end
      end

      // Prefetch buffer
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          prefetch_count  <= 2'd0;
          prefetch_wr_ptr <= 2'd0;
          prefetch_rd_ptr <= 2'd0;
        end else begin
          if (read_pending != pop) begin
            prefetch_count <= read_pending ? prefetch_count + 1'b1 : prefetch_count - 1'b1;
          end
          if (read_pending) begin
            prefetch_wr_ptr <= (prefetch_wr_ptr == PREFETCH_DEPTH - 1) ? 2'd0 : prefetch_wr_ptr + 1'b1;
          end
          if (pop) begin
            prefetch_rd_ptr <= (prefetch_rd_ptr == PREFETCH_DEPTH - 1) ? 2'd0 : prefetch_rd_ptr + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (read_pending) begin
          prefetch[prefetch_wr_ptr] <= ram_rd_data;
        end
      end

      assign out_valid = prefetch_count != 2'd0;
      assign out_data  = prefetch[prefetch_rd_ptr];
    end else begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1]  /*verilator public_flat_rw*/;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_ptr <= {PTR_W{1'b0}};
        end else if (pop) begin
          rd_ptr <= rd_ptr + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (push) begin
          mem[wr_ptr] <= in_data;
        end
      end

      assign out_valid = count != {COUNT_W{1'b0}};
      assign out_data  = mem[rd_ptr];
    end
  endgenerate

endmodule
