// Commit-trace probe of the engine cluster
module kn_trace_bind (
    input logic         clk,
    input logic         rst_n,
    input logic [ 15:0] cfg_watchdog,
    input logic [ 15:0] cfg_quarantine,
    input logic         dsp_cl_valid,
    input logic [  5:0] dsp_cl_thread,
    input logic         dsp_cl_beat,
    input logic [511:0] dsp_cl_data,
    input logic [ 12:0] dsp_cl_entry,
    input logic         cl_dsp_valid,
    input logic [  5:0] cl_dsp_thread,
    input logic         cl_dsp_beat,
    input logic [ 31:0] cl_dsp_done,
    input logic [ 31:0] cl_dsp_result0,
    input logic [ 31:0] cl_dsp_result1,
    input logic [  1:0] cl_dsp_results,
    input logic [  3:0] cl_dsp_fault,
    input logic [ 15:0] cl_dsp_failed,
    input logic         mtr_cl_valid,
    input logic [  5:0] mtr_cl_thread,
    input logic [  1:0] mtr_cl_color,
    input logic         csr_imem_we,
    input logic [  3:0] csr_imem_engine,
    input logic         csr_imem_all,
    input logic [ 10:0] csr_imem_addr,
    input logic [ 31:0] csr_imem_wdata,
    input logic         csr_dmem_we,
    input logic [  3:0] csr_dmem_engine,
    input logic         csr_dmem_all,
    input logic [ 10:0] csr_dmem_addr,
    input logic [ 31:0] csr_dmem_wdata,
    input logic [ 15:0] cl_trace_valid,
    input logic [ 31:0] cl_trace_tid,
    input logic [511:0] cl_trace_pc,
    input logic [511:0] cl_trace_insn,
    input logic [ 79:0] cl_trace_rd,
    input logic [511:0] cl_trace_rd_data,
    input logic [ 15:0] cl_trace_mem_we,
    input logic [511:0] cl_trace_mem_addr,
    input logic [511:0] cl_trace_mem_data,
    input logic [ 31:0] cl_trace_mem_size
);

  import "DPI-C" function void kn_trace_reset();
  import "DPI-C" function void kn_trace_load(
    input int imem,
    input int engines,
    input int address,
    input int data
  );
  import "DPI-C" function void kn_trace_meter(
    input int thread,
    input int color
  );
  import "DPI-C" function void kn_trace_dispatch(
    input int thread,
    input int beat,
    input bit [511:0] data,
    input int entry,
    input int watchdog,
    input int failed
  );
  import "DPI-C" function void kn_trace_commit(
    input int engine,
    input int tid,
    input int pc,
    input int insn,
    input int rd,
    input int rd_data,
    input int mem_we,
    input int mem_addr,
    input int mem_data,
    input int mem_size
  );
  import "DPI-C" function void kn_trace_retire(
    input int thread,
    input int beat,
    input int done,
    input int results,
    input int result0,
    input int result1,
    input int fault,
    input int failed
  );

  // Report each cycle's events in the order they can depend on each other
  always @(posedge clk) begin
    if (!rst_n) begin
      kn_trace_reset();
    end else begin
      if (csr_imem_we) begin
        kn_trace_load(1, csr_imem_all ? int'(cfg_quarantine) : (1 << csr_imem_engine), int'(csr_imem_addr),
                      int'(csr_imem_wdata));
      end
      if (csr_dmem_we) begin
        kn_trace_load(0, csr_dmem_all ? int'(cfg_quarantine) : (1 << csr_dmem_engine), int'(csr_dmem_addr),
                      int'(csr_dmem_wdata));
      end
      if (mtr_cl_valid) begin
        kn_trace_meter(int'(mtr_cl_thread), int'(mtr_cl_color));
      end
      if (dsp_cl_valid) begin
        kn_trace_dispatch(int'(dsp_cl_thread), int'(dsp_cl_beat), dsp_cl_data, int'(dsp_cl_entry),
                          int'(cfg_watchdog), int'(cl_dsp_failed));
      end
      for (int engine = 0; engine < 16; engine++) begin
        if (cl_trace_valid[engine]) begin
          kn_trace_commit(engine, int'(cl_trace_tid[engine*2+:2]), int'(cl_trace_pc[engine*32+:32]),
                          int'(cl_trace_insn[engine*32+:32]), int'(cl_trace_rd[engine*5+:5]),
                          int'(cl_trace_rd_data[engine*32+:32]), int'(cl_trace_mem_we[engine]),
                          int'(cl_trace_mem_addr[engine*32+:32]), int'(cl_trace_mem_data[engine*32+:32]),
                          int'(cl_trace_mem_size[engine*2+:2]));
        end
      end
      if (cl_dsp_valid) begin
        kn_trace_retire(int'(cl_dsp_thread), int'(cl_dsp_beat), int'(cl_dsp_done), int'(cl_dsp_results),
                        int'(cl_dsp_result0), int'(cl_dsp_result1), int'(cl_dsp_fault),
                        int'(cl_dsp_failed));
      end
    end
  end

endmodule

bind kn_cluster kn_trace_bind u_trace_bind (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_watchdog     (cfg_watchdog),
    .cfg_quarantine   (cfg_quarantine),
    .dsp_cl_valid     (dsp_cl_valid),
    .dsp_cl_thread    (dsp_cl_thread),
    .dsp_cl_beat      (dsp_cl_beat),
    .dsp_cl_data      (dsp_cl_data),
    .dsp_cl_entry     (dsp_cl_entry),
    .cl_dsp_valid     (cl_dsp_valid),
    .cl_dsp_thread    (cl_dsp_thread),
    .cl_dsp_beat      (cl_dsp_beat),
    .cl_dsp_done      (cl_dsp_done),
    .cl_dsp_result0   (cl_dsp_result0),
    .cl_dsp_result1   (cl_dsp_result1),
    .cl_dsp_results   (cl_dsp_results),
    .cl_dsp_fault     (cl_dsp_fault),
    .cl_dsp_failed    (cl_dsp_failed),
    .mtr_cl_valid     (mtr_cl_valid),
    .mtr_cl_thread    (mtr_cl_thread),
    .mtr_cl_color     (mtr_cl_color),
    .csr_imem_we      (csr_imem_we),
    .csr_imem_engine  (csr_imem_engine),
    .csr_imem_all     (csr_imem_all),
    .csr_imem_addr    (csr_imem_addr),
    .csr_imem_wdata   (csr_imem_wdata),
    .csr_dmem_we      (csr_dmem_we),
    .csr_dmem_engine  (csr_dmem_engine),
    .csr_dmem_all     (csr_dmem_all),
    .csr_dmem_addr    (csr_dmem_addr),
    .csr_dmem_wdata   (csr_dmem_wdata),
    .cl_trace_valid   (cl_trace_valid),
    .cl_trace_tid     (cl_trace_tid),
    .cl_trace_pc      (cl_trace_pc),
    .cl_trace_insn    (cl_trace_insn),
    .cl_trace_rd      (cl_trace_rd),
    .cl_trace_rd_data (cl_trace_rd_data),
    .cl_trace_mem_we  (cl_trace_mem_we),
    .cl_trace_mem_addr(cl_trace_mem_addr),
    .cl_trace_mem_data(cl_trace_mem_data),
    .cl_trace_mem_size(cl_trace_mem_size)
);
