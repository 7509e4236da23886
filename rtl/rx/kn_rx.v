// Receive and frame assembly
module kn_rx #(
    parameter DESC_DEPTH = 8,
    parameter DROP_DEPTH = 8
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          cfg_rx_enable,
    input  wire [  15:0] cfg_min_frame,
    input  wire [  15:0] cfg_max_frame,
    input  wire          s_mac_tvalid,
    output wire          s_mac_tready,
    input  wire [ 511:0] s_mac_tdata,
    input  wire [  63:0] s_mac_tkeep,
    input  wire          s_mac_tlast,
    input  wire [  63:0] s_mac_tuser,
    input  wire          s_inj_tvalid,
    output wire          s_inj_tready,
    input  wire [ 511:0] s_inj_tdata,
    input  wire [  63:0] s_inj_tkeep,
    input  wire          s_inj_tlast,
    input  wire [  63:0] s_inj_tuser,
    input  wire          ord_rx_release,
    output wire          rx_fex_valid,
    input  wire          rx_fex_ready,
    output wire [ 102:0] rx_fex_desc,
    output wire [1023:0] rx_fex_hdr,
    input  wire          pbuf_init_done,
    input  wire          pbuf_rx_alloc_valid,
    input  wire [  10:0] pbuf_rx_alloc_cell,
    output wire          rx_pbuf_alloc_ready,
    output wire          rx_pbuf_wr_valid,
    output wire [  10:0] rx_pbuf_wr_cell,
    output wire [1023:0] rx_pbuf_wr_data,
    output wire [  10:0] rx_pbuf_wr_next,
    output wire          rx_pbuf_free_valid,
    input  wire          rx_pbuf_free_ready,
    output wire [  10:0] rx_pbuf_free_head,
    output wire [   7:0] rx_pbuf_free_cells,
    output wire          rx_init_done,
    output reg  [  31:0] cnt_event,
    output reg           rx_idle,
    output reg  [  31:0] rx_age_now
);

  // The shared definitions serve every unit, so most of them are unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "kn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BEAT_W = KN_DATA_W;
  localparam integer CELL_IDX_W = KN_CELL_IDX_W;
  localparam integer CELLS_W = 8;
  localparam integer LEN_LIMIT = (1 << KN_LEN_W) - 1;
  localparam integer STORED_DESC_W = KN_DESC_W - 16;
  localparam integer QUEUE_W = STORED_DESC_W + KN_HDR_W;
  localparam integer DROP_W = CELL_IDX_W + CELLS_W;
  localparam integer RESERVE_W = $clog2(DROP_DEPTH + 1);
  localparam integer AGE_NOW_W = 32;
  localparam integer AGE_NOW_LSB = 20;

  // Count the bytes of a contiguous tkeep by binary search on its last set bit
  function [6:0] keep_count;
    input [KN_KEEP_W-1:0] keep;
    reg [5:0] low;
    begin
      low[5] = keep[31];
      low[4] = keep[{low[5], 5'b01111}];
      low[3] = keep[{low[5:4], 4'b0111}];
      low[2] = keep[{low[5:3], 3'b011}];
      low[1] = keep[{low[5:2], 2'b01}];
      low[0] = keep[{low[5:1], 1'b0}];
      keep_count = keep[KN_KEEP_W-1] ? 7'd64 : {1'b0, low};
    end
  endfunction

  function [BEAT_W-1:0] keep_mask;
    input [KN_KEEP_W-1:0] keep;
    integer position;
    begin
      keep_mask = {BEAT_W{1'b0}};
      for (position = 0; position < KN_KEEP_W; position = position + 1) begin
        keep_mask[position*8+:8] = {8{keep[position]}};
      end
    end
  endfunction

  reg                     ready_q;

  reg                     beat_valid;
  reg                     beat_source;
  reg                     beat_last;
  reg                     beat_enable;
  reg                     beat_first;
  reg                     beat_odd;
  reg                     beat_second;
  reg  [      BEAT_W-1:0] beat_data;
  reg  [             6:0] beat_bytes;
  reg  [  KN_TUSER_W-1:0] beat_user;
  reg  [            15:0] max_frame;
  reg  [            15:0] min_frame;

  reg  [             1:0] ctx_active;
  reg  [             1:0] ctx_odd;
  reg  [             1:0] ctx_second;
  reg  [             1:0] ctx_enable;
  reg  [             1:0] ctx_store;
  reg  [             1:0] ctx_over;
  reg  [             1:0] ctx_no_cell;
  reg  [             1:0] ctx_has_cell;
  reg  [        2*16-1:0] ctx_len;
  reg  [2*CELL_IDX_W-1:0] ctx_cell;
  reg  [2*CELL_IDX_W-1:0] ctx_head;
  reg  [   2*CELLS_W-1:0] ctx_cells;
  reg  [    2*BEAT_W-1:0] ctx_stage;
  reg  [  2*KN_HDR_W-1:0] ctx_hdr;

  reg  [   RESERVE_W-1:0] reserve_count;

  reg                     end_valid;
  reg                     end_source;
  reg  [            15:0] end_len;
  reg                     end_enable;
  reg                     end_over_kept;
  reg                     end_error;
  reg                     end_no_cell;
  reg                     end_token;
  reg  [  CELL_IDX_W-1:0] end_head;
  reg  [     CELLS_W-1:0] end_cells;
  reg  [   KN_PORT_W-1:0] end_port;
  reg  [     KN_TS_W-1:0] end_ts;

  reg  [    KN_SEQ_W-1:0] next_seq;
  reg  [      KN_SEQ_W:0] in_flight;

  // Position of the next beat of each source. The intake registers it with the beat, so the
  // wide cell and header enables start from flops.
  wire [             1:0] active_next;
  wire [             1:0] odd_next;
  wire [             1:0] second_next;

  // Accept one beat per cycle, MAC first
  wire                    mac_take = s_mac_tvalid & ready_q;
  wire                    inj_take = s_inj_tvalid & ready_q & ~s_mac_tvalid;

  // Count and mask both sources before the select, which carries the late tvalid
  wire [             6:0] mac_bytes = keep_count(s_mac_tkeep);
  wire [             6:0] inj_bytes = keep_count(s_inj_tkeep);
  wire [      BEAT_W-1:0] mac_data = s_mac_tdata & keep_mask(s_mac_tkeep);
  wire [      BEAT_W-1:0] inj_data = s_inj_tdata & keep_mask(s_inj_tkeep);

  assign s_mac_tready = ready_q;
  assign s_inj_tready = ready_q & ~s_mac_tvalid;
  assign rx_init_done = ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      beat_valid <= 1'b0;
      beat_source <= 1'b0;
      beat_last <= 1'b0;
      beat_enable <= 1'b0;
      beat_first <= 1'b0;
      beat_odd <= 1'b0;
      beat_second <= 1'b0;
      beat_bytes <= 7'd0;
      max_frame <= 16'd0;
      min_frame <= 16'd0;
    end else begin
      ready_q <= pbuf_init_done;
      beat_valid <= mac_take | inj_take;
      if (mac_take | inj_take) begin
        beat_source <= inj_take;
        beat_last <= mac_take ? s_mac_tlast : s_inj_tlast;
        beat_enable <= cfg_rx_enable;
        beat_first <= ~active_next[inj_take];
        beat_odd <= active_next[inj_take] & odd_next[inj_take];
        beat_second <= active_next[inj_take] & second_next[inj_take];
        beat_bytes <= mac_take ? mac_bytes : inj_bytes;
      end
      max_frame <= (cfg_max_frame > LEN_LIMIT[15:0]) ? LEN_LIMIT[15:0] : cfg_max_frame;
      min_frame <= cfg_min_frame;
    end
  end

  always @(posedge clk) begin
    if (mac_take | inj_take) begin
      beat_data <= mac_take ? mac_data : inj_data;
      beat_user <= mac_take ? s_mac_tuser : s_inj_tuser;
    end
  end

  // Context of the beat's source
  wire source = beat_source;
  wire first = beat_first;
  wire odd = beat_odd;
  wire second = beat_second;
  wire [15:0] len_prev = first ? 16'd0 : ctx_len[source*16+:16];
  wire [16:0] len_sum = {1'b0, len_prev} + {10'd0, beat_bytes};
  wire [15:0] len_new = len_sum[16] ? 16'hFFFF : len_sum[15:0];
  // Compare the stored length, so the add and the compare fall in different cycles. The beat
  // that crosses MAX_FRAME may still fill one more cell. Keep the decision with the frame, so a
  // write that raises MAX_FRAME in mid-frame never resumes storing.
  wire over_prev = ~first & (ctx_over[source] | (ctx_len[source*16+:16] > max_frame));
  wire reserve_ok = reserve_count < DROP_DEPTH[RESERVE_W-1:0];
  wire enable_frame = first ? beat_enable : ctx_enable[source];
  wire store_frame = first ? (beat_enable & reserve_ok) : ctx_store[source];
  wire no_cell_prev = first ? (beat_enable & ~reserve_ok) : ctx_no_cell[source];
  wire storing = store_frame & ~over_prev & ~no_cell_prev;

  // Cell allocation and write
  wire head_pop = first & storing;
  wire have_cell = first ? (head_pop & pbuf_rx_alloc_valid) : ctx_has_cell[source];
  wire write_cell = storing & have_cell & (odd | beat_last);
  wire next_pop = write_cell & ~beat_last;
  wire pop_want = beat_valid & (head_pop | next_pop);
  wire pop_done = pop_want & pbuf_rx_alloc_valid;
  wire no_cell_new = no_cell_prev | (pop_want & ~pbuf_rx_alloc_valid);
  wire [   CELL_IDX_W-1:0] cell_now = first ? pbuf_rx_alloc_cell : ctx_cell[source*CELL_IDX_W+:CELL_IDX_W];
  wire [   CELL_IDX_W-1:0] head_new = first ? pbuf_rx_alloc_cell : ctx_head[source*CELL_IDX_W+:CELL_IDX_W];
  wire [CELLS_W-1:0] cells_prev = first ? {CELLS_W{1'b0}} : ctx_cells[source*CELLS_W+:CELLS_W];
  wire [CELLS_W-1:0] cells_new = cells_prev + {{(CELLS_W - 1) {1'b0}}, pop_done};
  wire has_cell_new = write_cell ? (next_pop & pbuf_rx_alloc_valid) : have_cell;
  wire take_token = beat_valid & first & beat_enable & reserve_ok;

  assign rx_pbuf_alloc_ready = pop_want;
  assign rx_pbuf_wr_valid = beat_valid & write_cell;
  assign rx_pbuf_wr_cell = cell_now;
  assign rx_pbuf_wr_data = odd ? {beat_data, ctx_stage[source*BEAT_W+:BEAT_W]} : {{BEAT_W{1'b0}}, beat_data};
  assign rx_pbuf_wr_next = (next_pop & pbuf_rx_alloc_valid) ? pbuf_rx_alloc_cell : {CELL_IDX_W{1'b0}};

  // Update the context
  genvar side;

  generate
    for (side = 0; side < 2; side = side + 1) begin : g_side
      wire hit = beat_valid & (source == side);

      assign active_next[side] = hit ? ~beat_last : ctx_active[side];
      assign odd_next[side] = hit ? ~odd : ctx_odd[side];
      assign second_next[side] = hit ? first : ctx_second[side];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_active <= 2'b00;
      ctx_odd <= 2'b00;
      ctx_second <= 2'b00;
    end else begin
      ctx_active <= active_next;
      ctx_odd <= odd_next;
      ctx_second <= second_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_enable <= 2'b00;
      ctx_store <= 2'b00;
      ctx_over <= 2'b00;
      ctx_no_cell <= 2'b00;
      ctx_has_cell <= 2'b00;
      ctx_len <= {(2 * 16) {1'b0}};
      ctx_cell <= {(2 * CELL_IDX_W) {1'b0}};
      ctx_head <= {(2 * CELL_IDX_W) {1'b0}};
      ctx_cells <= {(2 * CELLS_W) {1'b0}};
    end else if (beat_valid) begin
      ctx_enable[source] <= enable_frame;
      ctx_store[source] <= store_frame;
      ctx_over[source] <= over_prev;
      ctx_no_cell[source] <= no_cell_new;
      ctx_has_cell[source] <= has_cell_new;
      ctx_len[source*16+:16] <= len_new;
      ctx_head[source*CELL_IDX_W+:CELL_IDX_W] <= head_new;
      ctx_cells[source*CELLS_W+:CELLS_W] <= cells_new;
      if (pop_done) begin
        ctx_cell[source*CELL_IDX_W+:CELL_IDX_W] <= pbuf_rx_alloc_cell;
      end
    end
  end

  // Stage half cells and keep the header
  always @(posedge clk) begin
    if (beat_valid & ~odd) begin
      ctx_stage[source*BEAT_W+:BEAT_W] <= beat_data;
    end
    if (beat_valid & first) begin
      ctx_hdr[source*KN_HDR_W+:KN_HDR_W] <= {{BEAT_W{1'b0}}, beat_data};
    end else if (beat_valid & second) begin
      ctx_hdr[source*KN_HDR_W+BEAT_W+:BEAT_W] <= beat_data;
    end
  end

  // Capture the frame end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid <= 1'b0;
      end_source <= 1'b0;
      end_len <= 16'd0;
      end_enable <= 1'b0;
      end_over_kept <= 1'b0;
      end_error <= 1'b0;
      end_no_cell <= 1'b0;
      end_token <= 1'b0;
      end_head <= {CELL_IDX_W{1'b0}};
      end_cells <= {CELLS_W{1'b0}};
      end_port <= {KN_PORT_W{1'b0}};
      end_ts <= {KN_TS_W{1'b0}};
    end else begin
      end_valid <= beat_valid & beat_last;
      if (beat_valid & beat_last) begin
        end_source <= source;
        end_len <= len_new;
        end_enable <= enable_frame;
        end_over_kept <= over_prev;
        end_error <= beat_user[KN_TU_ERROR];
        end_no_cell <= no_cell_new;
        end_token <= store_frame;
        end_head <= head_new;
        end_cells <= cells_new;
        end_port <= source ? KN_PORT_HOST[KN_PORT_W-1:0] : beat_user[KN_TU_PORT_LSB+:KN_PORT_W];
        end_ts <= beat_user[KN_TU_TS_LSB+:KN_TS_W];
      end
    end
  end

  // Decide the frame's outcome
  wire queue_ready;
  wire seq_ok = in_flight < KN_SEQ_SLOTS[KN_SEQ_W:0];
  wire end_over = end_over_kept | (end_len > max_frame);
  wire drop_disabled = ~end_enable;
  wire drop_error = end_enable & end_error;
  wire drop_runt = end_enable & ~end_error & (end_len < min_frame);
  wire drop_over = end_enable & ~end_error & ~(end_len < min_frame) & end_over;
  wire drop_any_earlier = drop_disabled | drop_error | drop_runt | drop_over;
  wire drop_no_cell = ~drop_any_earlier & (end_no_cell | ~seq_ok | ~queue_ready);
  wire good = end_valid & ~drop_any_earlier & ~drop_no_cell;
  wire drop_free = end_valid & ~good & (end_cells != {CELLS_W{1'b0}});
  wire token_back = end_valid & end_token & (good | (end_cells == {CELLS_W{1'b0}}));
  wire drop_pop = rx_pbuf_free_valid & rx_pbuf_free_ready;
  wire [STORED_DESC_W-1:0] stored_desc;

  assign stored_desc[KN_DESC_HEAD_LSB+:CELL_IDX_W] = end_head;
  assign stored_desc[KN_DESC_LEN_LSB+:KN_LEN_W] = end_len[KN_LEN_W-1:0];
  assign stored_desc[KN_DESC_PORT_LSB+:KN_PORT_W] = end_port;
  assign stored_desc[KN_DESC_TS_LSB+:KN_TS_W] = end_ts;
  assign stored_desc[KN_DESC_SEQ_LSB+:KN_SEQ_W] = next_seq;
  assign stored_desc[STORED_DESC_W-1] = end_source;

  // Sequence numbers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq  <= {KN_SEQ_W{1'b0}};
      in_flight <= {(KN_SEQ_W + 1) {1'b0}};
    end else begin
      if (good) begin
        next_seq <= next_seq + 1'b1;
      end
      if (good != ord_rx_release) begin
        in_flight <= good ? in_flight + 1'b1 : in_flight - 1'b1;
      end
    end
  end

  // Drop-free reservations. A frame stores cells only while it holds one, so the drop queue
  // cannot overflow. A frame that finds none left is received without cells and dropped as no cell.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_count <= {RESERVE_W{1'b0}};
    end else begin
      reserve_count <= reserve_count + {{(RESERVE_W - 1) {1'b0}}, take_token}
          - {{(RESERVE_W - 1) {1'b0}}, token_back} - {{(RESERVE_W - 1) {1'b0}}, drop_pop};
    end
  end

  // Count outcomes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_event <= {KN_CNT_NUM{1'b0}};
    end else begin
      cnt_event <= {KN_CNT_NUM{1'b0}};
      cnt_event[KN_CNT_RX_FRAMES] <= good & ~end_source;
      cnt_event[KN_CNT_INJECT_FRAMES] <= good & end_source;
      cnt_event[KN_CNT_RX_DROP_DISABLED] <= end_valid & drop_disabled;
      cnt_event[KN_CNT_RX_DROP_MAC_ERROR] <= end_valid & drop_error;
      cnt_event[KN_CNT_RX_DROP_RUNT] <= end_valid & drop_runt;
      cnt_event[KN_CNT_RX_DROP_OVERSIZE] <= end_valid & drop_over;
      cnt_event[KN_CNT_RX_DROP_NO_CELL] <= end_valid & drop_no_cell;
    end
  end

  // Aging time from the newest frame's ingress timestamp
  // The timestamp has 48 bits, so the top bits of the 32-bit window read as zero.
  wire [AGE_NOW_LSB+AGE_NOW_W-1:0] end_ts_wide = {{(AGE_NOW_LSB + AGE_NOW_W - KN_TS_W) {1'b0}}, end_ts};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_age_now <= {AGE_NOW_W{1'b0}};
    end else if (end_valid) begin
      rx_age_now <= end_ts_wide[AGE_NOW_LSB+:AGE_NOW_W];
    end
  end

  // Frame sum
  wire        sum_valid;
  wire [15:0] sum_value;

  kn_rx_sum u_sum (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_valid (beat_valid),
      .beat_source(source),
      .beat_first (first),
      .beat_last  (beat_last),
      .beat_data  (beat_data),
      .end_keep   (good),
      .sum_valid  (sum_valid),
      .sum_value  (sum_value)
  );

  // Descriptor, header and sum queues
  wire                        queue_out_valid;
  wire [         QUEUE_W-1:0] queue_out_data;
  wire                        sum_out_valid;
  wire [                15:0] sum_out_value;
  wire                        sum_in_ready;
  wire [$clog2(DESC_DEPTH):0] queue_count;
  wire [$clog2(DESC_DEPTH):0] sum_count;

  kn_fifo #(
      .WIDTH  (QUEUE_W),
      .DEPTH  (DESC_DEPTH),
      .USE_RAM(1)
  ) u_desc_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (good),
      .in_ready (queue_ready),
      .in_data  ({ctx_hdr[end_source*KN_HDR_W+:KN_HDR_W], stored_desc}),
      .out_valid(queue_out_valid),
      .out_ready(rx_fex_ready & sum_out_valid),
      .out_data (queue_out_data),
      .count    (queue_count)
  );

  // The sum of a frame always trails its descriptor, so this queue never holds more entries
  kn_fifo #(
      .WIDTH  (16),
      .DEPTH  (DESC_DEPTH),
      .USE_RAM(0)
  ) u_sum_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_valid),
      .in_ready (sum_in_ready),
      .in_data  (sum_value),
      .out_valid(sum_out_valid),
      .out_ready(rx_fex_ready & queue_out_valid),
      .out_data (sum_out_value),
      .count    (sum_count)
  );

  assign rx_fex_valid = queue_out_valid & sum_out_valid;
  assign rx_fex_hdr = queue_out_data[STORED_DESC_W+:KN_HDR_W];
  assign rx_fex_desc[KN_DESC_SUM_LSB-1:0] = queue_out_data[KN_DESC_SUM_LSB-1:0];
  assign rx_fex_desc[KN_DESC_SUM_LSB+:16] = sum_out_value;
  assign rx_fex_desc[KN_DESC_HOST] = queue_out_data[STORED_DESC_W-1];

  // Frees of dropped frames
  wire [          DROP_W-1:0] drop_out;
  wire                        drop_in_ready;
  wire [$clog2(DROP_DEPTH):0] drop_count;

  kn_fifo #(
      .WIDTH  (DROP_W),
      .DEPTH  (DROP_DEPTH),
      .USE_RAM(0)
  ) u_drop_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (drop_free),
      .in_ready (drop_in_ready),
      .in_data  ({end_cells, end_head}),
      .out_valid(rx_pbuf_free_valid),
      .out_ready(rx_pbuf_free_ready),
      .out_data (drop_out),
      .count    (drop_count)
  );

  assign rx_pbuf_free_head  = drop_out[0+:CELL_IDX_W];
  assign rx_pbuf_free_cells = drop_out[CELL_IDX_W+:CELLS_W];

  // Idle with no frame in assembly, queued or waiting for its free
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_idle <= 1'b0;
    end else begin
      rx_idle <= ~beat_valid & ~(|ctx_active) & ~end_valid & (queue_count == 0) & (sum_count == 0) &
          (drop_count == 0);
    end
  end

  wire unused_status = ^{queue_count, sum_count, sum_in_ready, drop_in_ready, drop_count, beat_user,
      end_ts_wide[AGE_NOW_LSB-1:0]};

endmodule
