// Doorbell pipeline: every valid doorbell leaves once and in order, no invalid one leaves
module fv_regs_db
  import bnv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [1:0][9:0] in_pool_base,
    input logic [1:0][10:0] in_pool_count,
    input logic in_key_is_cq,
    input logic [1:0] in_key_qid,
    input logic [4:0] in_key_index,
    input logic in_init_go,
    input logic in_init_is_cq,
    input logic in_init_del,
    input logic [1:0] in_init_qid,
    input logic [QPTR_W-1:0] in_init_size,
    input logic in_db_go,
    input logic in_db_func,
    input logic [10:0] in_db_qword,
    input logic [7:0] in_db_byte_en,
    input logic [QPTR_W-1:0] in_db_sq_value,
    input logic [QPTR_W-1:0] in_db_cq_value,
    input logic in_arb_ready
);

  localparam int unsigned NUM_FUNC = 2;
  localparam int unsigned NUM_POOL = 2;
  localparam int unsigned NUM_Q = NUM_FUNC + NUM_POOL;
  localparam int unsigned DB_FIFO_DEPTH = 8;
  // Pipeline latency of a doorbell event, set by the progress task. A bound of one cycle less
  // must fail, so that a delayed event is caught at the task's depth.
`ifdef FV_PROGRESS_BOUND
  localparam int unsigned PROGRESS_BOUND = `FV_PROGRESS_BOUND;
`else
  localparam int unsigned PROGRESS_BOUND = 2;
`endif

  // Reset in the first cycle only
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end

  // Firmware pool ranges and the watched queue are fixed at reset
  logic [1:0][9:0] pool_base_q;
  logic [1:0][10:0] pool_count_q;
  logic key_is_cq_q;
  logic [1:0] key_qid_q;
  logic [4:0] key_index_q;
  fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool_base_q <= in_pool_base;
      pool_count_q <= in_pool_count;
      key_is_cq_q <= in_key_is_cq;
      key_qid_q <= in_key_qid;
      key_index_q <= in_key_index;
    end
  end

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      fw_fn_cfg[f] = '0;
      fw_fn_cfg[f].pool_base = pool_base_q[f];
      fw_fn_cfg[f].pool_count = pool_count_q[f];
      assume (32'(pool_base_q[f]) + 32'(pool_count_q[f]) <= NUM_POOL);
    end
  end

  // Unit
  logic db_req_valid_s0;
  mmio_req_t db_req_s0;
  logic qctx_init_valid;
  q_init_t qctx_init;
  logic regs_qctx_init_done;
  logic regs_arb_db_valid;
  db_event_t regs_arb_db;
  logic regs_fw_baddb_valid;
  baddb_t regs_fw_baddb;

  bnv_regs_db #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_POOL(NUM_POOL)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .db_req_valid_s0(db_req_valid_s0),
      .db_req_s0(db_req_s0),
      .fw_fn_cfg(fw_fn_cfg),
      .qctx_init_valid(qctx_init_valid),
      .qctx_init(qctx_init),
      .regs_qctx_init_done(regs_qctx_init_done),
      .regs_arb_db_valid(regs_arb_db_valid),
      .regs_arb_db_ready(in_arb_ready),
      .regs_arb_db(regs_arb_db),
      .regs_fw_baddb_valid(regs_fw_baddb_valid),
      .regs_fw_baddb(regs_fw_baddb)
  );

  // Reference queue state, taken in the cycle of the init event
  logic [NUM_Q-1:0] sq_valid_q;
  logic [NUM_Q-1:0] cq_valid_q;
  logic [NUM_Q-1:0][QPTR_W-1:0] sq_size_q;
  logic [NUM_Q-1:0][QPTR_W-1:0] cq_size_q;
  logic init_busy_q;
  logic [1:0] init_qid_q;

  assign qctx_init_valid = rst_n && in_init_go && !init_busy_q;
  always_comb begin
    qctx_init = '0;
    qctx_init.del = in_init_del;
    qctx_init.is_cq = in_init_is_cq;
    qctx_init.qid = QID_W'(in_init_qid);
    qctx_init.size = in_init_size;
  end

  // Reference doorbell decode
  logic [10:0] host_q;
  logic [11:0] pool_index;
  logic maps;
  logic [1:0] qid;
  logic sq_expect;
  logic cq_expect;
  logic [4:0] pending_events_q;
  logic db_fire;
  logic last_db_q;

  always_comb begin
    db_req_s0 = '0;
    db_req_s0.func = FUNC_W'(in_db_func);
    db_req_s0.write = 1'b1;
    db_req_s0.addr = {1'b0, in_db_qword, 3'b000};
    db_req_s0.byte_en = in_db_byte_en;
    db_req_s0.data = {16'h0, in_db_cq_value, 16'h0, in_db_sq_value};
  end

  assign host_q = in_db_qword - 11'h200;
  assign pool_index = 12'(pool_base_q[in_db_func]) + 12'(host_q) - 12'd1;
  always_comb begin
    maps = 1'b1;
    qid  = 2'(in_db_func);
    if (host_q != '0) begin
      maps = (host_q <= pool_count_q[in_db_func]);
      qid  = 2'(NUM_FUNC) + 2'(pool_index);
    end
    sq_expect = maps && (in_db_byte_en[3:0] == 4'hf) && sq_valid_q[qid] &&
        (in_db_sq_value <= sq_size_q[qid]);
    cq_expect = maps && (in_db_byte_en[7:4] == 4'hf) && cq_valid_q[qid] &&
        (in_db_cq_value <= cq_size_q[qid]);
  end

  // Doorbell region only, at most one write every two cycles because an MWr takes two beats,
  // never to a queue whose init event is in flight, and no more good events than FIFO entries
  assign db_fire = rst_n && in_db_go;
  assign db_req_valid_s0 = db_fire;
  always_comb begin
    if (in_db_go) begin
      assume (in_db_qword[10:9] != 2'b00);
      assume (!last_db_q);
      assume (!(init_busy_q && maps && (qid == init_qid_q)));
      assume (!(qctx_init_valid && maps && (qid == in_init_qid)));
      assume (32'(pending_events_q) < DB_FIFO_DEPTH);
    end
  end

  // Watched queue: count its expected and forwarded events, keep the value of one of them
  logic db_out_fire;
  logic key_in;
  logic [QPTR_W-1:0] key_in_value;
  logic key_out;
  logic [5:0] key_issued_q;
  logic [5:0] key_sent_q;
  logic token_valid_q;
  logic token_sent_q;
  logic [QPTR_W-1:0] token_value_q;
  logic [FUNC_W-1:0] token_func_q;
  logic [5:0] token_age_q;

  assign db_out_fire = regs_arb_db_valid && in_arb_ready;
  assign key_in = db_fire && (key_is_cq_q ? cq_expect : sq_expect) && (qid == key_qid_q);
  assign key_in_value = key_is_cq_q ? in_db_cq_value : in_db_sq_value;
  assign key_out = db_out_fire && (regs_arb_db.is_cq == key_is_cq_q) &&
      (regs_arb_db.qid == QID_W'(key_qid_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_valid_q <= '0;
      cq_valid_q <= '0;
      sq_size_q <= '0;
      cq_size_q <= '0;
      init_busy_q <= 1'b0;
      init_qid_q <= '0;
      pending_events_q <= '0;
      last_db_q <= 1'b0;
      key_issued_q <= '0;
      key_sent_q <= '0;
      token_valid_q <= 1'b0;
      token_sent_q <= 1'b0;
      token_value_q <= '0;
      token_func_q <= '0;
      token_age_q <= '0;
    end else begin
      if (qctx_init_valid) begin
        init_busy_q <= 1'b1;
        init_qid_q  <= in_init_qid;
        if (in_init_is_cq) begin
          cq_valid_q[in_init_qid] <= !in_init_del;
          cq_size_q[in_init_qid]  <= in_init_size;
        end else begin
          sq_valid_q[in_init_qid] <= !in_init_del;
          sq_size_q[in_init_qid]  <= in_init_size;
        end
      end
      if (regs_qctx_init_done) begin
        init_busy_q <= 1'b0;
      end
      last_db_q <= db_fire;
      pending_events_q <= pending_events_q + 5'(db_fire && sq_expect) +
          5'(db_fire && cq_expect) - 5'(db_out_fire);
      if (key_in) begin
        key_issued_q <= key_issued_q + 1'b1;
        if (key_issued_q == 6'(key_index_q)) begin
          token_valid_q <= 1'b1;
          token_value_q <= key_in_value;
          token_func_q  <= FUNC_W'(in_db_func);
        end
      end
      if (key_out) begin
        key_sent_q <= key_sent_q + 1'b1;
        if (key_sent_q == 6'(key_index_q)) token_sent_q <= 1'b1;
      end
      if (token_valid_q && !token_sent_q) token_age_q <= token_age_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && key_out) begin
      // Nothing leaves that was not a valid doorbell of this queue
      assert (key_sent_q < key_issued_q);
      // The watched event leaves in its place, with its value
      if (key_sent_q == 6'(key_index_q)) begin
        assert (token_valid_q);
        assert (regs_arb_db.value == token_value_q);
        assert (regs_arb_db.func == token_func_q);
      end
    end
    if (rst_n && db_out_fire) begin
      assert (32'(regs_arb_db.qid) < NUM_Q);
      assert (pending_events_q != '0);
    end
  end

`ifdef FV_PROGRESS
  // Nothing lost or held back: while the watched event waits, every cycle past the pipeline
  // latency is one in which the arbiter stalls or another event leaves ahead of it
  logic [5:0] token_stall_q;
  logic [5:0] token_ahead_q;
  logic token_wait;
  assign token_wait = token_valid_q && !token_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_stall_q <= '0;
      token_ahead_q <= '0;
    end else if (token_wait) begin
      if (regs_arb_db_valid && !in_arb_ready) token_stall_q <= token_stall_q + 1'b1;
      if (db_out_fire && !(key_out && (key_sent_q == 6'(key_index_q)))) begin
        token_ahead_q <= token_ahead_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && token_wait) begin
      assert (32'(token_age_q) <= PROGRESS_BOUND + 32'(token_stall_q) + 32'(token_ahead_q));
    end
  end
`endif

  // Reachability
  always_comb begin
    if (rst_n) begin
      cover (key_out && (key_sent_q == 6'(key_index_q)) && (key_index_q == 5'd2));
      cover (key_out && key_is_cq_q && (key_sent_q == 6'(key_index_q)) && (key_qid_q >= 2'd2));
      cover (pending_events_q == 5'd7);
      cover (regs_fw_baddb_valid && (regs_fw_baddb.reason == BADDB_RANGE));
    end
  end

endmodule
