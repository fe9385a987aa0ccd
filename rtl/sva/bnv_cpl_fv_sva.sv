// Ring rules of the completion engine, checked against its own shadow of every CQ
module bnv_cpl_fv_sva
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_POOL = bnv_pkg::FULL_NUM_POOL,
    parameter int unsigned NUM_TAG  = bnv_pkg::FULL_NUM_TAG
) (
    input logic clk,
    input logic rst_n,
    input logic track_cpl_cqe_valid,
    input logic track_cpl_cqe_ready,
    input cqe_req_t track_cpl_cqe,
    input logic qctx_init_valid,
    input q_init_t qctx_init,
    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,
    input logic cpl_tx_valid,
    input logic cpl_tx_ready,
    input tx_hdr_t cpl_tx_hdr,
    input logic [TLP_W-1:0] cpl_tx_data,
    input logic out_is_cqe,
    input logic [TAG_W-1:0] out_tag,
    input logic cpl_track_free_valid,
    input logic [TAG_W-1:0] cpl_track_free_tag,
    input logic cpl_atc_req_valid,
    input logic cpl_atc_req_ready,
    input atc_req_t cpl_atc_req,
    input logic atc_cpl_rsp_valid,
    input atc_rsp_t atc_cpl_rsp
);

  localparam int unsigned NUM_QUEUE = NUM_FUNC + NUM_POOL;
  localparam int unsigned QIDX_W = $clog2(NUM_QUEUE);
  localparam int unsigned TIDX_W = $clog2(NUM_TAG);
  localparam int unsigned PHASE_BIT = 112;

  // Shadow per CQ, written by init events and by every live completion taken
  logic [NUM_QUEUE-1:0][QPTR_W-1:0] shadow_tail_q;
  logic [NUM_QUEUE-1:0] shadow_phase_q;
  logic [NUM_QUEUE-1:0][QPTR_W-1:0] shadow_size_q;
  logic [NUM_QUEUE-1:0][ADDR_W-13:0] shadow_page_q;

  // What each tag must carry when its CQE is written
  logic [NUM_TAG-1:0] tag_use_q;
  logic [NUM_TAG-1:0] tag_live_q;
  logic [NUM_TAG-1:0] tag_written_q;
  logic [NUM_TAG-1:0][QIDX_W-1:0] tag_cq_q;
  logic [NUM_TAG-1:0][QPTR_W-1:0] tag_tail_q;
  logic [NUM_TAG-1:0] tag_phase_q;
  logic [NUM_TAG-1:0][FUNC_W-1:0] tag_func_q;
  logic [NUM_TAG-1:0][GEN_W-1:0] tag_gen_q;

  // The unit decides liveness one cycle after it takes the completion
  logic taken_q;
  cqe_req_t taken_req_q;
  logic taken_live;
  logic [QIDX_W-1:0] taken_cq;
  logic [TIDX_W-1:0] taken_tag;

  assign taken_live = (taken_req_q.gen == life_fn_gen[taken_req_q.func]);
  assign taken_cq   = QIDX_W'(taken_req_q.cqid);
  assign taken_tag  = TIDX_W'(taken_req_q.tag);

  // CQE leaving on the transmit port
  logic cqe_fire;
  logic [TIDX_W-1:0] cqe_tag;
  logic [QIDX_W-1:0] cqe_cq;
  logic [QPTR_W-1:0] cqe_tail;
  logic [ADDR_W-1:0] cqe_addr_expect;

  assign cqe_fire = cpl_tx_valid && cpl_tx_ready && out_is_cqe;
  assign cqe_tag = TIDX_W'(out_tag);
  assign cqe_cq = tag_cq_q[cqe_tag];
  assign cqe_tail = tag_tail_q[cqe_tag];
  assign cqe_addr_expect = {
    shadow_page_q[cqe_cq] + (ADDR_W - 12)'(cqe_tail[QPTR_W-1:8]), cqe_tail[7:0], 4'h0
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
      tag_use_q <= '0;
      tag_live_q <= '0;
      tag_written_q <= '0;
    end else begin
      taken_q <= track_cpl_cqe_valid && track_cpl_cqe_ready;
      if (track_cpl_cqe_valid && track_cpl_cqe_ready) begin
        tag_use_q[TIDX_W'(track_cpl_cqe.tag)] <= 1'b1;
        tag_live_q[TIDX_W'(track_cpl_cqe.tag)] <= 1'b0;
        tag_written_q[TIDX_W'(track_cpl_cqe.tag)] <= 1'b0;
      end
      if (taken_q) begin
        tag_live_q[taken_tag] <= taken_live;
      end
      if (cqe_fire) begin
        tag_written_q[cqe_tag] <= 1'b1;
      end
      if (cpl_track_free_valid) begin
        tag_use_q[TIDX_W'(cpl_track_free_tag)] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (track_cpl_cqe_valid && track_cpl_cqe_ready) begin
      taken_req_q <= track_cpl_cqe;
      tag_func_q[TIDX_W'(track_cpl_cqe.tag)] <= track_cpl_cqe.func;
      tag_gen_q[TIDX_W'(track_cpl_cqe.tag)] <= track_cpl_cqe.gen;
    end
    if (qctx_init_valid && qctx_init.is_cq && !qctx_init.del) begin
      shadow_tail_q[QIDX_W'(qctx_init.qid)]  <= '0;
      shadow_phase_q[QIDX_W'(qctx_init.qid)] <= 1'b1;
      shadow_size_q[QIDX_W'(qctx_init.qid)]  <= qctx_init.size;
      shadow_page_q[QIDX_W'(qctx_init.qid)]  <= qctx_init.base[ADDR_W-1:12];
    end
    if (taken_q && taken_live) begin
      tag_cq_q[taken_tag] <= taken_cq;
      tag_tail_q[taken_tag] <= shadow_tail_q[taken_cq];
      tag_phase_q[taken_tag] <= shadow_phase_q[taken_cq];
      if (shadow_tail_q[taken_cq] == shadow_size_q[taken_cq]) begin
        shadow_tail_q[taken_cq]  <= '0;
        shadow_phase_q[taken_cq] <= !shadow_phase_q[taken_cq];
      end else begin
        shadow_tail_q[taken_cq] <= shadow_tail_q[taken_cq] + 1'b1;
      end
    end
  end

  // Completions and CQ init events name a CQ and a function that exist
  a_cqe_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
                   track_cpl_cqe_valid |-> (32'(track_cpl_cqe.cqid) < NUM_QUEUE) &&
                   (32'(track_cpl_cqe.func) < NUM_FUNC))
  else $error("completion for CQ %0d of function %0d", track_cpl_cqe.cqid, track_cpl_cqe.func);

  a_init_cq_id :
  assert property (@(posedge clk) disable iff (!rst_n)
                   qctx_init_valid && qctx_init.is_cq |-> 32'(qctx_init.qid) < NUM_QUEUE)
  else $error("CQ init event for CQ %0d", qctx_init.qid);

  // Only a live completion is written, and only once
  a_cqe_live_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cqe_fire |-> tag_use_q[cqe_tag] && tag_live_q[cqe_tag] &&
                   !tag_written_q[cqe_tag])
  else $error("CQE written for a tag that is stale, free or already written");

  // The tail steps by one per CQE and wraps to 0 after the last entry
  a_cqe_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cqe_fire |-> (cpl_tx_hdr.addr[11:0] == cqe_addr_expect[11:0]) &&
                   (cpl_tx_hdr.at || (cpl_tx_hdr.addr == cqe_addr_expect)))
  else $error("CQE written at the wrong slot");

  // The phase flips exactly at the wrap
  a_cqe_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cqe_fire |-> cpl_tx_data[PHASE_BIT] == tag_phase_q[cqe_tag])
  else $error("CQE written with the wrong phase");

  // One CQ page translation in flight per function, answered by id
  logic [NUM_FUNC-1:0] page_wait_q;
  logic [TIDX_W-1:0] free_tag;

  assign free_tag = TIDX_W'(cpl_track_free_tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_wait_q <= '0;
    end else begin
      if (atc_cpl_rsp_valid && (32'(atc_cpl_rsp.id) < NUM_FUNC)) begin
        page_wait_q[atc_cpl_rsp.id] <= 1'b0;
      end
      if (cpl_atc_req_valid && cpl_atc_req_ready) begin
        page_wait_q[cpl_atc_req.id] <= 1'b1;
      end
    end
  end

  a_page_request_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_atc_req_valid && cpl_atc_req_ready |->
                   (32'(cpl_atc_req.id) < NUM_FUNC) && !page_wait_q[cpl_atc_req.id])
  else $error("second CQ page translation of one function in flight");

  // A tag returns once, after its CQE was written or once its function has moved on
  a_free_after_cqe :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_track_free_valid |-> tag_written_q[free_tag] ||
                   (cqe_fire && (cqe_tag == free_tag)) ||
                   (tag_gen_q[free_tag] != life_fn_gen[tag_func_q[free_tag]]))
  else $error("live tag freed before its CQE was written");

  a_free_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_track_free_valid |-> tag_use_q[TIDX_W'(cpl_track_free_tag)] &&
                   !(taken_q && (taken_tag == TIDX_W'(cpl_track_free_tag))))
  else $error("tag freed that the completion engine does not hold");

endmodule

bind bnv_cpl bnv_cpl_fv_sva #(
    .NUM_FUNC(NUM_FUNC),
    .NUM_POOL(NUM_POOL),
    .NUM_TAG (NUM_TAG)
) u_bnv_cpl_fv_sva (
    .clk(clk),
    .rst_n(rst_n),
    .track_cpl_cqe_valid(track_cpl_cqe_valid),
    .track_cpl_cqe_ready(track_cpl_cqe_ready),
    .track_cpl_cqe(track_cpl_cqe),
    .qctx_init_valid(qctx_init_valid),
    .qctx_init(qctx_init),
    .life_fn_gen(life_fn_gen),
    .cpl_tx_valid(cpl_tx_valid),
    .cpl_tx_ready(cpl_tx_ready),
    .cpl_tx_hdr(cpl_tx_hdr),
    .cpl_tx_data(cpl_tx_data),
    .out_is_cqe(out_q.is_cqe),
    .out_tag(out_q.tag),
    .cpl_track_free_valid(cpl_track_free_valid),
    .cpl_track_free_tag(cpl_track_free_tag),
    .cpl_atc_req_valid(cpl_atc_req_valid),
    .cpl_atc_req_ready(cpl_atc_req_ready),
    .cpl_atc_req(cpl_atc_req),
    .atc_cpl_rsp_valid(atc_cpl_rsp_valid),
    .atc_cpl_rsp(atc_cpl_rsp)
);
