// Bound checks for the PRP engine
module bnv_prp_sva
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    localparam int unsigned NUM_LIST_TAG = bnv_pkg::DATA_TAG_BASE - bnv_pkg::PRP_TAG_BASE,
    localparam int unsigned LIST_TAG_W = $clog2(NUM_LIST_TAG)
) (
    input logic clk,
    input logic rst_n,
    input logic prp_dma_seg_valid,
    input logic prp_dma_seg_ready,
    input prp_seg_t prp_dma_seg,
    input logic prp_atc_req_valid,
    input logic prp_atc_req_ready,
    input atc_req_t prp_atc_req,
    input logic prp_tx_valid,
    input logic prp_tx_ready,
    input tx_hdr_t prp_tx_hdr,
    input logic out_push_valid,
    input logic out_push_ready,
    input logic [NUM_FUNC-1:0] fn_bme,
    input logic fetch_tx_valid,
    input logic fetch_tx_ready,
    input tx_hdr_t fetch_tx_hdr,
    input logic fetch_tx_held,
    input logic [NUM_XCTX-1:0] walk_active,
    input logic [XCTX_W-1:0] tx_ctx,
    input logic [NUM_XCTX-1:0][2:0] fetch_state,
    input logic [NUM_XCTX-1:0][LIST_TAG_W-1:0] fetch_rd_tag,
    input logic [NUM_LIST_TAG-1:0][1:0] tag_state,
    input logic [NUM_LIST_TAG-1:0][XCTX_W-1:0] tag_ctx,
    input logic fetch_tx_fire,
    input logic [LIST_TAG_W-1:0] next_tag,
    input logic atc_prp_rsp_valid,
    input logic atc_prp_rsp_ok,
    input logic [ATC_REQ_ID_W-1:0] atc_prp_rsp_id,
    input logic rel_ctx_valid,
    input logic [XCTX_W-1:0] rel_ctx,
    input logic rel_tag_valid,
    input logic [LIST_TAG_W-1:0] rel_tag,
    input logic [NUM_XCTX-1:0] ctx_handoff,
    input logic [NUM_LIST_TAG-1:0] tag_handoff,
    input logic [NUM_LIST_TAG-1:0] tag_owed,
    input logic tx_prp_hdr_valid,
    input logic [NUM_XCTX-1:0] tx_wait,
    input logic walk_end,
    input logic [XCTX_W-1:0] walk_end_ctx
);

  localparam int unsigned FUNC_IDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam logic [2:0] FETCH_IDLE = 3'd0;
  localparam logic [2:0] FETCH_ATC = 3'd2;
  localparam logic [2:0] FETCH_READ = 3'd4;
  localparam logic [1:0] TAG_FREE = 2'd0;
  localparam logic [1:0] TAG_READ = 2'd1;
  localparam logic [1:0] TAG_ORPHAN = 2'd3;

  // Bus mastering and the hold state as the header register saw them when it was loaded
  logic [NUM_FUNC-1:0] bme_q;
  logic tx_held_q;
  logic load_held_q;

  always_ff @(posedge clk) begin
    bme_q <= fn_bme;
    tx_held_q <= prp_tx_valid && !prp_tx_ready;
    if (fetch_tx_valid && fetch_tx_ready) begin
      load_held_q <= fetch_tx_held;
    end
  end

  // Handshakes hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
    prp_dma_seg_valid && !prp_dma_seg_ready |=> prp_dma_seg_valid && $stable(
      prp_dma_seg
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    prp_atc_req_valid && !prp_atc_req_ready |=> prp_atc_req_valid && $stable(
      prp_atc_req
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
    prp_tx_valid && !prp_tx_ready |=> prp_tx_valid && $stable(
      prp_tx_hdr
  ));

  // A list read waits at TX only while its walk has a chunk open, so the transfer cannot end first
  assert property (@(posedge clk) disable iff (!rst_n) prp_tx_valid |-> walk_active[tx_ctx]);
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_tx_valid && !fetch_tx_ready |=> fetch_tx_valid && $stable(
      fetch_tx_hdr
  ));

  // Segments stay inside one granule and errors end the request
  assert property (@(posedge clk) disable iff (!rst_n)
    prp_dma_seg_valid && !prp_dma_seg.err |->
      (prp_dma_seg.len != '0) && ((13'(prp_dma_seg.addr[11:0]) + prp_dma_seg.len) <= 13'd4096));
  assert property (@(posedge clk) disable iff (!rst_n)
    prp_dma_seg_valid && prp_dma_seg.err |-> prp_dma_seg.last);

  // List reads use the PRP tag range, within one granule
  assert property (@(posedge clk) disable iff (!rst_n)
    prp_tx_valid |-> (prp_tx_hdr.kind == TX_MRD) && (prp_tx_hdr.tag >= 8'(PRP_TAG_BASE)) &&
      (prp_tx_hdr.tag < 8'(DATA_TAG_BASE)) &&
      ((13'(prp_tx_hdr.addr[11:0]) + 13'({prp_tx_hdr.len_dw, 2'b00})) <= 13'd4096));

  // A list read is chosen only with bus mastering on, unless it was offered before the clear
  assert property (@(posedge clk) disable iff (!rst_n)
    prp_tx_valid && !tx_held_q |-> bme_q[prp_tx_hdr.func[FUNC_IDX_W-1:0]] || load_held_q);

  // Tag ownership: a tag in use belongs to exactly the context whose read carries it
  for (genvar t = 0; t < NUM_LIST_TAG; t++) begin : g_tag
    assert property (@(posedge clk) disable iff (!rst_n)
      (tag_state[t] == TAG_READ) |->
        (fetch_state[tag_ctx[t]] == FETCH_READ) && (fetch_rd_tag[tag_ctx[t]] == LIST_TAG_W'(t)));
    // A handed-off read belongs to its tag alone
    assert property (@(posedge clk) disable iff (!rst_n)
      (tag_state[t] == TAG_ORPHAN) |->
        !((fetch_state[tag_ctx[t]] == FETCH_READ) && (fetch_rd_tag[tag_ctx[t]] == LIST_TAG_W'(t))));
    assert property (@(posedge clk) disable iff (!rst_n)
      tag_handoff[t] |-> ctx_handoff[tag_ctx[t]] ##1 (tag_state[t] == TAG_ORPHAN));
  end
  for (genvar c = 0; c < NUM_XCTX; c++) begin : g_ctx
    assert property (@(posedge clk) disable iff (!rst_n)
      ctx_handoff[c] |=> (fetch_state[c] == FETCH_IDLE));
    assert property (@(posedge clk) disable iff (!rst_n)
      (fetch_state[c] == FETCH_READ) |->
        (tag_state[fetch_rd_tag[c]] == TAG_READ) && (tag_ctx[fetch_rd_tag[c]] == XCTX_W'(c)));
  end
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_tx_fire |-> (tag_state[next_tag] == TAG_FREE) && !tag_owed[next_tag]);

  // One release per translated list block. The translation moves from the context to the tag
  // when a read is handed off.
  logic [NUM_XCTX-1:0] xlate_ctx_q;
  logic [NUM_LIST_TAG-1:0] xlate_tag_q;
  logic [NUM_XCTX-1:0] xlate_got;

  always_comb begin
    for (int unsigned c = 0; c < NUM_XCTX; c++) begin
      xlate_got[c] = atc_prp_rsp_valid && atc_prp_rsp_ok && (atc_prp_rsp_id == ATC_REQ_ID_W'(c)) &&
          (fetch_state[c] == FETCH_ATC);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlate_ctx_q <= '0;
      xlate_tag_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_XCTX; c++) begin
        if ((rel_ctx_valid && (rel_ctx == XCTX_W'(c))) || ctx_handoff[c]) begin
          xlate_ctx_q[c] <= 1'b0;
        end
        if (xlate_got[c]) begin
          xlate_ctx_q[c] <= 1'b1;
        end
      end
      for (int unsigned t = 0; t < NUM_LIST_TAG; t++) begin
        if (rel_tag_valid && (rel_tag == LIST_TAG_W'(t))) begin
          xlate_tag_q[t] <= 1'b0;
        end
        if (tag_handoff[t]) begin
          xlate_tag_q[t] <= 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) rel_ctx_valid |-> xlate_ctx_q[rel_ctx]);
  assert property (@(posedge clk) disable iff (!rst_n) rel_tag_valid |-> xlate_tag_q[rel_tag]);
  assert property (@(posedge clk) disable iff (!rst_n) !(rel_ctx_valid && rel_tag_valid));
  for (genvar c = 0; c < NUM_XCTX; c++) begin : g_xlate_ctx
    assert property (@(posedge clk) disable iff (!rst_n) xlate_got[c] |-> !xlate_ctx_q[c]);
    assert property (@(posedge clk) disable iff (!rst_n)
      (fetch_state[c] == FETCH_IDLE) |-> !xlate_ctx_q[c]);
    assert property (@(posedge clk) disable iff (!rst_n)
      ctx_handoff[c] |-> xlate_ctx_q[c] && !(rel_ctx_valid && (rel_ctx == XCTX_W'(c))));
  end
  for (genvar t = 0; t < NUM_LIST_TAG; t++) begin : g_xlate_tag
    assert property (@(posedge clk) disable iff (!rst_n) tag_handoff[t] |-> !xlate_tag_q[t]);
    assert property (@(posedge clk) disable iff (!rst_n)
      (tag_state[t] == TAG_ORPHAN) || tag_owed[t] |-> xlate_tag_q[t]);
    assert property (@(posedge clk) disable iff (!rst_n)
      (tag_state[t] == TAG_FREE) && !tag_owed[t] |-> !xlate_tag_q[t]);
  end

  // The output FIFO never overflows, because stage 0 counts the pipeline
  assert property (@(posedge clk) disable iff (!rst_n) out_push_valid |-> out_push_ready);

  // Contexts of the list reads inside the transmit unit, kept as a ring of their own. The unit
  // holds two at most and reports each one once, in order.
  localparam int unsigned SHADOW_DEPTH = 4;
  logic [SHADOW_DEPTH-1:0][XCTX_W-1:0] shadow_ctx_q;
  logic [1:0] shadow_wr_q;
  logic [1:0] shadow_rd_q;
  logic [2:0] shadow_count_q;
  logic [NUM_XCTX-1:0] shadow_has;
  logic tx_fire;

  assign tx_fire = prp_tx_valid && prp_tx_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_ctx_q <= '0;
      shadow_wr_q <= '0;
      shadow_rd_q <= '0;
      shadow_count_q <= '0;
    end else begin
      if (tx_fire) begin
        shadow_ctx_q[shadow_wr_q] <= tx_ctx;
        shadow_wr_q <= shadow_wr_q + 1'b1;
      end
      if (tx_prp_hdr_valid) begin
        shadow_rd_q <= shadow_rd_q + 1'b1;
      end
      shadow_count_q <= shadow_count_q + 3'(tx_fire) - 3'(tx_prp_hdr_valid);
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_XCTX; c++) begin
      shadow_has[c] = prp_tx_valid && (tx_ctx == XCTX_W'(c));
      for (int unsigned k = 0; k < SHADOW_DEPTH; k++) begin
        if (({1'b0, 2'(k) - shadow_rd_q} < shadow_count_q) && (shadow_ctx_q[k] == XCTX_W'(c))) begin
          shadow_has[c] = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) tx_prp_hdr_valid |-> shadow_count_q != '0);
  assert property (@(posedge clk) disable iff (!rst_n) shadow_count_q <= 3'd2);
  assert property (@(posedge clk) disable iff (!rst_n) tx_wait == shadow_has);

  // No walk ends, and no chunk closes, while a list read of its context has not left the block
  assert property (@(posedge clk) disable iff (!rst_n) walk_end |-> !shadow_has[walk_end_ctx])
  else $error("walk of context %0d ended with its list read still in the block", walk_end_ctx);
  assert property (@(posedge clk) disable iff (!rst_n)
    prp_dma_seg_valid && prp_dma_seg.last |-> !shadow_has[prp_dma_seg.ctx])
  else $error("chunk of context %0d closed with its list read still in the block", prp_dma_seg.ctx);

endmodule

bind bnv_prp bnv_prp_sva #(
    .NUM_FUNC(NUM_FUNC)
) u_bnv_prp_sva (
    .clk(clk),
    .rst_n(rst_n),
    .prp_dma_seg_valid(prp_dma_seg_valid),
    .prp_dma_seg_ready(prp_dma_seg_ready),
    .prp_dma_seg(prp_dma_seg),
    .prp_atc_req_valid(prp_atc_req_valid),
    .prp_atc_req_ready(prp_atc_req_ready),
    .prp_atc_req(prp_atc_req),
    .prp_tx_valid(prp_tx_valid),
    .prp_tx_ready(prp_tx_ready),
    .prp_tx_hdr(prp_tx_hdr),
    .out_push_valid(out_push_valid),
    .out_push_ready(out_push_ready),
    .fn_bme(fn_bme),
    .fetch_tx_valid(fetch_tx_valid),
    .fetch_tx_ready(fetch_tx_ready),
    .fetch_tx_hdr(fetch_tx_hdr),
    .fetch_tx_held(u_fetch.tx_hold_q),
    .walk_active(active_q),
    .tx_ctx(tx_ctx_q),
    .fetch_state(u_fetch.state_q),
    .fetch_rd_tag(u_fetch.rd_tag_q),
    .tag_state(u_fetch.tag_state_q),
    .tag_ctx(u_fetch.tag_ctx_q),
    .fetch_tx_fire(u_fetch.tx_fire),
    .next_tag(u_fetch.next_tag_q),
    .atc_prp_rsp_valid(atc_prp_rsp_valid),
    .atc_prp_rsp_ok(atc_prp_rsp.ok),
    .atc_prp_rsp_id(atc_prp_rsp.id),
    .rel_ctx_valid(u_fetch.rel_ctx_valid),
    .rel_ctx(u_fetch.rel_ctx),
    .rel_tag_valid(u_fetch.owed_found && !u_fetch.rel_ctx_valid),
    .rel_tag(u_fetch.owed_tag),
    .ctx_handoff(u_fetch.handoff),
    .tag_handoff(u_fetch.tag_handoff),
    .tag_owed(u_fetch.tag_owed_q),
    .tx_prp_hdr_valid(tx_prp_hdr_valid),
    .tx_wait(tx_wait_q),
    .walk_end(s3_end),
    .walk_end_ctx(s3_ctx_q)
);
