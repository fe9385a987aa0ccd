// Pending doorbell store of the arbiter
// Every doorbell event is taken in the cycle it arrives. Its value goes to a per-queue RAM and the
// queue joins a FIFO of queue numbers unless it already waits there, so the store holds at most one
// entry per SQ and per CQ and cannot overflow. SQ tails and CQ heads have a FIFO each, drained in
// turn, so a stream of CQ head writes does not hold up the tail write that starts a command. The
// SQ pipeline gets the latest value of each queue. When the store is empty an event passes straight
// to the pipeline.
module bnv_arb_db
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_QUEUE = bnv_pkg::FULL_NUM_FUNC + bnv_pkg::FULL_NUM_POOL,
    localparam int unsigned QADDR_W = $clog2(NUM_QUEUE),
    localparam int unsigned FIFO_W = $clog2(NUM_QUEUE),
    localparam int unsigned FIFO_CNT_W = $clog2(NUM_QUEUE + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic push_valid,
    input db_event_t push_data,

    output logic pop_valid,
    input logic pop_ready,
    output db_event_t pop_data,

    // A queue init drops the doorbells of that queue still waiting here
    input logic kill_valid,
    input logic kill_is_cq,
    input logic [QID_W-1:0] kill_qid,

    output logic [1:0][FIFO_CNT_W-1:0] queued_count,

    // The kill writes in this cycle, and no doorbell may be pushed
    output logic kill_busy
);

  localparam int unsigned SKID_DEPTH = 4;
  localparam int unsigned AHEAD_LIMIT = 3;
  localparam int unsigned SKID_PTR_W = 2;
  localparam int unsigned SKID_CNT_W = 3;

  // Queue number in the FIFO
  typedef struct packed {
    logic is_cq;
    logic [QADDR_W-1:0] qaddr;
  } db_slot_t;

  // Value word per queue. A queue init clears live, so a value written before it is dropped.
  typedef struct packed {
    logic live;
    logic [FUNC_W-1:0] func;
    logic [QPTR_W-1:0] value;
  } db_word_t;

  // Queues waiting in the FIFOs. These flags stay in flops because they must be clear from reset,
  // and a doorbell may arrive in the second cycle after it.
  logic [NUM_QUEUE-1:0] sq_queued_q;
  logic [NUM_QUEUE-1:0] cq_queued_q;

  // FIFOs of queue numbers, SQ tails in 0 and CQ heads in 1
  logic [1:0][FIFO_W-1:0] fifo_wr_q;
  logic [1:0][FIFO_W-1:0] fifo_rd_q;
  logic [1:0][FIFO_CNT_W-1:0] fifo_count_q;
  logic [1:0][QADDR_W-1:0] fifo_rd_data;
  logic [1:0] fifo_push;
  logic [1:0] fifo_pop;
  logic launch;
  logic launch_cq;
  logic last_cq_q;
  logic s1_cq_q;

  // Drain stage 1 (queue number out of the FIFO RAM) and stage 2 (value out of the value RAM)
  logic s1_valid_q;
  db_slot_t s1_slot;
  logic s1_kill;
  logic s1_hit_in;
  logic s2_valid_q;
  db_slot_t s2_slot_q;
  db_word_t sq_word_rd;
  db_word_t cq_word_rd;
  db_event_t s2_event;
  logic s2_keep;

  // Drained events waiting for the pipeline
  db_event_t skid_q[SKID_DEPTH];
  logic [SKID_DEPTH-1:0] skid_live_q;
  logic [SKID_PTR_W-1:0] skid_rd_q;
  logic [SKID_PTR_W-1:0] skid_wr_q;
  logic [SKID_CNT_W-1:0] skid_count_q;
  logic skid_head_live;
  logic skid_pop;
  logic skid_push;

  // Kill of one queue, applied from the cycle after the init op went ahead of the store
  logic kill_q;
  db_slot_t kill_slot_q;

  // Intake
  db_slot_t in_slot;
  db_word_t in_word;
  logic in_queued;
  logic in_store;
  logic in_enqueue;
  logic store_empty;
  logic use_skid;
  logic use_s2;
  logic use_bypass;

  assign in_slot.is_cq = push_data.is_cq;
  assign in_slot.qaddr = QADDR_W'(push_data.qid);
  assign in_word.live = 1'b1;
  assign in_word.func = push_data.func;
  assign in_word.value = push_data.value;
  assign in_queued = push_data.is_cq ? cq_queued_q[in_slot.qaddr] : sq_queued_q[in_slot.qaddr];

  // Output select: drained events in order, then the event arriving now if nothing else waits
  assign store_empty = (fifo_count_q[0] == '0) && (fifo_count_q[1] == '0) && !s1_valid_q &&
      !s2_valid_q && (skid_count_q == '0);
  assign skid_head_live = (skid_count_q != '0) && skid_live_q[skid_rd_q] &&
      !(kill_q && (skid_q[skid_rd_q].is_cq == kill_slot_q.is_cq) &&
        (QADDR_W'(skid_q[skid_rd_q].qid) == kill_slot_q.qaddr));
  assign use_skid = skid_head_live;
  assign use_s2 = (skid_count_q == '0) && s2_keep;
  assign use_bypass = store_empty && push_valid;
  assign pop_valid = use_skid || use_s2 || use_bypass;
  always_comb begin
    pop_data = push_data;
    if (use_skid) begin
      pop_data = skid_q[skid_rd_q];
    end else if (use_s2) begin
      pop_data = s2_event;
    end
  end

  // A value read in the cycle its queue is written returns the old word, so the queue goes back
  // into the FIFO when stage 1 takes it out in that cycle.
  assign s1_hit_in = s1_valid_q && (s1_slot == in_slot);
  assign in_store = push_valid && !(use_bypass && pop_ready);
  assign in_enqueue = in_store && (!in_queued || s1_hit_in);

  // Drain launch in turns between the two FIFOs. Few events are let ahead of the pipeline, so a
  // new tail does not queue behind a long line of drained ones.
  assign launch = ((fifo_count_q[0] != '0) || (fifo_count_q[1] != '0)) &&
      ((32'(skid_count_q) + 32'(s1_valid_q) + 32'(s2_valid_q)) < AHEAD_LIMIT);
  assign launch_cq = (fifo_count_q[1] != '0) && ((fifo_count_q[0] == '0) || !last_cq_q);
  assign fifo_push[0] = in_enqueue && !in_slot.is_cq;
  assign fifo_push[1] = in_enqueue && in_slot.is_cq;
  assign fifo_pop[0] = launch && !launch_cq;
  assign fifo_pop[1] = launch && launch_cq;

  for (genvar k = 0; k < 2; k++) begin : g_fifo
    bnv_ram_1r1w #(
        .DEPTH(NUM_QUEUE),
        .WIDTH(QADDR_W)
    ) u_fifo_ram (
        .clk(clk),
        .rd_en(fifo_pop[k]),
        .rd_addr(fifo_rd_q[k]),
        .rd_data(fifo_rd_data[k]),
        .wr_en(fifo_push[k]),
        .wr_addr(fifo_wr_q[k]),
        .wr_data(in_slot.qaddr)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fifo_wr_q[k] <= '0;
        fifo_rd_q[k] <= '0;
        fifo_count_q[k] <= '0;
      end else begin
        if (fifo_push[k]) begin
          fifo_wr_q[k] <= (fifo_wr_q[k] == FIFO_W'(NUM_QUEUE - 1)) ? '0 : fifo_wr_q[k] + 1'b1;
        end
        if (fifo_pop[k]) begin
          fifo_rd_q[k] <= (fifo_rd_q[k] == FIFO_W'(NUM_QUEUE - 1)) ? '0 : fifo_rd_q[k] + 1'b1;
        end
        if (fifo_push[k] != fifo_pop[k]) begin
          fifo_count_q[k] <= fifo_push[k] ? fifo_count_q[k] + 1'b1 : fifo_count_q[k] - 1'b1;
        end
      end
    end
  end

  // Value RAMs. The arbiter takes no doorbell in the cycle after a queue init, and the kill
  // writes the dead word in that free write cycle.
  logic [1:0] word_we;
  logic [QADDR_W-1:0] word_wr_addr;
  db_word_t word_wr_data;

  assign word_wr_addr = kill_q ? kill_slot_q.qaddr : in_slot.qaddr;
  assign word_wr_data = kill_q ? '0 : in_word;
  assign word_we[0] = (in_store && !in_slot.is_cq) || (kill_q && !kill_slot_q.is_cq);
  assign word_we[1] = (in_store && in_slot.is_cq) || (kill_q && kill_slot_q.is_cq);

  bnv_ram_1r1w #(
      .DEPTH(NUM_QUEUE),
      .WIDTH($bits(db_word_t))
  ) u_sq_ram (
      .clk(clk),
      .rd_en(s1_valid_q),
      .rd_addr(s1_slot.qaddr),
      .rd_data(sq_word_rd),
      .wr_en(word_we[0]),
      .wr_addr(word_wr_addr),
      .wr_data(word_wr_data)
  );

  bnv_ram_1r1w #(
      .DEPTH(NUM_QUEUE),
      .WIDTH($bits(db_word_t))
  ) u_cq_ram (
      .clk(clk),
      .rd_en(s1_valid_q),
      .rd_addr(s1_slot.qaddr),
      .rd_data(cq_word_rd),
      .wr_en(word_we[1]),
      .wr_addr(word_wr_addr),
      .wr_data(word_wr_data)
  );

  // Stage 1: the queue leaves the FIFO and its value is read
  assign s1_slot.is_cq = s1_cq_q;
  assign s1_slot.qaddr = fifo_rd_data[s1_cq_q];
  assign s1_kill = kill_q && (kill_slot_q == s1_slot);

  // Stage 2: the event, unless a queue init killed it
  always_comb begin
    db_word_t word;
    word = s2_slot_q.is_cq ? cq_word_rd : sq_word_rd;
    s2_event.func = word.func;
    s2_event.is_cq = s2_slot_q.is_cq;
    s2_event.qid = QID_W'(s2_slot_q.qaddr);
    s2_event.value = word.value;
    s2_keep = s2_valid_q && word.live && !(kill_q && (kill_slot_q == s2_slot_q));
  end

  assign skid_push = s2_keep && !(use_s2 && pop_ready);
  assign skid_pop  = (skid_count_q != '0) && (!skid_head_live || pop_ready);

  // Drain stages and kill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_q <= 1'b0;
      kill_slot_q <= '0;
      last_cq_q <= 1'b0;
      s1_cq_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s2_slot_q <= '0;
    end else begin
      kill_q <= kill_valid;
      if (kill_valid) begin
        kill_slot_q.is_cq <= kill_is_cq;
        kill_slot_q.qaddr <= QADDR_W'(kill_qid);
      end
      if (launch) begin
        last_cq_q <= launch_cq;
        s1_cq_q   <= launch_cq;
      end
      s1_valid_q <= launch;
      s2_valid_q <= s1_valid_q && !s1_kill;
      if (s1_valid_q) begin
        s2_slot_q <= s1_slot;
      end
    end
  end

  // Queue flags, cleared by stage 1 and set by the intake, which writes last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_queued_q <= '0;
      cq_queued_q <= '0;
    end else begin
      if (s1_valid_q && !s1_slot.is_cq) begin
        sq_queued_q[s1_slot.qaddr] <= 1'b0;
      end
      if (s1_valid_q && s1_slot.is_cq) begin
        cq_queued_q[s1_slot.qaddr] <= 1'b0;
      end
      if (in_enqueue && !in_slot.is_cq) begin
        sq_queued_q[in_slot.qaddr] <= 1'b1;
      end
      if (in_enqueue && in_slot.is_cq) begin
        cq_queued_q[in_slot.qaddr] <= 1'b1;
      end
    end
  end

  // Skid buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_live_q  <= '0;
      skid_rd_q    <= '0;
      skid_wr_q    <= '0;
      skid_count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < SKID_DEPTH; i++) begin
        if (skid_push && (skid_wr_q == SKID_PTR_W'(i))) begin
          skid_live_q[i] <= 1'b1;
        end else if (kill_q && (skid_q[i].is_cq == kill_slot_q.is_cq) &&
                     (QADDR_W'(skid_q[i].qid) == kill_slot_q.qaddr)) begin
          skid_live_q[i] <= 1'b0;
        end
      end
      if (skid_push) begin
        skid_wr_q <= skid_wr_q + 1'b1;
      end
      if (skid_pop) begin
        skid_rd_q <= skid_rd_q + 1'b1;
      end
      if (skid_push != skid_pop) begin
        skid_count_q <= skid_push ? skid_count_q + 1'b1 : skid_count_q - 1'b1;
      end
    end
  end

  // Skid payloads, guarded by the count and live flags
  always_ff @(posedge clk) begin
    if (skid_push) begin
      skid_q[skid_wr_q] <= s2_event;
    end
  end

  assign queued_count = fifo_count_q;
  assign kill_busy = kill_q;

endmodule
