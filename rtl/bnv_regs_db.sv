// Doorbell check pipeline of the register target.
// A doorbell write maps its host QID through the function's pool range to a global queue, reads
// the SQ and CQ size-and-valid copies of that queue and checks each written value against them.
// Good values leave for the arbiter through a FIFO of write pairs (SQ tail before CQ head), bad
// ones leave for firmware through a second FIFO, so a flood of bad values never holds good ones.
module bnv_regs_db
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_POOL = bnv_pkg::FULL_NUM_POOL,
    parameter int unsigned DB_FIFO_DEPTH = 8,
    parameter int unsigned BAD_FIFO_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic db_req_valid_s0,
    // The access's bus master flag is for the lifecycle only
    /* verilator lint_off UNUSEDSIGNAL */
    input mmio_req_t db_req_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    input fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg,
    input logic qctx_init_valid,
    input q_init_t qctx_init,
    output logic regs_qctx_init_done,
    output logic regs_arb_db_valid,
    input logic regs_arb_db_ready,
    output db_event_t regs_arb_db,
    output logic regs_fw_baddb_valid,
    output baddb_t regs_fw_baddb
);

  localparam int unsigned NUM_QUEUE = NUM_FUNC + NUM_POOL;
  localparam int unsigned QADDR_W = $clog2(NUM_QUEUE);
  localparam int unsigned HOST_Q_W = 11;
  localparam int unsigned POOL_IDX_W = 12;
  localparam int unsigned DB_CNT_W = $clog2(DB_FIFO_DEPTH + 1);
  localparam int unsigned BAD_CNT_W = $clog2(BAD_FIFO_DEPTH + 1);

  // Size-and-valid word of one queue
  typedef struct packed {
    logic valid;
    logic [QPTR_W-1:0] size;
  } qsize_t;

  localparam int unsigned QSIZE_W = $bits(qsize_t);

  // Good values of one write, SQ tail then CQ head
  typedef struct packed {
    logic sq_ok;
    logic cq_ok;
    logic [FUNC_W-1:0] func;
    logic [QID_W-1:0] qid;
    logic [QPTR_W-1:0] sq_value;
    logic [QPTR_W-1:0] cq_value;
  } db_pair_t;

  // Bad values of one write
  typedef struct packed {
    logic sq_bad;
    baddb_reason_e sq_reason;
    logic cq_bad;
    baddb_reason_e cq_reason;
    logic [FUNC_W-1:0] func;
    logic [HOST_Q_W-1:0] host_q;
    logic [QPTR_W-1:0] sq_value;
    logic [QPTR_W-1:0] cq_value;
  } bad_pair_t;

  localparam int unsigned DB_PAIR_W = $bits(db_pair_t);
  localparam int unsigned BAD_PAIR_W = $bits(bad_pair_t);

  // Stage 0, address map
  logic [HOST_Q_W-1:0] host_q_s0;
  logic sq_en_s0;
  logic cq_en_s0;
  logic [9:0] pool_base_s0;
  logic [10:0] pool_count_s0;
  logic [POOL_IDX_W-1:0] pool_idx_s0;
  logic admin_s0;
  logic in_pool_s0;
  logic no_queue_s0;
  logic [QID_W-1:0] qid_s0;
  logic [QADDR_W-1:0] qaddr_s0;
  logic lookup_s0;

  // Stage 1, size check
  logic valid_s1;
  logic [FUNC_W-1:0] func_s1;
  logic [HOST_Q_W-1:0] host_q_s1;
  logic [QID_W-1:0] qid_s1;
  logic sq_en_s1;
  logic cq_en_s1;
  logic [QPTR_W-1:0] sq_value_s1;
  logic [QPTR_W-1:0] cq_value_s1;
  logic no_queue_s1;
  logic swept_s1;
  qsize_t sq_ram_rd;
  qsize_t cq_ram_rd;
  qsize_t sq_word_s1;
  qsize_t cq_word_s1;
  logic sq_missing_s1;
  logic cq_missing_s1;
  logic sq_range_s1;
  logic cq_range_s1;
  db_pair_t good_s1;
  bad_pair_t bad_s1;

  // Stage 2, FIFO push
  logic good_valid_s2;
  logic bad_valid_s2;
  db_pair_t good_s2;
  bad_pair_t bad_s2;

  // Size-and-valid arrays and their write port
  logic sweep_active_q;
  logic [QADDR_W-1:0] sweep_ptr_q;
  logic init_pending_q;
  q_init_t init_q;
  logic init_apply;
  logic sq_wr_en;
  logic cq_wr_en;
  logic [QADDR_W-1:0] wr_addr;
  qsize_t wr_word;
  logic fwd_sq_q;
  logic fwd_cq_q;
  qsize_t fwd_word_q;

  // Output FIFOs
  logic db_push_ready;
  logic db_pop_valid;
  logic db_pop_ready;
  db_pair_t db_head;
  logic db_half_q;
  logic db_send_sq;
  logic [DB_CNT_W-1:0] db_count;
  logic bad_push_ready;
  logic bad_pop_valid;
  logic bad_pop_ready;
  bad_pair_t bad_head;
  logic bad_half_q;
  logic bad_send_sq;
  logic [BAD_CNT_W-1:0] bad_count;

  // Host QID from the doorbell offset, 0x1000 is queue 0
  assign host_q_s0 = db_req_s0.addr[13:3] - 11'h200;
  assign sq_en_s0 = (db_req_s0.byte_en[3:0] == 4'hf);
  assign cq_en_s0 = (db_req_s0.byte_en[7:4] == 4'hf);
  assign pool_base_s0 = fw_fn_cfg[db_req_s0.func].pool_base;
  assign pool_count_s0 = fw_fn_cfg[db_req_s0.func].pool_count;

  assign pool_idx_s0 = POOL_IDX_W'(pool_base_s0) + POOL_IDX_W'(host_q_s0) - 1'b1;
  assign admin_s0 = (host_q_s0 == '0);
  assign in_pool_s0 = !admin_s0 && (host_q_s0 <= pool_count_s0) &&
      (pool_idx_s0 < POOL_IDX_W'(NUM_POOL));
  assign no_queue_s0 = !admin_s0 && !in_pool_s0;
  assign qid_s0 = admin_s0 ? QID_W'(db_req_s0.func) : QID_W'(NUM_FUNC) + QID_W'(pool_idx_s0);
  assign qaddr_s0 = qid_s0[QADDR_W-1:0];
  assign lookup_s0 = db_req_valid_s0 && (sq_en_s0 || cq_en_s0);

  // Size-and-valid copies
  bnv_ram_1r1w #(
      .DEPTH(NUM_QUEUE),
      .WIDTH(QSIZE_W)
  ) u_sq_size_ram (
      .clk(clk),
      .rd_en(lookup_s0),
      .rd_addr(qaddr_s0),
      .rd_data(sq_ram_rd),
      .wr_en(sq_wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_word)
  );

  bnv_ram_1r1w #(
      .DEPTH(NUM_QUEUE),
      .WIDTH(QSIZE_W)
  ) u_cq_size_ram (
      .clk(clk),
      .rd_en(lookup_s0),
      .rd_addr(qaddr_s0),
      .rd_data(cq_ram_rd),
      .wr_en(cq_wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_word)
  );

  // Write port, clear sweep after reset then init events
  assign init_apply = init_pending_q && !sweep_active_q;

  always_comb begin
    sq_wr_en = 1'b0;
    cq_wr_en = 1'b0;
    wr_addr  = sweep_ptr_q;
    wr_word  = '0;
    if (sweep_active_q) begin
      sq_wr_en = 1'b1;
      cq_wr_en = 1'b1;
    end else if (init_apply) begin
      sq_wr_en = !init_q.is_cq;
      cq_wr_en = init_q.is_cq;
      wr_addr = init_q.qid[QADDR_W-1:0];
      wr_word.valid = !init_q.del;
      wr_word.size = init_q.size;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_ptr_q <= '0;
      init_pending_q <= 1'b0;
      regs_qctx_init_done <= 1'b0;
      fwd_sq_q <= 1'b0;
      fwd_cq_q <= 1'b0;
    end else begin
      if (sweep_active_q) begin
        sweep_ptr_q <= sweep_ptr_q + 1'b1;
        if (sweep_ptr_q == QADDR_W'(NUM_QUEUE - 1)) begin
          sweep_active_q <= 1'b0;
        end
      end
      if (qctx_init_valid) begin
        init_pending_q <= 1'b1;
      end else if (init_apply) begin
        init_pending_q <= 1'b0;
      end
      regs_qctx_init_done <= init_apply;
      fwd_sq_q <= sq_wr_en && lookup_s0 && (wr_addr == qaddr_s0);
      fwd_cq_q <= cq_wr_en && lookup_s0 && (wr_addr == qaddr_s0);
    end
  end

  always_ff @(posedge clk) begin
    if (qctx_init_valid) begin
      init_q <= qctx_init;
    end
    if (sq_wr_en || cq_wr_en) begin
      fwd_word_q <= wr_word;
    end
  end

  // Stage 1 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= lookup_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_s0) begin
      func_s1 <= db_req_s0.func;
      host_q_s1 <= host_q_s0;
      qid_s1 <= qid_s0;
      sq_en_s1 <= sq_en_s0;
      cq_en_s1 <= cq_en_s0;
      sq_value_s1 <= db_req_s0.data[QPTR_W-1:0];
      cq_value_s1 <= db_req_s0.data[32+:QPTR_W];
      no_queue_s1 <= no_queue_s0;
      swept_s1 <= !sweep_active_q;
    end
  end

  // A write in the cycle of the read is forwarded, the array returns the old word
  assign sq_word_s1 = fwd_sq_q ? fwd_word_q : sq_ram_rd;
  assign cq_word_s1 = fwd_cq_q ? fwd_word_q : cq_ram_rd;

  assign sq_missing_s1 = no_queue_s1 || !swept_s1 || !sq_word_s1.valid;
  assign cq_missing_s1 = no_queue_s1 || !swept_s1 || !cq_word_s1.valid;
  assign sq_range_s1 = (sq_value_s1 > sq_word_s1.size);
  assign cq_range_s1 = (cq_value_s1 > cq_word_s1.size);

  always_comb begin
    good_s1.sq_ok = sq_en_s1 && !sq_missing_s1 && !sq_range_s1;
    good_s1.cq_ok = cq_en_s1 && !cq_missing_s1 && !cq_range_s1;
    good_s1.func = func_s1;
    good_s1.qid = qid_s1;
    good_s1.sq_value = sq_value_s1;
    good_s1.cq_value = cq_value_s1;

    bad_s1.sq_bad = sq_en_s1 && (sq_missing_s1 || sq_range_s1);
    bad_s1.sq_reason = sq_missing_s1 ? BADDB_NO_QUEUE : BADDB_RANGE;
    bad_s1.cq_bad = cq_en_s1 && (cq_missing_s1 || cq_range_s1);
    bad_s1.cq_reason = cq_missing_s1 ? BADDB_NO_QUEUE : BADDB_RANGE;
    bad_s1.func = func_s1;
    bad_s1.host_q = host_q_s1;
    bad_s1.sq_value = sq_value_s1;
    bad_s1.cq_value = cq_value_s1;
  end

  // Stage 2 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_valid_s2 <= 1'b0;
      bad_valid_s2  <= 1'b0;
    end else begin
      good_valid_s2 <= valid_s1 && (good_s1.sq_ok || good_s1.cq_ok);
      bad_valid_s2  <= valid_s1 && (bad_s1.sq_bad || bad_s1.cq_bad);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      good_s2 <= good_s1;
      bad_s2  <= bad_s1;
    end
  end

  // Arbiter FIFO, one write pair per entry
  bnv_fifo #(
      .DEPTH(DB_FIFO_DEPTH),
      .WIDTH(DB_PAIR_W)
  ) u_db_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(good_valid_s2),
      .push_ready(db_push_ready),
      .push_data(good_s2),
      .pop_valid(db_pop_valid),
      .pop_ready(db_pop_ready),
      .pop_data(db_head),
      .count(db_count)
  );

  assign db_send_sq = db_head.sq_ok && !db_half_q;
  assign regs_arb_db_valid = db_pop_valid;
  assign regs_arb_db.func = db_head.func;
  assign regs_arb_db.is_cq = !db_send_sq;
  assign regs_arb_db.qid = db_head.qid;
  assign regs_arb_db.value = db_send_sq ? db_head.sq_value : db_head.cq_value;
  assign db_pop_ready = regs_arb_db_ready && !(db_send_sq && db_head.cq_ok);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_half_q <= 1'b0;
    end else if (db_pop_valid && regs_arb_db_ready) begin
      db_half_q <= !db_pop_ready;
    end
  end

  // Firmware FIFO, drained one report per cycle
  bnv_fifo #(
      .DEPTH(BAD_FIFO_DEPTH),
      .WIDTH(BAD_PAIR_W)
  ) u_bad_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(bad_valid_s2),
      .push_ready(bad_push_ready),
      .push_data(bad_s2),
      .pop_valid(bad_pop_valid),
      .pop_ready(bad_pop_ready),
      .pop_data(bad_head),
      .count(bad_count)
  );

  assign bad_send_sq = bad_head.sq_bad && !bad_half_q;
  assign regs_fw_baddb_valid = bad_pop_valid;
  assign regs_fw_baddb.func = bad_head.func;
  assign regs_fw_baddb.reason = bad_send_sq ? bad_head.sq_reason : bad_head.cq_reason;
  assign regs_fw_baddb.is_cq = !bad_send_sq;
  assign regs_fw_baddb.host_qid = HQID_W'(bad_head.host_q);
  assign regs_fw_baddb.value = bad_send_sq ? bad_head.sq_value : bad_head.cq_value;
  assign bad_pop_ready = !(bad_send_sq && bad_head.cq_bad);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_half_q <= 1'b0;
    end else if (bad_pop_valid) begin
      bad_half_q <= !bad_pop_ready;
    end
  end

  // Push room is checked by the bound checker, a push into a full FIFO would lose a doorbell
  wire unused_db;
  assign unused_db = ^{db_count, bad_count, db_push_ready, bad_push_ready,
                       init_q.host_qid, init_q.func, init_q.base,
                       init_q.cqid, init_q.prio, init_q.vector, init_q.ien,
                       db_req_s0.write, db_req_s0.req_id, db_req_s0.tag, db_req_s0.tc,
                       db_req_s0.attr, db_req_s0.bad, db_req_s0.addr[14], db_req_s0.addr[2:0],
                       db_req_s0.data[31:QPTR_W], db_req_s0.data[63:32+QPTR_W]};

endmodule
