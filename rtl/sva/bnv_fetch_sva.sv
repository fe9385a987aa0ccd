// Assertions for the SQ fetch engine
module bnv_fetch_sva
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_POOL = bnv_pkg::FULL_NUM_POOL,
    localparam int unsigned NUM_QUEUE = NUM_FUNC + NUM_POOL,
    localparam int unsigned QADDR_W = $clog2(NUM_QUEUE),
    localparam int unsigned NUM_SLOT = FETCH_TAG_NUM,
    localparam int unsigned SLOT_W = $clog2(NUM_SLOT),
    localparam int unsigned BUSY_MAX = NUM_SLOT + 6
) (
    input logic clk,
    input logic rst_n,
    input logic arb_fetch_grant_valid,
    input logic arb_fetch_grant_ready,
    input grant_t arb_fetch_grant,
    input logic fetch_arb_done_valid,
    input logic fetch_arb_done_ready,
    input fetch_done_t fetch_arb_done,
    input logic fetch_atc_req_valid,
    input logic fetch_atc_req_ready,
    input atc_req_t fetch_atc_req,
    input logic fetch_tx_valid,
    input logic fetch_tx_ready,
    input tx_hdr_t fetch_tx_hdr,
    input logic fetch_track_sqe_valid,
    input logic fetch_track_sqe_ready,
    input sqe_msg_t fetch_track_sqe,
    input logic fetch_track_express_valid,
    input logic fetch_track_express_ready,
    input sqe_msg_t fetch_track_express,
    input logic cpl_fetch_sqhd_valid,
    input logic [QID_W-1:0] cpl_fetch_sqhd_qid,
    input logic [QPTR_W-1:0] fetch_cpl_sqhd,
    input logic alloc_en,
    input logic [SLOT_W-1:0] alloc_slot,
    input logic alloc_slot_free,
    input logic tx_fire,
    input logic tx_slot_issue,
    input logic x_wr_en,
    input logic x_slot_read,
    input logic rsp_issue,
    input logic [SLOT_W:0] iq_count,
    input logic rel_finish_valid,
    input logic [SLOT_W-1:0] rel_finish_slot,
    input logic [QID_W-1:0] rel_finish_sqid,
    input logic [FUNC_W-1:0] rel_finish_func,
    input logic [FUNC_W-1:0] rel_finish_slot_func,
    input logic [NUM_FUNC-1:0][SLOT_W:0] fn_busy_count,
    input logic sqe_push,
    input logic sqe_push_ready,
    input logic express_push,
    input logic express_push_ready,
    input logic done_push,
    input logic done_push_ready,
    input logic sqhd_wr_en,
    input logic [QADDR_W-1:0] sqhd_wr_addr,
    input logic [QPTR_W-1:0] sqhd_wr_data
);

  // Handshakes
  a_grant_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_fetch_grant_valid && !arb_fetch_grant_ready |=> arb_fetch_grant_valid &&
      $stable(
      arb_fetch_grant
  ));
  a_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_arb_done_valid && !fetch_arb_done_ready |=> fetch_arb_done_valid &&
      $stable(
      fetch_arb_done
  ));
  a_atc_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_atc_req_valid && !fetch_atc_req_ready |=> fetch_atc_req_valid &&
      $stable(
      fetch_atc_req
  ));
  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_tx_valid && !fetch_tx_ready |=> fetch_tx_valid && $stable(
      fetch_tx_hdr
  ));
  a_sqe_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_track_sqe_valid && !fetch_track_sqe_ready |=> fetch_track_sqe_valid &&
      $stable(
      fetch_track_sqe
  ));
  a_express_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_track_express_valid && !fetch_track_express_ready |=> fetch_track_express_valid &&
      $stable(
      fetch_track_express
  ));

  // The express stream carries only express SQEs, and the tracker takes one SQE per cycle
  a_express_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_track_express_valid |-> fetch_track_express.express);
  a_one_sqe_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(fetch_track_sqe_valid && fetch_track_sqe_ready && fetch_track_express_valid &&
      fetch_track_express_ready));

  // Slots and tags
  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_en |-> alloc_slot_free);
  a_mrd_from_issue :
  assert property (@(posedge clk) disable iff (!rst_n) tx_fire |-> tx_slot_issue);
  a_data_into_read :
  assert property (@(posedge clk) disable iff (!rst_n) x_wr_en |-> x_slot_read);
  a_issue_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_issue |-> (iq_count < (SLOT_W + 1)'(NUM_SLOT)));

  // FIFOs
  a_sqe_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) sqe_push |-> sqe_push_ready);
  a_express_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) express_push |-> express_push_ready);
  a_done_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> done_push_ready);

  // SQHD read one cycle after the request, same-cycle writes included
  logic [QPTR_W-1:0] sqhd_shadow_q[NUM_QUEUE];
  logic sqhd_check_q;
  logic [QPTR_W-1:0] sqhd_expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUE; q++) begin
        sqhd_shadow_q[q] <= '0;
      end
      sqhd_check_q  <= 1'b0;
      sqhd_expect_q <= '0;
    end else begin
      if (sqhd_wr_en) begin
        sqhd_shadow_q[sqhd_wr_addr] <= sqhd_wr_data;
      end
      sqhd_check_q <= cpl_fetch_sqhd_valid;
      if (cpl_fetch_sqhd_valid) begin
        sqhd_expect_q <= (sqhd_wr_en && (sqhd_wr_addr == cpl_fetch_sqhd_qid[QADDR_W-1:0])) ?
            sqhd_wr_data : sqhd_shadow_q[cpl_fetch_sqhd_qid[QADDR_W-1:0]];
      end
    end
  end

  a_sqhd_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    sqhd_check_q |-> (fetch_cpl_sqhd == sqhd_expect_q));

  // Slots of one SQ leave in issue order
  logic [7:0] alloc_count_q[NUM_QUEUE];
  logic [7:0] release_count_q[NUM_QUEUE];
  logic [7:0] slot_order_q[NUM_SLOT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QUEUE; q++) begin
        alloc_count_q[q]   <= '0;
        release_count_q[q] <= '0;
      end
      for (int s = 0; s < NUM_SLOT; s++) begin
        slot_order_q[s] <= '0;
      end
    end else begin
      if (alloc_en) begin
        slot_order_q[alloc_slot] <= alloc_count_q[arb_fetch_grant.sqid[QADDR_W-1:0]];
        alloc_count_q[arb_fetch_grant.sqid[QADDR_W-1:0]] <=
            alloc_count_q[arb_fetch_grant.sqid[QADDR_W-1:0]] + 1'b1;
      end
      if (rel_finish_valid) begin
        release_count_q[rel_finish_sqid[QADDR_W-1:0]] <=
            release_count_q[rel_finish_sqid[QADDR_W-1:0]] + 1'b1;
      end
    end
  end

  a_release_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    rel_finish_valid |->
      (slot_order_q[rel_finish_slot] == release_count_q[rel_finish_sqid[QADDR_W-1:0]]));

  // The release engine's copy of the slot's function matches the slot table
  a_finish_func :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rel_finish_valid |-> rel_finish_func == rel_finish_slot_func);

  // A slot is freed once its last SQE is read out of the buffer, but it leaves the busy count
  // only one cycle after the tracker takes that SQE. Up to three normal and two express SQEs
  // and the leave register can each still count a freed slot, so one function that holds every
  // slot may count six more. An unmatched decrement wraps far past this bound.
  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_busy
    a_busy_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) fn_busy_count[f] <= BUSY_MAX)
    else $error("fetch busy count of function %0d is %0d", f, fn_busy_count[f]);
  end

endmodule

bind bnv_fetch bnv_fetch_sva #(
    .NUM_FUNC(NUM_FUNC),
    .NUM_POOL(NUM_POOL)
) u_bnv_fetch_sva (
    .clk(clk),
    .rst_n(rst_n),
    .arb_fetch_grant_valid(arb_fetch_grant_valid),
    .arb_fetch_grant_ready(arb_fetch_grant_ready),
    .arb_fetch_grant(arb_fetch_grant),
    .fetch_arb_done_valid(fetch_arb_done_valid),
    .fetch_arb_done_ready(fetch_arb_done_ready),
    .fetch_arb_done(fetch_arb_done),
    .fetch_atc_req_valid(fetch_atc_req_valid),
    .fetch_atc_req_ready(fetch_atc_req_ready),
    .fetch_atc_req(fetch_atc_req),
    .fetch_tx_valid(fetch_tx_valid),
    .fetch_tx_ready(fetch_tx_ready),
    .fetch_tx_hdr(fetch_tx_hdr),
    .fetch_track_sqe_valid(fetch_track_sqe_valid),
    .fetch_track_sqe_ready(fetch_track_sqe_ready),
    .fetch_track_sqe(fetch_track_sqe),
    .fetch_track_express_valid(fetch_track_express_valid),
    .fetch_track_express_ready(fetch_track_express_ready),
    .fetch_track_express(fetch_track_express),
    .cpl_fetch_sqhd_valid(cpl_fetch_sqhd_valid),
    .cpl_fetch_sqhd_qid(cpl_fetch_sqhd_qid),
    .fetch_cpl_sqhd(fetch_cpl_sqhd),
    .alloc_en(alloc_en),
    .alloc_slot(alloc_slot),
    .alloc_slot_free(slot_state_q[alloc_slot] == SLOT_FREE),
    .tx_fire(tx_fire),
    .tx_slot_issue(slot_state_q[tx_slot_q] == SLOT_ISSUE),
    .x_wr_en(x_wr_en),
    .x_slot_read(slot_state_q[x_cur_slot] == SLOT_READ),
    .rsp_issue(rsp_issue),
    .iq_count(iq_count_q),
    .rel_finish_valid(rel_finish_valid),
    .rel_finish_slot(rel_finish_slot),
    .rel_finish_sqid(slot_sqid_q[rel_finish_slot]),
    .rel_finish_func(rel_finish_func),
    .rel_finish_slot_func(slot_func_q[rel_finish_slot]),
    .fn_busy_count(fn_busy_count_q),
    .sqe_push(u_rel.normal_push),
    .sqe_push_ready(u_rel.sqe_push_ready),
    .express_push(u_rel.rd_pending_q && u_rel.meta_q.lane_express),
    .express_push_ready(u_rel.express_push_ready),
    .done_push(u_rel.done_push),
    .done_push_ready(u_rel.done_push_ready),
    .sqhd_wr_en(sqhd_wr_en),
    .sqhd_wr_addr(sqhd_wr_addr),
    .sqhd_wr_data(sqhd_wr_data)
);
