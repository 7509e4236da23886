// Error manager checker
module kn_err_chk #(
    parameter SOURCES = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        6:0] csr_err_cause_clear,
    input logic               csr_err_log_pop,
    input logic [        6:0] err_csr_cause,
    input logic [        6:0] err_csr_enable,
    input logic [        5:0] err_csr_log_count,
    input logic [      127:0] err_csr_log_data,
    input logic [       15:0] quarantine_set,
    input logic               irq,
    input logic [SOURCES-1:0] valid_q,
    input logic [SOURCES-1:0] queue_ready,
    input logic [        6:0] cause_set,
    input logic               granted,
    input logic               log_ready,
    input logic               log_valid
);

  localparam int LOG_ENTRIES = 32;
  localparam int IRQ_LOG = 0;
  localparam int IRQ_PARITY = 2;
  localparam int IRQ_LOG_OVERFLOW = 6;

  // Log occupancy
  a_log_bound :
  assert property (@(posedge clk) disable iff (!rst_n) err_csr_log_count <= 6'(LOG_ENTRIES));

  a_log_empty_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_csr_log_count == 6'd0 |-> err_csr_log_data == 128'd0);

  a_pop_empty_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_err_log_pop && err_csr_log_count == 6'd0 && !granted |=> err_csr_log_count == 6'd0);

  // A cause set by an event survives a clear in the same cycle
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < 7; bit_index++) begin : g_cause
      a_set_wins :
      assert property (@(posedge clk) disable iff (!rst_n)
          cause_set[bit_index] |=> err_csr_cause[bit_index]);

      a_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
          csr_err_cause_clear[bit_index] && !cause_set[bit_index] |=> !err_csr_cause[bit_index]);

      a_no_spurious :
      assert property (@(posedge clk) disable iff (!rst_n)
          !err_csr_cause[bit_index] && !cause_set[bit_index] |=> !err_csr_cause[bit_index]);
    end
  endgenerate

  // Every lost event is flagged
  a_lost_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((valid_q & ~queue_ready) != '0) || (granted && !log_ready) |=>
      err_csr_cause[IRQ_LOG_OVERFLOW]);

  a_log_cause :
  assert property (@(posedge clk) disable iff (!rst_n) log_valid |=> err_csr_cause[IRQ_LOG]);

  // Quarantine only on parity events
  a_quarantine_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      quarantine_set != 16'd0 |-> err_csr_cause[IRQ_PARITY]);

  // Interrupt follows the enabled causes one cycle later
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(
      (err_csr_cause & err_csr_enable) != 7'd0
  ));

  a_irq_reset :
  assert property (@(posedge clk) !rst_n |-> !irq);

  // Engine quarantined
  c_quarantine :
  cover property (@(posedge clk) disable iff (!rst_n) |quarantine_set);

endmodule

bind kn_err kn_err_chk #(.SOURCES(SOURCES)) u_kn_err_chk (.*);
