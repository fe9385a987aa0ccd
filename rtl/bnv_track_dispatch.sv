// Back-end dispatch queue of the tracker. Messages leave in the order they were pushed, except
// that an express COMMAND waits in a lane of its own and goes ahead of the queued messages. It
// never passes a queued message of its own tag, which can be the XFER_DONE of the tag's previous
// command, and a message shown to the back end stays until it is taken.
module bnv_track_dispatch
  import bnv_pkg::*;
#(
    parameter  int unsigned DEPTH         = 4,
    parameter  int unsigned EXPRESS_DEPTH = 2,
    localparam int unsigned PTR_W         = $clog2(DEPTH),
    localparam int unsigned CNT_W         = $clog2(DEPTH + 1),
    localparam int unsigned EXPRESS_CNT_W = $clog2(EXPRESS_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Push from the entry pipeline
    input logic push_valid,
    input logic push_express,
    output logic push_ready,
    input be_cmd_t push_data,
    output logic [CNT_W-1:0] queue_count,
    output logic [EXPRESS_CNT_W-1:0] express_count,

    // Back-end command stream
    output logic be_cmd_valid,
    input logic be_cmd_ready,
    output be_cmd_t be_cmd
);

  be_cmd_t entry_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic run_q;
  logic queue_push;
  logic queue_pop;
  logic queue_valid;
  logic [DEPTH-1:0] queue_held;
  logic [DEPTH-1:0] tag_match;

  logic express_push;
  logic express_push_ready;
  logic express_valid;
  logic express_pop;
  be_cmd_t express_head;
  logic express_block;
  logic take_express;
  logic lock_q;
  logic lock_express_q;

  // Main queue, with every entry's tag visible to the express lane
  assign queue_push  = push_valid && !push_express && run_q && (count_q < CNT_W'(DEPTH));
  assign queue_valid = (count_q != '0);
  assign queue_count = count_q;

  always_ff @(posedge clk) begin
    if (queue_push) begin
      entry_q[wr_ptr_q] <= push_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      run_q    <= 1'b0;
    end else begin
      run_q <= 1'b1;
      if (queue_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (queue_pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (queue_push != queue_pop) begin
        count_q <= queue_push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      queue_held[i] = 32'(PTR_W'(i) - rd_ptr_q) < 32'(count_q);
      tag_match[i]  = entry_q[i].tag == express_head.tag;
    end
  end

  // Express lane
  assign express_push = push_valid && push_express;

  bnv_fifo #(
      .DEPTH(EXPRESS_DEPTH),
      .WIDTH($bits(be_cmd_t))
  ) u_express (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(express_push),
      .push_ready(express_push_ready),
      .push_data(push_data),
      .pop_valid(express_valid),
      .pop_ready(express_pop),
      .pop_data(express_head),
      .count(express_count)
  );

  assign push_ready = push_express ? express_push_ready : (run_q && (count_q < CNT_W'(DEPTH)));

  // Output choice, held while the back end stalls
  assign express_block = |(queue_held & tag_match);
  assign take_express = lock_q ? lock_express_q : (express_valid && !express_block);

  assign be_cmd_valid = take_express || queue_valid;
  assign be_cmd = take_express ? express_head : entry_q[rd_ptr_q];
  assign express_pop = take_express && be_cmd_ready;
  assign queue_pop = !take_express && queue_valid && be_cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
      lock_express_q <= 1'b0;
    end else begin
      lock_q <= be_cmd_valid && !be_cmd_ready;
      lock_express_q <= take_express;
    end
  end

endmodule
