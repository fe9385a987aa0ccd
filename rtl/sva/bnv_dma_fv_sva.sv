// PRP chunk requests of the DMA engine: served round robin, answered only for open chunks
module bnv_dma_fv_sva
  import bnv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_XCTX-1:0] want_prp,
    input logic dma_prp_req_valid,
    input logic dma_prp_req_ready,
    input logic [XCTX_W-1:0] dma_prp_req_ctx,
    input logic [XCTX_W-1:0] prp_rr_q,
    input logic [NUM_XCTX-1:0] busy_q,
    input logic [NUM_XCTX-1:0] chunk_open_q,
    input logic prp_dma_seg_valid,
    input logic [XCTX_W-1:0] prp_dma_seg_ctx
);

  // The search starts one past the last context taken, and only a taken request moves it
  logic [XCTX_W-1:0] start_q;
  logic [XCTX_W-1:0] expect_ctx;
  logic expect_found;
  logic [XCTX_W-1:0] expect_ctx_q;
  logic expect_found_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
    end else if (dma_prp_req_valid && dma_prp_req_ready) begin
      start_q <= dma_prp_req_ctx + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_found_q <= 1'b0;
      expect_ctx_q   <= '0;
    end else begin
      expect_found_q <= expect_found;
      expect_ctx_q   <= expect_ctx;
    end
  end

  always_comb begin
    expect_found = 1'b0;
    expect_ctx   = '0;
    for (int i = 0; i < NUM_XCTX; i++) begin
      if (!expect_found && want_prp[XCTX_W'(start_q+XCTX_W'(i))]) begin
        expect_found = 1'b1;
        expect_ctx   = XCTX_W'(start_q + XCTX_W'(i));
      end
    end
  end

  // The engine's own start of search is the one above: a cycle without a take leaves it alone
  a_prp_start :
  assert property (@(posedge clk) disable iff (!rst_n) prp_rr_q == start_q)
  else $error("PRP search starts at context %0d, but the last take leaves it at %0d", prp_rr_q,
              start_q);

  // The port shows the previous cycle's pick, as long as that context still wants a chunk
  a_prp_request_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_prp_req_valid == (expect_found_q && want_prp[expect_ctx_q]))
  else $error("PRP request valid does not follow the waiting contexts");

  a_prp_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_prp_req_valid |-> dma_prp_req_ctx == expect_ctx_q)
  else
    $error(
        "PRP request for context %0d, but context %0d is next in turn",
        dma_prp_req_ctx,
        expect_ctx_q
    );

  // A segment answers a chunk its context asked for
  a_prp_segment_open :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prp_dma_seg_valid |-> busy_q[prp_dma_seg_ctx] && chunk_open_q[prp_dma_seg_ctx])
  else $error("PRP segment for context %0d, which has no open chunk", prp_dma_seg_ctx);

endmodule

bind bnv_dma bnv_dma_fv_sva u_bnv_dma_fv_sva (
    .clk(clk),
    .rst_n(rst_n),
    .want_prp(want_prp),
    .dma_prp_req_valid(dma_prp_req_valid),
    .dma_prp_req_ready(dma_prp_req_ready),
    .dma_prp_req_ctx(dma_prp_req.ctx),
    .prp_rr_q(prp_rr_q),
    .busy_q(busy_q),
    .chunk_open_q(chunk_open_q),
    .prp_dma_seg_valid(prp_dma_seg_valid),
    .prp_dma_seg_ctx(prp_dma_seg.ctx)
);
