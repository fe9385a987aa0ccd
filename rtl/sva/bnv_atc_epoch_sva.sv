// Bound checker for the epoch counters of the translation cache
module bnv_atc_epoch_sva
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 64,
    parameter int unsigned NUM_EPOCH = 4,
    parameter int unsigned COUNT_W = 13,
    parameter int unsigned INC_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_FUNC-1:0][NUM_EPOCH-1:0][COUNT_W-1:0] count_q,
    input logic [NUM_FUNC-1:0][EPOCH_W-1:0] cur_q,
    input logic [NUM_FUNC-1:0][INC_W-1:0] inc,
    input logic [NUM_FUNC-1:0][NUM_EPOCH-1:0][2:0] rel_sum
);

  // A release never finds its counter at zero, because a translation is counted before the
  // client sees it
  logic underflow;

  always_comb begin
    underflow = 1'b0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      for (int e = 0; e < NUM_EPOCH; e++) begin
        if (int'(count_q[f][e]) + ((EPOCH_W'(e) == cur_q[f]) ? int'(inc[f]) : 0) <
            int'(rel_sum[f][e])) begin
          underflow = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !underflow)
  else $error("epoch release without a translation in flight");

endmodule

bind bnv_atc_epoch bnv_atc_epoch_sva #(
    .NUM_FUNC(NUM_FUNC),
    .NUM_EPOCH(NUM_EPOCH),
    .COUNT_W(COUNT_W),
    .INC_W(INC_W)
) u_bnv_atc_epoch_sva (
    .clk(clk),
    .rst_n(rst_n),
    .count_q(count_q),
    .cur_q(cur_q),
    .inc(inc),
    .rel_sum(rel_sum)
);
