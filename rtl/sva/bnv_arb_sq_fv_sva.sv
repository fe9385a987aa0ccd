// Inputs of the arbiter's SQ pipeline that the formal ring harness takes as assumptions
module bnv_arb_sq_fv_sva
  import bnv_pkg::*;
  import bnv_arb_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_POOL = bnv_pkg::FULL_NUM_POOL
) (
    input logic clk,
    input logic rst_n,
    input logic op_valid,
    input arb_op_t op
);

  localparam int unsigned NUM_QUEUE = NUM_FUNC + NUM_POOL;

  logic sq_kind;
  assign sq_kind = (op.kind == OP_GRANT) || (op.kind == OP_RELIST) || (op.kind == OP_DONE) ||
      (op.kind == OP_DB_SQ) || (op.kind == OP_SQ_CREATE) || (op.kind == OP_SQ_DELETE);

  // Every operation on an SQ names one that exists
  a_op_sqid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   op_valid && sq_kind |-> 32'(op.sqid) < NUM_QUEUE)
  else $error("SQ operation names SQ %0d past the pool", op.sqid);

  // A grant carries a budget of one to eight SQEs
  a_grant_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
                   op_valid && (op.kind == OP_GRANT) |->
                   (op.budget != '0) && (32'(op.budget) <= MAX_GRANT))
  else $error("grant operation with budget %0d", op.budget);

endmodule

bind bnv_arb_sq bnv_arb_sq_fv_sva #(
    .NUM_FUNC(NUM_FUNC),
    .NUM_POOL(NUM_POOL)
) u_bnv_arb_sq_fv_sva (
    .clk(clk),
    .rst_n(rst_n),
    .op_valid(op_valid),
    .op(op)
);
