// Cache line state flops
module kn_fsc_state (
    clk,
    rst_n,
    clear,
    next_set,
    exec_hold,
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

  input wire clk;
  input wire rst_n;
  input wire clear;
  reg clear_q;
  input wire [KN_FSC_SET_W-1:0] next_set;
  input wire exec_hold;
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
  output wire [KN_FSC_WAYS-1:0] scrub_valid;
  output wire [KN_FSC_WAYS-1:0] scrub_dirty;
  input wire scrub_bad;
  input wire [KN_FSC_WAYS-1:0] scrub_clear;
  input wire scrub_poison;
  input wire [FS_LINE_INDEX_W-1:0] scrub_index;
  output wire scrub_index_valid;

  // Read a set's state through a binary mux tree, the root selected by the set's top bit. The
  // execute stage's set is read from the tag stage's set a cycle ahead. Node n
  // of the heap (at n - 1) holds the row of its subtree's selected set, and leaf KN_FSC_SETS + s
  // holds set s. The tree is built in loops rather than generate blocks to keep the simulation
  // model small.
  localparam integer ROW_W = 4 * KN_FSC_WAYS + FS_PLRU_W;
  localparam integer NODES = 2 * KN_FSC_SETS - 1;
  wire [KN_FSC_SETS*ROW_W-1:0] set_rows;
  reg [NODES*ROW_W-1:0] exec_tree;
  reg [NODES*4*KN_FSC_WAYS-1:0] scrub_tree;
  reg [NODES*KN_FSC_WAYS-1:0] row_tree;
  wire [KN_FSC_SET_W-1:0] scrub_row_set = scrub_row[FS_LINE_INDEX_W-1:KN_FSC_WAY_W];
  wire [KN_FSC_SET_W-1:0] scrub_set = scrub_index[FS_LINE_INDEX_W-1:KN_FSC_WAY_W];
  integer leaf;
  integer level;
  integer node;

  always @(*) begin
    for (leaf = 0; leaf < KN_FSC_SETS; leaf = leaf + 1) begin
      exec_tree[(KN_FSC_SETS+leaf-1)*ROW_W+:ROW_W] = set_rows[leaf*ROW_W+:ROW_W];
      scrub_tree[(KN_FSC_SETS+leaf-1)*4*KN_FSC_WAYS+:4*KN_FSC_WAYS] = set_rows[leaf*ROW_W+:4*KN_FSC_WAYS];
      row_tree[(KN_FSC_SETS+leaf-1)*KN_FSC_WAYS+:KN_FSC_WAYS] = set_rows[leaf*ROW_W+:KN_FSC_WAYS];
    end
    for (level = KN_FSC_SET_W - 1; level >= 0; level = level - 1) begin
      for (node = 1 << level; node < 2 << level; node = node + 1) begin
        exec_tree[(node-1)*ROW_W+:ROW_W] = next_set[KN_FSC_SET_W-1-level] ?
            exec_tree[2*node*ROW_W+:ROW_W] : exec_tree[(2*node-1)*ROW_W+:ROW_W];
        scrub_tree[(node-1)*4*KN_FSC_WAYS+:4*KN_FSC_WAYS] = scrub_set[KN_FSC_SET_W-1-level] ?
            scrub_tree[2*node*4*KN_FSC_WAYS+:4*KN_FSC_WAYS] : scrub_tree[(2*node-1)*4*KN_FSC_WAYS+:4*KN_FSC_WAYS];
        row_tree[(node-1)*KN_FSC_WAYS+:KN_FSC_WAYS] = scrub_row_set[KN_FSC_SET_W-1-level] ?
            row_tree[2*node*KN_FSC_WAYS+:KN_FSC_WAYS] : row_tree[(2*node-1)*KN_FSC_WAYS+:KN_FSC_WAYS];
      end
    end
  end

  // Mark the poison of an answer's uncorrectable data row a cycle after the read is decoded,
  // ahead of that cycle's writes, to keep the SECDED decoder off the paths into the line state.
  // The execute stage sees the mark through its row register in the meantime.
  reg mark_q;
  reg [FS_LINE_INDEX_W-1:0] mark_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= 1'b0;
    end else begin
      mark_q <= answer_poison && !clear_q;
    end
  end

  always @(posedge clk) begin
    if (answer_poison) begin
      mark_index_q <= answer_index;
    end
  end

  wire [KN_FSC_SET_W-1:0] mark_set = mark_index_q[FS_LINE_INDEX_W-1:KN_FSC_WAY_W];
  wire [KN_FSC_WAYS-1:0] mark_ways = {{(KN_FSC_WAYS - 1) {1'b0}}, 1'b1} << mark_index_q[KN_FSC_WAY_W-1:0];
  wire [KN_FSC_WAYS-1:0] answer_mark = mark_q ? mark_ways : {KN_FSC_WAYS{1'b0}};
  wire mark_is_exec = mark_set == exec_set;

  reg [ROW_W-1:0] exec_row_q;
  wire [KN_FSC_WAYS-1:0] row_poison = exec_row_q[3*KN_FSC_WAYS+:KN_FSC_WAYS];
  assign {set_plru, set_pin, set_dirty, set_valid} = {exec_row_q[ROW_W-1:4*KN_FSC_WAYS], exec_row_q[3*KN_FSC_WAYS-1:0]};
  assign set_poison = row_poison | (mark_is_exec ? answer_mark : {KN_FSC_WAYS{1'b0}});
  wire [KN_FSC_WAYS-1:0] scrub_pin;
  wire [KN_FSC_WAYS-1:0] scrub_poison_old;
  assign {scrub_poison_old, scrub_pin, scrub_dirty, scrub_valid} = scrub_tree[4*KN_FSC_WAYS-1:0];
  wire [KN_FSC_WAYS-1:0] row_valid = row_tree[KN_FSC_WAYS-1:0];
  assign scrub_row_valid   = row_valid[scrub_row[KN_FSC_WAY_W-1:0]];
  assign scrub_index_valid = scrub_valid[scrub_index[KN_FSC_WAY_W-1:0]];

  // Decode each writer's set in two halves, so the sets share the partial decodes
  localparam integer HIGH_W = KN_FSC_SET_W - KN_FSC_SET_W / 2;
  localparam integer LOW_W = KN_FSC_SET_W / 2;
  wire [(1<<HIGH_W)-1:0] exec_high = {{((1 << HIGH_W) - 1) {1'b0}}, 1'b1} << exec_set[KN_FSC_SET_W-1:LOW_W];
  wire [(1<<LOW_W)-1:0] exec_low = {{((1 << LOW_W) - 1) {1'b0}}, 1'b1} << exec_set[LOW_W-1:0];
  wire [(1<<HIGH_W)-1:0] scrub_high = {{((1 << HIGH_W) - 1) {1'b0}}, 1'b1} << scrub_set[KN_FSC_SET_W-1:LOW_W];
  wire [(1<<LOW_W)-1:0] scrub_low = {{((1 << LOW_W) - 1) {1'b0}}, 1'b1} << scrub_set[LOW_W-1:0];
  wire [(1<<HIGH_W)-1:0] pend_high = {{((1 << HIGH_W) - 1) {1'b0}}, 1'b1} <<
      pend_index[FS_LINE_INDEX_W-1:KN_FSC_WAY_W+LOW_W];
  wire [(1<<LOW_W)-1:0] pend_low = {{((1 << LOW_W) - 1) {1'b0}}, 1'b1} << pend_index[KN_FSC_WAY_W+:LOW_W];
  wire [(1<<HIGH_W)-1:0] answer_high = {{((1 << HIGH_W) - 1) {1'b0}}, 1'b1} <<
      mark_index_q[FS_LINE_INDEX_W-1:KN_FSC_WAY_W+LOW_W];
  wire [(1<<LOW_W)-1:0] answer_low = {{((1 << LOW_W) - 1) {1'b0}}, 1'b1} << mark_index_q[KN_FSC_WAY_W+:LOW_W];

  // Decode the way of each writer once for all sets
  wire [KN_FSC_WAYS-1:0] exec_ways = {{(KN_FSC_WAYS - 1) {1'b0}}, 1'b1} << exec_way;
  wire [KN_FSC_WAYS-1:0] pend_ways = {{(KN_FSC_WAYS - 1) {1'b0}}, 1'b1} << pend_index[KN_FSC_WAY_W-1:0];
  wire [KN_FSC_WAYS-1:0] scrub_ways = {{(KN_FSC_WAYS - 1) {1'b0}}, 1'b1} << scrub_index[KN_FSC_WAY_W-1:0];
  wire [KN_FSC_WAYS-1:0] pend_write = pend_go ? pend_ways : {KN_FSC_WAYS{1'b0}};
  wire [KN_FSC_WAYS-1:0] scrub_mark = scrub_poison ? scrub_ways : {KN_FSC_WAYS{1'b0}};

  // Fold the execute stage's actions into keep and force masks of its set. A bit becomes
  // (bit & keep) | force, first for the actions before the deferred install write and then
  // for the install after it, in the order the actions take effect.
  reg [KN_FSC_WAYS-1:0] valid_keep;
  reg [KN_FSC_WAYS-1:0] valid_force;
  reg [KN_FSC_WAYS-1:0] pin_keep;
  reg [KN_FSC_WAYS-1:0] pin_force;
  reg [KN_FSC_WAYS-1:0] dirty_keep;
  reg [KN_FSC_WAYS-1:0] dirty_force;
  reg [KN_FSC_WAYS-1:0] poison_keep;
  reg [KN_FSC_WAYS-1:0] poison_force;
  reg [KN_FSC_WAYS-1:0] install_keep;
  reg [KN_FSC_WAYS-1:0] valid_install;
  reg [KN_FSC_WAYS-1:0] pin_install;
  reg [KN_FSC_WAYS-1:0] dirty_install;
  reg [KN_FSC_WAYS-1:0] poison_install;

  always @(*) begin
    valid_keep   = {KN_FSC_WAYS{1'b1}};
    valid_force  = {KN_FSC_WAYS{1'b0}};
    pin_keep     = {KN_FSC_WAYS{1'b1}};
    pin_force    = {KN_FSC_WAYS{1'b0}};
    dirty_keep   = {KN_FSC_WAYS{1'b1}};
    dirty_force  = {KN_FSC_WAYS{1'b0}};
    poison_keep  = {KN_FSC_WAYS{1'b1}};
    poison_force = {KN_FSC_WAYS{1'b0}};

    // Drop the ways whose tag word is uncorrectable
    if (tag_bad) begin
      valid_keep = valid_keep & ~tag_bad_ways;
      pin_keep   = pin_keep & ~tag_bad_ways;
      dirty_keep = dirty_keep & ~tag_bad_ways;
    end

    // Apply the execute stage's action
    if (pin_set) begin
      pin_force = pin_force | exec_ways;
    end
    if (pin_clear) begin
      pin_keep  = pin_keep & ~exec_ways;
      pin_force = pin_force & ~exec_ways;
    end
    if (dirty_set) begin
      dirty_force = dirty_force | exec_ways;
    end
    if (poison_clear) begin
      poison_keep = poison_keep & ~exec_ways;
    end
    if (invalidate || evict) begin
      valid_keep  = valid_keep & ~exec_ways;
      pin_keep    = pin_keep & ~exec_ways;
      pin_force   = pin_force & ~exec_ways;
      dirty_keep  = dirty_keep & ~exec_ways;
      dirty_force = dirty_force & ~exec_ways;
    end
    if (evict) begin
      poison_keep  = poison_keep & ~exec_ways;
      poison_force = poison_force & ~exec_ways;
    end

    install_keep   = install ? ~exec_ways : {KN_FSC_WAYS{1'b1}};
    valid_install  = install ? exec_ways : {KN_FSC_WAYS{1'b0}};
    pin_install    = (install && install_pin) ? exec_ways : {KN_FSC_WAYS{1'b0}};
    dirty_install  = (install && install_dirty) ? exec_ways : {KN_FSC_WAYS{1'b0}};
    poison_install = (install && install_poison) ? exec_ways : {KN_FSC_WAYS{1'b0}};
  end

  // Build the next rows of the execute stage's set and of the scrubbed set once, with every
  // other write of the cycle that meets the same set, in the order the writes take effect
  wire scrub_is_exec = scrub_set == exec_set;
  wire pend_is_exec = pend_index[FS_LINE_INDEX_W-1:KN_FSC_WAY_W] == exec_set;
  wire pend_is_scrub = pend_index[FS_LINE_INDEX_W-1:KN_FSC_WAY_W] == scrub_set;
  wire mark_is_scrub = mark_set == scrub_set;
  reg [KN_FSC_WAYS-1:0] exec_valid_new;
  reg [KN_FSC_WAYS-1:0] exec_pin_new;
  reg [KN_FSC_WAYS-1:0] exec_dirty_new;
  reg [KN_FSC_WAYS-1:0] exec_poison_new;
  reg [KN_FSC_WAYS-1:0] scrub_valid_new;
  reg [KN_FSC_WAYS-1:0] scrub_pin_new;
  reg [KN_FSC_WAYS-1:0] scrub_dirty_new;
  reg [KN_FSC_WAYS-1:0] scrub_poison_new;

  always @(*) begin
    exec_valid_new  = set_valid;
    exec_pin_new    = set_pin;
    exec_dirty_new  = set_dirty;
    exec_poison_new = set_poison;

    // Drop the ways that a scrub read found with an uncorrectable tag word
    if (scrub_bad && scrub_is_exec) begin
      exec_valid_new = exec_valid_new & ~scrub_clear;
      exec_pin_new   = exec_pin_new & ~scrub_clear;
      exec_dirty_new = exec_dirty_new & ~scrub_clear;
    end

    // Apply the execute stage's action up to the install
    exec_valid_new  = (exec_valid_new & valid_keep) | valid_force;
    exec_pin_new    = (exec_pin_new & pin_keep) | pin_force;
    exec_dirty_new  = (exec_dirty_new & dirty_keep) | dirty_force;
    exec_poison_new = (exec_poison_new & poison_keep) | poison_force;

    // Write the state of a deferred install
    if (pend_is_exec) begin
      exec_valid_new  = (exec_valid_new & ~pend_write) | (pend_live ? pend_write : {KN_FSC_WAYS{1'b0}});
      exec_dirty_new  = (exec_dirty_new & ~pend_write) | (pend_dirty ? pend_write : {KN_FSC_WAYS{1'b0}});
      exec_pin_new = (exec_pin_new & ~pend_write) | (pend_pin ? pend_write : {KN_FSC_WAYS{1'b0}});
      exec_poison_new = (exec_poison_new & ~pend_write) | (pend_poison ? pend_write : {KN_FSC_WAYS{1'b0}});
    end

    // Install a line
    exec_valid_new = (exec_valid_new & install_keep) | valid_install;
    exec_pin_new = (exec_pin_new & install_keep) | pin_install;
    exec_dirty_new = (exec_dirty_new & install_keep) | dirty_install;
    exec_poison_new = (exec_poison_new & install_keep) | poison_install;

    // Poison lines whose data row a scrub read found uncorrectable
    exec_poison_new = exec_poison_new | (scrub_is_exec ? scrub_mark : {KN_FSC_WAYS{1'b0}});
  end

  always @(*) begin
    scrub_valid_new  = scrub_valid;
    scrub_pin_new    = scrub_pin;
    scrub_dirty_new  = scrub_dirty;
    scrub_poison_new = scrub_poison_old | (mark_is_scrub ? answer_mark : {KN_FSC_WAYS{1'b0}});

    // Drop the ways that a scrub read found with an uncorrectable tag word
    if (scrub_bad) begin
      scrub_valid_new = scrub_valid_new & ~scrub_clear;
      scrub_pin_new   = scrub_pin_new & ~scrub_clear;
      scrub_dirty_new = scrub_dirty_new & ~scrub_clear;
    end

    // Write the state of a deferred install
    if (pend_is_scrub) begin
      scrub_valid_new  = (scrub_valid_new & ~pend_write) | (pend_live ? pend_write : {KN_FSC_WAYS{1'b0}});
      scrub_dirty_new  = (scrub_dirty_new & ~pend_write) | (pend_dirty ? pend_write : {KN_FSC_WAYS{1'b0}});
      scrub_pin_new = (scrub_pin_new & ~pend_write) | (pend_pin ? pend_write : {KN_FSC_WAYS{1'b0}});
      scrub_poison_new = (scrub_poison_new & ~pend_write) | (pend_poison ? pend_write : {KN_FSC_WAYS{1'b0}});
    end

    // Poison lines whose data row the scrub read found uncorrectable
    scrub_poison_new = scrub_poison_new | scrub_mark;
  end

  // Decode the set of each writer for every set
  reg [KN_FSC_SETS-1:0] exec_sets;
  reg [KN_FSC_SETS-1:0] scrub_sets;
  reg [KN_FSC_SETS-1:0] pend_sets;
  reg [KN_FSC_SETS-1:0] answer_sets;
  integer set;

  always @(*) begin
    for (set = 0; set < KN_FSC_SETS; set = set + 1) begin
      exec_sets[set]   = exec_high[set>>LOW_W] && exec_low[set%(1<<LOW_W)];
      scrub_sets[set]  = scrub_high[set>>LOW_W] && scrub_low[set%(1<<LOW_W)];
      pend_sets[set]   = pend_high[set>>LOW_W] && pend_low[set%(1<<LOW_W)];
      answer_sets[set] = answer_high[set>>LOW_W] && answer_low[set%(1<<LOW_W)];
    end
  end

  // Keep the sets' state in groups of FS_GROUP_SETS, each its own module, so that synthesis
  // maps the unit's line state in parts of a few thousand gates
  localparam integer GROUPS = KN_FSC_SETS / FS_GROUP_SETS;
  wire [GROUPS-1:0] exec_groups = {{(GROUPS - 1) {1'b0}}, 1'b1} << exec_set[KN_FSC_SET_W-1:FS_GROUP_SET_W];
  wire [GROUPS-1:0] scrub_groups = {{(GROUPS - 1) {1'b0}}, 1'b1} << scrub_set[KN_FSC_SET_W-1:FS_GROUP_SET_W];
  wire [GROUPS-1:0] pend_groups = {{(GROUPS - 1) {1'b0}}, 1'b1} <<
      pend_index[FS_LINE_INDEX_W-1:KN_FSC_WAY_W+FS_GROUP_SET_W];
  wire [GROUPS-1:0] mark_groups = {{(GROUPS - 1) {1'b0}}, 1'b1} << mark_set[KN_FSC_SET_W-1:FS_GROUP_SET_W];
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      // Give each group its own copy of every row that is sent to all groups, zero unless the
      // writer's set lies in the group. A shared net would drive over 500 loads across the
      // module boundaries, where synthesis cannot buffer it.
      wire exec_in = exec_groups[group];
      wire scrub_in = scrub_groups[group];
      wire [KN_FSC_WAYS-1:0] pend_in = pend_groups[group] ? pend_write : {KN_FSC_WAYS{1'b0}};
      wire [KN_FSC_WAYS-1:0] mark_in = mark_groups[group] ? answer_mark : {KN_FSC_WAYS{1'b0}};

      kn_fsc_sets u_sets (
          .clk         (clk),
          .rst_n       (rst_n),
          .clear       (clear),
          .exec_here   (exec_sets[group*FS_GROUP_SETS+:FS_GROUP_SETS]),
          .scrub_here  (scrub_sets[group*FS_GROUP_SETS+:FS_GROUP_SETS]),
          .pend_here   (pend_sets[group*FS_GROUP_SETS+:FS_GROUP_SETS]),
          .answer_here (answer_sets[group*FS_GROUP_SETS+:FS_GROUP_SETS]),
          .pend_ways   (pend_in),
          .pend_valid  (pend_live ? pend_in : {KN_FSC_WAYS{1'b0}}),
          .pend_dirty  (pend_dirty ? pend_in : {KN_FSC_WAYS{1'b0}}),
          .pend_pin    (pend_pin ? pend_in : {KN_FSC_WAYS{1'b0}}),
          .pend_poison (pend_poison ? pend_in : {KN_FSC_WAYS{1'b0}}),
          .answer_mark (mark_in),
          .exec_valid  (exec_in ? exec_valid_new : {KN_FSC_WAYS{1'b0}}),
          .exec_pin    (exec_in ? exec_pin_new : {KN_FSC_WAYS{1'b0}}),
          .exec_dirty  (exec_in ? exec_dirty_new : {KN_FSC_WAYS{1'b0}}),
          .exec_poison (exec_in ? exec_poison_new : {KN_FSC_WAYS{1'b0}}),
          .scrub_valid (scrub_in ? scrub_valid_new : {KN_FSC_WAYS{1'b0}}),
          .scrub_pin   (scrub_in ? scrub_pin_new : {KN_FSC_WAYS{1'b0}}),
          .scrub_dirty (scrub_in ? scrub_dirty_new : {KN_FSC_WAYS{1'b0}}),
          .scrub_poison(scrub_in ? scrub_poison_new : {KN_FSC_WAYS{1'b0}}),
          .touch       (exec_in && touch),
          .plru_next   (exec_in ? plru_next : {FS_PLRU_W{1'b0}}),
          .rows        (set_rows[group*FS_GROUP_SETS*ROW_W+:FS_GROUP_SETS*ROW_W])
      );
    end
  endgenerate

  // Keep the execute stage's set state in a register, so the execute stage does not wait for
  // the mux tree. It takes the tag stage's set as a command moves on, and its own set while
  // the command stays, each with this cycle's writes to that set.
  wire next_is_exec = next_set == exec_set;
  wire next_is_scrub = next_set == scrub_set;
  wire [KN_FSC_WAYS-1:0] next_pend = (pend_index[FS_LINE_INDEX_W-1:KN_FSC_WAY_W] == next_set) ? pend_write :
      {KN_FSC_WAYS{1'b0}};
  wire [KN_FSC_WAYS-1:0] next_answer = (mark_set == next_set) ? answer_mark : {KN_FSC_WAYS{1'b0}};
  wire [FS_PLRU_W-1:0] exec_plru_new = touch ? plru_next : set_plru;
  wire [ROW_W-1:0] next_read = exec_tree[ROW_W-1:0];
  reg [ROW_W-1:0] next_row;
  wire [ROW_W-1:0] stay_row = {
    exec_plru_new, exec_poison_new, exec_pin_new, exec_dirty_new, exec_valid_new
  };
  wire [ROW_W-3*KN_FSC_WAYS-1:0] kept_row = exec_hold ? exec_row_q[ROW_W-1:3*KN_FSC_WAYS] :
      next_read[ROW_W-1:3*KN_FSC_WAYS];

  always @(*) begin
    next_row = next_read;

    // Mark the answer's poison and write the state of a deferred install
    next_row[0+:KN_FSC_WAYS] = (next_read[0+:KN_FSC_WAYS] & ~next_pend) | (pend_live ? next_pend : {KN_FSC_WAYS{1'b0}});
    next_row[KN_FSC_WAYS+:KN_FSC_WAYS] = (next_read[KN_FSC_WAYS+:KN_FSC_WAYS] & ~next_pend) |
        (pend_dirty ? next_pend : {KN_FSC_WAYS{1'b0}});
    next_row[2*KN_FSC_WAYS+:KN_FSC_WAYS] = (next_read[2*KN_FSC_WAYS+:KN_FSC_WAYS] & ~next_pend) |
        (pend_pin ? next_pend : {KN_FSC_WAYS{1'b0}});
    next_row[3*KN_FSC_WAYS+:KN_FSC_WAYS] = ((next_read[3*KN_FSC_WAYS+:KN_FSC_WAYS] | next_answer) & ~next_pend) |
        (pend_poison ? next_pend : {KN_FSC_WAYS{1'b0}});

    // Take the rows built above when the set is the execute stage's or the scrubbed one
    if (next_is_exec) begin
      next_row = stay_row;
    end else if (next_is_scrub) begin
      next_row[4*KN_FSC_WAYS-1:0] = {
        scrub_poison_new, scrub_pin_new, scrub_dirty_new, scrub_valid_new
      };
    end
  end

  // Clear leaves the poison and pseudo-LRU bits as they were, as it does in the flops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_row_q <= {ROW_W{1'b0}};
    end else if (clear_q) begin
      exec_row_q <= {kept_row, {(3 * KN_FSC_WAYS) {1'b0}}};
    end else begin
      exec_row_q <= exec_hold ? stay_row : next_row;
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
