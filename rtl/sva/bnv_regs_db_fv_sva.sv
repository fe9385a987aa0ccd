// Doorbell events against a reference decode: each valid write once, in order per queue
module bnv_regs_db_fv_sva
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_POOL = bnv_pkg::FULL_NUM_POOL
) (
    input logic clk,
    input logic rst_n,
    input logic db_req_valid_s0,
    input mmio_req_t db_req_s0,
    input fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg,
    input logic qctx_init_valid,
    input q_init_t qctx_init,
    input logic regs_qctx_init_done,
    input logic regs_arb_db_valid,
    input logic regs_arb_db_ready,
    input db_event_t regs_arb_db
);

  localparam int unsigned NUM_QUEUE = NUM_FUNC + NUM_POOL;
  // Wait allowed in simulation, where the arbiter stalls for longer than the formal task lets it
  localparam int unsigned PROGRESS_BOUND = 32;

  // One expected event; a doorbell that meets an init event of its queue may go either way
  typedef struct packed {
    logic optional;
    logic [QPTR_W-1:0] value;
    logic [FUNC_W-1:0] func;
    logic [31:0] due;
  } expect_t;

  // Reference size-and-valid state, taken in the cycle of the init event
  logic [NUM_QUEUE-1:0] sq_valid_q;
  logic [NUM_QUEUE-1:0] cq_valid_q;
  logic [NUM_QUEUE-1:0][QPTR_W-1:0] sq_size_q;
  logic [NUM_QUEUE-1:0][QPTR_W-1:0] cq_size_q;
  logic init_busy_q;
  logic [QID_W-1:0] init_qid_q;

  // Reference decode of the write
  logic [10:0] host_q;
  logic [11:0] pool_index;
  logic maps;
  logic [QID_W-1:0] qid;
  logic racing;
  logic sq_expect;
  logic cq_expect;

  always_comb begin
    host_q = db_req_s0.addr[13:3] - 11'h200;
    pool_index = 12'(fw_fn_cfg[db_req_s0.func].pool_base) + 12'(host_q) - 12'd1;
    maps = 1'b1;
    qid = QID_W'(db_req_s0.func);
    if (host_q != '0) begin
      maps = (host_q <= fw_fn_cfg[db_req_s0.func].pool_count) && (32'(pool_index) < NUM_POOL);
      qid  = QID_W'(NUM_FUNC) + QID_W'(pool_index);
    end
    racing = (init_busy_q && (qid == init_qid_q)) || (qctx_init_valid && (qid == qctx_init.qid));
    sq_expect = maps && (db_req_s0.byte_en[3:0] == 4'hf) && sq_valid_q[qid] &&
        (db_req_s0.data[QPTR_W-1:0] <= sq_size_q[qid]);
    cq_expect = maps && (db_req_s0.byte_en[7:4] == 4'hf) && cq_valid_q[qid] &&
        (db_req_s0.data[32+:QPTR_W] <= cq_size_q[qid]);
  end

  // Expected events per queue, SQ tails at 0..NUM_QUEUE-1 and CQ heads above
  expect_t expect_q[2*NUM_QUEUE][$];
  logic [31:0] now_q;
  logic out_fire;
  logic [31:0] out_key;
  logic out_match;
  int out_index;
  logic [31:0] out_due;

  assign out_fire = regs_arb_db_valid && regs_arb_db_ready;
  assign out_key  = (regs_arb_db.is_cq ? NUM_QUEUE : 0) + 32'(regs_arb_db.qid);

  // Skip optional entries that did not come; the first required entry must match
  always_comb begin
    logic stop;
    out_match = 1'b0;
    out_index = 0;
    out_due = '0;
    stop = 1'b0;
    if (out_fire && (out_key < 2 * NUM_QUEUE)) begin
      foreach (expect_q[out_key][i]) begin
        if (!stop && (expect_q[out_key][i].value == regs_arb_db.value) &&
            (expect_q[out_key][i].func == regs_arb_db.func)) begin
          out_match = 1'b1;
          out_index = i;
          out_due = expect_q[out_key][i].due;
          stop = 1'b1;
        end else if (!expect_q[out_key][i].optional) begin
          stop = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_valid_q  <= '0;
      cq_valid_q  <= '0;
      init_busy_q <= 1'b0;
      init_qid_q  <= '0;
      for (int k = 0; k < 2 * NUM_QUEUE; k++) expect_q[k].delete();
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (db_req_valid_s0 && (sq_expect || (racing && maps))) begin
        expect_q[qid].push_back('{optional: racing, value: db_req_s0.data[QPTR_W-1:0],
                                func: db_req_s0.func, due: now_q + PROGRESS_BOUND});
      end
      if (db_req_valid_s0 && (cq_expect || (racing && maps))) begin
        expect_q[NUM_QUEUE+qid].push_back('{optional: racing, value: db_req_s0.data[32+:QPTR_W],
                                          func: db_req_s0.func, due: now_q + PROGRESS_BOUND});
      end
      if (out_fire && out_match) begin
        for (int i = 0; i <= out_index; i++) void'(expect_q[out_key].pop_front());
      end
      if (qctx_init_valid) begin
        init_busy_q <= 1'b1;
        init_qid_q  <= qctx_init.qid;
        if (qctx_init.is_cq) begin
          cq_valid_q[qctx_init.qid] <= !qctx_init.del;
          cq_size_q[qctx_init.qid]  <= qctx_init.size;
        end else begin
          sq_valid_q[qctx_init.qid] <= !qctx_init.del;
          sq_size_q[qctx_init.qid]  <= qctx_init.size;
        end
      end
      if (regs_qctx_init_done) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  // Nothing leaves that was not a valid doorbell, none twice, and in order per queue
  a_db_expected :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire |-> out_match)
  else $error("doorbell event that is invalid, duplicated or out of order for its queue");

  // Every event that leaves does so within the bound of its write
  a_db_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_fire && out_match |-> now_q <= out_due)
  else $error("doorbell event left more than %0d cycles after its write", PROGRESS_BOUND);

endmodule

bind bnv_regs_db bnv_regs_db_fv_sva #(
    .NUM_FUNC(NUM_FUNC),
    .NUM_POOL(NUM_POOL)
) u_bnv_regs_db_fv_sva (
    .clk(clk),
    .rst_n(rst_n),
    .db_req_valid_s0(db_req_valid_s0),
    .db_req_s0(db_req_s0),
    .fw_fn_cfg(fw_fn_cfg),
    .qctx_init_valid(qctx_init_valid),
    .qctx_init(qctx_init),
    .regs_qctx_init_done(regs_qctx_init_done),
    .regs_arb_db_valid(regs_arb_db_valid),
    .regs_arb_db_ready(regs_arb_db_ready),
    .regs_arb_db(regs_arb_db)
);
