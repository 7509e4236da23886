// Cache line state flops
module kn_fsc_state (
    clk,
    rst_n,
    clear,
    exec_set,
    exec_way,
    set_valid,
    set_dirty,
    set_pin,
    set_poison,
    set_plru,
    tag_bad,
    tag_bad_ways,
    touch,
    plru_next,
    pin_set,
    pin_clear,
    dirty_set,
    poison_clear,
    invalidate,
    evict,
    install,
    install_dirty,
    install_pin,
    install_poison,
    pend_go,
    pend_index,
    pend_live,
    pend_dirty,
    pend_pin,
    pend_poison,
    answer_poison,
    answer_index,
    scrub_row,
    scrub_row_valid,
    scrub_set,
    scrub_valid,
    scrub_dirty,
    scrub_bad,
    scrub_clear,
    scrub_poison,
    scrub_index,
    scrub_index_valid
);
  `include "kn_defs.vh"
  `include "kn_fsc_defs.vh"

  localparam integer LINES = KN_FSC_SETS * KN_FSC_WAYS;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [KN_FSC_SET_W-1:0] exec_set;
  input wire [KN_FSC_WAY_W-1:0] exec_way;
  output wire [KN_FSC_WAYS-1:0] set_valid;
  output wire [KN_FSC_WAYS-1:0] set_dirty;
  output wire [KN_FSC_WAYS-1:0] set_pin;
  output wire [KN_FSC_WAYS-1:0] set_poison;
  output wire [FS_PLRU_W-1:0] set_plru;
  input wire tag_bad;
  input wire [KN_FSC_WAYS-1:0] tag_bad_ways;
  input wire touch;
  input wire [FS_PLRU_W-1:0] plru_next;
  input wire pin_set;
  input wire pin_clear;
  input wire dirty_set;
  input wire poison_clear;
  input wire invalidate;
  input wire evict;
  input wire install;
  input wire install_dirty;
  input wire install_pin;
  input wire install_poison;
  input wire pend_go;
  input wire [FS_LINE_INDEX_W-1:0] pend_index;
  input wire pend_live;
  input wire pend_dirty;
  input wire pend_pin;
  input wire pend_poison;
  input wire answer_poison;
  input wire [FS_LINE_INDEX_W-1:0] answer_index;
  input wire [FS_LINE_INDEX_W-1:0] scrub_row;
  output wire scrub_row_valid;
  input wire [KN_FSC_SET_W-1:0] scrub_set;
  output wire [KN_FSC_WAYS-1:0] scrub_valid;
  output wire [KN_FSC_WAYS-1:0] scrub_dirty;
  input wire scrub_bad;
  input wire [KN_FSC_WAYS-1:0] scrub_clear;
  input wire scrub_poison;
  input wire [FS_LINE_INDEX_W-1:0] scrub_index;
  output wire scrub_index_valid;

  reg [LINES-1:0] valid_q;
  reg [LINES-1:0] dirty_q;
  reg [LINES-1:0] pin_q;
  reg [LINES-1:0] poison_q;
  reg [KN_FSC_SETS*FS_PLRU_W-1:0] plru_q;
  wire [FS_LINE_INDEX_W-1:0] exec_index = {exec_set, exec_way};

  assign set_valid = valid_q[exec_set*KN_FSC_WAYS+:KN_FSC_WAYS];
  assign set_dirty = dirty_q[exec_set*KN_FSC_WAYS+:KN_FSC_WAYS];
  assign set_pin = pin_q[exec_set*KN_FSC_WAYS+:KN_FSC_WAYS];
  assign set_poison = poison_q[exec_set*KN_FSC_WAYS+:KN_FSC_WAYS];
  assign set_plru = plru_q[exec_set*FS_PLRU_W+:FS_PLRU_W];
  assign scrub_row_valid = valid_q[scrub_row];
  assign scrub_valid = valid_q[scrub_set*KN_FSC_WAYS+:KN_FSC_WAYS];
  assign scrub_dirty = dirty_q[scrub_set*KN_FSC_WAYS+:KN_FSC_WAYS];
  assign scrub_index_valid = valid_q[scrub_index];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= {LINES{1'b0}};
      dirty_q  <= {LINES{1'b0}};
      pin_q    <= {LINES{1'b0}};
      poison_q <= {LINES{1'b0}};
      plru_q   <= {KN_FSC_SETS * FS_PLRU_W{1'b0}};
    end else if (clear) begin
      valid_q <= {LINES{1'b0}};
      pin_q   <= {LINES{1'b0}};
      dirty_q <= {LINES{1'b0}};
    end else begin
      // Drop the ways whose tag word is uncorrectable
      if (tag_bad) begin
        valid_q[exec_set*KN_FSC_WAYS+:KN_FSC_WAYS] <= valid_q[exec_set*KN_FSC_WAYS+:KN_FSC_WAYS] & ~tag_bad_ways;
        pin_q[exec_set*KN_FSC_WAYS+:KN_FSC_WAYS] <= pin_q[exec_set*KN_FSC_WAYS+:KN_FSC_WAYS] & ~tag_bad_ways;
        dirty_q[exec_set*KN_FSC_WAYS+:KN_FSC_WAYS] <= dirty_q[exec_set*KN_FSC_WAYS+:KN_FSC_WAYS] & ~tag_bad_ways;
      end
      if (scrub_bad) begin
        valid_q[scrub_set*KN_FSC_WAYS+:KN_FSC_WAYS] <= valid_q[scrub_set*KN_FSC_WAYS+:KN_FSC_WAYS] & ~scrub_clear;
        pin_q[scrub_set*KN_FSC_WAYS+:KN_FSC_WAYS] <= pin_q[scrub_set*KN_FSC_WAYS+:KN_FSC_WAYS] & ~scrub_clear;
        dirty_q[scrub_set*KN_FSC_WAYS+:KN_FSC_WAYS] <= dirty_q[scrub_set*KN_FSC_WAYS+:KN_FSC_WAYS] & ~scrub_clear;
      end

      // Apply the execute stage's action
      if (touch) begin
        plru_q[exec_set*FS_PLRU_W+:FS_PLRU_W] <= plru_next;
      end
      if (pin_set) begin
        pin_q[exec_index] <= 1'b1;
      end
      if (pin_clear) begin
        pin_q[exec_index] <= 1'b0;
      end
      if (dirty_set) begin
        dirty_q[exec_index] <= 1'b1;
      end
      if (poison_clear) begin
        poison_q[exec_index] <= 1'b0;
      end
      if (invalidate) begin
        valid_q[exec_index] <= 1'b0;
        pin_q[exec_index]   <= 1'b0;
        dirty_q[exec_index] <= 1'b0;
      end
      if (evict) begin
        valid_q[exec_index]  <= 1'b0;
        pin_q[exec_index]    <= 1'b0;
        dirty_q[exec_index]  <= 1'b0;
        poison_q[exec_index] <= 1'b0;
      end
      if (pend_go) begin
        valid_q[pend_index]  <= pend_live;
        dirty_q[pend_index]  <= pend_dirty;
        pin_q[pend_index]    <= pend_pin;
        poison_q[pend_index] <= pend_poison;
      end
      if (install) begin
        valid_q[exec_index]  <= 1'b1;
        dirty_q[exec_index]  <= install_dirty;
        pin_q[exec_index]    <= install_pin;
        poison_q[exec_index] <= install_poison;
      end

      // Poison lines whose data row was found uncorrectable
      if (answer_poison) begin
        poison_q[answer_index] <= 1'b1;
      end
      if (scrub_poison) begin
        poison_q[scrub_index] <= 1'b1;
      end
    end
  end

endmodule
