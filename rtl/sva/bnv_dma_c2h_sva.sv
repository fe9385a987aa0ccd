// Bound checks for the controller-to-host mover's two staging rings
module bnv_dma_c2h_sva
  import bnv_pkg::*;
#(
    localparam int unsigned NUM_CTX = bnv_pkg::NUM_XCTX,
    localparam int unsigned CTX_W = bnv_pkg::XCTX_W,
    localparam int unsigned LINE_W = 7,
    localparam int unsigned EXPRESS_RUN = 4,
    localparam int unsigned BULK_READ_MAX = 32 + 64,
    localparam int unsigned HEAVY_EXPRESS_LINES = 16
) (
    input logic clk,
    input logic rst_n,
    input logic take,
    input logic [CTX_W-1:0] take_ctx,
    input logic take_ring,
    input logic take_rel,
    input logic take_pos_zero,
    input logic take_heavy,
    input logic [LINE_W:0] express_used,
    input logic heavy_open,
    input logic [NUM_CTX-1:0] seg_open,
    input logic [NUM_CTX-1:0] seg_ring,
    input logic [2:0] express_run,
    input logic tlp_start,
    input logic tlp_ring,
    input logic [1:0] head_ready,
    input logic [1:0][LINE_W:0] reading,
    input logic read_beat,
    input logic read_ring
);

  // A segment's MWr stay in the ring of its first one
  assert property (@(posedge clk) disable iff (!rst_n)
    take && seg_open[take_ctx] && !take_pos_zero |-> (take_ring == seg_ring[take_ctx]));

  // A function that is not light adds to the express ring only below its cap
  assert property (@(posedge clk) disable iff (!rst_n)
    take && take_heavy |-> (express_used < (LINE_W + 1)'(HEAVY_EXPRESS_LINES)));

  // The bulk ring waits behind at most EXPRESS_RUN express MWr
  assert property (@(posedge clk) disable iff (!rst_n) express_run <= 3'(EXPRESS_RUN));
  assert property (@(posedge clk) disable iff (!rst_n)
    tlp_start && head_ready[0] && (express_run == 3'(EXPRESS_RUN)) |-> (tlp_ring == 1'b0));

  // Read data only for a ring with reads in flight, and bulk reads within their limit
  assert property (@(posedge clk) disable iff (!rst_n) read_beat |-> (reading[read_ring] != '0));
  assert property (@(posedge clk) disable iff (!rst_n) reading[0] <= (LINE_W + 1)'(BULK_READ_MAX));

  // Express segments end, and the bulk ring takes its turn past a ready express MWr
  cover property (@(posedge clk) disable iff (!rst_n) take && take_ring && take_rel);
  cover property (@(posedge clk) disable iff (!rst_n) tlp_start && !tlp_ring && head_ready[1]);

  // A light function's MWr planned while a segment of another function is open in the express ring
  cover property (@(posedge clk) disable iff (!rst_n) heavy_open && take && take_ring && !take_heavy);

endmodule

bind bnv_dma_c2h bnv_dma_c2h_sva u_bnv_dma_c2h_sva (
    .clk(clk),
    .rst_n(rst_n),
    .take(p1_take),
    .take_ctx(p1_ctx_q),
    .take_ring(p1_ring_q),
    .take_rel(p1_desc.rel),
    .take_pos_zero(p1_pos_q == '0),
    .take_heavy(p1_heavy),
    .express_used(used_q[1]),
    .heavy_open((seg_open_q & seg_ring_q & ~ctx_light) != '0),
    .seg_open(seg_open_q),
    .seg_ring(seg_ring_q),
    .express_run(express_run_q),
    .tlp_start(t0_fire && (beat_q == '0)),
    .tlp_ring(t0_ring),
    .head_ready(head_ready),
    .reading(reading_q),
    .read_beat(axi_rvalid),
    .read_ring(r_ring)
);
