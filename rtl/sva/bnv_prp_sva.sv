// Bound checks for the PRP engine
module bnv_prp_sva
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC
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
    input logic fetch_tx_held
);

  localparam int unsigned FUNC_IDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;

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

  // The output FIFO never overflows, because stage 0 counts the pipeline
  assert property (@(posedge clk) disable iff (!rst_n) out_push_valid |-> out_push_ready);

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
    .fetch_tx_held(u_fetch.tx_hold_q)
);
