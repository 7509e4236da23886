// Error manager
module kn_err #(
    parameter SOURCES = 8,
    parameter QUEUE_DEPTH = 4
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [   SOURCES-1:0] ev_valid,
    input  wire [ SOURCES*5-1:0] ev_code,
    input  wire [ SOURCES*4-1:0] ev_unit,
    input  wire [ SOURCES*4-1:0] ev_engine,
    input  wire [ SOURCES*2-1:0] ev_thread,
    input  wire [ SOURCES*9-1:0] ev_seq,
    input  wire [SOURCES*32-1:0] ev_addr,
    input  wire [SOURCES*32-1:0] ev_syndrome,
    input  wire                  table_init_done,
    input  wire [           6:0] csr_err_cause_clear,
    input  wire                  csr_err_enable_we,
    input  wire [           6:0] csr_err_enable_wdata,
    input  wire                  csr_err_log_pop,
    output reg  [           6:0] err_csr_cause,
    output reg  [           6:0] err_csr_enable,
    output wire [           5:0] err_csr_log_count,
    output wire [         127:0] err_csr_log_data,
    output reg  [          15:0] quarantine_set,
    output reg                   irq
);

  `include "kn_defs.vh"

  localparam integer IRQ_W = KN_IRQ_LOG_OVERFLOW + 1;
  localparam integer LOG_ENTRIES = 32;
  localparam integer ENTRY_W = 88;
  localparam integer SOURCE_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;

  // Register the events
  wire [        SOURCES-1:0] valid_q;
  wire [SOURCES*ENTRY_W-1:0] entry_q;

  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_capture
      reg               valid;
      reg [ENTRY_W-1:0] entry;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid <= 1'b0;
          entry <= {ENTRY_W{1'b0}};
        end else begin
          valid <= ev_valid[source];
          if (ev_valid[source]) begin
            entry <= {
              ev_syndrome[source*32+:32],
              ev_addr[source*32+:32],
              ev_seq[source*9+:9],
              ev_thread[source*2+:2],
              ev_engine[source*4+:4],
              ev_unit[source*4+:4],
              ev_code[source*5+:5]
            };
          end
        end
      end

      assign valid_q[source] = valid;
      assign entry_q[source*ENTRY_W+:ENTRY_W] = entry;
    end
  endgenerate

  // Classify the captured events
  reg [IRQ_W-1:0] event_cause;
  reg [15:0] parity_engines;
  integer scan;

  always @(*) begin
    event_cause = {IRQ_W{1'b0}};
    parity_engines = 16'd0;
    for (scan = 0; scan < SOURCES; scan = scan + 1) begin
      if (valid_q[scan]) begin
        case (entry_q[scan*ENTRY_W+:5])
          KN_EV_ECC_UNCORR: event_cause[KN_IRQ_ECC_UNCORR] = 1'b1;
          KN_EV_PARITY: begin
            event_cause[KN_IRQ_PARITY] = 1'b1;
            parity_engines[entry_q[scan*ENTRY_W+9+:4]] = 1'b1;
          end
          KN_EV_THREAD_FAULT: event_cause[KN_IRQ_THREAD_FAULT] = 1'b1;
          KN_EV_AXI_RD_ERR, KN_EV_AXI_WR_ERR: event_cause[KN_IRQ_AXI_ERROR] = 1'b1;
          default: begin
          end
        endcase
      end
    end
  end

  // Source queues
  wire [        SOURCES-1:0] queue_ready;
  wire [        SOURCES-1:0] queue_valid;
  wire [SOURCES*ENTRY_W-1:0] queue_data;
  wire [        SOURCES-1:0] grant;
  wire [       SOURCE_W-1:0] grant_index;

  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_queue
      wire [$clog2(QUEUE_DEPTH):0] unused_count;

      kn_fifo #(
          .WIDTH  (ENTRY_W),
          .DEPTH  (QUEUE_DEPTH),
          .USE_RAM(0)
      ) u_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (valid_q[source]),
          .in_ready (queue_ready[source]),
          .in_data  (entry_q[source*ENTRY_W+:ENTRY_W]),
          .out_valid(queue_valid[source]),
          .out_ready(grant[source]),
          .out_data (queue_data[source*ENTRY_W+:ENTRY_W]),
          .count    (unused_count)
      );
    end
  endgenerate

  kn_arb_rr #(
      .N(SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (queue_valid),
      .advance    (1'b1),
      .grant      (grant),
      .grant_index(grant_index)
  );

  // Error log
  wire               granted = |queue_valid;
  wire               log_ready;
  wire               log_valid;
  wire [ENTRY_W-1:0] log_entry;
  wire [        5:0] log_count;
  wire               queue_lost = |(valid_q & ~queue_ready);
  wire               log_lost = granted && !log_ready;

  kn_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (LOG_ENTRIES),
      .USE_RAM(0)
  ) u_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (granted),
      .in_ready (log_ready),
      .in_data  (queue_data[grant_index*ENTRY_W+:ENTRY_W]),
      .out_valid(log_valid),
      .out_ready(csr_err_log_pop),
      .out_data (log_entry),
      .count    (log_count)
  );

  assign err_csr_log_count = log_count;

  // Log words of the oldest entry
  wire [ 4:0] log_code = log_entry[4:0];
  wire [ 3:0] log_unit = log_entry[8:5];
  wire [ 3:0] log_engine = log_entry[12:9];
  wire [ 1:0] log_thread = log_entry[14:13];
  wire [ 8:0] log_seq = log_entry[23:15];
  wire [31:0] log_addr = log_entry[55:24];
  wire [31:0] log_syndrome = log_entry[87:56];

  assign err_csr_log_data = log_valid ? {
    log_syndrome,
    log_addr,
    23'd0,
    log_seq,
    10'd0,
    log_thread,
    log_engine,
    4'd0,
    log_unit,
    3'd0,
    log_code
  } : 128'd0;

  // Interrupt causes
  reg [IRQ_W-1:0] cause_set;
  reg             table_init_done_q;

  always @(*) begin
    cause_set = event_cause;
    cause_set[KN_IRQ_LOG] = log_valid;
    cause_set[KN_IRQ_TABLE_INIT_DONE] = table_init_done_q;
    cause_set[KN_IRQ_LOG_OVERFLOW] = queue_lost || log_lost;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_init_done_q <= 1'b0;
      err_csr_cause <= {IRQ_W{1'b0}};
      err_csr_enable <= {IRQ_W{1'b0}};
      quarantine_set <= 16'd0;
      irq <= 1'b0;
    end else begin
      table_init_done_q <= table_init_done;
      err_csr_cause <= (err_csr_cause & ~csr_err_cause_clear) | cause_set;
      if (csr_err_enable_we) begin
        err_csr_enable <= csr_err_enable_wdata;
      end
      quarantine_set <= parity_engines;
      irq <= |(err_csr_cause & err_csr_enable);
    end
  end

endmodule
