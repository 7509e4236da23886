// Intake ready ports

// Keep this module whole in synthesis. ABC times every input as arriving with the clock, and in
// the flat unit it puts the kind select in front of the decide stage's late push, which
// lengthens the path from the write channel's kind to its ready.
(* keep_hierarchy *)
module kn_flk_ready (
    wr_valid,
    wr_kind,
    line_ready,
    insert_ready,
    poison_ready,
    miss_open,
    wr_ready,
    miss_ready
);
  `include "kn_defs.vh"
  `include "kn_fsc_defs.vh"

  input wire wr_valid;
  input wire [FS_WR_KIND_W-1:0] wr_kind;
  input wire line_ready;
  input wire insert_ready;
  input wire poison_ready;
  input wire miss_open;
  output reg wr_ready;
  output wire miss_ready;

  // Pick the readiness of the offered kind
  always @(*) begin
    case (wr_kind)
      FS_WR_INSERT: wr_ready = insert_ready;
      FS_WR_POISON: wr_ready = poison_ready;
      default: wr_ready = line_ready;
    endcase
  end

  // Take a miss only without a waiting write
  assign miss_ready = miss_open && !wr_valid;

endmodule
