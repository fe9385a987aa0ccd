// CQ room seen from the host, which the formal ring harness of the completion engine assumes
module bnv_top_ring_fv_sva
  import bnv_pkg::*;
  import bnv_arb_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_POOL = bnv_pkg::FULL_NUM_POOL
) (
    input logic clk,
    input logic rst_n,
    input logic track_cpl_cqe_valid,
    input logic track_cpl_cqe_ready,
    input cqe_req_t track_cpl_cqe,
    input logic qctx_init_valid,
    input q_init_t qctx_init,
    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,
    input logic arb_c_valid,
    input arb_op_t arb_c_op,
    input logic arb_baddb_valid
);

  localparam int unsigned NUM_QUEUE = NUM_FUNC + NUM_POOL;
  localparam int unsigned QIDX_W = $clog2(NUM_QUEUE);

  // Per CQ: CQEs the completion engine found live less the slots the host freed with accepted
  // head doorbells. A host may free slots whose CQEs are still on their way, so the count is
  // signed.
  int fill_q[NUM_QUEUE];
  logic [NUM_QUEUE-1:0][QPTR_W-1:0] head_q;
  logic [NUM_QUEUE-1:0][QPTR_W-1:0] size_q;

  // The unit decides liveness one cycle after it takes the completion
  logic taken_q;
  cqe_req_t taken_req_q;
  logic taken_live;
  logic [QIDX_W-1:0] taken_cq;
  logic head_fire;
  logic [QIDX_W-1:0] head_cq;
  logic [QPTR_W:0] freed;

  assign taken_live = (taken_req_q.gen == life_fn_gen[taken_req_q.func]);
  assign taken_cq = QIDX_W'(taken_req_q.cqid);
  assign head_fire = arb_c_valid && (arb_c_op.kind == OP_DB_CQ) && !arb_baddb_valid;
  assign head_cq = QIDX_W'(arb_c_op.cqid);
  assign freed = ring_dist(arb_c_op.value, head_q[head_cq], size_q[head_cq]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
    end else begin
      taken_q <= track_cpl_cqe_valid && track_cpl_cqe_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (track_cpl_cqe_valid && track_cpl_cqe_ready) begin
      taken_req_q <= track_cpl_cqe;
    end
    if (head_fire) begin
      fill_q[head_cq] <= fill_q[head_cq] - int'(freed);
      head_q[head_cq] <= arb_c_op.value;
    end
    if (taken_q && taken_live) begin
      fill_q[taken_cq] <= fill_q[taken_cq] + 1 - ((head_fire && (head_cq == taken_cq)) ?
          int'(freed) : 0);
    end
    if (qctx_init_valid && qctx_init.is_cq) begin
      fill_q[QIDX_W'(qctx_init.qid)] <= 0;
      head_q[QIDX_W'(qctx_init.qid)] <= '0;
      size_q[QIDX_W'(qctx_init.qid)] <= qctx_init.size;
    end
  end

  // A completion found live has a free slot in its CQ
  a_cqe_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   taken_q && taken_live |-> fill_q[taken_cq] < int'(size_q[taken_cq]))
  else $error("live CQE for CQ %0d, which holds %0d of %0d", taken_cq, fill_q[taken_cq],
              size_q[taken_cq]);

endmodule

bind bnv_top bnv_top_ring_fv_sva #(
    .NUM_FUNC(NUM_FUNC),
    .NUM_POOL(NUM_POOL)
) u_bnv_top_ring_fv_sva (
    .clk(clk),
    .rst_n(rst_sync_n),
    .track_cpl_cqe_valid(track_cpl_cqe_valid),
    .track_cpl_cqe_ready(track_cpl_cqe_ready),
    .track_cpl_cqe(track_cpl_cqe),
    .qctx_init_valid(qctx_init_valid),
    .qctx_init(qctx_init),
    .life_fn_gen(life_fn_gen),
    .arb_c_valid(u_arb.u_sq.c_valid),
    .arb_c_op(u_arb.u_sq.c_op),
    .arb_baddb_valid(u_arb.u_sq.baddb_valid)
);
