// Checker for the doorbell pipeline
module bnv_regs_db_sva
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_POOL = bnv_pkg::FULL_NUM_POOL
) (
    input logic clk,
    input logic rst_n,
    input logic regs_arb_db_valid,
    input logic regs_arb_db_ready,
    input db_event_t regs_arb_db,
    input logic regs_fw_baddb_valid,
    input logic qctx_init_valid,
    input logic init_pending_q,
    input logic regs_qctx_init_done,
    input logic good_valid_s2,
    input logic db_push_ready,
    input logic bad_valid_s2,
    input logic bad_push_ready
);

  logic reset_seen;

  bnv_sva_reset u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen)
  );

  localparam int unsigned NUM_QUEUE = NUM_FUNC + NUM_POOL;

  // Arbiter handshake
  a_db_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_arb_db_valid && !regs_arb_db_ready |=>
                   regs_arb_db_valid && $stable(
      regs_arb_db
  ));

  a_db_queue_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_arb_db_valid |-> (32'(regs_arb_db.qid) < NUM_QUEUE));

  // A push into a full FIFO would lose a doorbell
  a_db_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) good_valid_s2 |-> db_push_ready);

  a_bad_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) bad_valid_s2 |-> bad_push_ready);

  // One init event at a time, each answered once
  a_init_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) qctx_init_valid |-> !init_pending_q);

  a_init_done_single :
  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_qctx_init_done |=> !regs_qctx_init_done);

  a_no_valid_in_reset :
  assert property (@(posedge clk)
                   !rst_n && reset_seen |->
                   !regs_arb_db_valid && !regs_fw_baddb_valid && !regs_qctx_init_done);

endmodule

bind bnv_regs_db bnv_regs_db_sva #(
    .NUM_FUNC(NUM_FUNC),
    .NUM_POOL(NUM_POOL)
) u_bnv_regs_db_sva (
    .clk(clk),
    .rst_n(rst_n),
    .regs_arb_db_valid(regs_arb_db_valid),
    .regs_arb_db_ready(regs_arb_db_ready),
    .regs_arb_db(regs_arb_db),
    .regs_fw_baddb_valid(regs_fw_baddb_valid),
    .qctx_init_valid(qctx_init_valid),
    .init_pending_q(init_pending_q),
    .regs_qctx_init_done(regs_qctx_init_done),
    .good_valid_s2(good_valid_s2),
    .db_push_ready(db_push_ready),
    .bad_valid_s2(bad_valid_s2),
    .bad_push_ready(bad_push_ready)
);
