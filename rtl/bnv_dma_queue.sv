// Transfer queue of the DMA engine.
// An XFER is stored by its tracker tag, which has at most one XFER outstanding, so the intake never
// stalls, and is linked onto its function's list. Functions share the contexts by deficit round
// robin in 64-byte lines: the turn stays with a function while it can start a transfer and has
// deficit left, each pop charging the XFER's lines, so shares follow bytes and not XFER counts. A
// round ends when no function that can start has deficit left and none with deficit waits for its
// own contexts, or at the end of a share round, and each function with queued XFERs then gets
// weight x 4 KiB. A function whose lone XFER waits in debt is paid only once the other
// functions' quanta have been moved, so one that sends XFERs one at a time keeps to its share.
// A function in reset is flushed ahead of the turns, one XFER every other cycle, because its
// XFERs are all dead and must not wait for contexts that other functions hold. An express XFER
// also starts outside the turns and is charged like any other. A function with more than one I/O
// command in the tracker is backlogged, and its express XFERs wait for its debt to come within one
// quantum. A light one, holding at most one, goes express in any debt.
module bnv_dma_queue
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_TAG = bnv_pkg::FULL_NUM_TAG,
    localparam int unsigned TAG_IDX_W = $clog2(NUM_TAG),
    localparam int unsigned FUNC_IDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic track_dma_xfer_valid,
    output logic track_dma_xfer_ready,
    input xfer_req_t track_dma_xfer,
    input logic track_dma_abort_valid,
    input logic [TAG_W-1:0] track_dma_abort_tag,

    // XFER_DONE taken by the tracker
    input logic done_valid,
    input logic [TAG_W-1:0] done_tag,

    // Functions that may take a context now, by turn or as express, functions to flush and room
    // for a dead pop
    input logic [NUM_FUNC-1:0] fn_can_start,
    input logic [NUM_FUNC-1:0] fn_can_express,
    input logic [NUM_FUNC-1:0] fn_open,
    input logic [NUM_FUNC-1:0] fn_light,
    input logic [NUM_FUNC-1:0] fn_flush,
    input logic pop_room,
    input logic moved_valid,
    input logic [12:0] moved_lines,
    input logic link_idle,
    input fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg,

    // Popped transfer, one cycle pulse
    output logic pop_valid,
    output xfer_req_t pop_xfer,
    output logic pop_aborted,
    output logic pop_flush,
    output logic [NUM_FUNC-1:0] fn_queued,
    output logic [NUM_FUNC-1:0] fn_single
);

  logic run_q;
  localparam int unsigned CNT_W = TAG_IDX_W + 1;
  localparam int unsigned DEF_W = XFER_LEN_W - 4;
  localparam int unsigned QUANTUM_LINES = 64;
  localparam int unsigned NEXT_LANES = 4;
  localparam int unsigned SIDE_LANES = 8;
  // Share rounds count data in sixteenths of a line. An idle cycle counts as 10, the Gen5 x4
  // payload rate of 39.4 bytes per cycle.
  localparam int unsigned IDLE_CREDIT = 10;
  localparam int unsigned WEIGHT_SUM_W = $clog2(NUM_FUNC * 16 + 1);
  localparam int unsigned MOVED_W = WEIGHT_SUM_W + $clog2(QUANTUM_LINES) + 4 + 1;

  typedef logic signed [DEF_W-1:0] deficit_t;

  // An XFER is stored without its tag, which is the address. Function and direction go to a narrow
  // side table, so the body is exactly four macro columns wide.
  typedef struct packed {
    logic [GEN_W-1:0] gen;
    logic [31:0] offset;
    logic [XFER_LEN_W-1:0] length;
    logic [31:0] total;
    logic [AXI_ADDR_W-1:0] buf_addr;
    logic [ADDR_W-1:0] prp1;
    logic [ADDR_W-1:0] prp2;
  } xfer_body_t;

  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic to_ctrl;
  } xfer_side_t;

  logic [NUM_FUNC-1:0][TAG_IDX_W-1:0] head_q;
  logic [NUM_FUNC-1:0][TAG_IDX_W-1:0] tail_q;
  logic [NUM_FUNC-1:0][CNT_W-1:0] count_q;
  logic [NUM_TAG-1:0] abort_q;
  logic abort_set;
  logic [TAG_IDX_W-1:0] abort_tag;
  logic done_seen_q;
  logic [TAG_IDX_W-1:0] done_seen_tag_q;

  logic in_fire;
  logic [FUNC_IDX_W-1:0] in_func;
  logic [TAG_IDX_W-1:0] in_tag;

  // Scheduler
  logic [FUNC_IDX_W-1:0] turn_q;
  deficit_t [NUM_FUNC-1:0] deficit_q;
  logic [NUM_FUNC-1:0] eligible;
  logic [NUM_FUNC-1:0] owed;
  logic [NUM_FUNC-1:0] within_quantum;
  logic [NUM_FUNC-1:0] active;
  logic [NUM_FUNC-1:0] waiting_alone;
  logic others_active;
  logic share_round;
  logic share_refill_q;
  logic [FUNC_IDX_W-1:0] scan_q;
  logic [WEIGHT_SUM_W-1:0] scan_sum_q;
  logic [WEIGHT_SUM_W-1:0] scan_weight;
  logic [WEIGHT_SUM_W-1:0] scan_add_q;
  logic scan_last_q;
  logic [MOVED_W-1:0] round_quanta_q;
  logic [MOVED_W-1:0] round_moved_q;
  logic [MOVED_W:0] round_moved_sum;
  logic hold_owed;
  logic [NUM_FUNC-1:0] after;
  logic pick_found;
  logic [FUNC_IDX_W-1:0] pick_func;
  logic refill;
  logic refill_q;
  logic [NUM_FUNC-1:0] held_owed;
  deficit_t [NUM_FUNC-1:0] refill_deficit;
  deficit_t [NUM_FUNC-1:0] quantum;
  deficit_t charge;
  logic next_found;
  logic [FUNC_IDX_W-1:0] next_func;
  logic next_valid_q;
  logic [FUNC_IDX_W-1:0] next_q;
  logic [NUM_FUNC-1:0] flush_want;
  logic flush_found;
  logic flush_valid_q;
  logic [FUNC_IDX_W-1:0] flush_q;
  logic flush_go;
  logic [NUM_FUNC-1:0] express_want;
  logic express_found;
  logic express_valid_q;
  logic [FUNC_IDX_W-1:0] express_q;
  logic express_go;
  logic turn_hold;
  logic [TAG_IDX_W-1:0] pop_head;
  logic pop_s0;
  logic pop_s1_q;
  logic pop_s1_flush_q;
  logic pop_s1_free_q;
  logic [FUNC_IDX_W-1:0] pop_s1_func_q;
  logic pop_s1_succ_q;
  logic [TAG_IDX_W-1:0] pop_s1_tag_q;
  logic [TAG_IDX_W-1:0] next_rd_data;
  xfer_req_t xfer_rd_data;
  xfer_body_t body_wr_data;
  xfer_body_t body_rd_data;
  xfer_side_t side_wr_data;
  xfer_side_t side_rd_data;
  // Only whole lines are charged
  /* verilator lint_off UNUSEDSIGNAL */
  logic [XFER_LEN_W-1:0] pop_lines;
  /* verilator lint_on UNUSEDSIGNAL */

  // Lowest set bit of a function vector
  function automatic logic [FUNC_IDX_W-1:0] first_func(input logic [NUM_FUNC-1:0] bits);
    first_func = '0;
    for (int f = NUM_FUNC - 1; f >= 0; f--) begin
      if (bits[f]) begin
        first_func = FUNC_IDX_W'(f);
      end
    end
  endfunction

  // Ready only once out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign track_dma_xfer_ready = run_q;
  assign in_fire = track_dma_xfer_valid && track_dma_xfer_ready;
  assign in_func = track_dma_xfer.func[FUNC_IDX_W-1:0];
  assign in_tag = track_dma_xfer.tag[TAG_IDX_W-1:0];

  assign body_wr_data.gen = track_dma_xfer.gen;
  assign body_wr_data.offset = track_dma_xfer.offset;
  assign body_wr_data.length = track_dma_xfer.length;
  assign body_wr_data.total = track_dma_xfer.total;
  assign body_wr_data.buf_addr = track_dma_xfer.buf_addr;
  assign body_wr_data.prp1 = track_dma_xfer.prp1;
  assign body_wr_data.prp2 = track_dma_xfer.prp2;
  assign side_wr_data.func = track_dma_xfer.func;
  assign side_wr_data.to_ctrl = track_dma_xfer.to_ctrl;

  bnv_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(xfer_body_t))
  ) u_xfer_ram (
      .clk(clk),
      .rd_en(pop_s0),
      .rd_addr(pop_head),
      .rd_data(body_rd_data),
      .wr_en(in_fire),
      .wr_addr(in_tag),
      .wr_data(body_wr_data)
  );

  bnv_ram_1r1w_lane #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(xfer_side_t)),
      .LANES(SIDE_LANES)
  ) u_side_ram (
      .clk(clk),
      .rd_en(pop_s0),
      .rd_addr(pop_head),
      .rd_data(side_rd_data),
      .wr_en(in_fire),
      .wr_addr(in_tag),
      .wr_data(side_wr_data)
  );

  always_comb begin
    xfer_rd_data = '0;
    xfer_rd_data.tag = TAG_W'(pop_s1_tag_q);
    xfer_rd_data.func = side_rd_data.func;
    xfer_rd_data.gen = body_rd_data.gen;
    xfer_rd_data.to_ctrl = side_rd_data.to_ctrl;
    xfer_rd_data.offset = body_rd_data.offset;
    xfer_rd_data.length = body_rd_data.length;
    xfer_rd_data.total = body_rd_data.total;
    xfer_rd_data.buf_addr = body_rd_data.buf_addr;
    xfer_rd_data.prp1 = body_rd_data.prp1;
    xfer_rd_data.prp2 = body_rd_data.prp2;
  end

  // Link from each queued tag to the next one of its function, four links to a word
  bnv_ram_1r1w_lane #(
      .DEPTH(NUM_TAG),
      .WIDTH(TAG_IDX_W),
      .LANES(NEXT_LANES)
  ) u_next_ram (
      .clk(clk),
      .rd_en(pop_s0),
      .rd_addr(pop_head),
      .rd_data(next_rd_data),
      .wr_en(in_fire && (count_q[in_func] != '0) &&
             !(pop_s0 && (pick_func == in_func) && (count_q[in_func] == CNT_W'(1'b1)))),
      .wr_addr(tail_q[in_func]),
      .wr_data(in_tag)
  );

  // The turn holder pops while it can start a transfer and has deficit. Otherwise the turn goes to
  // the next function that can and has deficit, wrapping round. A function at its context limit is
  // skipped and keeps its deficit, because ending its turn there would hold every weight above
  // XCTX_LIMIT to the limit per round. A pop is charged one cycle later, when its length comes out
  // of the RAM, so no pick is made while a pop is in stage 1; a context is held for hundreds of
  // cycles, so one pop every two cycles is plenty. The next function and the flush candidate are
  // searched a cycle ahead, registered and checked again when used, and so is the express
  // candidate. Turns stand still while a flush or an express XFER pops or a dead pop would find no
  // room.
  // A function waiting alone (one XFER queued, nothing open, backlogged in the tracker, no
  // positive deficit) is paid only at the end of a share round, once no other function is active
  // or the data moved since the last share round covers the quanta of the functions active or in
  // debt. Idle cycles count as moved at the link rate, so stalled neighbours do not hold it.
  // Rounds that others end come far more often while they sit at their context limit, and it must
  // not end a round itself before then.
  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      quantum[f] = DEF_W'((fw_fn_cfg[f].weight == '0) ? 4'd1 : fw_fn_cfg[f].weight) <<
          $clog2(QUANTUM_LINES);
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      eligible[f] = (count_q[f] != '0) && fn_can_start[f] && !fn_flush[f];
      owed[f] = eligible[f] && (deficit_q[f] > 0);
      flush_want[f] = (count_q[f] != '0) && fn_flush[f];
      within_quantum[f] =
          (deficit_q[f] >= -quantum[f]);
      express_want[f] = (count_q[f] != '0) && fn_can_express[f] && !fn_flush[f] &&
          (fn_light[f] || within_quantum[f]);
      active[f] = (count_q[f] != '0) || fn_open[f];
      waiting_alone[f] = (count_q[f] == CNT_W'(1'b1)) && !fn_open[f] && !fn_flush[f] &&
          !fn_light[f] && (deficit_q[f] <= 0);
    end
    others_active = ((active & ~waiting_alone) != '0);
    share_round = !others_active || (round_moved_q >= round_quanta_q);
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      after[f] = owed[f] && (FUNC_IDX_W'(f) >= turn_q);
    end
    next_found = (owed != '0);
    next_func = (after != '0) ? first_func(after) : first_func(owed);
    flush_found = (flush_want != '0);
    flush_go = !pop_s1_q && pop_room && flush_valid_q && flush_want[flush_q];
    express_found = (express_want != '0);
    express_go = !pop_s1_q && pop_room && !flush_go && express_valid_q && express_want[express_q];
    turn_hold = pop_s1_q || refill_q || !pop_room || flush_go || express_go;
    hold_owed = eligible[turn_q] && (deficit_q[turn_q] > 0);
    pick_found = !turn_hold && (hold_owed || (next_valid_q && owed[next_q]));
    if (flush_go) begin
      pick_func = flush_q;
      pop_head  = head_q[flush_q];
    end else if (express_go) begin
      pick_func = express_q;
      pop_head  = head_q[express_q];
    end else begin
      pick_func = hold_owed ? turn_q : next_q;
      pop_head  = hold_owed ? head_q[turn_q] : head_q[next_q];
    end
    refill = !turn_hold && (owed == '0) && ((held_owed == '0) || share_round) &&
        (((eligible & ~waiting_alone) != '0) ||
         ((waiting_alone != '0) && share_round));
  end

  // Functions with deficit left that wait only for one of their own contexts to end. They hold the
  // round until a share round ends, because the movers serve contexts and not functions, and
  // without the wait the function whose contexts they favour ends every round at its context limit
  // and takes the others' surplus. One whose XCTX_LIMIT is below the turn holder's is held back by
  // its own limit and does not hold the round, to keep the link busy.
  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      held_owed[f] = (count_q[f] != '0) && fn_open[f] && !fn_flush[f] && !eligible[f] &&
          (deficit_q[f] > 0) && (fw_fn_cfg[f].xctx_limit >= fw_fn_cfg[turn_q].xctx_limit);
    end
  end

  // New round, applied a cycle after it is seen. A function with queued XFERs adds its quantum up
  // to two quanta, and one without loses a positive deficit. Debt of a function waiting alone or
  // with nothing queued is paid off one quantum per share round.
  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      deficit_t sum;
      sum = deficit_q[f] + quantum[f];
      if ((count_q[f] == '0) || fn_flush[f]) begin
        if (deficit_q[f] > 0) begin
          refill_deficit[f] = '0;
        end else if (share_refill_q) begin
          refill_deficit[f] = (sum > 0) ? '0 : sum;
        end else begin
          refill_deficit[f] = deficit_q[f];
        end
      end else if (waiting_alone[f] && !share_refill_q) begin
        refill_deficit[f] = deficit_q[f];
      end else begin
        refill_deficit[f] = (sum > (quantum[f] <<< 1)) ? (quantum[f] <<< 1) : sum;
      end
    end
  end

  assign pop_s0 = pick_found || flush_go || express_go;
  assign pop_lines = xfer_rd_data.length + XFER_LEN_W'(63);
  assign charge = DEF_W'(pop_lines[XFER_LEN_W-1:6]);

  // Share round progress, and the quanta of the functions that are active or in debt, with their
  // weights summed one function per cycle. A serial function is idle between its XFERs, and
  // leaving it out then would shorten the share rounds that pay it.
  assign round_moved_sum = (MOVED_W + 1)'(round_moved_q) +
      (moved_valid ? ((MOVED_W + 1)'(moved_lines) << 4) : '0) +
      (link_idle ? (MOVED_W + 1)'(IDLE_CREDIT) : '0);
  assign scan_weight = WEIGHT_SUM_W'((fw_fn_cfg[scan_q].weight == '0) ? 4'd1 :
                                     fw_fn_cfg[scan_q].weight);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q <= '0;
      scan_add_q <= '0;
      scan_last_q <= 1'b0;
      scan_sum_q <= '0;
      round_quanta_q <= '0;
      round_moved_q <= '0;
    end else begin
      scan_q <= (scan_q == FUNC_IDX_W'(NUM_FUNC - 1)) ? '0 : scan_q + 1'b1;
      scan_add_q <= (active[scan_q] || (deficit_q[scan_q] < 0)) ? scan_weight : '0;
      scan_last_q <= (scan_q == FUNC_IDX_W'(NUM_FUNC - 1));
      if (scan_last_q) begin
        scan_sum_q <= '0;
        round_quanta_q <= MOVED_W'(scan_sum_q + scan_add_q) << ($clog2(QUANTUM_LINES) + 4);
      end else begin
        scan_sum_q <= scan_sum_q + scan_add_q;
      end
      if (share_refill_q) begin
        round_moved_q <= '0;
      end else begin
        round_moved_q <= round_moved_sum[MOVED_W] ? '1 : round_moved_sum[MOVED_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= '0;
      deficit_q <= '0;
      refill_q <= 1'b0;
      share_refill_q <= 1'b0;
      next_valid_q <= 1'b0;
      next_q <= '0;
      pop_s1_q <= 1'b0;
      pop_s1_flush_q <= 1'b0;
      pop_s1_free_q <= 1'b0;
      pop_s1_func_q <= '0;
      pop_s1_succ_q <= 1'b0;
      pop_s1_tag_q <= '0;
      flush_valid_q <= 1'b0;
      flush_q <= '0;
      express_valid_q <= 1'b0;
      express_q <= '0;
    end else begin
      pop_s1_q <= pop_s0;
      pop_s1_flush_q <= flush_go;
      refill_q <= refill;
      share_refill_q <= refill && share_round;
      next_valid_q <= next_found;
      if (next_found) begin
        next_q <= next_func;
      end
      flush_valid_q <= flush_found;
      if (flush_found) begin
        flush_q <= first_func(flush_want);
      end
      express_valid_q <= express_found;
      if (express_found) begin
        express_q <= first_func(express_want);
      end
      if (pick_found) begin
        turn_q <= pick_func;
      end
      if (pop_s0) begin
        pop_s1_func_q <= pick_func;
        pop_s1_succ_q <= (count_q[pick_func] > CNT_W'(1'b1));
        pop_s1_free_q <= fn_light[pick_func] && !within_quantum[pick_func];
        pop_s1_tag_q  <= pop_head;
      end
      // An XFER that moves no data is not charged. Neither is one of a light function already
      // more than a quantum in debt, because nothing else bounds that debt.
      if (pop_s1_q && !pop_s1_flush_q && !pop_aborted && !pop_s1_free_q) begin
        deficit_q[pop_s1_func_q] <= deficit_q[pop_s1_func_q] - charge;
      end
      if (refill_q) begin
        deficit_q <= refill_deficit;
      end
    end
  end

  // Lists, with the append to a list that the pop in the same cycle empties taking the head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned f = 0; f < NUM_FUNC; f++) begin
        head_q[f]  <= '0;
        tail_q[f]  <= '0;
        count_q[f] <= '0;
      end
    end else begin
      for (int unsigned f = 0; f < NUM_FUNC; f++) begin
        logic pop_now;
        logic push_now;
        pop_now  = pop_s0 && (pick_func == FUNC_IDX_W'(f));
        push_now = in_fire && (in_func == FUNC_IDX_W'(f));
        if (pop_s1_q && (pop_s1_func_q == FUNC_IDX_W'(f)) && pop_s1_succ_q) begin
          head_q[f] <= next_rd_data;
        end
        if (push_now) begin
          tail_q[f] <= in_tag;
          if ((count_q[f] == '0) || (pop_now && (count_q[f] == CNT_W'(1'b1)))) begin
            head_q[f] <= in_tag;
          end
        end
        if (pop_now != push_now) begin
          count_q[f] <= pop_now ? count_q[f] - 1'b1 : count_q[f] + 1'b1;
        end
      end
    end
  end

  // Abort marks live from the abort until the tag's XFER_DONE is taken, so an abort that reaches
  // us before its XFER still applies when the XFER arrives. The tracker can decide an abort in the
  // cycle it takes the XFER_DONE and send it one cycle later, so an abort for a tag whose XFER_DONE
  // was taken in this or the previous cycle belongs to the finished XFER and is dropped.
  assign abort_tag = track_dma_abort_tag[TAG_IDX_W-1:0];
  assign abort_set = track_dma_abort_valid &&
      !(done_valid && (done_tag[TAG_IDX_W-1:0] == abort_tag)) &&
      !(done_seen_q && (done_seen_tag_q == abort_tag));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= '0;
      done_seen_q <= 1'b0;
      done_seen_tag_q <= '0;
    end else begin
      done_seen_q <= done_valid;
      if (done_valid) begin
        done_seen_tag_q <= done_tag[TAG_IDX_W-1:0];
        abort_q[done_tag[TAG_IDX_W-1:0]] <= 1'b0;
      end
      if (abort_set) begin
        abort_q[abort_tag] <= 1'b1;
      end
    end
  end

  assign pop_valid = pop_s1_q;
  assign pop_flush = pop_s1_flush_q;
  assign pop_xfer = xfer_rd_data;
  assign pop_aborted = abort_q[pop_s1_tag_q] || (abort_set && (abort_tag == pop_s1_tag_q));

  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      fn_queued[f] = (count_q[f] != '0);
      fn_single[f] = (count_q[f] == CNT_W'(1'b1));
    end
  end

endmodule
