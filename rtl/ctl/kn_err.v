// Error manager
module kn_err #(
    parameter SOURCES = 9,
    parameter QUEUE_DEPTH = 4
) (
    clk,
    rst_n,
    ev_valid,
    ev_code,
    ev_unit,
    ev_engine,
    ev_thread,
    ev_seq,
    ev_addr,
    ev_syndrome,
    table_init_done,
    csr_err_cause_clear,
    csr_err_enable_we,
    csr_err_enable_wdata,
    csr_err_log_pop,
    err_csr_cause,
    err_csr_enable,
    err_csr_log_count,
    err_csr_log_data,
    quarantine_set,
    irq
);

  `include "kn_defs.vh"
  `include "kn_ctl_defs.vh"

  localparam integer CODE_W = KN_CTL_EV_CODE_W;
  localparam integer UNIT_W = KN_CTL_UNIT_W;
  localparam integer WORD_W = KN_CTL_EV_WORD_W;
  localparam integer IRQ_W = KN_CTL_IRQ_W;

  input wire clk;
  input wire rst_n;
  input wire [SOURCES-1:0] ev_valid;
  input wire [SOURCES*CODE_W-1:0] ev_code;
  input wire [SOURCES*UNIT_W-1:0] ev_unit;
  input wire [SOURCES*KN_ENG_W-1:0] ev_engine;
  input wire [SOURCES*KN_TID_W-1:0] ev_thread;
  input wire [SOURCES*KN_SEQ_W-1:0] ev_seq;
  input wire [SOURCES*WORD_W-1:0] ev_addr;
  input wire [SOURCES*WORD_W-1:0] ev_syndrome;
  input wire table_init_done;
  input wire [IRQ_W-1:0] csr_err_cause_clear;
  input wire csr_err_enable_we;
  input wire [IRQ_W-1:0] csr_err_enable_wdata;
  input wire csr_err_log_pop;
  output reg [IRQ_W-1:0] err_csr_cause;
  output reg [IRQ_W-1:0] err_csr_enable;
  output wire [KN_CTL_LOG_COUNT_W-1:0] err_csr_log_count;
  output wire [KN_CTL_LOG_W-1:0] err_csr_log_data;
  output reg [KN_ENGINES-1:0] quarantine_set;
  output reg irq;

  localparam integer LOG_ENTRIES = KN_CTL_LOG_ENTRIES;

  // Entry fields
  localparam integer UNIT_LSB = CODE_W;
  localparam integer ENGINE_LSB = UNIT_LSB + UNIT_W;
  localparam integer THREAD_LSB = ENGINE_LSB + KN_ENG_W;
  localparam integer SEQ_LSB = THREAD_LSB + KN_TID_W;
  localparam integer ADDR_LSB = SEQ_LSB + KN_SEQ_W;
  localparam integer SYNDROME_LSB = ADDR_LSB + WORD_W;
  localparam integer ENTRY_W = SYNDROME_LSB + WORD_W;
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
              ev_syndrome[source*WORD_W+:WORD_W],
              ev_addr[source*WORD_W+:WORD_W],
              ev_seq[source*KN_SEQ_W+:KN_SEQ_W],
              ev_thread[source*KN_TID_W+:KN_TID_W],
              ev_engine[source*KN_ENG_W+:KN_ENG_W],
              ev_unit[source*UNIT_W+:UNIT_W],
              ev_code[source*CODE_W+:CODE_W]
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
  reg [KN_ENGINES-1:0] parity_engines;
  integer scan;

  always @(*) begin
    event_cause = {IRQ_W{1'b0}};
    parity_engines = {KN_ENGINES{1'b0}};
    for (scan = 0; scan < SOURCES; scan = scan + 1) begin
      if (valid_q[scan]) begin
        case (entry_q[scan*ENTRY_W+:CODE_W])
          KN_EV_ECC_UNCORR: event_cause[KN_IRQ_ECC_UNCORR] = 1'b1;
          KN_EV_PARITY: begin
            event_cause[KN_IRQ_PARITY] = 1'b1;
            parity_engines[entry_q[scan*ENTRY_W+ENGINE_LSB+:KN_ENG_W]] = 1'b1;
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
  wire [KN_CTL_LOG_COUNT_W-1:0] log_count;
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
  wire [CODE_W-1:0] log_code = log_entry[0+:CODE_W];
  wire [UNIT_W-1:0] log_unit = log_entry[UNIT_LSB+:UNIT_W];
  wire [KN_ENG_W-1:0] log_engine = log_entry[ENGINE_LSB+:KN_ENG_W];
  wire [KN_TID_W-1:0] log_thread = log_entry[THREAD_LSB+:KN_TID_W];
  wire [KN_SEQ_W-1:0] log_seq = log_entry[SEQ_LSB+:KN_SEQ_W];
  wire [WORD_W-1:0] log_addr = log_entry[ADDR_LSB+:WORD_W];
  wire [WORD_W-1:0] log_syndrome = log_entry[SYNDROME_LSB+:WORD_W];

  // Place the fields in the four log words
  reg [KN_CTL_LOG_W-1:0] log_words;

  always @(*) begin
    log_words = {KN_CTL_LOG_W{1'b0}};
    log_words[0+:CODE_W] = log_code;
    log_words[KN_CTL_LOG_UNIT_LSB+:UNIT_W] = log_unit;
    log_words[KN_CTL_LOG_ENGINE_LSB+:KN_ENG_W] = log_engine;
    log_words[KN_CTL_LOG_THREAD_LSB+:KN_TID_W] = log_thread;
    log_words[WORD_W+:KN_SEQ_W] = log_seq;
    log_words[2*WORD_W+:WORD_W] = log_addr;
    log_words[3*WORD_W+:WORD_W] = log_syndrome;
  end

  assign err_csr_log_data = log_valid ? log_words : {KN_CTL_LOG_W{1'b0}};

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
      quarantine_set <= {KN_ENGINES{1'b0}};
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
