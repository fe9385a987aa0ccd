// Checker for the queue context store
module bnv_qctx_sva
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_POOL = bnv_pkg::FULL_NUM_POOL
) (
    input logic clk,
    input logic rst_n,
    input logic life_qctx_req_ready,
    input logic qctx_life_done_valid,
    input logic track_qctx_cmd_ready,
    input logic qctx_track_rsp_valid,
    input logic qctx_track_rsp_ready,
    input qcmd_rsp_t qctx_track_rsp,
    input logic qctx_init_valid,
    // Only the queue number and function of an init event are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input q_init_t qctx_init,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic regs_qctx_init_done,
    input logic arb_qctx_init_done,
    input logic fetch_qctx_init_done,
    input logic cpl_qctx_init_done,
    input logic qctx_track_sqabort_valid,
    input logic [QID_W-1:0] qctx_track_sqabort_sqid,
    input logic track_qctx_sqabort_done_valid
);

  logic reset_seen;

  bnv_sva_reset u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen)
  );

  localparam int unsigned NUM_Q = NUM_FUNC + NUM_POOL;

  logic [3:0] open_q;
  logic [3:0] done_now;
  logic sqabort_open_q;

  assign done_now = {
    cpl_qctx_init_done, fetch_qctx_init_done, arb_qctx_init_done, regs_qctx_init_done
  };

  // Outstanding acknowledgements per owner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      sqabort_open_q <= 1'b0;
    end else begin
      if (qctx_init_valid) begin
        open_q <= '1;
      end else begin
        open_q <= open_q & ~done_now;
      end
      if (qctx_track_sqabort_valid) begin
        sqabort_open_q <= 1'b1;
      end else if (track_qctx_sqabort_done_valid) begin
        sqabort_open_q <= 1'b0;
      end
    end
  end

  // Next init only after every owner acknowledged the last one
  a_init_after_all_done :
  assert property (@(posedge clk) disable iff (!rst_n) qctx_init_valid |-> (open_q == '0));

  a_done_only_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) (done_now & ~open_q) == '0);

  a_init_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) qctx_init_valid |=> !qctx_init_valid);

  a_init_qid_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   qctx_init_valid |-> (32'(qctx_init.qid) < NUM_Q));

  a_init_admin_is_own :
  assert property (@(posedge clk) disable iff (!rst_n)
                   qctx_init_valid && (32'(qctx_init.qid) < NUM_FUNC) |->
                   (qctx_init.qid == QID_W'(qctx_init.func)));

  // SQ abort only after the delete was acknowledged, one at a time
  a_sqabort_after_dones :
  assert property (@(posedge clk) disable iff (!rst_n)
                   qctx_track_sqabort_valid |-> (open_q == '0) && !sqabort_open_q);

  a_sqabort_pool_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
                   qctx_track_sqabort_valid |-> (32'(qctx_track_sqabort_sqid) >= NUM_FUNC) &&
                   (32'(qctx_track_sqabort_sqid) < NUM_Q));

  // Response handshake
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   qctx_track_rsp_valid && !qctx_track_rsp_ready |=>
                   qctx_track_rsp_valid && $stable(
      qctx_track_rsp
  ));

  a_rsp_no_open_work :
  assert property (@(posedge clk) disable iff (!rst_n)
                   qctx_track_rsp_valid |-> (open_q == '0) && !sqabort_open_q);

  // One request at a time
  a_one_taker :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(life_qctx_req_ready && track_qctx_cmd_ready));

  a_no_take_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (qctx_track_rsp_valid || (open_q != '0) || sqabort_open_q) |->
                   !life_qctx_req_ready && !track_qctx_cmd_ready);

  a_life_done_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
                   qctx_life_done_valid |-> !qctx_track_rsp_valid && (open_q == '0));

  // Ready is low in reset
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |->
                   !life_qctx_req_ready && !track_qctx_cmd_ready);

endmodule

bind bnv_qctx bnv_qctx_sva #(
    .NUM_FUNC(NUM_FUNC),
    .NUM_POOL(NUM_POOL)
) u_bnv_qctx_sva (
    .clk(clk),
    .rst_n(rst_n),
    .life_qctx_req_ready(life_qctx_req_ready),
    .qctx_life_done_valid(qctx_life_done_valid),
    .track_qctx_cmd_ready(track_qctx_cmd_ready),
    .qctx_track_rsp_valid(qctx_track_rsp_valid),
    .qctx_track_rsp_ready(qctx_track_rsp_ready),
    .qctx_track_rsp(qctx_track_rsp),
    .qctx_init_valid(qctx_init_valid),
    .qctx_init(qctx_init),
    .regs_qctx_init_done(regs_qctx_init_done),
    .arb_qctx_init_done(arb_qctx_init_done),
    .fetch_qctx_init_done(fetch_qctx_init_done),
    .cpl_qctx_init_done(cpl_qctx_init_done),
    .qctx_track_sqabort_valid(qctx_track_sqabort_valid),
    .qctx_track_sqabort_sqid(qctx_track_sqabort_sqid),
    .track_qctx_sqabort_done_valid(track_qctx_sqabort_done_valid)
);
