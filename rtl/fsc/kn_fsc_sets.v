// Line state of a group of cache sets
module kn_fsc_sets (
    clk,
    rst_n,
    clear,
    exec_here,
    scrub_here,
    pend_here,
    answer_here,
    pend_ways,
    pend_valid,
    pend_dirty,
    pend_pin,
    pend_poison,
    answer_mark,
    exec_valid,
    exec_pin,
    exec_dirty,
    exec_poison,
    scrub_valid,
    scrub_pin,
    scrub_dirty,
    scrub_poison,
    touch,
    plru_next,
    rows
);
  `include "kn_defs.vh"
  `include "kn_fsc_defs.vh"

  localparam integer ROW_W = 4 * KN_FSC_WAYS + FS_PLRU_W;
  localparam integer LINES = FS_GROUP_SETS * KN_FSC_WAYS;

  // Every row input is zero unless its writer's set lies in this group
  input wire clk;
  input wire rst_n;
  input wire clear;
  reg clear_q;
  input wire [FS_GROUP_SETS-1:0] exec_here;
  input wire [FS_GROUP_SETS-1:0] scrub_here;
  input wire [FS_GROUP_SETS-1:0] pend_here;
  input wire [FS_GROUP_SETS-1:0] answer_here;
  input wire [KN_FSC_WAYS-1:0] pend_ways;
  input wire [KN_FSC_WAYS-1:0] pend_valid;
  input wire [KN_FSC_WAYS-1:0] pend_dirty;
  input wire [KN_FSC_WAYS-1:0] pend_pin;
  input wire [KN_FSC_WAYS-1:0] pend_poison;
  input wire [KN_FSC_WAYS-1:0] answer_mark;
  input wire [KN_FSC_WAYS-1:0] exec_valid;
  input wire [KN_FSC_WAYS-1:0] exec_pin;
  input wire [KN_FSC_WAYS-1:0] exec_dirty;
  input wire [KN_FSC_WAYS-1:0] exec_poison;
  input wire [KN_FSC_WAYS-1:0] scrub_valid;
  input wire [KN_FSC_WAYS-1:0] scrub_pin;
  input wire [KN_FSC_WAYS-1:0] scrub_dirty;
  input wire [KN_FSC_WAYS-1:0] scrub_poison;
  input wire touch;
  input wire [FS_PLRU_W-1:0] plru_next;
  output reg [FS_GROUP_SETS*ROW_W-1:0] rows;

  reg [LINES-1:0] valid_q;
  reg [LINES-1:0] dirty_q;
  reg [LINES-1:0] pin_q;
  reg [LINES-1:0] poison_q;
  reg [FS_GROUP_SETS*FS_PLRU_W-1:0] plru_q;

  // Take each set's next state from the execute stage's row, the scrubbed row, or its own row
  // with the answer's poison mark and then the deferred install write
  reg [LINES-1:0] valid_next;
  reg [LINES-1:0] pin_next;
  reg [LINES-1:0] dirty_next;
  reg [LINES-1:0] poison_next;
  reg [FS_GROUP_SETS*FS_PLRU_W-1:0] plru_next_all;
  reg [KN_FSC_WAYS-1:0] own_pend;
  reg [KN_FSC_WAYS-1:0] own_mark;
  reg [KN_FSC_WAYS-1:0] valid_row;
  reg [KN_FSC_WAYS-1:0] pin_row;
  reg [KN_FSC_WAYS-1:0] dirty_row;
  reg [KN_FSC_WAYS-1:0] poison_row;
  integer set;

  always @(*) begin
    for (set = 0; set < FS_GROUP_SETS; set = set + 1) begin
      own_pend = pend_here[set] ? pend_ways : {KN_FSC_WAYS{1'b0}};
      own_mark = answer_here[set] ? answer_mark : {KN_FSC_WAYS{1'b0}};
      valid_row = (valid_q[set*KN_FSC_WAYS+:KN_FSC_WAYS] & ~own_pend) | (own_pend & pend_valid);
      pin_row = (pin_q[set*KN_FSC_WAYS+:KN_FSC_WAYS] & ~own_pend) | (own_pend & pend_pin);
      dirty_row = (dirty_q[set*KN_FSC_WAYS+:KN_FSC_WAYS] & ~own_pend) | (own_pend & pend_dirty);
      poison_row = ((poison_q[set*KN_FSC_WAYS+:KN_FSC_WAYS] | own_mark) & ~own_pend) | (own_pend & pend_poison);
      if (exec_here[set]) begin
        valid_row  = exec_valid;
        pin_row    = exec_pin;
        dirty_row  = exec_dirty;
        poison_row = exec_poison;
      end else if (scrub_here[set]) begin
        valid_row  = scrub_valid;
        pin_row    = scrub_pin;
        dirty_row  = scrub_dirty;
        poison_row = scrub_poison;
      end
      valid_next[set*KN_FSC_WAYS+:KN_FSC_WAYS] = valid_row;
      pin_next[set*KN_FSC_WAYS+:KN_FSC_WAYS] = pin_row;
      dirty_next[set*KN_FSC_WAYS+:KN_FSC_WAYS] = dirty_row;
      poison_next[set*KN_FSC_WAYS+:KN_FSC_WAYS] = poison_row;
      plru_next_all[set*FS_PLRU_W+:FS_PLRU_W] = (touch && exec_here[set]) ? plru_next :
          plru_q[set*FS_PLRU_W+:FS_PLRU_W];
    end
  end

  // Give each set's row in the order the read trees take it
  integer read_set;

  always @(*) begin
    for (read_set = 0; read_set < FS_GROUP_SETS; read_set = read_set + 1) begin
      rows[read_set*ROW_W+:ROW_W] = {
        plru_q[read_set*FS_PLRU_W+:FS_PLRU_W],
        poison_q[read_set*KN_FSC_WAYS+:KN_FSC_WAYS],
        pin_q[read_set*KN_FSC_WAYS+:KN_FSC_WAYS],
        dirty_q[read_set*KN_FSC_WAYS+:KN_FSC_WAYS],
        valid_q[read_set*KN_FSC_WAYS+:KN_FSC_WAYS]
      };
    end
  end

  // Clear leaves the poison and pseudo-LRU bits as they were
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= {LINES{1'b0}};
      dirty_q  <= {LINES{1'b0}};
      pin_q    <= {LINES{1'b0}};
      poison_q <= {LINES{1'b0}};
      plru_q   <= {FS_GROUP_SETS * FS_PLRU_W{1'b0}};
    end else if (clear_q) begin
      valid_q <= {LINES{1'b0}};
      pin_q   <= {LINES{1'b0}};
      dirty_q <= {LINES{1'b0}};
    end else begin
      valid_q  <= valid_next;
      dirty_q  <= dirty_next;
      pin_q    <= pin_next;
      poison_q <= poison_next;
      plru_q   <= plru_next_all;
    end
  end

  // Register the table-init clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear;
    end
  end

endmodule
