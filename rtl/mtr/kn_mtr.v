// Meter unit
module kn_mtr (
    clk,
    rst_n,
    cl_mtr_valid,
    cl_mtr_ready,
    cl_mtr_thread,
    cl_mtr_index,
    cl_mtr_bytes,
    cl_mtr_color,
    cl_mtr_ts,
    cl_mtr_ctx,
    cl_mtr_seq,
    cl_mtr_call,
    cl_mtr_reissue,
    dsp_mtr_valid,
    dsp_mtr_beat,
    dsp_mtr_ctx,
    dsp_mtr_reissue,
    mtr_cl_valid,
    mtr_cl_thread,
    mtr_cl_color,
    csr_mtr_valid,
    csr_mtr_ready,
    csr_mtr_write,
    csr_mtr_index,
    csr_mtr_cir,
    csr_mtr_cbs,
    csr_mtr_ebs,
    csr_mtr_aware,
    mtr_csr_rvalid,
    mtr_csr_tc,
    mtr_csr_te,
    mtr_csr_last,
    mtr_init_start,
    mtr_init_busy,
    age_mtr_scrub_valid,
    age_mtr_scrub_ready,
    age_mtr_scrub_row,
    mtr_err_valid,
    mtr_err_code,
    mtr_err_row,
    mtr_err_syndrome,
    mtr_err_seq,
    mtr_cnt_ops,
    mtr_cnt_corrected,
    mtr_cnt_uncorrected,
    mtr_cnt_refused
);

  `include "kn_defs.vh"
  `include "kn_mtr_defs.vh"

  localparam integer FRONT_W = MTR_CFG_W + KN_TS_W;
  localparam integer REFILL_W = KN_TOKEN_W + 1;
  localparam integer SIGNED_W = KN_TOKEN_W + 3;
  localparam integer DRAIN_W = 4;
  localparam [KN_METER_W-1:0] LAST_ROW = {KN_METER_W{1'b1}};
  localparam [KN_METER_CALL_W-1:0] JOURNAL_CALLS = KN_METER_CALLS[KN_METER_CALL_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire cl_mtr_valid;
  output wire cl_mtr_ready;
  input wire [KN_THREAD_W-1:0] cl_mtr_thread;
  input wire [KN_METER_W-1:0] cl_mtr_index;
  input wire [MTR_BYTES_W-1:0] cl_mtr_bytes;
  input wire [1:0] cl_mtr_color;
  input wire [KN_TS_W-1:0] cl_mtr_ts;
  input wire [KN_CTX_W-1:0] cl_mtr_ctx;
  input wire [KN_SEQ_W-1:0] cl_mtr_seq;
  input wire [KN_METER_CALL_W-1:0] cl_mtr_call;
  input wire cl_mtr_reissue;
  input wire dsp_mtr_valid;
  input wire dsp_mtr_beat;
  input wire [KN_CTX_W-1:0] dsp_mtr_ctx;
  input wire dsp_mtr_reissue;
  output reg mtr_cl_valid;
  output reg [KN_THREAD_W-1:0] mtr_cl_thread;
  output wire [1:0] mtr_cl_color;
  input wire csr_mtr_valid;
  output wire csr_mtr_ready;
  input wire csr_mtr_write;
  input wire [KN_METER_W-1:0] csr_mtr_index;
  input wire [KN_RATE_W-1:0] csr_mtr_cir;
  input wire [KN_BURST_W-1:0] csr_mtr_cbs;
  input wire [KN_BURST_W-1:0] csr_mtr_ebs;
  input wire csr_mtr_aware;
  output reg mtr_csr_rvalid;
  output wire [KN_TOKEN_W-1:0] mtr_csr_tc;
  output wire [KN_TOKEN_W-1:0] mtr_csr_te;
  output wire [KN_TS_W-1:0] mtr_csr_last;
  input wire mtr_init_start;
  output wire mtr_init_busy;
  input wire age_mtr_scrub_valid;
  output wire age_mtr_scrub_ready;
  input wire [KN_METER_W-1:0] age_mtr_scrub_row;
  output reg mtr_err_valid;
  output reg [4:0] mtr_err_code;
  output reg [KN_METER_W-1:0] mtr_err_row;
  output reg [7:0] mtr_err_syndrome;
  output reg [KN_SEQ_W-1:0] mtr_err_seq;
  output reg mtr_cnt_ops;
  output reg mtr_cnt_corrected;
  output reg mtr_cnt_uncorrected;
  output reg mtr_cnt_refused;

  // Pipeline control, indexed by stage
  reg [MTR_WRITE_STAGE:1] stage_valid;
  reg [MTR_RESULT_STAGE-1:1] scrub_q;
  reg [1:0] kind_q[1:MTR_RESULT_STAGE-1];
  reg [KN_METER_W-1:0] row_q[1:MTR_RESULT_STAGE];
  reg [KN_THREAD_W-1:0] thread_q[1:MTR_RESULT_STAGE-1];
  reg [1:0] color_q[1:MTR_BUCKET_STAGE];
  reg [MTR_BYTES_W-1:0] bytes_q[1:MTR_BUCKET_STAGE];
  reg [KN_TS_W-1:0] ts_q[1:MTR_FRONT_STAGE];
  reg [MTR_CFG_W-1:0] request_cfg_q[1:MTR_FRONT_STAGE];
  reg [KN_CTX_W-1:0] ctx_q[1:MTR_RESULT_STAGE];
  reg [KN_SEQ_W-1:0] seq_q[1:3];
  reg [KN_METER_CALL_W-1:0] call_q[1:MTR_RESULT_STAGE];
  reg reissue_q[1:2];

  // Journal decision, from stage 3 on
  reg [MTR_WRITE_STAGE:3] journal_hit_q;
  reg [MTR_WRITE_STAGE:3] journal_record_q;
  reg [MTR_JNL_W-1:0] journal_row_q[3:MTR_RESULT_STAGE];
  reg [1:0] journal_color_q[3:MTR_RESULT_STAGE];
  reg [MTR_JNL_W-1:0] journal_write_q;

  // Front results after the front stages
  reg [MTR_CFG_W-1:0] cfg_q[6:MTR_RESULT_STAGE];
  reg [KN_TS_W-1:0] last_q[6:MTR_RESULT_STAGE];
  reg newer_q[6:MTR_BUCKET_STAGE];
  reg restart_q[6:MTR_BUCKET_STAGE];

  // Bypass state
  reg front_hit_q[2:MTR_FRONT_STAGE];
  reg [FRONT_W-1:0] front_q[2:MTR_FRONT_STAGE];
  reg front_direct_q;
  reg token_hit_q[2:MTR_FRONT_STAGE];
  reg [MTR_TOKENS_W-1:0] tokens_q[2:MTR_BUCKET_STAGE];
  reg token_direct_q;

  // Row read at the front stage
  reg [MTR_CFG_W-1:0] ram_cfg;
  reg [KN_TS_W-1:0] ram_last;
  reg [MTR_TOKENS_W-1:0] ram_tokens;
  reg [MTR_WORDS-1:0] ram_correctable;
  reg [MTR_WORDS-1:0] ram_uncorrectable;
  reg [8*MTR_WORDS-1:0] ram_syndrome;

  reg [MTR_ROW_W-1:0] write_row_q;
  reg running;
  reg init_active;
  reg [KN_METER_W-1:0] init_row;
  reg [DRAIN_W-1:0] init_drain;

  wire [MTR_ROW_W-1:0] read_row;
  wire [MTR_CFG_W-1:0] front_cfg;
  wire [KN_TS_W-1:0] front_last;
  wire [KN_METER_DT_W-1:0] front_dt;
  wire front_newer;
  wire front_restart;
  wire [REFILL_W-1:0] refill;
  wire [SIGNED_W-1:0] refill_minus_cbs;
  wire cbs_covers;
  wire ebs_covers;
  wire [KN_BURST_W-1:0] cbs_left;
  wire [KN_BURST_W-1:0] ebs_left;
  wire [KN_TOKEN_W-1:0] result_tc;
  wire [KN_TOKEN_W-1:0] result_te;
  wire [1:0] result_color;
  wire [MTR_TOKENS_W-1:0] result_tokens = {result_te, result_tc};

  // Accept one operation every second cycle, never into a read slot taken by a write
  reg [MTR_ECC_BACKLOG_W-1:0] corrected_backlog;
  reg [MTR_ECC_BACKLOG_W-1:0] uncorrected_backlog;
  localparam [MTR_ECC_BACKLOG_W-1:0] ECC_ROOM = MTR_ECC_ROOM[MTR_ECC_BACKLOG_W-1:0];
  wire count_room = corrected_backlog < ECC_ROOM && uncorrected_backlog < ECC_ROOM;
  wire slot_free = running && !stage_valid[MTR_READ_STAGE] && !stage_valid[MTR_WRITE_STAGE-1];
  wire port_free = slot_free && !mtr_init_busy && count_room;
  wire take_init = slot_free && init_active;
  wire take_csr = port_free && csr_mtr_valid;
  wire take_cluster = port_free && !csr_mtr_valid && cl_mtr_valid;
  wire take_scrub = port_free && !csr_mtr_valid && !cl_mtr_valid && age_mtr_scrub_valid;
  wire take_any = take_init || take_csr || take_cluster || take_scrub;

  assign mtr_init_busy = init_active || init_drain != {DRAIN_W{1'b0}};
  assign csr_mtr_ready = port_free;
  assign cl_mtr_ready = port_free && !csr_mtr_valid;
  assign age_mtr_scrub_ready = port_free && !csr_mtr_valid && !cl_mtr_valid;

  // Walk the table for initialization
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      init_active <= 1'b0;
      init_row <= {KN_METER_W{1'b0}};
      init_drain <= {DRAIN_W{1'b0}};
    end else begin
      running <= 1'b1;
      if (init_drain != {DRAIN_W{1'b0}}) begin
        init_drain <= init_drain - 1'b1;
      end
      if (mtr_init_start) begin
        init_active <= 1'b1;
        init_row <= {KN_METER_W{1'b0}};
      end else if (take_init) begin
        init_row <= init_row + 1'b1;
        if (init_row == LAST_ROW) begin
          init_active <= 1'b0;
          init_drain  <= MTR_WRITE_STAGE[DRAIN_W-1:0];
        end
      end
    end
  end

  // Stage valid and kind
  always @(posedge clk or negedge rst_n) begin : b_kind
    integer stage;
    if (!rst_n) begin
      stage_valid <= {MTR_WRITE_STAGE{1'b0}};
      scrub_q <= {(MTR_RESULT_STAGE - 1) {1'b0}};
      for (stage = 1; stage < MTR_RESULT_STAGE; stage = stage + 1) begin
        kind_q[stage] <= MTR_OP_METER;
      end
    end else begin
      stage_valid <= {stage_valid[MTR_WRITE_STAGE-1:1], take_any};
      scrub_q <= {scrub_q[MTR_RESULT_STAGE-2:1], take_scrub};
      if (take_init) begin
        kind_q[1] <= MTR_OP_INIT;
      end else if (take_csr) begin
        kind_q[1] <= csr_mtr_write ? MTR_OP_CONFIG : MTR_OP_READ;
      end else if (take_scrub) begin
        kind_q[1] <= MTR_OP_READ;
      end else begin
        kind_q[1] <= MTR_OP_METER;
      end
      for (stage = 2; stage < MTR_RESULT_STAGE; stage = stage + 1) begin
        kind_q[stage] <= kind_q[stage-1];
      end
    end
  end

  // Request fields
  reg [KN_METER_W-1:0] take_row;

  always @(*) begin
    if (take_init) begin
      take_row = init_row;
    end else if (take_csr) begin
      take_row = csr_mtr_index;
    end else if (take_scrub) begin
      take_row = age_mtr_scrub_row;
    end else begin
      take_row = cl_mtr_index;
    end
  end

  always @(posedge clk) begin : b_fields
    integer stage;
    row_q[1] <= take_row;
    if (take_csr) begin
      request_cfg_q[1] <= {1'b0, csr_mtr_aware, csr_mtr_ebs, csr_mtr_cbs, csr_mtr_cir};
    end else begin
      request_cfg_q[1] <= {MTR_CFG_W{1'b0}};
    end
    thread_q[1] <= cl_mtr_thread;
    ctx_q[1] <= cl_mtr_ctx;
    seq_q[1] <= cl_mtr_seq;
    call_q[1] <= cl_mtr_call;
    reissue_q[1] <= cl_mtr_reissue;
    seq_q[2] <= seq_q[1];
    seq_q[3] <= seq_q[2];
    reissue_q[2] <= reissue_q[1];
    color_q[1] <= cl_mtr_color;
    bytes_q[1] <= cl_mtr_bytes;
    ts_q[1] <= cl_mtr_ts;

    for (stage = 2; stage <= MTR_RESULT_STAGE; stage = stage + 1) begin
      row_q[stage] <= row_q[stage-1];
    end
    for (stage = 2; stage < MTR_RESULT_STAGE; stage = stage + 1) begin
      thread_q[stage] <= thread_q[stage-1];
    end
    for (stage = 2; stage <= MTR_RESULT_STAGE; stage = stage + 1) begin
      ctx_q[stage]  <= ctx_q[stage-1];
      call_q[stage] <= call_q[stage-1];
    end
    for (stage = 2; stage <= MTR_BUCKET_STAGE; stage = stage + 1) begin
      color_q[stage] <= color_q[stage-1];
      bytes_q[stage] <= bytes_q[stage-1];
    end
    for (stage = 2; stage <= MTR_FRONT_STAGE; stage = stage + 1) begin
      ts_q[stage] <= ts_q[stage-1];
      request_cfg_q[stage] <= request_cfg_q[stage-1];
    end
  end

  // Stages whose operation changes its meter, the only ones older operations bypass from
  wire [MTR_WRITE_STAGE:1] stage_live = stage_valid & ~{journal_hit_q, 2'b00};

  // Next row access: the write of the operation in stage 11, else the read of the one taken
  wire write_next = stage_live[MTR_WRITE_STAGE-1];
  wire [KN_METER_W-1:0] access_row = stage_valid[MTR_WRITE_STAGE-1] ? row_q[MTR_WRITE_STAGE-1] :
      take_row;
  wire [MTR_BANK_W-1:0] access_bank = access_row[KN_METER_W-1:MTR_BANK_ADDR_W];

  // Row memory in banks. Each bank registers its own address and enables, so no register
  // drives more than one bank's macros, and holds its address while another bank is used.
  wire [MTR_ROW_W*MTR_BANKS-1:0] bank_read;
  genvar bank;

  generate
    for (bank = 0; bank < MTR_BANKS; bank = bank + 1) begin : g_bank
      reg bank_rd_q;
      reg bank_wr_q;
      reg [MTR_BANK_ADDR_W-1:0] bank_addr_q;
      wire selected = access_bank == bank;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bank_rd_q <= 1'b0;
          bank_wr_q <= 1'b0;
        end else begin
          bank_rd_q <= take_any && selected;
          bank_wr_q <= write_next && selected;
        end
      end

      always @(posedge clk) begin
        if ((take_any || write_next) && selected) begin
          bank_addr_q <= access_row[MTR_BANK_ADDR_W-1:0];
        end
      end

      kn_ram_sp #(
          .WIDTH(MTR_ROW_W),
          .DEPTH(MTR_BANK_ROWS)
      ) u_rows (
          .clk    (clk),
          .rd_en  (bank_rd_q),
          .wr_en  (bank_wr_q),
          .addr   (bank_addr_q),
          .wr_data(write_row_q),
          .rd_data(bank_read[bank*MTR_ROW_W+:MTR_ROW_W])
      );
    end
  endgenerate

  assign read_row = bank_read[row_q[MTR_READ_STAGE+1][KN_METER_W-1:MTR_BANK_ADDR_W]*MTR_ROW_W+:MTR_ROW_W];

  // Journal of the meter colors of every context, read and written in the row's slots
  reg [KN_CTX_W-1:0] journal_addr_q;
  wire [MTR_JNL_W-1:0] journal_read;
  wire journal_write = stage_valid[MTR_WRITE_STAGE] && journal_record_q[MTR_WRITE_STAGE];

  always @(posedge clk) begin
    journal_addr_q <= stage_valid[MTR_WRITE_STAGE-1] ? ctx_q[MTR_WRITE_STAGE-1] : cl_mtr_ctx;
  end

  kn_ram_sp #(
      .WIDTH(MTR_JNL_W),
      .DEPTH(KN_CTXS)
  ) u_journal (
      .clk    (clk),
      .rd_en  (stage_valid[MTR_READ_STAGE] && kind_q[MTR_READ_STAGE] == MTR_OP_METER),
      .wr_en  (journal_write),
      .addr   (journal_addr_q),
      .wr_data(journal_write_q),
      .rd_data(journal_read)
  );

  // Capture the first-run dispatches from the dispatch bus
  reg dispatch_new_q;
  reg [KN_CTX_W-1:0] dispatch_ctx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_new_q <= 1'b0;
    end else begin
      dispatch_new_q <= dsp_mtr_valid && !dsp_mtr_beat && !dsp_mtr_reissue;
    end
  end

  always @(posedge clk) begin
    dispatch_ctx_q <= dsp_mtr_ctx;
  end

  // Row valid bits. A context's row is dropped when the context is dispatched to a new packet,
  // so an earlier packet's calls can never answer a later packet with the same sequence number.
  reg [KN_CTXS-1:0] journal_valid;
  reg [KN_CTXS-1:0] journal_valid_next;
  reg journal_valid_q;

  always @(*) begin
    journal_valid_next = journal_valid;
    if (journal_write) begin
      journal_valid_next[journal_addr_q] = 1'b1;
    end
    if (dispatch_new_q) begin
      journal_valid_next[dispatch_ctx_q] = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      journal_valid   <= {KN_CTXS{1'b0}};
      journal_valid_q <= 1'b0;
    end else begin
      journal_valid   <= journal_valid_next;
      journal_valid_q <= journal_valid_next[ctx_q[MTR_READ_STAGE]];
    end
  end

  // Refuse calls past the journal's depth, answer a reissued call from the journal, else
  // record the call if it extends the row
  wire [KN_SEQ_W-1:0] journal_seq = journal_read[MTR_JNL_SEQ_LSB+:KN_SEQ_W];
  wire [MTR_JNL_COUNT_W-1:0] journal_count = journal_read[MTR_JNL_COUNT_LSB+:MTR_JNL_COUNT_W];
  wire [MTR_JNL_COUNT_W-1:0] journal_call = call_q[2];
  wire journal_meter = stage_valid[2] && kind_q[2] == MTR_OP_METER;
  wire journal_refused = journal_meter && call_q[2] >= JOURNAL_CALLS;
  wire journal_same = journal_valid_q && journal_seq == seq_q[2];
  wire journal_hit = journal_meter && !journal_refused && reissue_q[2] && journal_same &&
      journal_count > journal_call;
  wire journal_first = call_q[2] == {KN_METER_CALL_W{1'b0}};
  wire journal_next = journal_same && journal_count == journal_call;
  wire journal_record = journal_meter && !journal_refused && !journal_hit &&
      (journal_first || journal_next);
  wire [1:0] journal_color = journal_refused ? KN_REFUSED :
      journal_read[MTR_JNL_COLORS_LSB+2*call_q[2][MTR_JNL_INDEX_W-1:0]+:2];
  wire [MTR_JNL_W-1:0] journal_base = {
    seq_q[2], journal_call + 1'b1, journal_read[MTR_JNL_COUNT_LSB-1:MTR_JNL_COLORS_LSB]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      journal_hit_q <= {(MTR_WRITE_STAGE - 2) {1'b0}};
      journal_record_q <= {(MTR_WRITE_STAGE - 2) {1'b0}};
    end else begin
      journal_hit_q <= {journal_hit_q[MTR_WRITE_STAGE-1:3], journal_hit || journal_refused};
      journal_record_q <= {journal_record_q[MTR_WRITE_STAGE-1:3], journal_record};
    end
  end

  always @(posedge clk) begin : b_journal
    integer stage;
    journal_row_q[3] <= journal_base;
    journal_color_q[3] <= journal_color;
    for (stage = 4; stage <= MTR_RESULT_STAGE; stage = stage + 1) begin
      journal_row_q[stage]   <= journal_row_q[stage-1];
      journal_color_q[stage] <= journal_color_q[stage-1];
    end
  end

  // Put the new color into its call's place
  reg [MTR_JNL_W-1:0] journal_new;

  always @(*) begin
    journal_new = journal_row_q[MTR_RESULT_STAGE];
    journal_new[MTR_JNL_COLORS_LSB+2*call_q[MTR_RESULT_STAGE][MTR_JNL_INDEX_W-1:0]+:2] = result_color;
  end

  always @(posedge clk) begin
    journal_write_q <= journal_new;
  end

  // Check the four codewords of the row read
  wire [64*MTR_WORDS-1:0] word_data;
  wire [8*MTR_WORDS-1:0] word_syndrome;
  wire [MTR_WORDS-1:0] word_correctable;
  wire [MTR_WORDS-1:0] word_uncorrectable;
  genvar word;

  generate
    for (word = 0; word < MTR_WORDS; word = word + 1) begin : g_check
      kn_mtr_word_dec u_check (
          .code         (read_row[word*MTR_WORD_W+:MTR_WORD_W]),
          .data         (word_data[word*64+:64]),
          .syndrome     (word_syndrome[word*8+:8]),
          .correctable  (word_correctable[word]),
          .uncorrectable(word_uncorrectable[word])
      );
    end
  endgenerate

  // The upper data bits of word 1 are always written as zero
  wire unused_padding = ^word_data[2*64-1:MTR_CFG_W];

  always @(posedge clk) begin
    ram_cfg <= word_data[MTR_CFG_W-1:0];
    ram_last <= {word_data[4*64-1:3*64+KN_TOKEN_W], word_data[3*64-1:2*64+KN_TOKEN_W]};
    ram_tokens <= {word_data[3*64+KN_TOKEN_W-1:3*64], word_data[2*64+KN_TOKEN_W-1:2*64]};
    ram_correctable <= word_correctable;
    ram_uncorrectable <= word_uncorrectable;
    ram_syndrome <= word_syndrome;
  end

  // Front results of every stage from the front output onwards
  wire [FRONT_W-1:0] front_at[5:MTR_RESULT_STAGE];
  genvar carry;

  assign front_at[5] = {front_cfg, front_last};
  generate
    for (carry = 6; carry <= MTR_RESULT_STAGE; carry = carry + 1) begin : g_front_at
      assign front_at[carry] = {cfg_q[carry], last_q[carry]};
    end
  endgenerate

  // Newest finished front of an older operation on the row just read
  reg front_hit_read;
  reg [FRONT_W-1:0] front_read;

  always @(*) begin : b_front_search
    integer stage;
    front_hit_read = 1'b0;
    front_read = front_at[MTR_RESULT_STAGE];
    for (stage = MTR_RESULT_STAGE; stage >= 5; stage = stage - 1) begin
      if (stage_live[stage] && row_q[stage] == row_q[MTR_READ_STAGE]) begin
        front_hit_read = 1'b1;
        front_read = front_at[stage];
      end
    end
  end

  // Match a stage against the front output or the bucket output
  function automatic front_match;
    input integer from;
    begin
      front_match = stage_live[5] && row_q[5] == row_q[from];
    end
  endfunction

  function automatic token_match;
    input integer from;
    begin
      token_match = stage_live[MTR_RESULT_STAGE] && row_q[MTR_RESULT_STAGE] == row_q[from];
    end
  endfunction

  // Collect the newest front and tokens of older operations on the same row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_hit_q[2] <= 1'b0;
      front_hit_q[3] <= 1'b0;
      front_direct_q <= 1'b0;
      token_hit_q[2] <= 1'b0;
      token_hit_q[3] <= 1'b0;
      token_direct_q <= 1'b0;
    end else begin
      front_hit_q[2] <= front_hit_read;
      front_hit_q[3] <= front_hit_q[2] || front_match(2);
      front_direct_q <= stage_live[4] && row_q[4] == row_q[2];
      token_hit_q[2] <= token_match(1);
      token_hit_q[3] <= token_hit_q[2] || token_match(2);
      token_direct_q <= stage_live[MTR_RESULT_STAGE-1] && row_q[MTR_RESULT_STAGE-1] ==
          row_q[MTR_BUCKET_STAGE-1];
    end
  end

  always @(posedge clk) begin : b_collect
    integer stage;
    front_q[2]  <= front_read;
    front_q[3]  <= front_match(2) ? front_at[5] : front_q[2];

    tokens_q[2] <= result_tokens;
    tokens_q[3] <= token_match(2) ? result_tokens : tokens_q[2];
    if (token_match(3)) begin
      tokens_q[4] <= result_tokens;
    end else if (token_hit_q[3]) begin
      tokens_q[4] <= tokens_q[3];
    end else begin
      tokens_q[4] <= ram_tokens;
    end
    for (stage = 5; stage <= MTR_BUCKET_STAGE; stage = stage + 1) begin
      tokens_q[stage] <= token_match(stage - 1) ? result_tokens : tokens_q[stage-1];
    end
  end

  // Pick the source of the configuration and last update
  wire front_from_ram = !front_direct_q && !front_hit_q[3];
  wire checks_row = (kind_q[3] == MTR_OP_METER && !journal_hit_q[3]) || kind_q[3] == MTR_OP_READ;
  wire uses_ram = stage_valid[3] && checks_row && front_from_ram;
  wire [FRONT_W-1:0] front_source = front_direct_q ? front_at[5] :
      front_hit_q[3] ? front_q[3] : {ram_cfg, ram_last};

  kn_mtr_front u_front (
      .clk        (clk),
      .kind       (kind_q[3]),
      .ts         (ts_q[3]),
      .request_cfg(request_cfg_q[3]),
      .source_cfg (front_source[FRONT_W-1:KN_TS_W]),
      .source_last(front_source[KN_TS_W-1:0]),
      .config_bad (uses_ram && |ram_uncorrectable[1:0]),
      .state_bad  (uses_ram && |ram_uncorrectable[3:2]),
      .cfg_out    (front_cfg),
      .last_out   (front_last),
      .dt         (front_dt),
      .newer      (front_newer),
      .restart    (front_restart)
  );

  // Report the worst error of a row that was used
  wire any_uncorrectable = uses_ram && |ram_uncorrectable;
  wire any_correctable = uses_ram && |ram_correctable;
  reg [MTR_ECC_BACKLOG_W-1:0] corrected_new;
  reg [MTR_ECC_BACKLOG_W-1:0] uncorrected_new;

  // Count every codeword
  always @(*) begin : b_count
    integer index;
    corrected_new = {MTR_ECC_BACKLOG_W{1'b0}};
    uncorrected_new = {MTR_ECC_BACKLOG_W{1'b0}};
    for (index = 0; index < MTR_WORDS; index = index + 1) begin
      corrected_new = corrected_new + {{(MTR_ECC_BACKLOG_W - 1) {1'b0}}, uses_ram && ram_correctable[index]};
      uncorrected_new = uncorrected_new +
          {{(MTR_ECC_BACKLOG_W - 1) {1'b0}}, uses_ram && ram_uncorrectable[index]};
    end
  end

  // Send one counter pulse of each kind per cycle and keep the rest
  wire corrected_send = corrected_backlog != {MTR_ECC_BACKLOG_W{1'b0}} ||
      corrected_new != {MTR_ECC_BACKLOG_W{1'b0}};
  wire uncorrected_send = uncorrected_backlog != {MTR_ECC_BACKLOG_W{1'b0}} ||
      uncorrected_new != {MTR_ECC_BACKLOG_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_backlog <= {MTR_ECC_BACKLOG_W{1'b0}};
      uncorrected_backlog <= {MTR_ECC_BACKLOG_W{1'b0}};
    end else begin
      corrected_backlog <= corrected_backlog + corrected_new -
          {{(MTR_ECC_BACKLOG_W - 1) {1'b0}}, corrected_send};
      uncorrected_backlog <= uncorrected_backlog + uncorrected_new -
          {{(MTR_ECC_BACKLOG_W - 1) {1'b0}}, uncorrected_send};
    end
  end
  reg [7:0] reported_syndrome;

  always @(*) begin : b_syndrome
    integer index;
    reported_syndrome = 8'd0;
    for (index = MTR_WORDS - 1; index >= 0; index = index - 1) begin
      if (any_uncorrectable ? ram_uncorrectable[index] : ram_correctable[index]) begin
        reported_syndrome = ram_syndrome[index*8+:8];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mtr_err_valid <= 1'b0;
      mtr_err_code <= KN_EV_ECC_CORR;
      mtr_err_row <= {KN_METER_W{1'b0}};
      mtr_err_syndrome <= 8'd0;
      mtr_err_seq <= {KN_SEQ_W{1'b0}};
      mtr_cnt_corrected <= 1'b0;
      mtr_cnt_uncorrected <= 1'b0;
    end else begin
      mtr_err_valid <= any_uncorrectable || any_correctable;
      mtr_err_code <= any_uncorrectable ? KN_EV_ECC_UNCORR : KN_EV_ECC_CORR;
      mtr_err_row <= row_q[3];
      mtr_err_syndrome <= reported_syndrome;
      mtr_err_seq <= kind_q[3] == MTR_OP_METER ? seq_q[3] : {KN_SEQ_W{1'b0}};
      mtr_cnt_corrected <= corrected_send;
      mtr_cnt_uncorrected <= uncorrected_send;
    end
  end

  // Carry the front results to the write
  always @(posedge clk) begin : b_carry
    integer stage;
    cfg_q[6] <= front_cfg;
    last_q[6] <= front_last;
    newer_q[6] <= front_newer;
    restart_q[6] <= front_restart;
    for (stage = 7; stage <= MTR_RESULT_STAGE; stage = stage + 1) begin
      cfg_q[stage]  <= cfg_q[stage-1];
      last_q[stage] <= last_q[stage-1];
    end
    for (stage = 7; stage <= MTR_BUCKET_STAGE; stage = stage + 1) begin
      newer_q[stage]   <= newer_q[stage-1];
      restart_q[stage] <= restart_q[stage-1];
    end
  end

  // Refill product
  kn_mtr_rate u_rate (
      .clk             (clk),
      .dt              (front_dt),
      .cir             (front_cfg[MTR_CFG_CIR_LSB+:KN_RATE_W]),
      .cbs             (cfg_q[8][MTR_CFG_CBS_LSB+:KN_BURST_W]),
      .ebs             (cfg_q[8][MTR_CFG_EBS_LSB+:KN_BURST_W]),
      .bytes           (bytes_q[8]),
      .refill          (refill),
      .refill_minus_cbs(refill_minus_cbs),
      .cbs_covers      (cbs_covers),
      .ebs_covers      (ebs_covers),
      .cbs_left        (cbs_left),
      .ebs_left        (ebs_left)
  );

  // Bucket update, with the tokens of the operation just ahead bypassed straight in
  wire [MTR_TOKENS_W-1:0] bucket_tokens = token_direct_q ? result_tokens :
      tokens_q[MTR_BUCKET_STAGE];

  kn_mtr_bucket u_bucket (
      .clk             (clk),
      .kind            (kind_q[MTR_BUCKET_STAGE]),
      .pre_color       (color_q[MTR_BUCKET_STAGE]),
      .aware           (cfg_q[MTR_BUCKET_STAGE][MTR_CFG_AWARE]),
      .lost            (cfg_q[MTR_BUCKET_STAGE][MTR_CFG_LOST]),
      .newer           (newer_q[MTR_BUCKET_STAGE]),
      .restart         (restart_q[MTR_BUCKET_STAGE]),
      .tc_in           (bucket_tokens[KN_TOKEN_W-1:0]),
      .te_in           (bucket_tokens[MTR_TOKENS_W-1:KN_TOKEN_W]),
      .cbs             (cfg_q[MTR_BUCKET_STAGE][MTR_CFG_CBS_LSB+:KN_BURST_W]),
      .ebs             (cfg_q[MTR_BUCKET_STAGE][MTR_CFG_EBS_LSB+:KN_BURST_W]),
      .bytes           (bytes_q[MTR_BUCKET_STAGE]),
      .refill          (refill),
      .refill_minus_cbs(refill_minus_cbs),
      .cbs_covers      (cbs_covers),
      .ebs_covers      (ebs_covers),
      .cbs_left        (cbs_left),
      .ebs_left        (ebs_left),
      .tc_out          (result_tc),
      .te_out          (result_te),
      .color           (result_color)
  );

  // Answer the cluster and the configuration port
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mtr_cl_valid <= 1'b0;
      mtr_cl_thread <= {KN_THREAD_W{1'b0}};
      mtr_csr_rvalid <= 1'b0;
      mtr_cnt_ops <= 1'b0;
      mtr_cnt_refused <= 1'b0;
    end else begin
      mtr_cl_valid <= stage_valid[MTR_RESULT_STAGE-1] && kind_q[MTR_RESULT_STAGE-1] == MTR_OP_METER;
      mtr_cl_thread <= thread_q[MTR_RESULT_STAGE-1];
      mtr_csr_rvalid <= stage_valid[MTR_RESULT_STAGE-1] && !scrub_q[MTR_RESULT_STAGE-1] &&
          (kind_q[MTR_RESULT_STAGE-1] == MTR_OP_READ || kind_q[MTR_RESULT_STAGE-1] == MTR_OP_CONFIG);
      mtr_cnt_ops <= stage_valid[MTR_RESULT_STAGE-1] && kind_q[MTR_RESULT_STAGE-1] == MTR_OP_METER;
      mtr_cnt_refused <= stage_valid[MTR_RESULT_STAGE-1] && kind_q[MTR_RESULT_STAGE-1] == MTR_OP_METER &&
          call_q[MTR_RESULT_STAGE-1] >= JOURNAL_CALLS;
    end
  end

  assign mtr_cl_color = journal_hit_q[MTR_RESULT_STAGE] ? journal_color_q[MTR_RESULT_STAGE] :
      result_color;
  assign mtr_csr_tc   = result_tc;
  assign mtr_csr_te   = result_te;
  assign mtr_csr_last = last_q[MTR_RESULT_STAGE];

  // Encode the new row
  wire [MTR_CFG_W-1:0] result_cfg = cfg_q[MTR_RESULT_STAGE];
  wire [KN_TS_W-1:0] result_last = last_q[MTR_RESULT_STAGE];
  wire [64*MTR_WORDS-1:0] new_data = {
    result_last[KN_TS_W-1:MTR_LAST_SPLIT],
    result_te,
    result_last[MTR_LAST_SPLIT-1:0],
    result_tc,
    {(128 - MTR_CFG_W) {1'b0}},
    result_cfg
  };
  wire [MTR_ROW_W-1:0] new_row;

  kn_mtr_row_enc u_encode (
      .data(new_data),
      .code(new_row)
  );

  always @(posedge clk) begin
    write_row_q <= new_row;
  end

endmodule
