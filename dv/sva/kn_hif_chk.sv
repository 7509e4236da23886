// Host path checker
module kn_hif_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         init_done,
    input logic         tx_hif_tready,
    input logic         m_host_tvalid,
    input logic         m_host_tready,
    input logic [511:0] m_host_tdata,
    input logic [ 63:0] m_host_tkeep,
    input logic         m_host_tlast,
    input logic [ 63:0] m_host_tuser,
    input logic         s_host_tready,
    input logic         s_inj_tvalid,
    input logic         s_inj_tready,
    input logic [511:0] s_inj_tdata,
    input logic [ 63:0] s_inj_tkeep,
    input logic         s_inj_tlast,
    input logic [ 63:0] s_inj_tuser,
    input logic         in_frame,
    input logic         dropping,
    input logic         punt_fire,
    input logic         punt_push,
    input logic         punt_ready
);

  // Nothing accepted or offered in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !tx_hif_tready && !s_host_tready && !m_host_tvalid && !s_inj_tvalid);

  a_inject_waits_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !s_host_tready);

  // Output streams hold their beat until taken
  a_host_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_host_tvalid && !m_host_tready |=>
      m_host_tvalid && $stable(
      m_host_tdata
  ) && $stable(
      m_host_tkeep
  ) && $stable(
      m_host_tlast
  ) && $stable(
      m_host_tuser
  ));

  a_inject_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_inj_tvalid && !s_inj_tready |=>
      s_inj_tvalid && $stable(
      s_inj_tdata
  ) && $stable(
      s_inj_tkeep
  ) && $stable(
      s_inj_tlast
  ) && $stable(
      s_inj_tuser
  ));

  // Beat shape
  a_host_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_host_tvalid |-> m_host_tkeep[0] && (m_host_tlast || m_host_tkeep == '1));

  a_inject_port :
  assert property (@(posedge clk) disable iff (!rst_n) s_inj_tvalid |-> s_inj_tuser[3:0] == 4'd15);

  // An admitted frame keeps every beat and a dropped frame keeps none
  a_no_truncation :
  assert property (@(posedge clk) disable iff (!rst_n)
      punt_fire && in_frame && !dropping |-> punt_push);

  a_drop_whole :
  assert property (@(posedge clk) disable iff (!rst_n) punt_fire && dropping |-> !punt_push);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) punt_push |-> punt_ready);

endmodule

bind kn_hif kn_hif_chk u_kn_hif_chk (.*);
