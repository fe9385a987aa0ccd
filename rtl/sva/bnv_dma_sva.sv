// Bound checks for the DMA engine
module bnv_dma_sva
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_TAG = bnv_pkg::FULL_NUM_TAG,
    parameter int unsigned RESERVE_CTX = 2,
    localparam int unsigned NUM_CTX = bnv_pkg::NUM_XCTX,
    localparam int unsigned FUNC_IDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1,
    localparam int unsigned CNT_W = $clog2(NUM_TAG) + 1,
    localparam int unsigned DEF_W = XFER_LEN_W - 4
) (
    input logic clk,
    input logic rst_n,
    input logic track_dma_xfer_valid,
    input logic track_dma_xfer_ready,
    input logic [TAG_W-1:0] track_dma_xfer_tag,
    input logic dma_track_done_valid,
    input logic dma_track_done_ready,
    input xfer_done_t dma_track_done,
    input logic dma_prp_req_valid,
    input logic dma_prp_req_ready,
    input prp_req_t dma_prp_req,
    input logic prp_dma_seg_valid,
    input logic [XCTX_W-1:0] prp_dma_seg_ctx,
    input logic dma_atc_req_valid,
    input logic dma_atc_req_ready,
    input atc_req_t dma_atc_req,
    input logic dma_tx_rd_valid,
    input logic dma_tx_rd_ready,
    input tx_hdr_t dma_tx_rd_hdr,
    input logic dma_tx_wr_valid,
    input logic dma_tx_wr_ready,
    input tx_hdr_t dma_tx_wr_hdr,
    input logic [TLP_W-1:0] dma_tx_wr_data,
    input logic dma_tx_wr_last,
    input logic [AXI_ID_W-1:0] axi_awid,
    input logic [AXI_ADDR_W-1:0] axi_awaddr,
    input logic [7:0] axi_awlen,
    input logic axi_awvalid,
    input logic axi_awready,
    input logic [AXI_DATA_W-1:0] axi_wdata,
    input logic [AXI_DATA_W/8-1:0] axi_wstrb,
    input logic axi_wlast,
    input logic axi_wvalid,
    input logic axi_wready,
    input logic [AXI_ID_W-1:0] axi_arid,
    input logic [AXI_ADDR_W-1:0] axi_araddr,
    input logic [7:0] axi_arlen,
    input logic axi_arvalid,
    input logic axi_arready,
    input logic [XCTX_W-1:0] axi_rid_ctx,
    input logic axi_rvalid,
    input logic [NUM_CTX-1:0][1:0] segq_count,
    input logic [NUM_CTX-1:0] busy,
    input logic done_push,
    input logic [XCTX_W-1:0] done_ctx,
    input logic [NUM_CTX-1:0] r_open,
    input logic [1:0][7:0] c2h_used,
    input logic h2c_take,
    input logic [4:0] h2c_take_blocks,
    input logic [7:0] h2c_free_blocks,
    input logic h2c_tag_taken,
    input logic c2h_tlp_start,
    input logic c2h_tlp_all_in,
    input logic c2h_tlp_offered,
    input logic c2h_tlp_dropped,
    input logic c2h_sop,
    input logic tx_dma_wr_hdr_valid,
    input logic wr_hdr_pend,
    input logic [XCTX_W-1:0] wr_hdr_ctx,
    input logic atc_want,
    input logic atc_id_valid,
    input logic pop_live,
    input logic resume_valid,
    input logic resume_ctx_busy,
    input logic park_go,
    input logic park_ctx_idle,
    input logic pop_valid,
    input logic [FUNC_W-1:0] pop_func,
    input logic [XCTX_W:0] free_count,
    input logic [XCTX_W-1:0] free_ctx_index,
    input logic free_ctx_busy,
    input logic resume_hold,
    input logic [NUM_FUNC-1:0][XCTX_W:0] fn_ctx,
    input logic [NUM_FUNC-1:0][CNT_W-1:0] fn_count,
    input logic [NUM_FUNC-1:0] fn_can_express,
    input logic queue_pick,
    input logic queue_pick_deep_debt,
    input logic queue_pick_light,
    input logic queue_free,
    input logic queue_charge,
    input logic [FUNC_IDX_W-1:0] queue_charge_func,
    input logic [DEF_W-1:0] queue_charged_deficit,
    input logic [NUM_FUNC-1:0][DEF_W-1:0] fn_deficit
);

  localparam int unsigned TAG_IDX_W = $clog2(NUM_TAG);

  // Valid/ready sources hold their payload until taken
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      {axi_arid, axi_araddr, axi_arlen}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      {axi_awid, axi_awaddr, axi_awlen}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      {axi_wdata, axi_wstrb, axi_wlast}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_tx_wr_valid && !dma_tx_wr_ready |=>
      dma_tx_wr_valid && $stable(
      {dma_tx_wr_hdr, dma_tx_wr_data, dma_tx_wr_last}
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_tx_rd_valid && !dma_tx_rd_ready |=> dma_tx_rd_valid && $stable(
      dma_tx_rd_hdr
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_track_done_valid && !dma_track_done_ready |=> dma_track_done_valid && $stable(
      dma_track_done
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_atc_req_valid && !dma_atc_req_ready |=> dma_atc_req_valid && $stable(
      dma_atc_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_prp_req_valid && !dma_prp_req_ready |=> dma_prp_req_valid && $stable(
      dma_prp_req
  ));

  // AXI bursts: 64-byte beats, at most 64 of them, inside one 4 KiB page
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> (axi_araddr[5:0] == 6'd0) && (axi_arlen <= 8'd63) &&
      ((14'(axi_araddr[11:0]) + {axi_arlen, 6'd0} + 14'd64) <= 14'd4096));
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> (axi_awaddr[5:0] == 6'd0) && (axi_awlen <= 8'd63) &&
      ((14'(axi_awaddr[11:0]) + {axi_awlen, 6'd0} + 14'd64) <= 14'd4096));

  // Segments always find a queue slot in their context
  assert property (@(posedge clk) disable iff (!rst_n)
    prp_dma_seg_valid |-> busy[prp_dma_seg_ctx] && (segq_count[prp_dma_seg_ctx] < 2'd2));

  // Read data only for a burst that is open, and the staging rings never overfill
  assert property (@(posedge clk) disable iff (!rst_n) axi_rvalid |-> r_open[axi_rid_ctx]);
  assert property (@(posedge clk) disable iff (!rst_n)
    (c2h_used[0] <= 8'd128) && (c2h_used[1] <= 8'd128));

  // An MWr starts only with all its lines in the ring, and a dropped one is never offered
  assert property (@(posedge clk) disable iff (!rst_n) c2h_tlp_start |-> c2h_tlp_all_in);
  assert property (@(posedge clk) disable iff (!rst_n) c2h_tlp_offered |-> !c2h_tlp_dropped);

  // No read without a free tag and its completion blocks
  assert property (@(posedge clk) disable iff (!rst_n)
    h2c_take |-> !h2c_tag_taken && (8'(h2c_take_blocks) <= h2c_free_blocks));

  // Every XFER is answered exactly once: a done needs an open XFER of that tag
  logic [NUM_TAG-1:0] open_q;
  logic in_fire;
  logic out_fire;
  assign in_fire  = track_dma_xfer_valid && track_dma_xfer_ready;
  assign out_fire = dma_track_done_valid && dma_track_done_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      if (out_fire) begin
        open_q[dma_track_done.tag[TAG_IDX_W-1:0]] <= 1'b0;
      end
      if (in_fire) begin
        open_q[track_dma_xfer_tag[TAG_IDX_W-1:0]] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    out_fire |-> open_q[dma_track_done.tag[TAG_IDX_W-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> busy[done_ctx]);

  // One MWr at a time waits for its cutoff decision at TX, and its XFER stays open meanwhile
  assert property (@(posedge clk) disable iff (!rst_n) tx_dma_wr_hdr_valid |-> wr_hdr_pend);
  assert property (@(posedge clk) disable iff (!rst_n)
    c2h_sop |-> !wr_hdr_pend || tx_dma_wr_hdr_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
    done_push && wr_hdr_pend |-> (done_ctx != wr_hdr_ctx));

  // A context that asks for a translation always finds a free id
  assert property (@(posedge clk) disable iff (!rst_n) atc_want |-> atc_id_valid);

  // A resume fills a free context that no pop takes in the same cycle
  assert property (@(posedge clk) disable iff (!rst_n)
    resume_valid |-> !resume_ctx_busy && !pop_live);

  // Only a context waiting for its translation with nothing else in flight is parked
  assert property (@(posedge clk) disable iff (!rst_n) park_go |-> park_ctx_idle);

  // Express reserve. A function with nothing in a context or parked and one XFER queued is express,
  // judged in the cycle that picks the XFER, and each context remembers whether it was filled so.
  logic [NUM_FUNC-1:0] express;
  logic [NUM_FUNC-1:0] express_q;
  logic [NUM_CTX-1:0] held_q;
  logic [XCTX_W:0] held_count;
  logic pop_express;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      express[f] = (fn_ctx[f] == '0) && (fn_count[f] == CNT_W'(1));
    end
    if (pop_valid) begin
      express[pop_func[FUNC_IDX_W-1:0]] = 1'b0;
    end
    held_count = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      held_count = held_count + (XCTX_W + 1)'(held_q[c] && busy[c]);
    end
  end

  assign pop_express = express_q[pop_func[FUNC_IDX_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      express_q <= '0;
      held_q <= '0;
    end else begin
      express_q <= express;
      held_q <= held_q & busy;
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        if (!busy[c] && (pop_live || resume_valid) && (free_ctx_index == XCTX_W'(c))) begin
          held_q[c] <= pop_live && pop_express;
        end
      end
    end
  end

  // Every placement finds a free context, and only an express XFER takes one of the reserve
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_live |-> (free_count != '0) && !free_ctx_busy);
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_live && !pop_express |-> free_count > (XCTX_W + 1)'(RESERVE_CTX));
  assert property (@(posedge clk) disable iff (!rst_n)
    resume_valid |-> free_count > (XCTX_W + 1)'(RESERVE_CTX));

  // The reserve is either free or held by express transfers, so an express XFER never waits for
  // another function's transfer to end
  assert property (@(posedge clk) disable iff (!rst_n)
    (free_count + held_count) >= (XCTX_W + 1)'(RESERVE_CTX));
  assert property (@(posedge clk) disable iff (!rst_n)
    !pop_valid && !resume_hold && (held_count < (XCTX_W + 1)'(RESERVE_CTX)) |->
      ((express & ~fn_can_express) == '0));

  // Shares. No XFER of a backlogged function starts with more than one quantum of debt, by turn or
  // as express, and every XFER that moves data is charged its lines in the cycle after its length
  // is read, except one of a light function that was already that deep in debt.
  logic free_allowed_q;
  logic charge_check_q;
  logic [FUNC_IDX_W-1:0] charge_func_q;
  logic [DEF_W-1:0] charge_deficit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_allowed_q <= 1'b0;
      charge_check_q <= 1'b0;
      charge_func_q <= '0;
      charge_deficit_q <= '0;
    end else begin
      free_allowed_q <= queue_pick && queue_pick_light && queue_pick_deep_debt;
      charge_check_q <= queue_charge;
      charge_func_q <= queue_charge_func;
      charge_deficit_q <= queue_charged_deficit;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    queue_pick && !queue_pick_light |-> !queue_pick_deep_debt);
  assert property (@(posedge clk) disable iff (!rst_n) queue_free |-> free_allowed_q);
  assert property (@(posedge clk) disable iff (!rst_n)
    charge_check_q |-> (fn_deficit[charge_func_q] == charge_deficit_q));

endmodule

bind bnv_dma bnv_dma_sva #(
    .NUM_FUNC(NUM_FUNC),
    .NUM_TAG(NUM_TAG),
    .RESERVE_CTX(RESERVE_CTX)
) u_bnv_dma_sva (
    .clk(clk),
    .rst_n(rst_n),
    .track_dma_xfer_valid(track_dma_xfer_valid),
    .track_dma_xfer_ready(track_dma_xfer_ready),
    .track_dma_xfer_tag(track_dma_xfer.tag),
    .dma_track_done_valid(dma_track_done_valid),
    .dma_track_done_ready(dma_track_done_ready),
    .dma_track_done(dma_track_done),
    .dma_prp_req_valid(dma_prp_req_valid),
    .dma_prp_req_ready(dma_prp_req_ready),
    .dma_prp_req(dma_prp_req),
    .prp_dma_seg_valid(prp_dma_seg_valid),
    .prp_dma_seg_ctx(prp_dma_seg.ctx),
    .dma_atc_req_valid(dma_atc_req_valid),
    .dma_atc_req_ready(dma_atc_req_ready),
    .dma_atc_req(dma_atc_req),
    .dma_tx_rd_valid(dma_tx_rd_valid),
    .dma_tx_rd_ready(dma_tx_rd_ready),
    .dma_tx_rd_hdr(dma_tx_rd_hdr),
    .dma_tx_wr_valid(dma_tx_wr_valid),
    .dma_tx_wr_ready(dma_tx_wr_ready),
    .dma_tx_wr_hdr(dma_tx_wr_hdr),
    .dma_tx_wr_data(dma_tx_wr_data),
    .dma_tx_wr_last(dma_tx_wr_last),
    .axi_awid(axi_awid),
    .axi_awaddr(axi_awaddr),
    .axi_awlen(axi_awlen),
    .axi_awvalid(axi_awvalid),
    .axi_awready(axi_awready),
    .axi_wdata(axi_wdata),
    .axi_wstrb(axi_wstrb),
    .axi_wlast(axi_wlast),
    .axi_wvalid(axi_wvalid),
    .axi_wready(axi_wready),
    .axi_arid(axi_arid),
    .axi_araddr(axi_araddr),
    .axi_arlen(axi_arlen),
    .axi_arvalid(axi_arvalid),
    .axi_arready(axi_arready),
    .axi_rid_ctx(axi_rid[XCTX_W-1:0]),
    .axi_rvalid(axi_rvalid),
    .segq_count(segq_count_q),
    .busy(busy_q),
    .done_push(done_from_ctx && done_push_ready),
    .done_ctx(done_ctx),
    .r_open(u_c2h.rq_pop_valid),
    .c2h_used(u_c2h.used_q),
    .h2c_take(u_h2c.p2_take),
    .h2c_take_blocks(u_h2c.p2_blocks_q),
    .h2c_free_blocks(u_h2c.free_count_q),
    .h2c_tag_taken(u_h2c.alloc_q[u_h2c.tag_free]),
    .c2h_tlp_start(u_c2h.t0_fire && (u_c2h.beat_q == '0)),
    .c2h_tlp_all_in(u_c2h.t0_all_in),
    .c2h_tlp_offered(dma_tx_wr_valid),
    .c2h_tlp_dropped(u_c2h.t1_drop_q),
    .c2h_sop(c2h_sop_valid),
    .tx_dma_wr_hdr_valid(tx_dma_wr_hdr_valid),
    .wr_hdr_pend(wr_hdr_pend_q),
    .wr_hdr_ctx(wr_hdr_ctx_q),
    .atc_want(want_atc != '0),
    .atc_id_valid(atc_id_valid),
    .pop_live(pop_live),
    .resume_valid(resume_valid),
    .resume_ctx_busy(busy_q[free_ctx]),
    .park_go(park_go),
    .park_ctx_idle(busy_q[park_ctx_q] && !stop_q[park_ctx_q] && !err_q[park_ctx_q] &&
                   (seg_state_q[park_ctx_q] == SEG_XWAIT) && !chunk_open_q[park_ctx_q] &&
                   (outst_q[park_ctx_q] == '0) &&
                   !(wr_hdr_pend_q && (wr_hdr_ctx_q == park_ctx_q))),
    .pop_valid(pop_valid),
    .pop_func(pop_xfer.func),
    .free_count(free_count),
    .free_ctx_index(free_ctx),
    .free_ctx_busy(busy_q[free_ctx]),
    .resume_hold(resume_hold),
    .fn_ctx(fn_ctx_q),
    .fn_count(u_queue.count_q),
    .fn_can_express(fn_can_express),
    .queue_pick(u_queue.pop_s0 && !u_queue.flush_go),
    .queue_pick_deep_debt(u_queue.deficit_q[u_queue.pick_func] <
                          -u_queue.quantum[u_queue.pick_func]),
    .queue_pick_light(u_queue.fn_light[u_queue.pick_func]),
    .queue_free(u_queue.pop_s1_q && !u_queue.pop_s1_flush_q && u_queue.pop_s1_free_q),
    .queue_charge(u_queue.pop_s1_q && !u_queue.pop_s1_flush_q && !u_queue.pop_aborted &&
                  !u_queue.pop_s1_free_q),
    .queue_charge_func(u_queue.pop_s1_func_q),
    .queue_charged_deficit(u_queue.deficit_q[u_queue.pop_s1_func_q] - u_queue.charge),
    .fn_deficit(u_queue.deficit_q)
);
