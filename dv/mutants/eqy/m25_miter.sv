// M25 miter: the DMA engine and its mutated copy from one state, with the movers, the XFER queue
// and the park store cut out. Their outputs are free and shared by both copies, and their inputs must match,
// which stands for two equal copies of each, started in one state.
module m25_miter
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = 2,
    parameter int unsigned NUM_TAG  = 64,
    // M12 sets this: a stopped context's error flag may then differ, because it is read only
    // beside its stop flag, which stays set until the context is taken again
    parameter bit STOP_MASKS_ERR = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic track_dma_xfer_valid,
    input xfer_req_t track_dma_xfer,
    input logic track_dma_abort_valid,
    input logic [TAG_W-1:0] track_dma_abort_tag,
    input logic dma_track_done_ready,
    input logic dma_prp_req_ready,
    input logic prp_dma_seg_valid,
    input prp_seg_t prp_dma_seg,
    input logic dma_atc_req_ready,
    input logic atc_dma_rsp_valid,
    input atc_rsp_t atc_dma_rsp,
    input logic dma_tx_rd_ready,
    input logic dma_tx_wr_ready,
    input logic rx_dma_cpl_valid,
    input rx_cpl_t rx_cpl_beat,
    input logic tx_rd_drop_valid,
    input logic [RD_TAG_W-1:0] tx_rd_drop_tag,
    input logic tx_dma_wr_hdr_valid,
    input logic tx_dma_wr_hdr_cut,
    input logic axi_awready,
    input logic axi_wready,
    input logic [AXI_ID_W-1:0] axi_bid,
    input logic [1:0] axi_bresp,
    input logic axi_bvalid,
    input logic axi_arready,
    input logic [AXI_ID_W-1:0] axi_rid,
    input logic [AXI_DATA_W-1:0] axi_rdata,
    input logic [1:0] axi_rresp,
    input logic axi_rlast,
    input logic axi_rvalid,
    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,
    input fn_state_e [NUM_FUNC-1:0] life_fn_state,
    input logic [NUM_FUNC-1:0] fn_bme,
    input logic [NUM_FUNC-1:0][2:0] fn_mps,
    input logic [NUM_FUNC-1:0][2:0] fn_mrrs,
    input logic [NUM_FUNC-1:0][15:0] fn_rid,
    input fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg,
    input glb_cfg_t fw_glb_cfg
);

  localparam int unsigned NUM_CTX = NUM_XCTX;

  // Segment states of a context, as coded in the engine
  localparam logic [2:0] SEG_XLATE = 3'd1;
  localparam logic [2:0] SEG_XWAIT = 3'd2;
  localparam logic [2:0] SEG_RUN = 3'd3;

  logic gold_track_dma_xfer_ready;
  logic gate_track_dma_xfer_ready;
  logic gold_dma_track_done_valid;
  logic gate_dma_track_done_valid;
  xfer_done_t gold_dma_track_done;
  xfer_done_t gate_dma_track_done;
  logic gold_dma_prp_req_valid;
  logic gate_dma_prp_req_valid;
  prp_req_t gold_dma_prp_req;
  prp_req_t gate_dma_prp_req;
  logic gold_prp_dma_seg_ready;
  logic gate_prp_dma_seg_ready;
  logic gold_dma_atc_req_valid;
  logic gate_dma_atc_req_valid;
  atc_req_t gold_dma_atc_req;
  atc_req_t gate_dma_atc_req;
  logic gold_dma_atc_rel_valid;
  logic gate_dma_atc_rel_valid;
  epoch_rel_t gold_dma_atc_rel;
  epoch_rel_t gate_dma_atc_rel;
  logic gold_dma_tx_rd_valid;
  logic gate_dma_tx_rd_valid;
  tx_hdr_t gold_dma_tx_rd_hdr;
  tx_hdr_t gate_dma_tx_rd_hdr;
  logic [TLP_W-1:0] gold_dma_tx_rd_data;
  logic [TLP_W-1:0] gate_dma_tx_rd_data;
  logic gold_dma_tx_rd_last;
  logic gate_dma_tx_rd_last;
  logic gold_dma_tx_wr_valid;
  logic gate_dma_tx_wr_valid;
  tx_hdr_t gold_dma_tx_wr_hdr;
  tx_hdr_t gate_dma_tx_wr_hdr;
  logic [TLP_W-1:0] gold_dma_tx_wr_data;
  logic [TLP_W-1:0] gate_dma_tx_wr_data;
  logic gold_dma_tx_wr_last;
  logic gate_dma_tx_wr_last;
  logic [AXI_ID_W-1:0] gold_axi_awid;
  logic [AXI_ID_W-1:0] gate_axi_awid;
  logic [AXI_ADDR_W-1:0] gold_axi_awaddr;
  logic [AXI_ADDR_W-1:0] gate_axi_awaddr;
  logic [7:0] gold_axi_awlen;
  logic [7:0] gate_axi_awlen;
  logic [2:0] gold_axi_awsize;
  logic [2:0] gate_axi_awsize;
  logic [1:0] gold_axi_awburst;
  logic [1:0] gate_axi_awburst;
  logic gold_axi_awvalid;
  logic gate_axi_awvalid;
  logic [AXI_DATA_W-1:0] gold_axi_wdata;
  logic [AXI_DATA_W-1:0] gate_axi_wdata;
  logic [AXI_DATA_W/8-1:0] gold_axi_wstrb;
  logic [AXI_DATA_W/8-1:0] gate_axi_wstrb;
  logic gold_axi_wlast;
  logic gate_axi_wlast;
  logic gold_axi_wvalid;
  logic gate_axi_wvalid;
  logic gold_axi_bready;
  logic gate_axi_bready;
  logic [AXI_ID_W-1:0] gold_axi_arid;
  logic [AXI_ID_W-1:0] gate_axi_arid;
  logic [AXI_ADDR_W-1:0] gold_axi_araddr;
  logic [AXI_ADDR_W-1:0] gate_axi_araddr;
  logic [7:0] gold_axi_arlen;
  logic [7:0] gate_axi_arlen;
  logic [2:0] gold_axi_arsize;
  logic [2:0] gate_axi_arsize;
  logic [1:0] gold_axi_arburst;
  logic [1:0] gate_axi_arburst;
  logic gold_axi_arvalid;
  logic gate_axi_arvalid;
  logic gold_axi_rready;
  logic gate_axi_rready;
  logic gold_dma_arb_bytes_valid;
  logic gate_dma_arb_bytes_valid;
  logic [FUNC_W-1:0] gold_dma_arb_bytes_func;
  logic [FUNC_W-1:0] gate_dma_arb_bytes_func;
  logic [12:0] gold_dma_arb_bytes_count;
  logic [12:0] gate_dma_arb_bytes_count;
  logic [NUM_FUNC-1:0] gold_dma_fn_busy;
  logic [NUM_FUNC-1:0] gate_dma_fn_busy;

  bnv_dma #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAG (NUM_TAG)
  ) gold (
      .clk(clk),
      .rst_n(rst_n),
      .track_dma_xfer_valid(track_dma_xfer_valid),
      .track_dma_xfer_ready(gold_track_dma_xfer_ready),
      .track_dma_xfer(track_dma_xfer),
      .track_dma_abort_valid(track_dma_abort_valid),
      .track_dma_abort_tag(track_dma_abort_tag),
      .dma_track_done_valid(gold_dma_track_done_valid),
      .dma_track_done_ready(dma_track_done_ready),
      .dma_track_done(gold_dma_track_done),
      .dma_prp_req_valid(gold_dma_prp_req_valid),
      .dma_prp_req_ready(dma_prp_req_ready),
      .dma_prp_req(gold_dma_prp_req),
      .prp_dma_seg_valid(prp_dma_seg_valid),
      .prp_dma_seg_ready(gold_prp_dma_seg_ready),
      .prp_dma_seg(prp_dma_seg),
      .dma_atc_req_valid(gold_dma_atc_req_valid),
      .dma_atc_req_ready(dma_atc_req_ready),
      .dma_atc_req(gold_dma_atc_req),
      .atc_dma_rsp_valid(atc_dma_rsp_valid),
      .atc_dma_rsp(atc_dma_rsp),
      .dma_atc_rel_valid(gold_dma_atc_rel_valid),
      .dma_atc_rel(gold_dma_atc_rel),
      .dma_tx_rd_valid(gold_dma_tx_rd_valid),
      .dma_tx_rd_ready(dma_tx_rd_ready),
      .dma_tx_rd_hdr(gold_dma_tx_rd_hdr),
      .dma_tx_rd_data(gold_dma_tx_rd_data),
      .dma_tx_rd_last(gold_dma_tx_rd_last),
      .dma_tx_wr_valid(gold_dma_tx_wr_valid),
      .dma_tx_wr_ready(dma_tx_wr_ready),
      .dma_tx_wr_hdr(gold_dma_tx_wr_hdr),
      .dma_tx_wr_data(gold_dma_tx_wr_data),
      .dma_tx_wr_last(gold_dma_tx_wr_last),
      .rx_dma_cpl_valid(rx_dma_cpl_valid),
      .rx_cpl_beat(rx_cpl_beat),
      .tx_rd_drop_valid(tx_rd_drop_valid),
      .tx_rd_drop_tag(tx_rd_drop_tag),
      .tx_dma_wr_hdr_valid(tx_dma_wr_hdr_valid),
      .tx_dma_wr_hdr_cut(tx_dma_wr_hdr_cut),
      .axi_awid(gold_axi_awid),
      .axi_awaddr(gold_axi_awaddr),
      .axi_awlen(gold_axi_awlen),
      .axi_awsize(gold_axi_awsize),
      .axi_awburst(gold_axi_awburst),
      .axi_awvalid(gold_axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(gold_axi_wdata),
      .axi_wstrb(gold_axi_wstrb),
      .axi_wlast(gold_axi_wlast),
      .axi_wvalid(gold_axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(gold_axi_bready),
      .axi_arid(gold_axi_arid),
      .axi_araddr(gold_axi_araddr),
      .axi_arlen(gold_axi_arlen),
      .axi_arsize(gold_axi_arsize),
      .axi_arburst(gold_axi_arburst),
      .axi_arvalid(gold_axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rvalid(axi_rvalid),
      .axi_rready(gold_axi_rready),
      .dma_arb_bytes_valid(gold_dma_arb_bytes_valid),
      .dma_arb_bytes_func(gold_dma_arb_bytes_func),
      .dma_arb_bytes_count(gold_dma_arb_bytes_count),
      .dma_fn_busy(gold_dma_fn_busy),
      .life_fn_gen(life_fn_gen),
      .life_fn_state(life_fn_state),
      .fn_bme(fn_bme),
      .fn_mps(fn_mps),
      .fn_mrrs(fn_mrrs),
      .fn_rid(fn_rid),
      .fw_fn_cfg(fw_fn_cfg),
      .fw_glb_cfg(fw_glb_cfg)
  );

  bnv_dma_gate #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAG (NUM_TAG)
  ) gate (
      .clk(clk),
      .rst_n(rst_n),
      .track_dma_xfer_valid(track_dma_xfer_valid),
      .track_dma_xfer_ready(gate_track_dma_xfer_ready),
      .track_dma_xfer(track_dma_xfer),
      .track_dma_abort_valid(track_dma_abort_valid),
      .track_dma_abort_tag(track_dma_abort_tag),
      .dma_track_done_valid(gate_dma_track_done_valid),
      .dma_track_done_ready(dma_track_done_ready),
      .dma_track_done(gate_dma_track_done),
      .dma_prp_req_valid(gate_dma_prp_req_valid),
      .dma_prp_req_ready(dma_prp_req_ready),
      .dma_prp_req(gate_dma_prp_req),
      .prp_dma_seg_valid(prp_dma_seg_valid),
      .prp_dma_seg_ready(gate_prp_dma_seg_ready),
      .prp_dma_seg(prp_dma_seg),
      .dma_atc_req_valid(gate_dma_atc_req_valid),
      .dma_atc_req_ready(dma_atc_req_ready),
      .dma_atc_req(gate_dma_atc_req),
      .atc_dma_rsp_valid(atc_dma_rsp_valid),
      .atc_dma_rsp(atc_dma_rsp),
      .dma_atc_rel_valid(gate_dma_atc_rel_valid),
      .dma_atc_rel(gate_dma_atc_rel),
      .dma_tx_rd_valid(gate_dma_tx_rd_valid),
      .dma_tx_rd_ready(dma_tx_rd_ready),
      .dma_tx_rd_hdr(gate_dma_tx_rd_hdr),
      .dma_tx_rd_data(gate_dma_tx_rd_data),
      .dma_tx_rd_last(gate_dma_tx_rd_last),
      .dma_tx_wr_valid(gate_dma_tx_wr_valid),
      .dma_tx_wr_ready(dma_tx_wr_ready),
      .dma_tx_wr_hdr(gate_dma_tx_wr_hdr),
      .dma_tx_wr_data(gate_dma_tx_wr_data),
      .dma_tx_wr_last(gate_dma_tx_wr_last),
      .rx_dma_cpl_valid(rx_dma_cpl_valid),
      .rx_cpl_beat(rx_cpl_beat),
      .tx_rd_drop_valid(tx_rd_drop_valid),
      .tx_rd_drop_tag(tx_rd_drop_tag),
      .tx_dma_wr_hdr_valid(tx_dma_wr_hdr_valid),
      .tx_dma_wr_hdr_cut(tx_dma_wr_hdr_cut),
      .axi_awid(gate_axi_awid),
      .axi_awaddr(gate_axi_awaddr),
      .axi_awlen(gate_axi_awlen),
      .axi_awsize(gate_axi_awsize),
      .axi_awburst(gate_axi_awburst),
      .axi_awvalid(gate_axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(gate_axi_wdata),
      .axi_wstrb(gate_axi_wstrb),
      .axi_wlast(gate_axi_wlast),
      .axi_wvalid(gate_axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(gate_axi_bready),
      .axi_arid(gate_axi_arid),
      .axi_araddr(gate_axi_araddr),
      .axi_arlen(gate_axi_arlen),
      .axi_arsize(gate_axi_arsize),
      .axi_arburst(gate_axi_arburst),
      .axi_arvalid(gate_axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rvalid(axi_rvalid),
      .axi_rready(gate_axi_rready),
      .dma_arb_bytes_valid(gate_dma_arb_bytes_valid),
      .dma_arb_bytes_func(gate_dma_arb_bytes_func),
      .dma_arb_bytes_count(gate_dma_arb_bytes_count),
      .dma_fn_busy(gate_dma_fn_busy),
      .life_fn_gen(life_fn_gen),
      .life_fn_state(life_fn_state),
      .fn_bme(fn_bme),
      .fn_mps(fn_mps),
      .fn_mrrs(fn_mrrs),
      .fn_rid(fn_rid),
      .fw_fn_cfg(fw_fn_cfg),
      .fw_glb_cfg(fw_glb_cfg)
  );

  // Shared outputs of the cut-out units
  logic same_cut;
  always_comb begin
    same_cut = (gold.pop_valid == gate.pop_valid) && (gold.pop_xfer == gate.pop_xfer) &&
        (gold.pop_aborted == gate.pop_aborted) && (gold.pop_flush == gate.pop_flush) &&
        (gold.fn_queued == gate.fn_queued) && (gold.fn_single == gate.fn_single) &&
        (gold_track_dma_xfer_ready == gate_track_dma_xfer_ready);
    same_cut = same_cut && (gold.c2h_take_valid == gate.c2h_take_valid) &&
        (gold.c2h_take_ctx == gate.c2h_take_ctx) && (gold.c2h_take_len == gate.c2h_take_len) &&
        (gold.c2h_tlp_done_valid == gate.c2h_tlp_done_valid) &&
        (gold.c2h_tlp_done_ctx == gate.c2h_tlp_done_ctx) &&
        (gold.c2h_sop_valid == gate.c2h_sop_valid) && (gold.c2h_sop_ctx == gate.c2h_sop_ctx) &&
        (gold.c2h_err_valid == gate.c2h_err_valid) && (gold.c2h_err_ctx == gate.c2h_err_ctx) &&
        (gold.c2h_drop_valid == gate.c2h_drop_valid) &&
        (gold.c2h_drop_ctx == gate.c2h_drop_ctx) &&
        (gold.c2h_drop_rel_valid == gate.c2h_drop_rel_valid) &&
        (gold.c2h_drop_rel == gate.c2h_drop_rel) &&
        (gold.c2h_bytes_valid == gate.c2h_bytes_valid) &&
        (gold.c2h_bytes_func == gate.c2h_bytes_func) &&
        (gold.c2h_bytes_count == gate.c2h_bytes_count);
    same_cut = same_cut && (gold_dma_tx_wr_valid == gate_dma_tx_wr_valid) &&
        (gold_dma_tx_wr_hdr == gate_dma_tx_wr_hdr) && (gold_dma_tx_wr_data == gate_dma_tx_wr_data) &&
        (gold_dma_tx_wr_last == gate_dma_tx_wr_last) && (gold_axi_arid == gate_axi_arid) &&
        (gold_axi_araddr == gate_axi_araddr) && (gold_axi_arlen == gate_axi_arlen) &&
        (gold_axi_arsize == gate_axi_arsize) && (gold_axi_arburst == gate_axi_arburst) &&
        (gold_axi_arvalid == gate_axi_arvalid) && (gold_axi_rready == gate_axi_rready);
    same_cut = same_cut && (gold.h2c_take_valid == gate.h2c_take_valid) &&
        (gold.h2c_take_ctx == gate.h2c_take_ctx) && (gold.h2c_take_len == gate.h2c_take_len) &&
        (gold.h2c_done_valid == gate.h2c_done_valid) && (gold.h2c_done_ctx == gate.h2c_done_ctx) &&
        (gold.h2c_done_err == gate.h2c_done_err) && (gold.h2c_drop_valid == gate.h2c_drop_valid) &&
        (gold.h2c_drop_ctx == gate.h2c_drop_ctx) && (gold.h2c_err_valid == gate.h2c_err_valid) &&
        (gold.h2c_err_ctx == gate.h2c_err_ctx) && (gold.h2c_bytes_valid == gate.h2c_bytes_valid) &&
        (gold.h2c_bytes_func == gate.h2c_bytes_func) &&
        (gold.h2c_bytes_count == gate.h2c_bytes_count) &&
        (gold.h2c_fn_busy == gate.h2c_fn_busy);
    same_cut = same_cut && (gold_dma_tx_rd_valid == gate_dma_tx_rd_valid) &&
        (gold_dma_tx_rd_hdr == gate_dma_tx_rd_hdr) && (gold_dma_tx_rd_data == gate_dma_tx_rd_data) &&
        (gold_dma_tx_rd_last == gate_dma_tx_rd_last) && (gold_axi_awid == gate_axi_awid) &&
        (gold_axi_awaddr == gate_axi_awaddr) && (gold_axi_awlen == gate_axi_awlen) &&
        (gold_axi_awsize == gate_axi_awsize) && (gold_axi_awburst == gate_axi_awburst) &&
        (gold_axi_awvalid == gate_axi_awvalid) && (gold_axi_wdata == gate_axi_wdata) &&
        (gold_axi_wstrb == gate_axi_wstrb) && (gold_axi_wlast == gate_axi_wlast) &&
        (gold_axi_wvalid == gate_axi_wvalid) && (gold_axi_bready == gate_axi_bready);
    same_cut = same_cut && (gold.id_free_valid == gate.id_free_valid) &&
        (gold.id_free == gate.id_free) && (gold.park_room == gate.park_room) &&
        (gold.resume_hold == gate.resume_hold) && (gold.resume_valid == gate.resume_valid) &&
        (gold.resume_data == gate.resume_data) && (gold.resume_page == gate.resume_page) &&
        (gold.resume_at == gate.resume_at) && (gold.resume_epoch == gate.resume_epoch) &&
        (gold.park_end_valid == gate.park_end_valid) &&
        (gold.park_end_done == gate.park_end_done) &&
        (gold.park_end_func == gate.park_end_func) &&
        (gold.park_rel_valid == gate.park_rel_valid) && (gold.park_rel == gate.park_rel) &&
        (gold.fn_wait == gate.fn_wait);
  end

  // What the cut-out units see from each copy
  logic same_feed;
  assign same_feed = (gold.offer == gate.offer) && (gold.ctx_to_ctrl == gate.ctx_to_ctrl) &&
      (gold.ctx_func == gate.ctx_func) && (gold.ctx_buf == gate.ctx_buf) &&
      (gold.ctx_pos == gate.ctx_pos) && (gold.seg_addr_q == gate.seg_addr_q) &&
      (gold.seg_rem_q == gate.seg_rem_q) && (gold.seg_at_q == gate.seg_at_q) &&
      (gold.seg_epoch_q == gate.seg_epoch_q) && (gold.ctx_express_q == gate.ctx_express_q) &&
      (gold.fn_can_start == gate.fn_can_start) && (gold.fn_can_express == gate.fn_can_express) &&
      (gold.fn_flush == gate.fn_flush) &&
      (gold.h2c_bytes_ready == gate.h2c_bytes_ready) &&
      (gold_dma_track_done_valid == gate_dma_track_done_valid) &&
      (gold_dma_track_done == gate_dma_track_done) && (gold.atc_take == gate.atc_take) &&
      (gold.atc_id == gate.atc_id) && (gold.park_go == gate.park_go) &&
      (gold.ctx_id_q[gold.park_ctx_q] == gate.ctx_id_q[gate.park_ctx_q]) &&
      (gold.park_data == gate.park_data) && (gold.ctx_room == gate.ctx_room) &&
      (gold.park_end_ready == gate.park_end_ready) &&
      (gold.park_rel_ready == gate.park_rel_ready) && (gold.fn_reset == gate.fn_reset) &&
      (gold.fn_fail == gate.fn_fail);

  // Every context matches, but for the error flag and status of an idle one. A flag can differ
  // only while its context has never been taken since reset, and then nothing reads it.
  logic same_ctx;
  logic same_idle;
  logic same_misc;
  always_comb begin
    same_ctx = (gold.busy_q == gate.busy_q) && (gold.xfer_q == gate.xfer_q) &&
        (gold.req_pos_q == gate.req_pos_q) && (gold.chunk_open_q == gate.chunk_open_q) &&
        (gold.prp_done_q == gate.prp_done_q) && (gold.segq_q == gate.segq_q) &&
        (gold.segq_count_q == gate.segq_count_q) && (gold.segq_rd_q == gate.segq_rd_q) &&
        (gold.seg_state_q == gate.seg_state_q) && (gold.seg_pos_q == gate.seg_pos_q) &&
        (gold.outst_q == gate.outst_q) && (gold.stop_q == gate.stop_q) &&
        (gold.ctx_id_q == gate.ctx_id_q) && (gold.xwait_q == gate.xwait_q);
    same_idle = 1'b1;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (gold.busy_q[c]) begin
        same_idle = same_idle &&
            ((gold.err_q[c] == gate.err_q[c]) || (STOP_MASKS_ERR && gold.stop_q[c])) &&
            (gold.status_q[c] == gate.status_q[c]) && (32'(gold.xfer_q[c].func) < NUM_FUNC);
      end
      if ((gold.err_q[c] != gate.err_q[c]) && !(STOP_MASKS_ERR && gold.stop_q[c])) begin
        same_idle = same_idle && !gold.busy_q[c] && (gold.segq_count_q[c] == '0) &&
            !(3'(gold.seg_state_q[c]) inside {SEG_XLATE, SEG_XWAIT, SEG_RUN}) &&
            !(gold.atc_hold_q && (gold.atc_hold_ctx_q == 4'(c)));
      end
    end
    same_misc = (gold.fn_ctx_q == gate.fn_ctx_q) && (gold.prp_rr_q == gate.prp_rr_q) &&
        (gold.prp_req_valid_q == gate.prp_req_valid_q) && (gold.prp_req_q == gate.prp_req_q) &&
        (gold.atc_rr_q == gate.atc_rr_q) && (gold.atc_hold_q == gate.atc_hold_q) &&
        (gold.atc_hold_ctx_q == gate.atc_hold_ctx_q) && (gold.atc_hold_id_q == gate.atc_hold_id_q) &&
        (gold.park_sel_q == gate.park_sel_q) && (gold.park_ctx_q == gate.park_ctx_q) &&
        (gold.wr_hdr_pend_q == gate.wr_hdr_pend_q) &&
        (gold.wr_hdr_ctx_q == gate.wr_hdr_ctx_q) && (gold.run_q == gate.run_q) &&
        (gold.dead_valid_q == gate.dead_valid_q) && (gold.dead_done_q == gate.dead_done_q) &&
        (gold.dead_func_q == gate.dead_func_q) && (gold.ctx_express_q == gate.ctx_express_q) &&
        (gold.u_done_fifo.wr_ptr_q == gate.u_done_fifo.wr_ptr_q) &&
        (gold.u_done_fifo.rd_ptr_q == gate.u_done_fifo.rd_ptr_q) &&
        (gold.u_done_fifo.count_q == gate.u_done_fifo.count_q) &&
        (gold.u_done_fifo.run_q == gate.u_done_fifo.run_q);
    for (int i = 0; i < NUM_CTX; i++) begin
      same_misc = same_misc && (gold.u_done_fifo.entry_q[i] == gate.u_done_fifo.entry_q[i]);
    end
  end

  logic same_out;
  assign same_out = (gold_track_dma_xfer_ready == gate_track_dma_xfer_ready) &&
      (gold_dma_track_done_valid == gate_dma_track_done_valid) &&
      (gold_dma_track_done == gate_dma_track_done) &&
      (gold_dma_prp_req_valid == gate_dma_prp_req_valid) &&
      (gold_dma_prp_req == gate_dma_prp_req) && (gold_prp_dma_seg_ready == gate_prp_dma_seg_ready) &&
      (gold_dma_atc_req_valid == gate_dma_atc_req_valid) &&
      (gold_dma_atc_req == gate_dma_atc_req) && (gold_dma_atc_rel_valid == gate_dma_atc_rel_valid) &&
      (gold_dma_atc_rel == gate_dma_atc_rel) && (gold_dma_arb_bytes_valid == gate_dma_arb_bytes_valid) &&
      (gold_dma_arb_bytes_func == gate_dma_arb_bytes_func) &&
      (gold_dma_arb_bytes_count == gate_dma_arb_bytes_count) &&
      (gold_dma_fn_busy == gate_dma_fn_busy);

  // Both copies start from one state, with reset asserted in the first cycle. The PRP engine
  // sends segments only for a chunk it was asked for, an assumption of the PRP port that the
  // engine's bound checker asserts in simulation (a_prp_segment_open), and the queue and the park
  // store hand out transfers of existing functions.
  // Two functions keep the model small, and the flag under test is per context.
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    assume (same_cut);
    if (gold.pop_valid) assume (32'(gold.pop_xfer.func) < NUM_FUNC);
    if (gold.resume_valid) assume (32'(gold.resume_data.xfer.func) < NUM_FUNC);
    if (prp_dma_seg_valid) begin
      assume (gold.busy_q[prp_dma_seg.ctx] && gold.chunk_open_q[prp_dma_seg.ctx]);
    end
    if (!started) begin
      assume (!rst_n);
      assume (same_ctx && same_idle && same_misc);
    end else begin
      assert (same_ctx && same_idle && same_misc);
    end
    assert (same_feed);
    assert (same_out);
  end

endmodule
