// Host punt and inject queues
module kn_hif #(
    parameter PUNT_BEATS   = 64,
    parameter INJECT_BEATS = 4
) (
    clk,
    rst_n,
    init_done,
    tx_hif_tvalid,
    tx_hif_tready,
    tx_hif_tdata,
    tx_hif_tkeep,
    tx_hif_tlast,
    tx_hif_tuser,
    tx_hif_tlen,
    m_host_tvalid,
    m_host_tready,
    m_host_tdata,
    m_host_tkeep,
    m_host_tlast,
    m_host_tuser,
    s_host_tvalid,
    s_host_tready,
    s_host_tdata,
    s_host_tkeep,
    s_host_tlast,
    s_host_tuser,
    s_inj_tvalid,
    s_inj_tready,
    s_inj_tdata,
    s_inj_tkeep,
    s_inj_tlast,
    s_inj_tuser,
    cnt_event,
    hif_ev_valid,
    hif_ev_code,
    hif_ev_unit,
    hif_ev_addr,
    hif_ev_syndrome,
    hif_queue_status
);

  `include "kn_defs.vh"
  `include "kn_ctl_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire init_done;

  // Punt stream from transmit and to the host
  input wire tx_hif_tvalid;
  output wire tx_hif_tready;
  input wire [KN_DATA_W-1:0] tx_hif_tdata;
  input wire [KN_KEEP_W-1:0] tx_hif_tkeep;
  input wire tx_hif_tlast;
  input wire [KN_TUSER_W-1:0] tx_hif_tuser;
  input wire [KN_LEN_W-1:0] tx_hif_tlen;
  output wire m_host_tvalid;
  input wire m_host_tready;
  output wire [KN_DATA_W-1:0] m_host_tdata;
  output wire [KN_KEEP_W-1:0] m_host_tkeep;
  output wire m_host_tlast;
  output wire [KN_TUSER_W-1:0] m_host_tuser;

  // Inject stream from the host and to receive
  input wire s_host_tvalid;
  output wire s_host_tready;
  input wire [KN_DATA_W-1:0] s_host_tdata;
  input wire [KN_KEEP_W-1:0] s_host_tkeep;
  input wire s_host_tlast;
  input wire [KN_TUSER_W-1:0] s_host_tuser;
  output wire s_inj_tvalid;
  input wire s_inj_tready;
  output wire [KN_DATA_W-1:0] s_inj_tdata;
  output wire [KN_KEEP_W-1:0] s_inj_tkeep;
  output wire s_inj_tlast;
  output wire [KN_TUSER_W-1:0] s_inj_tuser;

  // Counters, drop events and queue levels
  output reg [KN_CNT_NUM-1:0] cnt_event;
  output reg hif_ev_valid;
  output wire [KN_CTL_EV_CODE_W-1:0] hif_ev_code;
  output wire [KN_CTL_UNIT_W-1:0] hif_ev_unit;
  output reg [KN_CTL_EV_WORD_W-1:0] hif_ev_addr;
  output reg [KN_CTL_EV_WORD_W-1:0] hif_ev_syndrome;
  output wire [KN_CTL_HOST_QUEUE_W-1:0] hif_queue_status;

  localparam integer PUNT_COUNT_W = $clog2(PUNT_BEATS) + 1;
  localparam integer INJECT_COUNT_W = $clog2(INJECT_BEATS) + 1;
  localparam integer BYTE_W = $clog2(KN_KEEP_W);
  localparam integer PUNT_W = KN_DATA_W + KN_TUSER_W + 1 + BYTE_W;
  localparam integer INJECT_W = KN_DATA_W + KN_KEEP_W + KN_TUSER_W + 1;
  localparam integer TUSER_KEPT_W = 16;
  localparam integer LEVEL_W = 8;

  assign hif_ev_code = KN_EV_PUNT_DROP;
  assign hif_ev_unit = KN_UNIT_HIF;

  // Punt input register
  // A beat that the admission stage cannot take waits here, so tx_hif_tready comes from a flop
  // instead of from the admission compare, which in the block would close a loop through kn_tx.
  reg skid_valid;
  reg [KN_DATA_W-1:0] skid_data;
  reg [BYTE_W-1:0] skid_last_byte;
  reg skid_last;
  reg [KN_TUSER_W-1:0] skid_user;
  reg [KN_LEN_W-1:0] skid_len;

  assign tx_hif_tready = rst_n && !skid_valid;

  wire input_fire = tx_hif_tvalid && tx_hif_tready;

  // Byte count of the last beat, from its contiguous tkeep
  wire [KN_KEEP_W-1:0] keep_top = tx_hif_tkeep & ~{1'b0, tx_hif_tkeep[KN_KEEP_W-1:1]};
  reg  [   BYTE_W-1:0] keep_last;
  integer keep_bit;

  always @(*) begin
    keep_last = {BYTE_W{1'b0}};
    for (keep_bit = 0; keep_bit < KN_KEEP_W; keep_bit = keep_bit + 1) begin
      if (keep_top[keep_bit]) begin
        keep_last = keep_last | keep_bit[BYTE_W-1:0];
      end
    end
  end

  // Select the waiting beat ahead of the port
  wire beat_valid = skid_valid || tx_hif_tvalid;
  wire [KN_DATA_W-1:0] beat_data = skid_valid ? skid_data : tx_hif_tdata;
  wire [BYTE_W-1:0] beat_last_byte = skid_valid ? skid_last_byte : keep_last;
  wire beat_last = skid_valid ? skid_last : tx_hif_tlast;
  wire [KN_TUSER_W-1:0] beat_user = skid_valid ? skid_user : tx_hif_tuser;
  wire [KN_LEN_W-1:0] beat_len = skid_valid ? skid_len : tx_hif_tlen;

  // Punt admission
  wire punt_ready;
  wire [PUNT_COUNT_W-1:0] punt_count;
  reg in_frame;
  reg dropping;

  localparam integer BEAT_ROUND = KN_KEEP_W - 1;

  wire [KN_LEN_W:0] frame_bytes = {1'b0, beat_len} + BEAT_ROUND[KN_LEN_W:0];
  wire [KN_LEN_W:0] frame_beats = frame_bytes >> BYTE_W;
  wire [PUNT_COUNT_W-1:0] free_beats = PUNT_BEATS[PUNT_COUNT_W-1:0] - punt_count;
  wire first_beat = !in_frame;

  // A frame longer than the whole queue is admitted into an empty queue and may then
  // hold off the transmit side until the host drains it.
  wire admit = (frame_beats <= {{(KN_LEN_W + 1 - PUNT_COUNT_W) {1'b0}}, free_beats}) || (punt_count == {PUNT_COUNT_W{1'b0}});
  wire drop = dropping || (first_beat && !admit);

  wire punt_fire = beat_valid && (drop || punt_ready);
  wire punt_push = punt_fire && !drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= 1'b0;
      dropping <= 1'b0;
    end else if (punt_fire) begin
      in_frame <= !beat_last;
      dropping <= drop && !beat_last;
    end
  end

  // Hold a port beat that admission did not take
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid <= 1'b0;
    end else if (skid_valid) begin
      skid_valid <= !punt_fire;
    end else begin
      skid_valid <= input_fire && !punt_fire;
    end
  end

  always @(posedge clk) begin
    if (!skid_valid) begin
      skid_data <= tx_hif_tdata;
      skid_last_byte <= keep_last;
      skid_last <= tx_hif_tlast;
      skid_user <= tx_hif_tuser;
      skid_len <= tx_hif_tlen;
    end
  end

  // Punt queue
  wire [PUNT_W-1:0] punt_out;
  wire [BYTE_W-1:0] punt_out_last_byte = punt_out[KN_DATA_W+KN_TUSER_W+1+:BYTE_W];

  kn_fifo #(
      .WIDTH  (PUNT_W),
      .DEPTH  (PUNT_BEATS),
      .USE_RAM(1)
  ) u_punt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (punt_push),
      .in_ready (punt_ready),
      .in_data  ({beat_last_byte, beat_last, beat_user, beat_data}),
      .out_valid(m_host_tvalid),
      .out_ready(m_host_tready),
      .out_data (punt_out),
      .count    (punt_count)
  );

  assign m_host_tdata = punt_out[KN_DATA_W-1:0];
  assign m_host_tuser = punt_out[KN_DATA_W+:KN_TUSER_W];
  assign m_host_tlast = punt_out[KN_DATA_W+KN_TUSER_W];
  assign m_host_tkeep = m_host_tlast ? ({KN_KEEP_W{1'b1}} >> (~punt_out_last_byte)) :
      {KN_KEEP_W{1'b1}};

  // Punt counters and drop events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_event <= {KN_CNT_NUM{1'b0}};
      hif_ev_valid <= 1'b0;
      hif_ev_addr <= {KN_CTL_EV_WORD_W{1'b0}};
      hif_ev_syndrome <= {KN_CTL_EV_WORD_W{1'b0}};
    end else begin
      cnt_event <= {KN_CNT_NUM{1'b0}};
      cnt_event[KN_CNT_PUNT_FRAMES] <= m_host_tvalid && m_host_tready && m_host_tlast;
      cnt_event[KN_CNT_PUNT_DROPS] <= punt_fire && first_beat && drop;
      hif_ev_valid <= punt_fire && first_beat && drop;
      hif_ev_addr <= {{(KN_CTL_EV_WORD_W - KN_LEN_W) {1'b0}}, beat_len};
      hif_ev_syndrome <= {{(KN_CTL_EV_WORD_W - TUSER_KEPT_W) {1'b0}}, beat_user[TUSER_KEPT_W-1:0]};
    end
  end

  // Inject queue
  wire [INJECT_W-1:0] inject_out;
  wire inject_ready;
  wire [INJECT_COUNT_W-1:0] inject_count;
  wire [KN_TUSER_W-1:0] inject_user = {
    s_host_tuser[KN_TUSER_W-1:KN_TU_PORT_LSB+KN_PORT_W], KN_PORT_HOST[KN_PORT_W-1:0]
  };

  wire unused_host_port = ^s_host_tuser[KN_TU_PORT_LSB+:KN_PORT_W];

  assign s_host_tready = rst_n && init_done && inject_ready;

  kn_fifo #(
      .WIDTH  (INJECT_W),
      .DEPTH  (INJECT_BEATS),
      .USE_RAM(0)
  ) u_inject (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_host_tvalid && s_host_tready),
      .in_ready (inject_ready),
      .in_data  ({s_host_tlast, inject_user, s_host_tkeep, s_host_tdata}),
      .out_valid(s_inj_tvalid),
      .out_ready(s_inj_tready),
      .out_data (inject_out),
      .count    (inject_count)
  );

  assign s_inj_tdata = inject_out[KN_DATA_W-1:0];
  assign s_inj_tkeep = inject_out[KN_DATA_W+:KN_KEEP_W];
  assign s_inj_tuser = inject_out[KN_DATA_W+KN_KEEP_W+:KN_TUSER_W];
  assign s_inj_tlast = inject_out[INJECT_W-1];

  // Queue levels for HOST_QUEUE
  assign hif_queue_status = {
    {(KN_CTL_HOST_QUEUE_W - 2 * LEVEL_W) {1'b0}},
    {(LEVEL_W - INJECT_COUNT_W) {1'b0}},
    inject_count,
    {(LEVEL_W - PUNT_COUNT_W) {1'b0}},
    punt_count
  };

endmodule
