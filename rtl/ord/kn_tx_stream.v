// Transmit realigner and streams
module kn_tx_stream (
    clk,
    rst_n,
    job_valid,
    job_ready,
    job_send,
    job_free,
    job_host,
    job_tuser,
    job_len,
    job_head,
    job_cells,
    job_uncorr,
    job_seq,
    job_shift,
    job_data,
    job_residue,
    body_valid,
    body_ready,
    body_data,
    body_uncorr,
    free_valid,
    free_ready,
    free_head,
    free_cells,
    m_mac_tvalid,
    m_mac_tready,
    m_mac_tdata,
    m_mac_tkeep,
    m_mac_tlast,
    m_mac_tuser,
    tx_hif_tvalid,
    tx_hif_tready,
    tx_hif_tdata,
    tx_hif_tkeep,
    tx_hif_tlast,
    tx_hif_tuser,
    stream_idle,
    cnt_event,
    ev_valid,
    ev_seq,
    ev_addr,
    ev_syndrome
);

  // The shared definitions serve every unit, so most of them are unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "kn_defs.vh"
  `include "kn_ord_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HALF_W = KN_CELL_W / 2;

  input wire clk;
  input wire rst_n;
  input wire job_valid;
  output wire job_ready;
  input wire job_send;
  input wire job_free;
  input wire job_host;
  input wire [KN_TUSER_W-1:0] job_tuser;
  input wire [KN_LEN_W-1:0] job_len;
  input wire [KN_CELL_IDX_W-1:0] job_head;
  input wire [7:0] job_cells;
  input wire [1:0] job_uncorr;
  input wire [KN_SEQ_W-1:0] job_seq;
  input wire [1:0] job_shift;
  input wire [KN_CELL_W-1:0] job_data;
  input wire [31:0] job_residue;
  input wire body_valid;
  output wire body_ready;
  input wire [KN_CELL_W-1:0] body_data;
  input wire [1:0] body_uncorr;
  output wire free_valid;
  input wire free_ready;
  output wire [KN_CELL_IDX_W-1:0] free_head;
  output wire [7:0] free_cells;
  output wire m_mac_tvalid;
  input wire m_mac_tready;
  output wire [KN_DATA_W-1:0] m_mac_tdata;
  output wire [KN_KEEP_W-1:0] m_mac_tkeep;
  output wire m_mac_tlast;
  output wire [KN_TUSER_W-1:0] m_mac_tuser;
  output wire tx_hif_tvalid;
  input wire tx_hif_tready;
  output wire [KN_DATA_W-1:0] tx_hif_tdata;
  output wire [KN_KEEP_W-1:0] tx_hif_tkeep;
  output wire tx_hif_tlast;
  output wire [KN_TUSER_W-1:0] tx_hif_tuser;
  output wire stream_idle;
  output reg [KN_CNT_NUM-1:0] cnt_event;
  output reg ev_valid;
  output reg [KN_SEQ_W-1:0] ev_seq;
  output reg [31:0] ev_addr;
  output reg [31:0] ev_syndrome;

  // Current job
  reg cur_valid;
  reg cur_send;
  reg cur_free;
  reg cur_host;
  reg [KN_TUSER_W-1:0] cur_tuser;
  reg [KN_LEN_W-1:0] cur_len;
  reg [KN_CELL_IDX_W-1:0] cur_head;
  reg [7:0] cur_cells;
  reg [1:0] cur_uncorr;
  reg [KN_SEQ_W-1:0] cur_seq;
  reg [1:0] cur_shift;
  reg [KN_CELL_W-1:0] cur_data;
  reg [8:0] step;
  reg [8:0] halves;
  reg [KN_LEN_W:0] remaining;
  reg [7:0] body_left;
  reg draining;
  reg [HALF_W-1:0] previous;

  // Output register
  reg out_valid;
  reg out_host;
  reg [KN_DATA_W-1:0] out_data;
  reg [KN_KEEP_W-1:0] out_keep;
  reg out_last;
  reg [KN_TUSER_W-1:0] out_user;
  reg [KN_SEQ_W-1:0] out_seq;
  reg [KN_CELL_IDX_W-1:0] out_head;
  reg [8:0] out_step;
  wire out_fire = out_valid & (out_host ? tx_hif_tready : m_mac_tready);
  wire out_open = ~out_valid | out_fire;

  // Select the input half of this step
  wire flush = step == halves;
  wire from_header = step < 9'd2;
  wire [HALF_W-1:0] in_half = from_header ? (step[0] ? cur_data[HALF_W+:HALF_W] : cur_data[0+:HALF_W]) :
      (step[0] ? body_data[HALF_W+:HALF_W] : body_data[0+:HALF_W]);
  wire in_bad = ~flush & (from_header ? cur_uncorr[step[0]] : body_uncorr[step[0]]);
  wire in_ready = flush | from_header | body_valid;
  wire cell_done = ~from_header & ~flush & (step[0] | (step == halves - 1'b1));

  // Form the output beat
  reg [KN_DATA_W-1:0] beat;
  reg beat_made;

  always @(*) begin
    beat = in_half;
    beat_made = ~flush;
    case (cur_shift)
      KN_SHIFT_INSERT: begin
        beat = flush ? {{(HALF_W - 32) {1'b0}}, previous[HALF_W-32+:32]} :
            {in_half[0+:HALF_W-32], previous[HALF_W-32+:32]};
        beat_made = 1'b1;
      end
      KN_SHIFT_REMOVE: begin
        if (flush || (step == 9'd0)) begin
          beat = {32'd0, (flush ? previous[32+:HALF_W-32] : in_half[32+:HALF_W-32])};
          beat_made = flush | in_bad;
        end else begin
          beat = {in_half[0+:32], previous[32+:HALF_W-32]};
          beat_made = 1'b1;
        end
      end
      default: ;
    endcase
  end

  wire beat_last = (remaining <= 15'd64) | in_bad;
  wire [KN_KEEP_W-1:0] beat_keep = (remaining >= 15'd64) ? {KN_KEEP_W{1'b1}} :
      ~({KN_KEEP_W{1'b1}} << remaining[5:0]);

  // Advance the current job
  wire streaming = cur_valid & cur_send & ~draining;
  wire stream_step = streaming & in_ready & (~beat_made | out_open) & (~beat_last | ~beat_made |
      ~cur_free | free_ready | in_bad);
  wire stream_end = stream_step & beat_made & beat_last;
  wire drain_step = cur_valid & draining & (body_left != 8'd0) & body_valid;
  wire body_pop = drain_step | (stream_step & cell_done);
  wire body_empty_after = (body_left == 8'd0) | ((body_left == 8'd1) & body_pop);
  wire job_end_ready = ~cur_free | free_ready;
  wire finish = cur_valid & job_end_ready & (~cur_send | (draining & body_empty_after) |
      (stream_end & (~in_bad | body_empty_after)));

  assign body_ready = body_pop;
  assign free_valid = finish & cur_free;
  assign free_head  = cur_head;
  assign free_cells = cur_cells;
  assign job_ready  = ~cur_valid | finish;

  wire [KN_LEN_W:0] out_len = (job_shift == KN_SHIFT_INSERT) ? {1'b0, job_len} + 15'd4 :
      (job_shift == KN_SHIFT_REMOVE) ? {1'b0, job_len} - 15'd4 : {1'b0, job_len};
  wire [KN_LEN_W:0] len_up = {1'b0, job_len} + 15'd63;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      step <= 9'd0;
      halves <= 9'd0;
      remaining <= {(KN_LEN_W + 1) {1'b0}};
      body_left <= 8'd0;
      draining <= 1'b0;
    end else if (job_ready) begin
      cur_valid <= job_valid;
      step <= 9'd0;
      halves <= len_up[14:6];
      remaining <= out_len;
      body_left <= job_send ? job_cells - 8'd1 : 8'd0;
      draining <= 1'b0;
    end else begin
      if (stream_step) begin
        step <= step + {8'd0, ~flush};
        if (beat_made) begin
          remaining <= remaining - 15'd64;
        end
        if (in_bad) begin
          draining <= 1'b1;
        end
      end
      if (body_pop) begin
        body_left <= body_left - 8'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (job_ready) begin
      cur_send <= job_send;
      cur_free <= job_free;
      cur_host <= job_host;
      cur_tuser <= job_tuser;
      cur_len <= job_len;
      cur_head <= job_head;
      cur_cells <= job_cells;
      cur_uncorr <= job_uncorr;
      cur_seq <= job_seq;
      cur_shift <= job_shift;
      cur_data <= job_data;
      previous <= {job_residue, {(HALF_W - 32) {1'b0}}};
    end else if (stream_step & ~flush) begin
      previous <= in_half;
    end
  end

  // Load the output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_open) begin
      out_valid <= stream_step & beat_made;
    end
  end

  always @(posedge clk) begin
    if (out_open & stream_step & beat_made) begin
      out_host <= cur_host;
      out_data <= beat;
      out_keep <= beat_keep;
      out_last <= beat_last;
      out_user <= cur_tuser | ({{(KN_TUSER_W - 1) {1'b0}}, in_bad} << KN_TU_ERROR);
      out_seq <= cur_seq;
      out_head <= cur_head;
      out_step <= step;
    end
  end

  assign m_mac_tvalid  = out_valid & ~out_host;
  assign m_mac_tdata   = out_data;
  assign m_mac_tkeep   = out_keep;
  assign m_mac_tlast   = out_last;
  assign m_mac_tuser   = out_user;
  assign tx_hif_tvalid = out_valid & out_host;
  assign tx_hif_tdata  = out_data;
  assign tx_hif_tkeep  = out_keep;
  assign tx_hif_tlast  = out_last;
  assign tx_hif_tuser  = out_user;
  assign stream_idle   = ~cur_valid & ~out_valid;

  // Count frames as their last beat leaves
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_event <= {KN_CNT_NUM{1'b0}};
    end else begin
      cnt_event <= {KN_CNT_NUM{1'b0}};
      cnt_event[KN_CNT_TX_FRAMES] <= out_fire & out_last & ~out_host;
      cnt_event[KN_CNT_PUNT_FRAMES] <= out_fire & out_last & out_host;
      cnt_event[KN_CNT_TX_ABORTED] <= out_fire & out_last & out_user[KN_TU_ERROR];
    end
  end

  // Report an aborted frame as its last beat leaves, with the half at which it was cut
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid <= 1'b0;
      ev_seq <= {KN_SEQ_W{1'b0}};
      ev_addr <= 32'd0;
      ev_syndrome <= 32'd0;
    end else begin
      ev_valid <= out_fire & out_last & out_user[KN_TU_ERROR];
      if (out_fire & out_last & out_user[KN_TU_ERROR]) begin
        ev_seq <= out_seq;
        ev_addr <= {{(32 - KN_CELL_IDX_W) {1'b0}}, out_head};
        ev_syndrome <= {15'd0, out_host, 7'd0, out_step};
      end
    end
  end

  wire unused_ok = ^{cur_len, previous[31:0], len_up[5:0]};

endmodule
