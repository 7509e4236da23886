// Control and status registers
module kn_csr (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    cfg_rx_enable,
    cfg_auto_insert,
    cfg_table_init_start,
    cfg_quarantine,
    cfg_watchdog,
    cfg_seed,
    cfg_bucket_base,
    cfg_entry_base,
    cfg_bucket_log2,
    cfg_min_frame,
    cfg_max_frame,
    cfg_age_ctrl,
    cfg_age_timeout,
    cfg_scrub_ctrl,
    cfg_dispatch,
    cfg_mal_action,
    status_init_done,
    status_rx_enable,
    rx_idle,
    fex_idle,
    dsp_drained,
    flk_idle,
    ord_idle,
    tx_idle,
    age_busy,
    flk_init_busy,
    mtr_init_busy,
    csr_table_init_busy,
    rx_cnt_event,
    pbuf_cnt_event,
    fex_cnt_event,
    dsp_cnt_event,
    fsc_cnt_event,
    flk_cnt_event,
    cl_cnt_event,
    fmo_cnt_event,
    tx_cnt_event,
    hif_cnt_event,
    age_cnt_event,
    mtr_cnt_ops,
    mtr_cnt_corrected,
    mtr_cnt_uncorrected,
    mtr_cnt_refused,
    err_quarantine_set,
    hif_queue_status,
    csr_err_cause_clear,
    csr_err_enable_we,
    csr_err_enable_wdata,
    csr_err_log_pop,
    csr_err_table_init_done,
    err_csr_cause,
    err_csr_enable,
    err_csr_log_count,
    err_csr_log_data,
    csr_ucode_we,
    csr_ucode_re,
    csr_ucode_addr,
    csr_ucode_wdata,
    fex_csr_rvalid,
    fex_csr_rdata,
    csr_imem_we,
    csr_imem_re,
    csr_imem_engine,
    csr_imem_all,
    csr_imem_addr,
    csr_imem_wdata,
    csr_dmem_we,
    csr_dmem_re,
    csr_dmem_engine,
    csr_dmem_all,
    csr_dmem_addr,
    csr_dmem_wdata,
    cl_csr_rvalid,
    cl_csr_rdata,
    csr_mtr_valid,
    csr_mtr_ready,
    csr_mtr_write,
    csr_mtr_aware,
    csr_mtr_index,
    csr_mtr_cir,
    csr_mtr_cbs,
    csr_mtr_ebs,
    mtr_csr_rvalid,
    mtr_csr_tc,
    mtr_csr_te,
    mtr_csr_last,
    pbuf_free_count,
    dsp_free_contexts,
    dsp_free_locks,
    flk_free_slots,
    cl_dsp_idle,
    ord_free_slots
);

  `include "kn_defs.vh"
  `include "kn_ctl_defs.vh"
  `include "kn_csr_defs.vh"

  // AXI4-Lite slave
  input wire clk;
  input wire rst_n;
  input wire [KN_CSR_ADDR_W-1:0] s_axil_awaddr;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [KN_CTL_DATA_W-1:0] s_axil_wdata;
  input wire [KN_CTL_STRB_W-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [KN_CTL_RESP_W-1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [KN_CSR_ADDR_W-1:0] s_axil_araddr;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [KN_CTL_DATA_W-1:0] s_axil_rdata;
  output wire [KN_CTL_RESP_W-1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;

  // Configuration
  output reg cfg_rx_enable;
  output reg cfg_auto_insert;
  output reg cfg_table_init_start;
  output reg [KN_ENGINES-1:0] cfg_quarantine;
  output reg [KN_CTL_WATCHDOG_W-1:0] cfg_watchdog;
  output wire [KN_HASH_W-1:0] cfg_seed;
  output wire [KN_DRAM_ADDR_W-1:0] cfg_bucket_base;
  output wire [KN_DRAM_ADDR_W-1:0] cfg_entry_base;
  output reg [KN_CTL_BUCKET_LOG2_W-1:0] cfg_bucket_log2;
  output reg [KN_CTL_FRAME_W-1:0] cfg_min_frame;
  output reg [KN_CTL_FRAME_W-1:0] cfg_max_frame;
  output wire [KN_CTL_AGE_CTRL_W-1:0] cfg_age_ctrl;
  output reg [KN_AGE_CLASSES*KN_CTL_AGE_TIMEOUT_W-1:0] cfg_age_timeout;
  output wire [KN_CTL_SCRUB_CTRL_W-1:0] cfg_scrub_ctrl;
  output reg [KN_CLASSES*KN_CTL_DISPATCH_W-1:0] cfg_dispatch;
  output wire [2*KN_MAL_CODES-1:0] cfg_mal_action;

  // Unit status
  input wire status_init_done;
  input wire status_rx_enable;
  input wire rx_idle;
  input wire fex_idle;
  input wire dsp_drained;
  input wire flk_idle;
  input wire ord_idle;
  input wire tx_idle;
  input wire age_busy;
  input wire flk_init_busy;
  input wire mtr_init_busy;
  output wire csr_table_init_busy;

  // Counter events of every unit
  input wire [KN_CNT_NUM-1:0] rx_cnt_event;
  input wire [KN_CNT_NUM-1:0] pbuf_cnt_event;
  input wire [KN_CNT_NUM-1:0] fex_cnt_event;
  input wire [KN_CNT_NUM-1:0] dsp_cnt_event;
  input wire [KN_CNT_NUM-1:0] fsc_cnt_event;
  input wire [KN_CNT_NUM-1:0] flk_cnt_event;
  input wire [KN_CNT_NUM-1:0] cl_cnt_event;
  input wire [KN_CNT_NUM-1:0] fmo_cnt_event;
  input wire [KN_CNT_NUM-1:0] tx_cnt_event;
  input wire [KN_CNT_NUM-1:0] hif_cnt_event;
  input wire [KN_CNT_NUM-1:0] age_cnt_event;
  input wire mtr_cnt_ops;
  input wire mtr_cnt_corrected;
  input wire mtr_cnt_uncorrected;
  input wire mtr_cnt_refused;

  // Error manager and host queues
  input wire [KN_ENGINES-1:0] err_quarantine_set;
  input wire [KN_CTL_HOST_QUEUE_W-1:0] hif_queue_status;
  output reg [KN_CTL_IRQ_W-1:0] csr_err_cause_clear;
  output reg csr_err_enable_we;
  output reg [KN_CTL_IRQ_W-1:0] csr_err_enable_wdata;
  output reg csr_err_log_pop;
  output reg csr_err_table_init_done;
  input wire [KN_CTL_IRQ_W-1:0] err_csr_cause;
  input wire [KN_CTL_IRQ_W-1:0] err_csr_enable;
  input wire [KN_CTL_LOG_COUNT_W-1:0] err_csr_log_count;
  input wire [KN_CTL_LOG_W-1:0] err_csr_log_data;

  // Load windows
  output reg csr_ucode_we;
  output reg csr_ucode_re;
  output reg [KN_UCODE_ADDR_W-1:0] csr_ucode_addr;
  output reg [KN_UCODE_W-1:0] csr_ucode_wdata;
  input wire fex_csr_rvalid;
  input wire [KN_UCODE_W-1:0] fex_csr_rdata;
  output reg csr_imem_we;
  output reg csr_imem_re;
  output reg [KN_ENG_W-1:0] csr_imem_engine;
  output reg csr_imem_all;
  output reg [KN_IMEM_ADDR_W-1:0] csr_imem_addr;
  output reg [KN_CTL_DATA_W-1:0] csr_imem_wdata;
  output reg csr_dmem_we;
  output reg csr_dmem_re;
  output reg [KN_ENG_W-1:0] csr_dmem_engine;
  output reg csr_dmem_all;
  output reg [KN_IMEM_ADDR_W-1:0] csr_dmem_addr;
  output reg [KN_CTL_DATA_W-1:0] csr_dmem_wdata;
  input wire cl_csr_rvalid;
  input wire [KN_CTL_DATA_W-1:0] cl_csr_rdata;

  // Meter window
  output wire csr_mtr_valid;
  input wire csr_mtr_ready;
  output wire csr_mtr_write;
  output wire csr_mtr_aware;
  output wire [KN_METER_W-1:0] csr_mtr_index;
  output wire [KN_RATE_W-1:0] csr_mtr_cir;
  output wire [KN_BURST_W-1:0] csr_mtr_cbs;
  output wire [KN_BURST_W-1:0] csr_mtr_ebs;
  input wire mtr_csr_rvalid;
  input wire [KN_TOKEN_W-1:0] mtr_csr_tc;
  input wire [KN_TOKEN_W-1:0] mtr_csr_te;
  input wire [KN_TS_W-1:0] mtr_csr_last;

  // Free counts of the units
  input wire [KN_CSR_CELLS_W-1:0] pbuf_free_count;
  input wire [KN_CSR_CONTEXTS_W-1:0] dsp_free_contexts;
  input wire [KN_CSR_LOCKS_W-1:0] dsp_free_locks;
  input wire [KN_CSR_READ_SLOTS_W-1:0] flk_free_slots;
  input wire [KN_THREADS-1:0] cl_dsp_idle;
  input wire [KN_CSR_ORDER_SLOTS_W-1:0] ord_free_slots;

  // Answer SLVERR when a window read gets no answer, so a unit that never responds cannot
  // hold the bus
  localparam integer TIMEOUT_CYCLES = 1024;
  localparam integer WAIT_W = $clog2(TIMEOUT_CYCLES);
  localparam integer TIMEOUT_LAST = TIMEOUT_CYCLES - 1;
  localparam integer LAST_THREAD = KN_THREADS_PER_ENG - 1;
  localparam integer WATCHDOG_RESET = KN_WATCHDOG_RESET;
  localparam integer DATA_W = KN_CTL_DATA_W;
  localparam integer STATUS_W = KN_STATUS_AGE_BUSY + 1;
  localparam integer BASE_LSB = 6;
  localparam integer BASE_HI_W = KN_DRAM_ADDR_W - DATA_W;
  localparam integer INTERVAL_W = KN_CTL_INTERVAL_W;
  localparam integer CTL_PAD_W = KN_CTL_AGE_CTRL_W - 1 - INTERVAL_W;
  localparam integer MTR_REG_W = 4;

  wire req_valid;
  wire req_write;
  wire [KN_CSR_ADDR_W-1:0] req_addr;
  wire [DATA_W-1:0] req_wdata;
  wire [KN_CTL_STRB_W-1:0] req_wstrb;
  reg rsp_valid;
  reg rsp_slverr;
  reg [DATA_W-1:0] rsp_rdata;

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
  reg [1:0] state;
  reg [KN_CTL_TARGET_W-1:0] target;
  reg [KN_CTL_INDEX_W-1:0] index;
  reg [KN_ENG_W-1:0] engine;
  reg refused;
  reg [KN_TID_W-1:0] bcast_thread;
  reg [WAIT_W-1:0] wait_count;
  reg wait_ucode;
  reg [KN_HASH_W-1:0] seed;
  reg [DATA_W-1:BASE_LSB] bucket_base_lo;
  reg [BASE_HI_W-1:0] bucket_base_hi;
  reg [DATA_W-1:BASE_LSB] entry_base_lo;
  reg [BASE_HI_W-1:0] entry_base_hi;
  reg age_enable;
  reg [INTERVAL_W-1:0] age_interval;
  reg scrub_enable;
  reg [INTERVAL_W-1:0] scrub_interval;
  reg [KN_ENGINES-1:0] eng_failed;
  reg [DATA_W-1:2] mal_action_lo;
  reg [DATA_W-1:0] mal_action_hi;
  reg [STATUS_W-1:0] status_q;
  reg table_init_pending;
  reg table_busy_q;
  wire [KN_CNT_NUM*KN_CNT_W-1:0] counters;
  wire mtr_busy;
  wire [DATA_W-1:0] mtr_read_data;

  assign cfg_seed = seed;
  assign cfg_bucket_base = {bucket_base_hi, bucket_base_lo, {BASE_LSB{1'b0}}};
  assign cfg_entry_base = {entry_base_hi, entry_base_lo, {BASE_LSB{1'b0}}};
  assign cfg_age_ctrl = {age_enable, {CTL_PAD_W{1'b0}}, age_interval};
  assign cfg_scrub_ctrl = {scrub_enable, {CTL_PAD_W{1'b0}}, scrub_interval};
  assign cfg_mal_action = {mal_action_hi, mal_action_lo, 2'b00};

  // Address decode
  wire [KN_CTL_TARGET_W-1:0] decode_target;
  wire [KN_CTL_INDEX_W-1:0] decode_index;
  wire [KN_ENG_W-1:0] decode_engine;
  wire decode_refused;

  kn_csr_decode u_decode (
      .req_addr      (req_addr),
      .req_write     (req_write),
      .req_wstrb     (req_wstrb),
      .cfg_rx_enable (cfg_rx_enable),
      .cfg_quarantine(cfg_quarantine),
      .mtr_busy      (mtr_busy),
      .decode_target (decode_target),
      .decode_index  (decode_index),
      .decode_engine (decode_engine),
      .decode_refused(decode_refused)
  );

  wire access = state == KN_CTL_ST_ACCESS;
  wire do_write = access && req_write && !refused;
  wire do_read = access && !req_write && !refused;
  wire start_wait = do_read &&
      (target == KN_CTL_T_UCODE || target == KN_CTL_T_IMEM || target == KN_CTL_T_DMEM);
  wire start_bcast = do_write && target == KN_CTL_T_DMEM_ALL;
  wire answer = wait_ucode ? fex_csr_rvalid : cl_csr_rvalid;
  wire timeout = wait_count == TIMEOUT_LAST[WAIT_W-1:0];

  // Sequence the requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= KN_CTL_ST_IDLE;
      target <= KN_CTL_T_NONE;
      index <= {KN_CTL_INDEX_W{1'b0}};
      engine <= {KN_ENG_W{1'b0}};
      refused <= 1'b0;
      bcast_thread <= {KN_TID_W{1'b0}};
      wait_count <= {WAIT_W{1'b0}};
      wait_ucode <= 1'b0;
    end else begin
      case (state)
        KN_CTL_ST_IDLE: begin
          if (req_valid) begin
            target  <= decode_target;
            index   <= decode_index;
            engine  <= decode_engine;
            refused <= decode_refused;
            state   <= KN_CTL_ST_ACCESS;
          end
        end
        KN_CTL_ST_ACCESS: begin
          wait_count   <= {WAIT_W{1'b0}};
          bcast_thread <= {KN_TID_W{1'b0}};
          wait_ucode   <= target == KN_CTL_T_UCODE;
          if (start_wait) begin
            state <= KN_CTL_ST_WAIT;
          end else if (start_bcast) begin
            state <= KN_CTL_ST_BCAST;
          end else begin
            state <= KN_CTL_ST_IDLE;
          end
        end
        KN_CTL_ST_WAIT: begin
          wait_count <= wait_count + 1'b1;
          if (answer || timeout) begin
            state <= KN_CTL_ST_IDLE;
          end
        end
        default: begin
          bcast_thread <= bcast_thread + 1'b1;
          if (bcast_thread == LAST_THREAD[KN_TID_W-1:0]) begin
            state <= KN_CTL_ST_IDLE;
          end
        end
      endcase
    end
  end

  // Sample the free counts
  // Every input is registered first, and the idle threads are counted over two more
  // stages, so a count reads its unit as it was three cycles earlier at most.
  reg [KN_CSR_CELLS_W-1:0] free_cells_q;
  reg [KN_CSR_CONTEXTS_W-1:0] free_contexts_q;
  reg [KN_CSR_LOCKS_W-1:0] free_locks_q;
  reg [KN_CSR_READ_SLOTS_W-1:0] free_read_slots_q;
  reg [KN_CSR_ORDER_SLOTS_W-1:0] free_order_slots_q;
  reg [KN_THREADS-1:0] idle_q;
  reg [KN_CSR_IDLE_GROUPS*KN_CSR_IDLE_GROUP_W-1:0] idle_groups_q;
  reg [KN_CSR_THREADS_W-1:0] free_threads_q;
  reg [KN_CSR_IDLE_GROUPS*KN_CSR_IDLE_GROUP_W-1:0] idle_groups;
  reg [KN_CSR_THREADS_W-1:0] idle_total;

  // Count each group, then add the groups
  always @(*) begin : b_idle_count
    integer group;
    integer bit_index;
    idle_groups = {(KN_CSR_IDLE_GROUPS * KN_CSR_IDLE_GROUP_W) {1'b0}};
    for (group = 0; group < KN_CSR_IDLE_GROUPS; group = group + 1) begin
      for (bit_index = 0; bit_index < KN_CSR_IDLE_GROUP; bit_index = bit_index + 1) begin
        idle_groups[group*KN_CSR_IDLE_GROUP_W+:KN_CSR_IDLE_GROUP_W] =
            idle_groups[group*KN_CSR_IDLE_GROUP_W+:KN_CSR_IDLE_GROUP_W] +
            {{(KN_CSR_IDLE_GROUP_W - 1) {1'b0}}, idle_q[group*KN_CSR_IDLE_GROUP+bit_index]};
      end
    end
    idle_total = {KN_CSR_THREADS_W{1'b0}};
    for (group = 0; group < KN_CSR_IDLE_GROUPS; group = group + 1) begin
      idle_total = idle_total + {{(KN_CSR_THREADS_W - KN_CSR_IDLE_GROUP_W) {1'b0}},
          idle_groups_q[group*KN_CSR_IDLE_GROUP_W+:KN_CSR_IDLE_GROUP_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_cells_q <= KN_CELLS[KN_CSR_CELLS_W-1:0];
      free_contexts_q <= KN_CTXS[KN_CSR_CONTEXTS_W-1:0];
      free_locks_q <= KN_LOCKS[KN_CSR_LOCKS_W-1:0];
      free_read_slots_q <= KN_READ_SLOTS[KN_CSR_READ_SLOTS_W-1:0];
      free_order_slots_q <= KN_SEQ_SLOTS[KN_CSR_ORDER_SLOTS_W-1:0];
      idle_q <= {KN_THREADS{1'b1}};
      idle_groups_q <= {KN_CSR_IDLE_GROUPS{KN_CSR_IDLE_GROUP[KN_CSR_IDLE_GROUP_W-1:0]}};
      free_threads_q <= KN_THREADS[KN_CSR_THREADS_W-1:0];
    end else begin
      free_cells_q <= pbuf_free_count;
      free_contexts_q <= dsp_free_contexts;
      free_locks_q <= dsp_free_locks;
      free_read_slots_q <= flk_free_slots;
      free_order_slots_q <= ord_free_slots;
      idle_q <= cl_dsp_idle;
      idle_groups_q <= idle_groups;
      free_threads_q <= idle_total;
    end
  end

  reg [DATA_W-1:0] free_data;

  always @(*) begin
    free_data = {DATA_W{1'b0}};
    case (index[2:0])
      KN_CSR_FREE_CELLS[2:0]: free_data[KN_CSR_CELLS_W-1:0] = free_cells_q;
      KN_CSR_FREE_CONTEXTS[2:0]: free_data[KN_CSR_CONTEXTS_W-1:0] = free_contexts_q;
      KN_CSR_FREE_LOCKS[2:0]: free_data[KN_CSR_LOCKS_W-1:0] = free_locks_q;
      KN_CSR_FREE_READ_SLOTS[2:0]: free_data[KN_CSR_READ_SLOTS_W-1:0] = free_read_slots_q;
      KN_CSR_FREE_THREADS[2:0]: free_data[KN_CSR_THREADS_W-1:0] = free_threads_q;
      KN_CSR_FREE_ORDER_SLOTS[2:0]: free_data[KN_CSR_ORDER_SLOTS_W-1:0] = free_order_slots_q;
      default: free_data = {DATA_W{1'b0}};
    endcase
  end

  // Select the read data
  reg [DATA_W-1:0] read_data;

  always @(*) begin
    read_data = {DATA_W{1'b0}};
    case (target)
      KN_CTL_T_ID: read_data = KN_ID_VALUE;
      KN_CTL_T_CTRL: begin
        read_data[KN_CTRL_RX_ENABLE] = cfg_rx_enable;
        read_data[KN_CTRL_AUTO_INSERT] = cfg_auto_insert;
      end
      KN_CTL_T_STATUS: begin
        read_data[STATUS_W-1:0] = status_q;
        read_data[KN_STATUS_TABLE_INIT_BUSY] = table_busy_q;
      end
      KN_CTL_T_QUARANTINE: read_data[KN_ENGINES-1:0] = cfg_quarantine;
      KN_CTL_T_WATCHDOG: read_data[KN_CTL_WATCHDOG_W-1:0] = cfg_watchdog;
      KN_CTL_T_SEED_LO: read_data = seed[DATA_W-1:0];
      KN_CTL_T_SEED_HI: read_data = seed[KN_HASH_W-1:DATA_W];
      KN_CTL_T_BUCKET_BASE_LO: read_data[DATA_W-1:BASE_LSB] = bucket_base_lo;
      KN_CTL_T_BUCKET_BASE_HI: read_data[BASE_HI_W-1:0] = bucket_base_hi;
      KN_CTL_T_ENTRY_BASE_LO: read_data[DATA_W-1:BASE_LSB] = entry_base_lo;
      KN_CTL_T_ENTRY_BASE_HI: read_data[BASE_HI_W-1:0] = entry_base_hi;
      KN_CTL_T_BUCKET_LOG2: read_data[KN_CTL_BUCKET_LOG2_W-1:0] = cfg_bucket_log2;
      KN_CTL_T_MIN_FRAME: read_data[KN_CTL_FRAME_W-1:0] = cfg_min_frame;
      KN_CTL_T_MAX_FRAME: read_data[KN_CTL_FRAME_W-1:0] = cfg_max_frame;
      KN_CTL_T_AGE_CTRL: read_data = cfg_age_ctrl;
      KN_CTL_T_SCRUB_CTRL: read_data = cfg_scrub_ctrl;
      KN_CTL_T_ENG_FAILED: read_data[KN_ENGINES-1:0] = eng_failed;
      KN_CTL_T_AGE_TIMEOUT:
      read_data = cfg_age_timeout[index[KN_AGE_CLASS_W-1:0]*KN_CTL_AGE_TIMEOUT_W+:DATA_W];
      KN_CTL_T_DISPATCH:
      read_data[KN_CTL_DISPATCH_W-1:0] =
          cfg_dispatch[index[KN_CLASS_W-1:0]*KN_CTL_DISPATCH_W+:KN_CTL_DISPATCH_W];
      KN_CTL_T_MAL_ACTION_LO: read_data[DATA_W-1:2] = mal_action_lo;
      KN_CTL_T_MAL_ACTION_HI: read_data = mal_action_hi;
      KN_CTL_T_HOST_QUEUE: read_data = hif_queue_status;
      KN_CTL_T_MTR: read_data = mtr_read_data;
      KN_CTL_T_COUNTER: read_data = counters[index[$clog2(KN_CNT_NUM)-1:0]*KN_CNT_W+:KN_CNT_W];
      KN_CTL_T_IRQ_CAUSE: read_data[KN_CTL_IRQ_W-1:0] = err_csr_cause;
      KN_CTL_T_IRQ_ENABLE: read_data[KN_CTL_IRQ_W-1:0] = err_csr_enable;
      KN_CTL_T_LOG_COUNT: read_data[KN_CTL_LOG_COUNT_W-1:0] = err_csr_log_count;
      KN_CTL_T_LOG_DATA: read_data = err_csr_log_data[index[1:0]*KN_CTL_EV_WORD_W+:DATA_W];
      KN_CSR_T_FREE: read_data = free_data;
      default: read_data = {DATA_W{1'b0}};
    endcase
  end

  // Answer the front end
  always @(*) begin
    rsp_valid  = 1'b0;
    rsp_slverr = 1'b0;
    rsp_rdata  = read_data;
    case (state)
      KN_CTL_ST_ACCESS: begin
        rsp_valid  = !start_wait && !start_bcast;
        rsp_slverr = refused;
      end
      KN_CTL_ST_WAIT: begin
        rsp_valid  = answer || timeout;
        rsp_slverr = !answer;
        rsp_rdata  = wait_ucode ? fex_csr_rdata : cl_csr_rdata;
      end
      KN_CTL_ST_BCAST: begin
        rsp_valid = bcast_thread == LAST_THREAD[KN_TID_W-1:0];
      end
      default: begin
        rsp_valid = 1'b0;
      end
    endcase
  end

  // Write the control registers
  // Table initialization also waits for the live age-busy input, because its status bit is
  // one cycle late.
  wire table_init_allowed = !cfg_rx_enable && !req_wdata[KN_CTRL_RX_ENABLE] &&
      !status_q[KN_STATUS_RX_ENABLE] && status_q[KN_STATUS_DRAINED] && !table_busy_q &&
      !status_q[KN_STATUS_AGE_BUSY] && !age_busy;
  wire quarantine_write = do_write && target == KN_CTL_T_QUARANTINE;
  wire failed_write = do_write && target == KN_CTL_T_ENG_FAILED;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rx_enable <= 1'b0;
      cfg_auto_insert <= 1'b0;
      cfg_table_init_start <= 1'b0;
      cfg_quarantine <= {KN_ENGINES{1'b1}};
      cfg_watchdog <= WATCHDOG_RESET[KN_CTL_WATCHDOG_W-1:0];
      seed <= {KN_HASH_W{1'b0}};
      bucket_base_lo <= {(DATA_W - BASE_LSB) {1'b0}};
      bucket_base_hi <= {BASE_HI_W{1'b0}};
      entry_base_lo <= {(DATA_W - BASE_LSB) {1'b0}};
      entry_base_hi <= {BASE_HI_W{1'b0}};
      cfg_bucket_log2 <= {KN_CTL_BUCKET_LOG2_W{1'b0}};
      cfg_min_frame <= KN_MIN_FRAME_RESET;
      cfg_max_frame <= KN_MAX_FRAME_RESET;
      age_enable <= 1'b0;
      age_interval <= {INTERVAL_W{1'b0}};
      scrub_enable <= KN_SCRUB_CTRL_RESET[KN_SCRUB_CTRL_ENABLE];
      scrub_interval <= KN_SCRUB_CTRL_RESET[INTERVAL_W-1:0];
      eng_failed <= {KN_ENGINES{1'b0}};
      cfg_age_timeout <= {(KN_AGE_CLASSES * KN_CTL_AGE_TIMEOUT_W) {1'b0}};
      cfg_dispatch <= {(KN_CLASSES * KN_CTL_DISPATCH_W) {1'b0}};
      mal_action_lo <= {(DATA_W - 2) {1'b0}};
      mal_action_hi <= {DATA_W{1'b0}};
    end else begin
      cfg_table_init_start <= 1'b0;
      if (do_write) begin
        case (target)
          KN_CTL_T_CTRL: begin
            cfg_rx_enable <= req_wdata[KN_CTRL_RX_ENABLE];
            cfg_auto_insert <= req_wdata[KN_CTRL_AUTO_INSERT];
            cfg_table_init_start <= req_wdata[KN_CTRL_TABLE_INIT] && table_init_allowed;
          end
          KN_CTL_T_WATCHDOG: cfg_watchdog <= req_wdata[KN_CTL_WATCHDOG_W-1:0];
          KN_CTL_T_SEED_LO: seed[DATA_W-1:0] <= req_wdata;
          KN_CTL_T_SEED_HI: seed[KN_HASH_W-1:DATA_W] <= req_wdata;
          KN_CTL_T_BUCKET_BASE_LO: bucket_base_lo <= req_wdata[DATA_W-1:BASE_LSB];
          KN_CTL_T_BUCKET_BASE_HI: bucket_base_hi <= req_wdata[BASE_HI_W-1:0];
          KN_CTL_T_ENTRY_BASE_LO: entry_base_lo <= req_wdata[DATA_W-1:BASE_LSB];
          KN_CTL_T_ENTRY_BASE_HI: entry_base_hi <= req_wdata[BASE_HI_W-1:0];
          KN_CTL_T_BUCKET_LOG2: cfg_bucket_log2 <= req_wdata[KN_CTL_BUCKET_LOG2_W-1:0];
          KN_CTL_T_MIN_FRAME: cfg_min_frame <= req_wdata[KN_CTL_FRAME_W-1:0];
          KN_CTL_T_MAX_FRAME: cfg_max_frame <= req_wdata[KN_CTL_FRAME_W-1:0];
          KN_CTL_T_AGE_CTRL: begin
            age_enable   <= req_wdata[KN_AGE_CTRL_ENABLE];
            age_interval <= req_wdata[INTERVAL_W-1:0];
          end
          KN_CTL_T_SCRUB_CTRL: begin
            scrub_enable   <= req_wdata[KN_SCRUB_CTRL_ENABLE];
            scrub_interval <= req_wdata[INTERVAL_W-1:0];
          end
          KN_CTL_T_AGE_TIMEOUT:
          cfg_age_timeout[index[KN_AGE_CLASS_W-1:0]*KN_CTL_AGE_TIMEOUT_W+:KN_CTL_AGE_TIMEOUT_W] <=
              req_wdata;
          KN_CTL_T_DISPATCH:
          cfg_dispatch[index[KN_CLASS_W-1:0]*KN_CTL_DISPATCH_W+:KN_CTL_DISPATCH_W] <=
              req_wdata[KN_CTL_DISPATCH_W-1:0];
          KN_CTL_T_MAL_ACTION_LO: mal_action_lo <= req_wdata[DATA_W-1:2];
          KN_CTL_T_MAL_ACTION_HI: mal_action_hi <= req_wdata;
          default: begin
          end
        endcase
      end

      // Parity quarantine wins over a clearing write in the same cycle
      cfg_quarantine <= (quarantine_write ? req_wdata[KN_ENGINES-1:0] : cfg_quarantine) |
          err_quarantine_set;
      eng_failed <= (eng_failed & ~(failed_write ? req_wdata[KN_ENGINES-1:0] :
          {KN_ENGINES{1'b0}})) | err_quarantine_set;
    end
  end

  // Collect the unit status
  wire drained = rx_idle && fex_idle && dsp_drained && flk_idle && ord_idle && tx_idle && !age_busy;
  wire init_busy = flk_init_busy || mtr_init_busy;
  wire table_busy = table_init_pending || status_q[KN_STATUS_TABLE_INIT_BUSY];

  assign csr_table_init_busy = table_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= {STATUS_W{1'b0}};
      table_init_pending <= 1'b0;
      table_busy_q <= 1'b0;
      csr_err_table_init_done <= 1'b0;
    end else begin
      status_q[KN_STATUS_INIT_DONE] <= status_init_done;
      status_q[KN_STATUS_DRAINED] <= drained;
      status_q[KN_STATUS_TABLE_INIT_BUSY] <= init_busy;
      status_q[KN_STATUS_RX_ENABLE] <= status_rx_enable;
      status_q[KN_STATUS_AGE_BUSY] <= age_busy;
      if (cfg_table_init_start) begin
        table_init_pending <= 1'b1;
      end else if (status_q[KN_STATUS_TABLE_INIT_BUSY]) begin
        table_init_pending <= 1'b0;
      end
      table_busy_q <= table_busy || cfg_table_init_start;
      csr_err_table_init_done <= table_busy_q && !table_busy && !cfg_table_init_start;
    end
  end

  // Request error manager actions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_err_cause_clear <= {KN_CTL_IRQ_W{1'b0}};
      csr_err_enable_we <= 1'b0;
      csr_err_enable_wdata <= {KN_CTL_IRQ_W{1'b0}};
      csr_err_log_pop <= 1'b0;
    end else begin
      csr_err_cause_clear <= (do_write && target == KN_CTL_T_IRQ_CAUSE) ?
          req_wdata[KN_CTL_IRQ_W-1:0] : {KN_CTL_IRQ_W{1'b0}};
      csr_err_enable_we <= do_write && target == KN_CTL_T_IRQ_ENABLE;
      csr_err_enable_wdata <= req_wdata[KN_CTL_IRQ_W-1:0];
      csr_err_log_pop <= do_write && target == KN_CTL_T_LOG_POP;
    end
  end

  // Drive the load windows
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ucode_we <= 1'b0;
      csr_ucode_re <= 1'b0;
      csr_ucode_addr <= {KN_UCODE_ADDR_W{1'b0}};
      csr_ucode_wdata <= {KN_UCODE_W{1'b0}};
      csr_imem_we <= 1'b0;
      csr_imem_re <= 1'b0;
      csr_imem_engine <= {KN_ENG_W{1'b0}};
      csr_imem_all <= 1'b0;
      csr_imem_addr <= {KN_IMEM_ADDR_W{1'b0}};
      csr_imem_wdata <= {DATA_W{1'b0}};
      csr_dmem_we <= 1'b0;
      csr_dmem_re <= 1'b0;
      csr_dmem_engine <= {KN_ENG_W{1'b0}};
      csr_dmem_all <= 1'b0;
      csr_dmem_addr <= {KN_IMEM_ADDR_W{1'b0}};
      csr_dmem_wdata <= {DATA_W{1'b0}};
    end else begin
      csr_ucode_we <= do_write && target == KN_CTL_T_UCODE;
      csr_ucode_re <= do_read && target == KN_CTL_T_UCODE;
      csr_imem_we  <= do_write && (target == KN_CTL_T_IMEM || target == KN_CTL_T_IMEM_ALL);
      csr_imem_re  <= do_read && target == KN_CTL_T_IMEM;
      csr_dmem_we  <= (do_write && target == KN_CTL_T_DMEM) || state == KN_CTL_ST_BCAST;
      csr_dmem_re  <= do_read && target == KN_CTL_T_DMEM;
      if (access) begin
        csr_ucode_addr <= index[KN_UCODE_ADDR_W-1:0];
        csr_ucode_wdata <= req_wdata;
        csr_imem_engine <= engine;
        csr_imem_all <= target == KN_CTL_T_IMEM_ALL;
        csr_imem_addr <= index;
        csr_imem_wdata <= req_wdata;
        csr_dmem_engine <= engine;
        csr_dmem_all <= target == KN_CTL_T_DMEM_ALL;
        csr_dmem_addr <= index;
        csr_dmem_wdata <= req_wdata;
      end

      // Send a broadcast dmem write once for every thread of an engine
      if (state == KN_CTL_ST_BCAST) begin
        csr_dmem_addr <= {bcast_thread, index[KN_DMEM_ADDR_W-1:0]};
      end
    end
  end

  // Meter window
  kn_csr_mtr u_mtr (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_write     (do_write && target == KN_CTL_T_MTR),
      .reg_index     (index[MTR_REG_W-1:0]),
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

  // Gather the counter events of every unit
  // Transmit raises PUNT_FRAMES as a punt leaves for the host queue, which may still drop it,
  // so that counter is taken from the host queue alone.
  localparam [KN_CNT_NUM-1:0] ONE_EVENT = {{(KN_CNT_NUM - 1) {1'b0}}, 1'b1};
  localparam [KN_CNT_NUM-1:0] TX_PUNT_MASK = ~(ONE_EVENT << KN_CNT_PUNT_FRAMES);

  reg [KN_CNT_NUM-1:0] mtr_cnt_event;

  always @(*) begin
    mtr_cnt_event = {KN_CNT_NUM{1'b0}};
    mtr_cnt_event[KN_CNT_METER_OPS] = mtr_cnt_ops;
    mtr_cnt_event[KN_CNT_ECC_CORRECTED] = mtr_cnt_corrected;
    mtr_cnt_event[KN_CNT_ECC_UNCORRECTED] = mtr_cnt_uncorrected;
    mtr_cnt_event[KN_CNT_METER_REFUSED] = mtr_cnt_refused;
  end

  wire [KN_CTL_CNT_SOURCES*KN_CNT_NUM-1:0] unit_events = {
    age_cnt_event,
    hif_cnt_event,
    tx_cnt_event & TX_PUNT_MASK,
    fmo_cnt_event,
    mtr_cnt_event,
    cl_cnt_event,
    flk_cnt_event,
    fsc_cnt_event,
    dsp_cnt_event,
    fex_cnt_event,
    pbuf_cnt_event,
    rx_cnt_event
  };

  kn_csr_cnt #(
      .SOURCES(KN_CTL_CNT_SOURCES)
  ) u_cnt (
      .clk     (clk),
      .rst_n   (rst_n),
      .events  (unit_events),
      .counters(counters)
  );

endmodule
