// Flow lookup aging reads
module kn_flk_age #(
    parameter AGES     = 8,
    parameter AGE_W    = 3,
    parameter INDEX_W  = 22,
    parameter ANSWER_W = 513
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                open,
    input  wire                age_flk_rd_valid,
    output wire                age_flk_rd_ready,
    input  wire                age_flk_rd_kind,
    input  wire [ INDEX_W-1:0] age_flk_rd_index,
    output wire                waiting,
    input  wire                pop,
    output wire [   AGE_W-1:0] pop_entry,
    output wire                pop_kind,
    output wire [ INDEX_W-1:0] pop_index,
    input  wire [   AGE_W-1:0] look_entry,
    output wire [ INDEX_W-1:0] look_index,
    input  wire                answer_write,
    input  wire [   AGE_W-1:0] answer_entry,
    input  wire [ANSWER_W-1:0] answer_data,
    output wire                flk_age_rd_valid,
    input  wire                flk_age_rd_ready,
    output wire [ANSWER_W-1:0] flk_age_rd_answer,
    output wire                idle
);

  reg [AGES-1:0] done_q;
  reg [AGES-1:0] kind_q;
  reg [INDEX_W-1:0] index_q[0:AGES-1];
  reg [AGE_W-1:0] tail_q;
  reg [AGE_W-1:0] issue_q;
  reg [AGE_W-1:0] head_q;
  reg [AGE_W:0] count_q;
  reg [AGE_W:0] waiting_q;
  reg read_q;
  wire [1:0] answer_count;
  wire answer_in_ready;
  wire [ANSWER_W-1:0] answer_row;

  assign age_flk_rd_ready = open && count_q != AGES[AGE_W:0];
  wire take = age_flk_rd_valid && age_flk_rd_ready;
  wire read = done_q[head_q] && {1'b0, answer_count} + {2'b00, read_q} < 3'd2;
  assign waiting = waiting_q != {(AGE_W + 1) {1'b0}};
  assign idle = count_q == {(AGE_W + 1) {1'b0}} && !flk_age_rd_valid;

  // Ring pointers in request order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q    <= {AGES{1'b0}};
      tail_q    <= {AGE_W{1'b0}};
      issue_q   <= {AGE_W{1'b0}};
      head_q    <= {AGE_W{1'b0}};
      count_q   <= {(AGE_W + 1) {1'b0}};
      waiting_q <= {(AGE_W + 1) {1'b0}};
      read_q    <= 1'b0;
    end else begin
      if (take) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        issue_q <= issue_q + 1'b1;
      end
      if (take != pop) begin
        waiting_q <= take ? waiting_q + 1'b1 : waiting_q - 1'b1;
      end
      if (take != read) begin
        count_q <= take ? count_q + 1'b1 : count_q - 1'b1;
      end
      if (answer_write) begin
        done_q[answer_entry] <= 1'b1;
      end
      if (read) begin
        done_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
      read_q <= read;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      kind_q[tail_q]  <= age_flk_rd_kind;
      index_q[tail_q] <= age_flk_rd_index;
    end
  end

  assign pop_entry  = issue_q;
  assign pop_kind   = kind_q[issue_q];
  assign pop_index  = index_q[issue_q];
  assign look_index = index_q[look_entry];

  // Hold each answer in the row of its ring place until every older answer has left
  kn_ram_1r1w #(
      .WIDTH (ANSWER_W),
      .DEPTH (AGES),
      .ADDR_W(AGE_W)
  ) u_answers (
      .clk    (clk),
      .wr_en  (answer_write),
      .wr_addr(answer_entry),
      .wr_data(answer_data),
      .rd_en  (read),
      .rd_addr(head_q),
      .rd_data(answer_row)
  );

  kn_fifo #(
      .WIDTH  (ANSWER_W),
      .DEPTH  (2),
      .USE_RAM(0)
  ) u_answer_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_q),
      .in_ready (answer_in_ready),
      .in_data  (answer_row),
      .out_valid(flk_age_rd_valid),
      .out_ready(flk_age_rd_ready),
      .out_data (flk_age_rd_answer),
      .count    (answer_count)
  );

  wire unused = answer_in_ready;
endmodule
