// Engine I/O register banks
module kn_eng_bank (
    clk,
    dispatch_write,
    dispatch_tid,
    dispatch_beat,
    dispatch_data,
    store_write,
    store_tid,
    store_word,
    store_strobe,
    store_data,
    load_tid,
    load_word,
    load_data,
    retire_tid,
    retire_beat,
    retire_data
);

  `include "kn_defs.vh"
  `include "kn_eng_defs.vh"

  input wire clk;
  input wire dispatch_write;
  input wire [KN_TID_W-1:0] dispatch_tid;
  input wire dispatch_beat;
  input wire [ENG_BEAT_W-1:0] dispatch_data;
  input wire store_write;
  input wire [KN_TID_W-1:0] store_tid;
  input wire [ENG_BANK_WORD_W-1:0] store_word;
  input wire [ENG_LANES-1:0] store_strobe;
  input wire [ENG_WORD_W-1:0] store_data;
  input wire [KN_TID_W-1:0] load_tid;
  input wire [ENG_BANK_WORD_W-1:0] load_word;
  output wire [ENG_WORD_W-1:0] load_data;
  input wire [KN_TID_W-1:0] retire_tid;
  input wire retire_beat;
  output wire [ENG_BEAT_W-1:0] retire_data;

  localparam integer WORDS = KN_THREADS_PER_ENG * KN_BANK_WORDS;

  wire [WORDS*32-1:0] bank;

  genvar thread;
  genvar word;

  // Word flops. Dispatch beats and stores never meet on one thread.
  generate
    for (thread = 0; thread < KN_THREADS_PER_ENG; thread = thread + 1) begin : g_thread
      for (word = 0; word < KN_BANK_WORDS; word = word + 1) begin : g_word
        localparam [0:0] BEAT = (word >= 16) ? 1'b1 : 1'b0;
        localparam integer BEAT_WORD = word % 16;
        wire dispatch_hit = dispatch_write & (dispatch_tid == thread) & (dispatch_beat == BEAT);
        wire store_hit = store_write & (store_tid == thread) & (store_word == word);
        reg [31:0] value;
        integer lane;
        always @(posedge clk) begin
          for (lane = 0; lane < 4; lane = lane + 1) begin
            if (dispatch_hit) begin
              value[lane*8+:8] <= dispatch_data[BEAT_WORD*32+lane*8+:8];
            end else if (store_hit & store_strobe[lane]) begin
              value[lane*8+:8] <= store_data[lane*8+:8];
            end
          end
        end
        assign bank[(thread*KN_BANK_WORDS+word)*32+:32] = value;
      end
    end
  endgenerate

  // Read for loads
  assign load_data = bank[{load_tid, load_word}*32+:32];

  // Read sixteen words per retire beat
  wire [KN_TID_W:0] retire_row = {retire_tid, retire_beat};
  assign retire_data = bank[retire_row*512+:512];

endmodule
