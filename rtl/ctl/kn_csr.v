// Control and status registers
module kn_csr (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 19:0] s_axil_awaddr,
    input  wire         s_axil_awvalid,
    output wire         s_axil_awready,
    input  wire [ 31:0] s_axil_wdata,
    input  wire [  3:0] s_axil_wstrb,
    input  wire         s_axil_wvalid,
    output wire         s_axil_wready,
    output wire [  1:0] s_axil_bresp,
    output wire         s_axil_bvalid,
    input  wire         s_axil_bready,
    input  wire [ 19:0] s_axil_araddr,
    input  wire         s_axil_arvalid,
    output wire         s_axil_arready,
    output wire [ 31:0] s_axil_rdata,
    output wire [  1:0] s_axil_rresp,
    output wire         s_axil_rvalid,
    input  wire         s_axil_rready,
    output reg          cfg_rx_enable,
    output reg          cfg_auto_insert,
    output reg          cfg_table_init_start,
    output reg  [ 15:0] cfg_quarantine,
    output reg  [ 15:0] cfg_watchdog,
    output wire [ 63:0] cfg_seed,
    output wire [ 39:0] cfg_bucket_base,
    output wire [ 39:0] cfg_entry_base,
    output reg  [  4:0] cfg_bucket_log2,
    output reg  [ 15:0] cfg_min_frame,
    output reg  [ 15:0] cfg_max_frame,
    output wire [ 31:0] cfg_age_ctrl,
    output reg  [255:0] cfg_age_timeout,
    output reg  [207:0] cfg_dispatch,
    output wire [ 63:0] cfg_mal_action,
    input  wire         status_init_done,
    input  wire         status_drained,
    input  wire         status_table_init_busy,
    input  wire         status_rx_enable,
    input  wire [ 31:0] cnt_event,
    input  wire [ 15:0] err_quarantine_set,
    input  wire [ 31:0] hif_queue_status,
    output reg  [  6:0] csr_err_cause_clear,
    output reg          csr_err_enable_we,
    output reg  [  6:0] csr_err_enable_wdata,
    output reg          csr_err_log_pop,
    output reg          csr_err_table_init_done,
    input  wire [  6:0] err_csr_cause,
    input  wire [  6:0] err_csr_enable,
    input  wire [  5:0] err_csr_log_count,
    input  wire [127:0] err_csr_log_data,
    output reg          csr_ucode_we,
    output reg          csr_ucode_re,
    output reg  [  5:0] csr_ucode_addr,
    output reg  [ 31:0] csr_ucode_wdata,
    input  wire         fex_csr_rvalid,
    input  wire [ 31:0] fex_csr_rdata,
    output reg          csr_imem_we,
    output reg          csr_imem_re,
    output reg  [  3:0] csr_imem_engine,
    output reg          csr_imem_all,
    output reg  [ 10:0] csr_imem_addr,
    output reg  [ 31:0] csr_imem_wdata,
    output reg          csr_dmem_we,
    output reg          csr_dmem_re,
    output reg  [  3:0] csr_dmem_engine,
    output reg          csr_dmem_all,
    output reg  [ 10:0] csr_dmem_addr,
    output reg  [ 31:0] csr_dmem_wdata,
    input  wire         cl_csr_rvalid,
    input  wire [ 31:0] cl_csr_rdata,
    output wire         csr_mtr_valid,
    input  wire         csr_mtr_ready,
    output wire         csr_mtr_write,
    output wire         csr_mtr_aware,
    output wire [ 13:0] csr_mtr_index,
    output wire [ 23:0] csr_mtr_cir,
    output wire [ 23:0] csr_mtr_cbs,
    output wire [ 23:0] csr_mtr_ebs,
    input  wire         mtr_csr_rvalid,
    input  wire [ 39:0] mtr_csr_tc,
    input  wire [ 39:0] mtr_csr_te,
    input  wire [ 47:0] mtr_csr_last
);

  `include "kn_defs.vh"

  // Answer SLVERR when a window read gets no answer, so a unit that never responds cannot
  // hold the bus
  localparam integer TIMEOUT_CYCLES = 1024;
  localparam integer TIMEOUT_LAST = TIMEOUT_CYCLES - 1;
  localparam integer IRQ_W = KN_IRQ_LOG_OVERFLOW + 1;
  localparam integer LAST_THREAD = KN_THREADS_PER_ENG - 1;
  localparam integer WATCHDOG_RESET = KN_WATCHDOG_RESET;

  // Window sizes in bytes
  localparam integer AGE_BYTES = 4 * KN_AGE_CLASSES;
  localparam integer DISPATCH_BYTES = 4 * KN_CLASSES;
  localparam integer COUNTER_BYTES = 4 * KN_CNT_NUM;
  localparam integer LOG_BYTES = 16;
  localparam [19:0] MTR_LAST_OFFSET = KN_REG_MTR_LAST_HI - KN_REG_MTR_INDEX;
  localparam [19:0] MTR_CMD_OFFSET = KN_REG_MTR_CMD - KN_REG_MTR_INDEX;
  localparam integer UCODE_BYTES = 4 * KN_UCODE_WORDS;
  localparam integer IMEM_BYTES = 4 * KN_IMEM_WORDS;
  localparam integer IMEM_WINDOW_BYTES = 4 * KN_IMEM_WORDS * KN_ENGINES;
  localparam integer DMEM_BYTES = 4 * KN_DMEM_WORDS;
  localparam integer DMEM_WINDOW_BYTES = 4 * KN_DMEM_WORDS * KN_THREADS;

  // Request states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ACCESS = 3'd1;
  localparam [2:0] ST_WAIT = 3'd2;
  localparam [2:0] ST_BCAST = 3'd3;

  // Decoded targets
  localparam [5:0] T_NONE = 6'd0;
  localparam [5:0] T_ID = 6'd1;
  localparam [5:0] T_CTRL = 6'd2;
  localparam [5:0] T_STATUS = 6'd3;
  localparam [5:0] T_QUARANTINE = 6'd4;
  localparam [5:0] T_WATCHDOG = 6'd5;
  localparam [5:0] T_SEED_LO = 6'd6;
  localparam [5:0] T_SEED_HI = 6'd7;
  localparam [5:0] T_BUCKET_BASE_LO = 6'd8;
  localparam [5:0] T_BUCKET_BASE_HI = 6'd9;
  localparam [5:0] T_ENTRY_BASE_LO = 6'd10;
  localparam [5:0] T_ENTRY_BASE_HI = 6'd11;
  localparam [5:0] T_BUCKET_LOG2 = 6'd12;
  localparam [5:0] T_MIN_FRAME = 6'd13;
  localparam [5:0] T_MAX_FRAME = 6'd14;
  localparam [5:0] T_AGE_CTRL = 6'd15;
  localparam [5:0] T_ENG_FAILED = 6'd16;
  localparam [5:0] T_AGE_TIMEOUT = 6'd17;
  localparam [5:0] T_DISPATCH = 6'd18;
  localparam [5:0] T_MAL_ACTION_LO = 6'd19;
  localparam [5:0] T_MAL_ACTION_HI = 6'd20;
  localparam [5:0] T_HOST_QUEUE = 6'd21;
  localparam [5:0] T_MTR = 6'd22;
  localparam [5:0] T_COUNTER = 6'd23;
  localparam [5:0] T_IRQ_CAUSE = 6'd24;
  localparam [5:0] T_IRQ_ENABLE = 6'd25;
  localparam [5:0] T_LOG_COUNT = 6'd26;
  localparam [5:0] T_LOG_DATA = 6'd27;
  localparam [5:0] T_LOG_POP = 6'd28;
  localparam [5:0] T_UCODE = 6'd29;
  localparam [5:0] T_IMEM = 6'd30;
  localparam [5:0] T_IMEM_ALL = 6'd31;
  localparam [5:0] T_DMEM = 6'd32;
  localparam [5:0] T_DMEM_ALL = 6'd33;

  wire        req_valid;
  wire        req_write;
  wire [19:0] req_addr;
  wire [31:0] req_wdata;
  wire [ 3:0] req_wstrb;
  reg         rsp_valid;
  reg         rsp_slverr;
  reg  [31:0] rsp_rdata;

  kn_csr_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .req_valid     (req_valid),
      .req_write     (req_write),
      .req_addr      (req_addr),
      .req_wdata     (req_wdata),
      .req_wstrb     (req_wstrb),
      .rsp_valid     (rsp_valid),
      .rsp_slverr    (rsp_slverr),
      .rsp_rdata     (rsp_rdata)
  );

  // Register state
  reg  [                    2:0] state;
  reg  [                    5:0] target;
  reg  [                   10:0] index;
  reg  [                    3:0] engine;
  reg                            refused;
  reg  [                    1:0] bcast_thread;
  reg  [                    9:0] wait_count;
  reg                            wait_ucode;
  reg  [                   63:0] seed;
  reg  [                   31:6] bucket_base_lo;
  reg  [                    7:0] bucket_base_hi;
  reg  [                   31:6] entry_base_lo;
  reg  [                    7:0] entry_base_hi;
  reg                            age_enable;
  reg  [                   23:0] age_interval;
  reg  [                   15:0] eng_failed;
  reg  [                   31:2] mal_action_lo;
  reg  [                   31:0] mal_action_hi;
  reg  [                    3:0] status_q;
  reg                            table_init_pending;
  reg                            table_busy_q;
  reg  [         KN_CNT_NUM-1:0] event_q;
  wire [KN_CNT_NUM*KN_CNT_W-1:0] counters;
  wire                           mtr_busy;
  wire [                   31:0] mtr_read_data;

  assign cfg_seed = seed;
  assign cfg_bucket_base = {bucket_base_hi, bucket_base_lo, 6'd0};
  assign cfg_entry_base = {entry_base_hi, entry_base_lo, 6'd0};
  assign cfg_age_ctrl = {age_enable, 7'd0, age_interval};
  assign cfg_mal_action = {mal_action_hi, mal_action_lo, 2'b00};

  // Address decode
  wire [19:0] age_offset = req_addr - KN_REG_AGE_TIMEOUT;
  wire [19:0] dispatch_offset = req_addr - KN_REG_DISPATCH;
  wire [19:0] counter_offset = req_addr - KN_REG_COUNTERS;
  wire [19:0] log_offset = req_addr - KN_REG_LOG_DATA;
  wire [19:0] mtr_offset = req_addr - KN_REG_MTR_INDEX;
  wire [19:0] ucode_offset = req_addr - KN_WIN_UCODE;
  wire [19:0] imem_offset = req_addr - KN_WIN_IMEM;
  wire [19:0] imem_all_offset = req_addr - KN_WIN_IMEM_ALL;
  wire [19:0] dmem_offset = req_addr - KN_WIN_DMEM;
  wire [19:0] dmem_all_offset = req_addr - KN_WIN_DMEM_ALL;
  wire [17:0] word = req_addr[19:2];
  reg  [ 5:0] decode_target;
  reg  [10:0] decode_index;

  always @(*) begin
    decode_target = T_NONE;
    decode_index  = 11'd0;
    if (word == KN_REG_ID[19:2]) decode_target = T_ID;
    if (word == KN_REG_CTRL[19:2]) decode_target = T_CTRL;
    if (word == KN_REG_STATUS[19:2]) decode_target = T_STATUS;
    if (word == KN_REG_QUARANTINE[19:2]) decode_target = T_QUARANTINE;
    if (word == KN_REG_WATCHDOG[19:2]) decode_target = T_WATCHDOG;
    if (word == KN_REG_SEED_LO[19:2]) decode_target = T_SEED_LO;
    if (word == KN_REG_SEED_HI[19:2]) decode_target = T_SEED_HI;
    if (word == KN_REG_BUCKET_BASE_LO[19:2]) decode_target = T_BUCKET_BASE_LO;
    if (word == KN_REG_BUCKET_BASE_HI[19:2]) decode_target = T_BUCKET_BASE_HI;
    if (word == KN_REG_ENTRY_BASE_LO[19:2]) decode_target = T_ENTRY_BASE_LO;
    if (word == KN_REG_ENTRY_BASE_HI[19:2]) decode_target = T_ENTRY_BASE_HI;
    if (word == KN_REG_BUCKET_LOG2[19:2]) decode_target = T_BUCKET_LOG2;
    if (word == KN_REG_MIN_FRAME[19:2]) decode_target = T_MIN_FRAME;
    if (word == KN_REG_MAX_FRAME[19:2]) decode_target = T_MAX_FRAME;
    if (word == KN_REG_AGE_CTRL[19:2]) decode_target = T_AGE_CTRL;
    if (word == KN_REG_ENG_FAILED[19:2]) decode_target = T_ENG_FAILED;
    if (word == KN_REG_MAL_ACTION_LO[19:2]) decode_target = T_MAL_ACTION_LO;
    if (word == KN_REG_MAL_ACTION_HI[19:2]) decode_target = T_MAL_ACTION_HI;
    if (word == KN_REG_HOST_QUEUE[19:2]) decode_target = T_HOST_QUEUE;
    if (word == KN_REG_IRQ_CAUSE[19:2]) decode_target = T_IRQ_CAUSE;
    if (word == KN_REG_IRQ_ENABLE[19:2]) decode_target = T_IRQ_ENABLE;
    if (word == KN_REG_LOG_COUNT[19:2]) decode_target = T_LOG_COUNT;
    if (word == KN_REG_LOG_POP[19:2]) decode_target = T_LOG_POP;
    if (age_offset < AGE_BYTES[19:0]) begin
      decode_target = T_AGE_TIMEOUT;
      decode_index  = age_offset[12:2];
    end
    if (dispatch_offset < DISPATCH_BYTES[19:0]) begin
      decode_target = T_DISPATCH;
      decode_index  = dispatch_offset[12:2];
    end
    if (counter_offset < COUNTER_BYTES[19:0]) begin
      decode_target = T_COUNTER;
      decode_index  = counter_offset[12:2];
    end
    if (mtr_offset <= MTR_LAST_OFFSET) begin
      decode_target = T_MTR;
      decode_index  = mtr_offset[12:2];
    end
    if (log_offset < LOG_BYTES[19:0]) begin
      decode_target = T_LOG_DATA;
      decode_index  = log_offset[12:2];
    end
    if (ucode_offset < UCODE_BYTES[19:0]) begin
      decode_target = T_UCODE;
      decode_index  = ucode_offset[12:2];
    end
    if (imem_offset < IMEM_WINDOW_BYTES[19:0]) begin
      decode_target = T_IMEM;
      decode_index  = imem_offset[12:2];
    end
    if (imem_all_offset < IMEM_BYTES[19:0]) begin
      decode_target = T_IMEM_ALL;
      decode_index  = imem_all_offset[12:2];
    end
    if (dmem_offset < DMEM_WINDOW_BYTES[19:0]) begin
      decode_target = T_DMEM;
      decode_index  = dmem_offset[12:2];
    end
    if (dmem_all_offset < DMEM_BYTES[19:0]) begin
      decode_target = T_DMEM_ALL;
      decode_index  = dmem_all_offset[12:2];
    end
  end

  // Engine field of the per-engine windows
  wire [3:0] decode_engine = (decode_target == T_DMEM) ? dmem_offset[16:13] : imem_offset[16:13];

  // Refusals, from the window offsets so the engine lookup runs beside the target decode
  wire engine_in_service = (imem_offset < IMEM_WINDOW_BYTES[19:0]) ?
      !cfg_quarantine[imem_offset[16:13]] : !cfg_quarantine[dmem_offset[16:13]];
  wire any_in_service = !(&cfg_quarantine);
  wire mtr_locked = mtr_busy && mtr_offset <= MTR_CMD_OFFSET;
  reg decode_refused;

  always @(*) begin
    decode_refused = decode_target == T_NONE;
    if (req_write) begin
      if (req_wstrb != 4'hF) decode_refused = 1'b1;
      if (decode_target == T_UCODE && cfg_rx_enable) decode_refused = 1'b1;
      if ((decode_target == T_IMEM || decode_target == T_DMEM) && engine_in_service)
        decode_refused = 1'b1;
      if ((decode_target == T_IMEM_ALL || decode_target == T_DMEM_ALL) && any_in_service)
        decode_refused = 1'b1;
      if (decode_target == T_MTR && mtr_locked) decode_refused = 1'b1;
    end
  end

  wire access = state == ST_ACCESS;
  wire do_write = access && req_write && !refused;
  wire do_read = access && !req_write && !refused;
  wire start_wait = do_read && (target == T_UCODE || target == T_IMEM || target == T_DMEM);
  wire start_bcast = do_write && target == T_DMEM_ALL;
  wire answer = wait_ucode ? fex_csr_rvalid : cl_csr_rvalid;
  wire timeout = wait_count == TIMEOUT_LAST[9:0];

  // Request sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      target <= T_NONE;
      index <= 11'd0;
      engine <= 4'd0;
      refused <= 1'b0;
      bcast_thread <= 2'd0;
      wait_count <= 10'd0;
      wait_ucode <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (req_valid) begin
            target  <= decode_target;
            index   <= decode_index;
            engine  <= decode_engine;
            refused <= decode_refused;
            state   <= ST_ACCESS;
          end
        end
        ST_ACCESS: begin
          wait_count   <= 10'd0;
          bcast_thread <= 2'd0;
          wait_ucode   <= target == T_UCODE;
          if (start_wait) begin
            state <= ST_WAIT;
          end else if (start_bcast) begin
            state <= ST_BCAST;
          end else begin
            state <= ST_IDLE;
          end
        end
        ST_WAIT: begin
          wait_count <= wait_count + 1'b1;
          if (answer || timeout) begin
            state <= ST_IDLE;
          end
        end
        default: begin
          bcast_thread <= bcast_thread + 1'b1;
          if (bcast_thread == LAST_THREAD[1:0]) begin
            state <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // Read data
  reg [31:0] read_data;

  always @(*) begin
    read_data = 32'd0;
    case (target)
      T_ID: read_data = KN_ID_VALUE;
      T_CTRL: read_data = {30'd0, cfg_auto_insert, cfg_rx_enable};
      T_STATUS: read_data = {28'd0, status_q[3], table_busy_q, status_q[1:0]};
      T_QUARANTINE: read_data = {16'd0, cfg_quarantine};
      T_WATCHDOG: read_data = {16'd0, cfg_watchdog};
      T_SEED_LO: read_data = seed[31:0];
      T_SEED_HI: read_data = seed[63:32];
      T_BUCKET_BASE_LO: read_data = {bucket_base_lo, 6'd0};
      T_BUCKET_BASE_HI: read_data = {24'd0, bucket_base_hi};
      T_ENTRY_BASE_LO: read_data = {entry_base_lo, 6'd0};
      T_ENTRY_BASE_HI: read_data = {24'd0, entry_base_hi};
      T_BUCKET_LOG2: read_data = {27'd0, cfg_bucket_log2};
      T_MIN_FRAME: read_data = {16'd0, cfg_min_frame};
      T_MAX_FRAME: read_data = {16'd0, cfg_max_frame};
      T_AGE_CTRL: read_data = cfg_age_ctrl;
      T_ENG_FAILED: read_data = {16'd0, eng_failed};
      T_AGE_TIMEOUT: read_data = cfg_age_timeout[index[2:0]*32+:32];
      T_DISPATCH: read_data = {19'd0, cfg_dispatch[index[3:0]*13+:13]};
      T_MAL_ACTION_LO: read_data = {mal_action_lo, 2'b00};
      T_MAL_ACTION_HI: read_data = mal_action_hi;
      T_HOST_QUEUE: read_data = hif_queue_status;
      T_MTR: read_data = mtr_read_data;
      T_COUNTER: read_data = counters[index[4:0]*KN_CNT_W+:KN_CNT_W];
      T_IRQ_CAUSE: read_data = {{(32 - IRQ_W) {1'b0}}, err_csr_cause};
      T_IRQ_ENABLE: read_data = {{(32 - IRQ_W) {1'b0}}, err_csr_enable};
      T_LOG_COUNT: read_data = {26'd0, err_csr_log_count};
      T_LOG_DATA: read_data = err_csr_log_data[index[1:0]*32+:32];
      default: read_data = 32'd0;
    endcase
  end

  // Response to the front end
  always @(*) begin
    rsp_valid  = 1'b0;
    rsp_slverr = 1'b0;
    rsp_rdata  = read_data;
    case (state)
      ST_ACCESS: begin
        rsp_valid  = !start_wait && !start_bcast;
        rsp_slverr = refused;
      end
      ST_WAIT: begin
        rsp_valid  = answer || timeout;
        rsp_slverr = !answer;
        rsp_rdata  = wait_ucode ? fex_csr_rdata : cl_csr_rdata;
      end
      ST_BCAST: begin
        rsp_valid = bcast_thread == LAST_THREAD[1:0];
      end
      default: begin
        rsp_valid = 1'b0;
      end
    endcase
  end

  // Control registers
  wire table_init_allowed = !cfg_rx_enable && !req_wdata[KN_CTRL_RX_ENABLE] && !status_q[3] &&
      status_q[1] && !table_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rx_enable <= 1'b0;
      cfg_auto_insert <= 1'b0;
      cfg_table_init_start <= 1'b0;
      cfg_quarantine <= {KN_ENGINES{1'b1}};
      cfg_watchdog <= WATCHDOG_RESET[15:0];
      seed <= 64'd0;
      bucket_base_lo <= 26'd0;
      bucket_base_hi <= 8'd0;
      entry_base_lo <= 26'd0;
      entry_base_hi <= 8'd0;
      cfg_bucket_log2 <= 5'd0;
      cfg_min_frame <= KN_MIN_FRAME_RESET;
      cfg_max_frame <= KN_MAX_FRAME_RESET;
      age_enable <= 1'b0;
      age_interval <= 24'd0;
      eng_failed <= 16'd0;
      cfg_age_timeout <= 256'd0;
      cfg_dispatch <= 208'd0;
      mal_action_lo <= 30'd0;
      mal_action_hi <= 32'd0;
    end else begin
      cfg_table_init_start <= 1'b0;
      if (do_write) begin
        case (target)
          T_CTRL: begin
            cfg_rx_enable <= req_wdata[KN_CTRL_RX_ENABLE];
            cfg_auto_insert <= req_wdata[KN_CTRL_AUTO_INSERT];
            cfg_table_init_start <= req_wdata[KN_CTRL_TABLE_INIT] && table_init_allowed;
          end
          T_WATCHDOG: cfg_watchdog <= req_wdata[15:0];
          T_SEED_LO: seed[31:0] <= req_wdata;
          T_SEED_HI: seed[63:32] <= req_wdata;
          T_BUCKET_BASE_LO: bucket_base_lo <= req_wdata[31:6];
          T_BUCKET_BASE_HI: bucket_base_hi <= req_wdata[7:0];
          T_ENTRY_BASE_LO: entry_base_lo <= req_wdata[31:6];
          T_ENTRY_BASE_HI: entry_base_hi <= req_wdata[7:0];
          T_BUCKET_LOG2: cfg_bucket_log2 <= req_wdata[4:0];
          T_MIN_FRAME: cfg_min_frame <= req_wdata[15:0];
          T_MAX_FRAME: cfg_max_frame <= req_wdata[15:0];
          T_AGE_CTRL: begin
            age_enable   <= req_wdata[31];
            age_interval <= req_wdata[23:0];
          end
          T_AGE_TIMEOUT: cfg_age_timeout[index[2:0]*32+:32] <= req_wdata;
          T_DISPATCH: cfg_dispatch[index[3:0]*13+:13] <= req_wdata[12:0];
          T_MAL_ACTION_LO: mal_action_lo <= req_wdata[31:2];
          T_MAL_ACTION_HI: mal_action_hi <= req_wdata;
          default: begin
          end
        endcase
      end

      // Parity quarantine wins over a clearing write in the same cycle
      cfg_quarantine <= ((do_write && target == T_QUARANTINE) ? req_wdata[15:0] : cfg_quarantine) |
          err_quarantine_set;
      eng_failed <= (eng_failed & ~((do_write && target == T_ENG_FAILED) ? req_wdata[15:0] : 16'd0)) |
          err_quarantine_set;
    end
  end

  // Status and table initialization
  wire table_busy = table_init_pending || status_q[KN_STATUS_TABLE_INIT_BUSY];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= 4'd0;
      table_init_pending <= 1'b0;
      table_busy_q <= 1'b0;
      csr_err_table_init_done <= 1'b0;
    end else begin
      status_q[KN_STATUS_INIT_DONE] <= status_init_done;
      status_q[KN_STATUS_DRAINED] <= status_drained;
      status_q[KN_STATUS_TABLE_INIT_BUSY] <= status_table_init_busy;
      status_q[KN_STATUS_RX_ENABLE] <= status_rx_enable;
      if (cfg_table_init_start) begin
        table_init_pending <= 1'b1;
      end else if (status_q[KN_STATUS_TABLE_INIT_BUSY]) begin
        table_init_pending <= 1'b0;
      end
      table_busy_q <= table_busy || cfg_table_init_start;
      csr_err_table_init_done <= table_busy_q && !table_busy && !cfg_table_init_start;
    end
  end

  // Error manager requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_err_cause_clear <= {IRQ_W{1'b0}};
      csr_err_enable_we <= 1'b0;
      csr_err_enable_wdata <= {IRQ_W{1'b0}};
      csr_err_log_pop <= 1'b0;
    end else begin
      csr_err_cause_clear <= (do_write && target == T_IRQ_CAUSE) ? req_wdata[IRQ_W-1:0] :
          {IRQ_W{1'b0}};
      csr_err_enable_we <= do_write && target == T_IRQ_ENABLE;
      csr_err_enable_wdata <= req_wdata[IRQ_W-1:0];
      csr_err_log_pop <= do_write && target == T_LOG_POP;
    end
  end

  // Load windows
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ucode_we <= 1'b0;
      csr_ucode_re <= 1'b0;
      csr_ucode_addr <= 6'd0;
      csr_ucode_wdata <= 32'd0;
      csr_imem_we <= 1'b0;
      csr_imem_re <= 1'b0;
      csr_imem_engine <= 4'd0;
      csr_imem_all <= 1'b0;
      csr_imem_addr <= 11'd0;
      csr_imem_wdata <= 32'd0;
      csr_dmem_we <= 1'b0;
      csr_dmem_re <= 1'b0;
      csr_dmem_engine <= 4'd0;
      csr_dmem_all <= 1'b0;
      csr_dmem_addr <= 11'd0;
      csr_dmem_wdata <= 32'd0;
    end else begin
      csr_ucode_we <= do_write && target == T_UCODE;
      csr_ucode_re <= do_read && target == T_UCODE;
      csr_imem_we  <= do_write && (target == T_IMEM || target == T_IMEM_ALL);
      csr_imem_re  <= do_read && target == T_IMEM;
      csr_dmem_we  <= (do_write && target == T_DMEM) || state == ST_BCAST;
      csr_dmem_re  <= do_read && target == T_DMEM;
      if (access) begin
        csr_ucode_addr <= index[5:0];
        csr_ucode_wdata <= req_wdata;
        csr_imem_engine <= engine;
        csr_imem_all <= target == T_IMEM_ALL;
        csr_imem_addr <= index;
        csr_imem_wdata <= req_wdata;
        csr_dmem_engine <= engine;
        csr_dmem_all <= target == T_DMEM_ALL;
        csr_dmem_addr <= index;
        csr_dmem_wdata <= req_wdata;
      end

      // Broadcast dmem writes go out once for every thread of an engine
      if (state == ST_BCAST) begin
        csr_dmem_addr <= {bcast_thread, index[KN_DMEM_ADDR_W-1:0]};
      end
    end
  end

  // Meter window
  kn_csr_mtr u_mtr (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_write     (do_write && target == T_MTR),
      .reg_index     (index[3:0]),
      .reg_wdata     (req_wdata),
      .reg_rdata     (mtr_read_data),
      .busy          (mtr_busy),
      .csr_mtr_valid (csr_mtr_valid),
      .csr_mtr_ready (csr_mtr_ready),
      .csr_mtr_write (csr_mtr_write),
      .csr_mtr_aware (csr_mtr_aware),
      .csr_mtr_index (csr_mtr_index),
      .csr_mtr_cir   (csr_mtr_cir),
      .csr_mtr_cbs   (csr_mtr_cbs),
      .csr_mtr_ebs   (csr_mtr_ebs),
      .mtr_csr_rvalid(mtr_csr_rvalid),
      .mtr_csr_tc    (mtr_csr_tc),
      .mtr_csr_te    (mtr_csr_te),
      .mtr_csr_last  (mtr_csr_last)
  );

  // Event counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= {KN_CNT_NUM{1'b0}};
    end else begin
      event_q <= cnt_event;
    end
  end

  genvar counter_index;
  generate
    for (
        counter_index = 0; counter_index < KN_CNT_NUM; counter_index = counter_index + 1
    ) begin : g_counter
      reg [KN_CNT_W-1:0] count;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count <= {KN_CNT_W{1'b0}};
        end else if (event_q[counter_index]) begin
          count <= count + 1'b1;
        end
      end

      assign counters[counter_index*KN_CNT_W+:KN_CNT_W] = count;
    end
  endgenerate

endmodule
