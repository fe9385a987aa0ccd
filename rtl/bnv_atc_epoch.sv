// Epoch in-flight counters of the translation cache.
// Every function has a ring of four epochs, each counting the translations handed out in it and
// not yet released. Translations are counted in the current epoch, an invalidation moves the
// function to the next one when the ring has room, and drained epochs retire from the oldest end.
module bnv_atc_epoch
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned BIND_W = 7,
    localparam int unsigned NUM_EPOCH = 1 << EPOCH_W,
    localparam int unsigned COUNT_W = 13,
    localparam int unsigned NUM_REL = 5
) (
    input logic clk,
    input logic rst_n,

    // Translations bound to requests, counted in the current epoch
    input logic bind_lookup_valid,
    input logic [FUNC_W-1:0] bind_lookup_func,
    input logic bind_fill_valid,
    input logic [FUNC_W-1:0] bind_fill_func,
    input logic [BIND_W-1:0] bind_fill_count,

    // Invalidation applied, move to the next epoch
    input logic epoch_switch_valid,
    input logic [FUNC_W-1:0] epoch_switch_func,

    // Releases from the clients
    input logic [NUM_REL-1:0] rel_valid,
    input epoch_rel_t [NUM_REL-1:0] rel,

    output logic [NUM_FUNC-1:0][EPOCH_W-1:0] epoch_cur,
    output logic [NUM_FUNC-1:0][EPOCH_W-1:0] epoch_oldest,
    output logic [NUM_FUNC-1:0] epoch_room,
    output logic [NUM_FUNC-1:0] epoch_busy
);

  localparam int unsigned INC_W = BIND_W + 1;
  localparam int unsigned DELTA_W = INC_W + 1;

  logic [NUM_FUNC-1:0][NUM_EPOCH-1:0][COUNT_W-1:0] count_q;
  logic [NUM_FUNC-1:0][EPOCH_W-1:0] cur_q;
  logic [NUM_FUNC-1:0][EPOCH_W-1:0] oldest_q;
  logic [NUM_FUNC-1:0][NUM_EPOCH-1:0][COUNT_W-1:0] count_d;
  logic [NUM_FUNC-1:0][INC_W-1:0] inc;
  logic [NUM_FUNC-1:0][NUM_EPOCH-1:0][2:0] rel_sum;
  logic [NUM_FUNC-1:0][NUM_EPOCH-1:0][DELTA_W-1:0] delta;

  // Releases per counter; several ports may name the same one in a cycle
  always_comb begin
    rel_sum = '0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      for (int e = 0; e < NUM_EPOCH; e++) begin
        for (int r = 0; r < NUM_REL; r++) begin
          if (rel_valid[r] && (rel[r].func == FUNC_W'(f)) && (rel[r].epoch == EPOCH_W'(e))) begin
            rel_sum[f][e] = rel_sum[f][e] + 3'd1;
          end
        end
      end
    end
  end

  // Translations handed out per function, counted in its current epoch
  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      inc[f] = INC_W'(bind_lookup_valid && (bind_lookup_func == FUNC_W'(f))) +
          ((bind_fill_valid && (bind_fill_func == FUNC_W'(f))) ? INC_W'(bind_fill_count) : '0);
    end
  end

  // One signed step per counter
  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      for (int e = 0; e < NUM_EPOCH; e++) begin
        delta[f][e] = ((EPOCH_W'(e) == cur_q[f]) ? DELTA_W'(inc[f]) : '0) -
            DELTA_W'(rel_sum[f][e]);
        count_d[f][e] = count_q[f][e] +
            {{(COUNT_W - DELTA_W) {delta[f][e][DELTA_W-1]}}, delta[f][e]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= '0;
      cur_q    <= '0;
      oldest_q <= '0;
    end else begin
      count_q <= count_d;
      for (int f = 0; f < NUM_FUNC; f++) begin
        if (epoch_switch_valid && (epoch_switch_func == FUNC_W'(f))) begin
          cur_q[f] <= cur_q[f] + 1'b1;
        end
        if ((oldest_q[f] != cur_q[f]) && (count_q[f][oldest_q[f]] == '0)) begin
          oldest_q[f] <= oldest_q[f] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      epoch_room[f] = (EPOCH_W'(cur_q[f] - oldest_q[f]) != EPOCH_W'(NUM_EPOCH - 1));
      epoch_busy[f] = 1'b0;
      for (int e = 0; e < NUM_EPOCH; e++) begin
        if (count_q[f][e] != '0) begin
          epoch_busy[f] = 1'b1;
        end
      end
    end
  end

  assign epoch_cur = cur_q;
  assign epoch_oldest = oldest_q;

endmodule
