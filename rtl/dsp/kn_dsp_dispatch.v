// Thread assignment and bank load
module kn_dsp_dispatch (
    clk,
    rst_n,
    cfg_dispatch,
    cfg_quarantine,
    cl_dsp_idle,
    cl_dsp_failed,
    allow,
    ready_valid,
    ready_ctx,
    ready_no_lock,
    ready_reissued,
    ready_pop,
    a_rd_en,
    a_rd_addr,
    a_rd_data,
    b_rd_req,
    b_rd_grant,
    b_rd_addr,
    b_rd_data,
    t_wr_en,
    t_wr_addr,
    t_wr_data,
    dsp_cl_valid,
    dsp_cl_thread,
    dsp_cl_beat,
    dsp_cl_data,
    dsp_cl_entry,
    dsp_cl_ctx,
    dsp_cl_seq,
    retired,
    retired_thread,
    running_count,
    reissue_mark
);

  `include "kn_defs.vh"
  `include "kn_dsp_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [KN_CLASSES*KN_DSP_ENTRY_ADDR_W-1:0] cfg_dispatch;
  input wire [KN_ENGINES-1:0] cfg_quarantine;
  input wire [KN_THREADS-1:0] cl_dsp_idle;
  input wire [KN_ENGINES-1:0] cl_dsp_failed;
  input wire allow;
  input wire ready_valid;
  input wire [KN_CTX_W-1:0] ready_ctx;
  input wire ready_no_lock;
  input wire ready_reissued;
  output wire ready_pop;
  output wire a_rd_en;
  output wire [KN_CTX_W-1:0] a_rd_addr;
  input wire [KN_DSP_A_W-1:0] a_rd_data;
  output wire b_rd_req;
  input wire b_rd_grant;
  output wire [KN_CTX_W-1:0] b_rd_addr;
  input wire [KN_DSP_B_W-1:0] b_rd_data;
  output wire t_wr_en;
  output wire [KN_THREAD_W-1:0] t_wr_addr;
  output wire [KN_DSP_T_W-1:0] t_wr_data;
  output wire dsp_cl_valid;
  output reg [KN_THREAD_W-1:0] dsp_cl_thread;
  output reg dsp_cl_beat;
  output reg [KN_DATA_W-1:0] dsp_cl_data;
  output reg [KN_DSP_ENTRY_ADDR_W-1:0] dsp_cl_entry;
  output reg [KN_CTX_W-1:0] dsp_cl_ctx;
  output reg [KN_SEQ_W-1:0] dsp_cl_seq;
  input wire retired;
  input wire [KN_THREAD_W-1:0] retired_thread;
  output reg [KN_THREAD_W:0] running_count;
  output reg [KN_THREADS-1:0] reissue_mark;

  localparam [2:0] D_IDLE = 3'd0;
  localparam [2:0] D_READ = 3'd1;
  localparam [2:0] D_BEAT0 = 3'd2;
  localparam [2:0] D_BEAT1 = 3'd3;
  localparam [2:0] D_RESELECT = 3'd4;

  integer slot;
  integer index;

  reg [2:0] state;
  reg fields_due;
  reg [KN_CTX_W-1:0] ctx;
  reg no_lock;
  reg reissued;
  reg [KN_THREAD_W-1:0] thread;
  reg [511:0] fields;
  reg [KN_KEY_W-1:0] key;
  reg [KN_SEQ_W-1:0] seq;
  reg [KN_LINE_W-1:0] line;
  reg [KN_STATUS_W-1:0] status;
  reg [KN_DSP_ENTRY_W-1:0] entry;
  reg [KN_ENTRY_W-1:0] entry_index;
  reg out_valid;
  reg [KN_THREADS-1:0] running;
  reg [KN_ENGINES-1:0] failed_q;

  // Offer threads in engine-interleaved order: slot s is thread s[5:4] of engine s[3:0]
  reg [KN_THREADS-1:0] slot_free;
  reg [KN_THREADS-1:0] claimed;

  always @(*) begin
    claimed = running;
    if (state != D_IDLE) begin
      claimed[thread] = 1'b1;
    end
    for (slot = 0; slot < KN_THREADS; slot = slot + 1) begin
      slot_free[slot] = cl_dsp_idle[{slot[3:0], slot[5:4]}] && !claimed[{slot[3:0], slot[5:4]}] &&
                        !cfg_quarantine[slot[3:0]] && !cl_dsp_failed[slot[3:0]];
    end
  end

  wire [KN_THREADS-1:0] grant;
  wire [KN_THREAD_W-1:0] grant_slot;
  wire thread_free = |slot_free;
  wire [KN_THREAD_W-1:0] grant_thread = {grant_slot[3:0], grant_slot[5:4]};

  // Start the next packet while beat 0 of the previous one is on the bus
  wire refused = out_valid && !dsp_cl_beat &&
                 (cfg_quarantine[dsp_cl_thread[KN_THREAD_W-1:KN_TID_W]] ||
                  cl_dsp_failed[dsp_cl_thread[KN_THREAD_W-1:KN_TID_W]]);
  wire slot_open = state == D_IDLE || (state == D_BEAT1 && !refused);
  assign ready_pop = slot_open && ready_valid && thread_free && allow;
  wire reselect = state == D_RESELECT && thread_free;

  kn_arb_rr #(
      .N(KN_THREADS)
  ) u_thread_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (slot_free),
      .advance    (ready_pop || reselect),
      .grant      (grant),
      .grant_index(grant_slot)
  );

  // Context reads
  assign a_rd_en   = ready_pop;
  assign a_rd_addr = ready_ctx;
  assign b_rd_req  = state == D_READ && !no_lock;
  assign b_rd_addr = ctx;
  wire line_read = b_rd_req && b_rd_grant;

  wire [KN_STATUS_W-1:0] read_status = no_lock ? KN_ST_NO_FLOW :
      b_rd_data[KN_DSP_B_STATUS_LSB+:KN_STATUS_W];
  wire [KN_DSP_ENTRY_W-1:0] read_entry = no_lock ? {KN_DSP_ENTRY_W{1'b0}} :
      b_rd_data[KN_DSP_B_ENTRY_LSB+:KN_DSP_ENTRY_W];

  // Bank word 26 carries the entry index of a line whose entry is known
  wire read_indexed = read_entry[KN_ENTRY_W] && (read_status == KN_ST_HIT ||
                      read_status == KN_ST_NEW || read_status == KN_ST_POISONED);
  wire [KN_ENTRY_W-1:0] read_index = read_indexed ? read_entry[KN_ENTRY_W-1:0] : {KN_ENTRY_W{1'b0}};

  // Bank words
  wire [KN_STATUS_W-1:0] send_status = state == D_BEAT0 ? read_status : status;
  wire [KN_LINE_W-1:0] send_line = state == D_BEAT0 ? b_rd_data[KN_LINE_W-1:0] : line;
  wire has_line = status == KN_ST_HIT || status == KN_ST_NEW || status == KN_ST_POISONED ||
                  status == KN_ST_ALIAS;
  wire [511:0] beat0 = {fields[511:29], reissued, fields[27:4], send_status};
  // Put the entry index into bank word 26, whose bits 29:8 are zero in the line itself
  reg [KN_LINE_W-1:0] indexed_line;

  always @(*) begin
    indexed_line = line;
    indexed_line[(KN_BANK_ENTRY_WORD-KN_BW_KEY)*KN_DSP_WORD_W+KN_BANK_ENTRY_LSB+:KN_ENTRY_W] = entry_index;
  end

  wire [511:0] beat1 = has_line ? indexed_line : {192'd0, key};
  wire [KN_CLASS_W-1:0] packet_class = fields[KN_INFO_CLASS_LSB+:KN_CLASS_W];
  wire [31:0] word0 = fields[31:0];
  wire [31:0] word5 = fields[KN_BW_L4*32+:32];
  wire [31:0] hdr_info = {word0[27:21], 1'b0, word5[31:16], word5[7:0]};

  // Sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= D_IDLE;
      fields_due <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      fields_due <= ready_pop;
      out_valid  <= 1'b0;
      case (state)
        D_IDLE: begin
          if (ready_pop) state <= D_READ;
        end
        D_READ: begin
          if (no_lock || line_read) state <= D_BEAT0;
        end
        D_BEAT0: begin
          out_valid <= 1'b1;
          state <= D_BEAT1;
        end
        D_BEAT1: begin
          if (refused) begin
            state <= D_RESELECT;
          end else begin
            out_valid <= 1'b1;
            state <= ready_pop ? D_READ : D_IDLE;
          end
        end
        default: begin
          if (reselect) begin
            out_valid <= 1'b1;
            state <= D_BEAT1;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (ready_pop) begin
      ctx <= ready_ctx;
      no_lock <= ready_no_lock;
      reissued <= ready_reissued;
      thread <= grant_thread;
    end
    if (reselect) begin
      thread <= grant_thread;
    end
    if (fields_due) begin
      fields <= a_rd_data[511:0];
      key <= a_rd_data[KN_DSP_A_KEY_LSB+:KN_KEY_W];
      seq <= a_rd_data[KN_DSP_A_SEQ_LSB+:KN_SEQ_W];
    end
    if (state == D_BEAT0) begin
      status <= send_status;
      line   <= send_line;
      entry  <= read_entry;
      entry_index <= read_index;
    end
  end

  // Bus beats
  assign dsp_cl_valid = out_valid && !refused;

  always @(posedge clk) begin
    if (state == D_BEAT0 || reselect) begin
      dsp_cl_thread <= state == D_BEAT0 ? thread : grant_thread;
      dsp_cl_beat   <= 1'b0;
      dsp_cl_data   <= beat0;
      dsp_cl_ctx    <= ctx;
      dsp_cl_seq    <= seq;
    end else if (state == D_BEAT1 && !refused) begin
      dsp_cl_beat  <= 1'b1;
      dsp_cl_data  <= beat1;
      dsp_cl_entry <= cfg_dispatch[packet_class*KN_DSP_ENTRY_ADDR_W+:KN_DSP_ENTRY_ADDR_W];
    end
  end

  // Record the thread's packet when beat 0 is taken
  wire started = state == D_BEAT1 && !refused;
  assign t_wr_en = started;
  assign t_wr_addr = dsp_cl_thread;
  assign t_wr_data = {
    word0[KN_INFO_DIR],
    entry,
    ctx,
    status,
    no_lock,
    hdr_info,
    has_line ? line[KN_LINE_W-1:320] : 192'd0
  };

  // Running threads and reissue marks of failed engines
  wire [KN_ENGINES-1:0] failing = cl_dsp_failed & ~failed_q;
  reg  [KN_THREADS-1:0] failing_threads;

  always @(*) begin
    for (index = 0; index < KN_THREADS; index = index + 1) begin
      failing_threads[index] = running[index] && failing[index/KN_THREADS_PER_ENG];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= {KN_THREADS{1'b0}};
      running_count <= {(KN_THREAD_W + 1) {1'b0}};
      reissue_mark <= {KN_THREADS{1'b0}};
      failed_q <= {KN_ENGINES{1'b0}};
    end else begin
      failed_q <= cl_dsp_failed;
      reissue_mark <= reissue_mark | failing_threads;
      if (started) begin
        running[dsp_cl_thread] <= 1'b1;
        reissue_mark[dsp_cl_thread] <= 1'b0;
      end
      if (retired) begin
        running[retired_thread] <= 1'b0;
      end
      if (started && !retired) begin
        running_count <= running_count + 1'b1;
      end else if (retired && !started) begin
        running_count <= running_count - 1'b1;
      end
    end
  end

  wire unused = ^{grant, word0, word5};

endmodule
