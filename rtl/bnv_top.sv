// Barbet-NVMe host interface controller
module bnv_top
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_POOL = bnv_pkg::FULL_NUM_POOL,
    parameter int unsigned NUM_TAG = bnv_pkg::FULL_NUM_TAG
) (
    input logic clk,
    input logic rst_n,

    // RX TLP stream
    input logic pcie_rx_valid,
    output logic pcie_rx_ready,
    input logic [TLP_W-1:0] pcie_rx_data,
    input logic pcie_rx_sop,
    input logic pcie_rx_eop,
    input logic [TLP_DW-1:0] pcie_rx_dw_en,
    input logic [FUNC_W-1:0] pcie_rx_func,
    input logic [2:0] pcie_rx_bar,

    // TX TLP stream
    output logic pcie_tx_valid,
    input logic pcie_tx_ready,
    output logic [TLP_W-1:0] pcie_tx_data,
    output logic pcie_tx_sop,
    output logic pcie_tx_eop,
    output logic [TLP_DW-1:0] pcie_tx_dw_en,

    // Function sideband
    input logic [NUM_FUNC-1:0] fn_bme,
    input logic [NUM_FUNC-1:0] fn_vf_en,
    input logic [NUM_FUNC-1:0] fn_msix_en,
    input logic [NUM_FUNC-1:0] fn_msix_mask,
    input logic [NUM_FUNC-1:0] fn_ats_en,
    input logic [NUM_FUNC-1:0][2:0] fn_mps,
    input logic [NUM_FUNC-1:0][2:0] fn_mrrs,
    input logic [NUM_FUNC-1:0][15:0] fn_rid,
    input logic [NUM_FUNC-1:0] fn_flr_req,
    output logic [NUM_FUNC-1:0] fn_flr_done,

    // ATS port
    output logic ats_req_valid,
    input logic ats_req_ready,
    output ats_req_t ats_req,
    input logic ats_in_valid,
    output logic ats_in_ready,
    input ats_in_t ats_in,
    output logic ats_cpl_valid,
    input logic ats_cpl_ready,
    output ats_cpl_t ats_cpl,

    // Back-end streams
    output logic be_cmd_valid,
    input logic be_cmd_ready,
    output be_cmd_t be_cmd,
    input logic be_rsp_valid,
    output logic be_rsp_ready,
    input be_rsp_t be_rsp,

    // AXI4 data buffer
    output logic [AXI_ID_W-1:0] axi_awid,
    output logic [AXI_ADDR_W-1:0] axi_awaddr,
    output logic [7:0] axi_awlen,
    output logic [2:0] axi_awsize,
    output logic [1:0] axi_awburst,
    output logic axi_awvalid,
    input logic axi_awready,
    output logic [AXI_DATA_W-1:0] axi_wdata,
    output logic [AXI_DATA_W/8-1:0] axi_wstrb,
    output logic axi_wlast,
    output logic axi_wvalid,
    input logic axi_wready,
    input logic [AXI_ID_W-1:0] axi_bid,
    input logic [1:0] axi_bresp,
    input logic axi_bvalid,
    output logic axi_bready,
    output logic [AXI_ID_W-1:0] axi_arid,
    output logic [AXI_ADDR_W-1:0] axi_araddr,
    output logic [7:0] axi_arlen,
    output logic [2:0] axi_arsize,
    output logic [1:0] axi_arburst,
    output logic axi_arvalid,
    input logic axi_arready,
    input logic [AXI_ID_W-1:0] axi_rid,
    input logic [AXI_DATA_W-1:0] axi_rdata,
    input logic [1:0] axi_rresp,
    input logic axi_rlast,
    input logic axi_rvalid,
    output logic axi_rready,

    // Firmware APB
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    output logic [31:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,
    output logic fw_irq
);

  logic rst_sync_n;

  // Receive split
  logic rx_regs_mmio_valid;
  mmio_req_t rx_regs_mmio;
  logic rx_fetch_cpl_valid;
  logic rx_prp_cpl_valid;
  logic rx_dma_cpl_valid;
  rx_cpl_t rx_cpl_beat;
  logic rx_fw_drop_valid;

  // Register target
  logic regs_arb_db_valid;
  logic regs_arb_db_ready;
  db_event_t regs_arb_db;
  logic regs_fw_baddb_valid;
  baddb_t regs_fw_baddb;
  logic regs_tx_valid;
  logic regs_tx_ready;
  tx_hdr_t regs_tx_hdr;
  logic [TLP_W-1:0] regs_tx_data;
  logic regs_tx_last;
  logic regs_cpl_msix_valid;
  mmio_req_t regs_cpl_msix;
  logic cpl_regs_msix_rdata_valid;
  logic [63:0] cpl_regs_msix_rdata;
  logic regs_life_cc_valid;
  cc_event_t regs_life_cc;
  logic [NUM_FUNC-1:0][31:0] regs_fn_cc;

  // Lifecycle
  csts_t [NUM_FUNC-1:0] life_fn_csts;
  fn_state_e [NUM_FUNC-1:0] life_fn_state;
  logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen;
  logic [NUM_FUNC-1:0] life_fn_flr;
  logic life_regs_clear_valid;
  logic [FUNC_W-1:0] life_regs_clear_func;
  logic life_qctx_req_valid;
  logic life_qctx_req_ready;
  life_q_req_t life_qctx_req;
  logic life_qctx_req_pend;
  logic qctx_life_done_valid;
  logic qctx_life_done_ok;
  logic life_track_abort_valid;
  logic [FUNC_W-1:0] life_track_abort_func;
  logic track_life_abort_done_valid;
  logic [FUNC_W-1:0] track_life_abort_done_func;
  logic life_atc_flush_valid;
  logic [FUNC_W-1:0] life_atc_flush_func;
  logic life_cpl_clear_valid;
  logic [FUNC_W-1:0] life_cpl_clear_func;
  logic life_cpl_clear_msix;
  logic life_fw_event_valid;
  logic life_fw_event_ready;
  fw_event_t life_fw_event;
  logic fw_life_shn_ack_valid;
  logic [FUNC_W-1:0] fw_life_shn_ack_func;

  // Per-function busy flags for reset drain
  logic [NUM_FUNC-1:0] arb_fn_busy;
  logic [NUM_FUNC-1:0] fetch_fn_busy;
  logic [NUM_FUNC-1:0] track_fn_busy;
  logic [NUM_FUNC-1:0] prp_fn_busy;
  logic [NUM_FUNC-1:0] dma_fn_busy;
  logic [NUM_FUNC-1:0] atc_fn_busy;
  logic [NUM_FUNC-1:0] cpl_fn_busy;

  // Functions the DMA queue lets go express without a debt limit
  logic [NUM_FUNC-1:0] track_dma_fn_light;
  logic fetch_life_fatal_valid;
  logic [FUNC_W-1:0] fetch_life_fatal_func;
  logic cpl_life_fatal_valid;
  logic [FUNC_W-1:0] cpl_life_fatal_func;

  // Queue context store
  logic qctx_init_valid;
  q_init_t qctx_init;
  logic regs_qctx_init_done;
  logic arb_qctx_init_done;
  logic fetch_qctx_init_done;
  logic cpl_qctx_init_done;
  logic track_qctx_cmd_valid;
  logic track_qctx_cmd_ready;
  qcmd_t track_qctx_cmd;
  logic qctx_track_rsp_valid;
  logic qctx_track_rsp_ready;
  qcmd_rsp_t qctx_track_rsp;
  logic qctx_track_sqabort_valid;
  logic [QID_W-1:0] qctx_track_sqabort_sqid;
  logic track_qctx_sqabort_done_valid;

  // Arbiter
  logic arb_fw_baddb_valid;
  baddb_t arb_fw_baddb;
  logic arb_fetch_grant_valid;
  logic arb_fetch_grant_ready;
  grant_t arb_fetch_grant;
  logic fetch_arb_done_valid;
  logic fetch_arb_done_ready;
  fetch_done_t fetch_arb_done;
  // Slot releases. Every command the arbiter granted comes back exactly once, from the fetch
  // engine when its SQE is discarded or from the tracker when its tag is freed (an SQE dropped as
  // stale included), with admin set for an admin SQ. The window count, the slot counts and the
  // express rule all hang on these.
  logic fetch_arb_credit_valid;
  credit_rel_t fetch_arb_credit;
  logic track_arb_credit_valid;
  credit_rel_t track_arb_credit;
  logic track_arb_slot_valid;
  logic track_arb_slot_ready;
  slot_req_t track_arb_slot;
  logic arb_track_slot_grant_valid;
  logic [TAG_W-1:0] arb_track_slot_grant_tag;
  logic dma_arb_bytes_valid;
  logic [FUNC_W-1:0] dma_arb_bytes_func;
  logic [12:0] dma_arb_bytes_count;

  // Fetch
  logic fetch_atc_req_valid;
  logic fetch_atc_req_ready;
  atc_req_t fetch_atc_req;
  logic atc_fetch_rsp_valid;
  atc_rsp_t atc_fetch_rsp;
  logic fetch_atc_rel_valid;
  epoch_rel_t fetch_atc_rel;
  logic fetch_tx_valid;
  logic fetch_tx_ready;
  tx_hdr_t fetch_tx_hdr;
  logic [TLP_W-1:0] fetch_tx_data;
  logic fetch_tx_last;
  logic fetch_track_sqe_valid;
  logic fetch_track_sqe_ready;
  sqe_msg_t fetch_track_sqe;
  logic fetch_track_express_valid;
  logic fetch_track_express_ready;
  sqe_msg_t fetch_track_express;
  logic cpl_fetch_sqhd_valid;
  logic [QID_W-1:0] cpl_fetch_sqhd_qid;
  logic [QPTR_W-1:0] fetch_cpl_sqhd;

  // Tracker
  logic track_dma_xfer_valid;
  logic track_dma_xfer_ready;
  xfer_req_t track_dma_xfer;
  logic track_dma_abort_valid;
  logic [TAG_W-1:0] track_dma_abort_tag;
  logic dma_track_done_valid;
  logic dma_track_done_ready;
  xfer_done_t dma_track_done;
  logic track_cpl_cqe_valid;
  logic track_cpl_cqe_ready;
  cqe_req_t track_cpl_cqe;
  logic cpl_track_free_valid;
  logic [TAG_W-1:0] cpl_track_free_tag;
  logic [NUM_FUNC-1:0][CPL_ROOM_W-1:0] cpl_track_room;
  logic track_fw_event_valid;
  logic track_fw_event_ready;
  fw_event_t track_fw_event;

  // PRP engine
  logic dma_prp_req_valid;
  logic dma_prp_req_ready;
  prp_req_t dma_prp_req;
  logic prp_dma_seg_valid;
  logic prp_dma_seg_ready;
  prp_seg_t prp_dma_seg;
  logic [NUM_XCTX-1:0] dma_prp_ctx_live;
  logic prp_atc_req_valid;
  logic prp_atc_req_ready;
  atc_req_t prp_atc_req;
  logic atc_prp_rsp_valid;
  atc_rsp_t atc_prp_rsp;
  logic prp_atc_rel_valid;
  epoch_rel_t prp_atc_rel;
  logic prp_tx_valid;
  logic prp_tx_ready;
  tx_hdr_t prp_tx_hdr;
  logic [TLP_W-1:0] prp_tx_data;
  logic prp_tx_last;

  // DMA engine
  logic dma_atc_req_valid;
  logic dma_atc_req_ready;
  atc_req_t dma_atc_req;
  logic atc_dma_rsp_valid;
  atc_rsp_t atc_dma_rsp;
  logic dma_atc_rel_valid;
  epoch_rel_t dma_atc_rel;
  logic dma_tx_rd_valid;
  logic dma_tx_rd_ready;
  tx_hdr_t dma_tx_rd_hdr;
  logic [TLP_W-1:0] dma_tx_rd_data;
  logic dma_tx_rd_last;
  logic dma_tx_wr_valid;
  logic dma_tx_wr_ready;
  tx_hdr_t dma_tx_wr_hdr;
  logic [TLP_W-1:0] dma_tx_wr_data;
  logic dma_tx_wr_last;

  // Completion engine
  logic cpl_atc_req_valid;
  logic cpl_atc_req_ready;
  atc_req_t cpl_atc_req;
  logic atc_cpl_rsp_valid;
  atc_rsp_t atc_cpl_rsp;
  logic cpl_atc_rel_valid;
  epoch_rel_t cpl_atc_rel;
  logic cpl_tx_valid;
  logic cpl_tx_ready;
  tx_hdr_t cpl_tx_hdr;
  logic [TLP_W-1:0] cpl_tx_data;
  logic cpl_tx_last;
  logic cpl_tx_null;

  // Transmit
  logic tx_atc_rel_valid;
  epoch_rel_t tx_atc_rel;
  // Reads cut at the bus master cutoff, for the owners of their tags
  logic tx_rd_drop_valid;
  logic [RD_TAG_W-1:0] tx_rd_drop_tag;
  // Sent or cut, for each DMA MWr
  logic tx_dma_wr_hdr_valid;
  logic tx_dma_wr_hdr_cut;
  // Sent or cut, for each PRP list read
  logic tx_prp_hdr_valid;

  // Firmware configuration
  fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg;
  glb_cfg_t fw_glb_cfg;
  logic [ADMIT_W-1:0] fw_arb_admit_window;

  bnv_reset_sync u_reset_sync (
      .clk(clk),
      .rst_async_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  bnv_pcie_rx #(
      .NUM_FUNC(NUM_FUNC)
  ) u_pcie_rx (
      .clk(clk),
      .rst_n(rst_sync_n),
      .pcie_rx_valid(pcie_rx_valid),
      .pcie_rx_ready(pcie_rx_ready),
      .pcie_rx_data(pcie_rx_data),
      .pcie_rx_sop(pcie_rx_sop),
      .pcie_rx_eop(pcie_rx_eop),
      .pcie_rx_dw_en(pcie_rx_dw_en),
      .pcie_rx_func(pcie_rx_func),
      .pcie_rx_bar(pcie_rx_bar),
      .fn_bme(fn_bme),
      .rx_regs_mmio_valid(rx_regs_mmio_valid),
      .rx_regs_mmio(rx_regs_mmio),
      .rx_fetch_cpl_valid(rx_fetch_cpl_valid),
      .rx_prp_cpl_valid(rx_prp_cpl_valid),
      .rx_dma_cpl_valid(rx_dma_cpl_valid),
      .rx_cpl_beat(rx_cpl_beat),
      .rx_fw_drop_valid(rx_fw_drop_valid)
  );

  bnv_regs #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_POOL(NUM_POOL)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_sync_n),
      .rx_regs_mmio_valid(rx_regs_mmio_valid),
      .rx_regs_mmio(rx_regs_mmio),
      .regs_arb_db_valid(regs_arb_db_valid),
      .regs_arb_db_ready(regs_arb_db_ready),
      .regs_arb_db(regs_arb_db),
      .regs_fw_baddb_valid(regs_fw_baddb_valid),
      .regs_fw_baddb(regs_fw_baddb),
      .regs_tx_valid(regs_tx_valid),
      .regs_tx_ready(regs_tx_ready),
      .regs_tx_hdr(regs_tx_hdr),
      .regs_tx_data(regs_tx_data),
      .regs_tx_last(regs_tx_last),
      .regs_cpl_msix_valid(regs_cpl_msix_valid),
      .regs_cpl_msix(regs_cpl_msix),
      .cpl_regs_msix_rdata_valid(cpl_regs_msix_rdata_valid),
      .cpl_regs_msix_rdata(cpl_regs_msix_rdata),
      .regs_life_cc_valid(regs_life_cc_valid),
      .regs_life_cc(regs_life_cc),
      .regs_fn_cc(regs_fn_cc),
      .life_fn_csts(life_fn_csts),
      .life_fn_state(life_fn_state),
      .life_fn_flr(life_fn_flr),
      .life_regs_clear_valid(life_regs_clear_valid),
      .life_regs_clear_func(life_regs_clear_func),
      .qctx_init_valid(qctx_init_valid),
      .qctx_init(qctx_init),
      .regs_qctx_init_done(regs_qctx_init_done),
      .fn_rid(fn_rid),
      .fw_glb_cfg(fw_glb_cfg),
      .fw_fn_cfg(fw_fn_cfg)
  );

  bnv_life #(
      .NUM_FUNC(NUM_FUNC)
  ) u_life (
      .clk(clk),
      .rst_n(rst_sync_n),
      .regs_life_cc_valid(regs_life_cc_valid),
      .regs_life_cc(regs_life_cc),
      .fn_flr_req(fn_flr_req),
      .fn_flr_done(fn_flr_done),
      .fn_vf_en(fn_vf_en),
      .fn_bme(fn_bme),
      .life_fn_csts(life_fn_csts),
      .life_fn_state(life_fn_state),
      .life_fn_gen(life_fn_gen),
      .life_fn_flr(life_fn_flr),
      .life_regs_clear_valid(life_regs_clear_valid),
      .life_regs_clear_func(life_regs_clear_func),
      .life_qctx_req_valid(life_qctx_req_valid),
      .life_qctx_req_ready(life_qctx_req_ready),
      .life_qctx_req_pend(life_qctx_req_pend),
      .life_qctx_req(life_qctx_req),
      .qctx_life_done_valid(qctx_life_done_valid),
      .qctx_life_done_ok(qctx_life_done_ok),
      .life_track_abort_valid(life_track_abort_valid),
      .life_track_abort_func(life_track_abort_func),
      .track_life_abort_done_valid(track_life_abort_done_valid),
      .track_life_abort_done_func(track_life_abort_done_func),
      .life_atc_flush_valid(life_atc_flush_valid),
      .life_atc_flush_func(life_atc_flush_func),
      .life_cpl_clear_valid(life_cpl_clear_valid),
      .life_cpl_clear_func(life_cpl_clear_func),
      .life_cpl_clear_msix(life_cpl_clear_msix),
      .life_fw_event_valid(life_fw_event_valid),
      .life_fw_event_ready(life_fw_event_ready),
      .life_fw_event(life_fw_event),
      .fw_life_shn_ack_valid(fw_life_shn_ack_valid),
      .fw_life_shn_ack_func(fw_life_shn_ack_func),
      .arb_fn_busy(arb_fn_busy),
      .fetch_fn_busy(fetch_fn_busy),
      .track_fn_busy(track_fn_busy),
      .prp_fn_busy(prp_fn_busy),
      .dma_fn_busy(dma_fn_busy),
      .atc_fn_busy(atc_fn_busy),
      .cpl_fn_busy(cpl_fn_busy),
      .fetch_life_fatal_valid(fetch_life_fatal_valid),
      .fetch_life_fatal_func(fetch_life_fatal_func),
      .cpl_life_fatal_valid(cpl_life_fatal_valid),
      .cpl_life_fatal_func(cpl_life_fatal_func),
      .fw_glb_cfg(fw_glb_cfg)
  );

  bnv_qctx #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_POOL(NUM_POOL)
  ) u_qctx (
      .clk(clk),
      .rst_n(rst_sync_n),
      .life_qctx_req_valid(life_qctx_req_valid),
      .life_qctx_req_ready(life_qctx_req_ready),
      .life_qctx_req_pend(life_qctx_req_pend),
      .life_qctx_req(life_qctx_req),
      .qctx_life_done_valid(qctx_life_done_valid),
      .qctx_life_done_ok(qctx_life_done_ok),
      .track_qctx_cmd_valid(track_qctx_cmd_valid),
      .track_qctx_cmd_ready(track_qctx_cmd_ready),
      .track_qctx_cmd(track_qctx_cmd),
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
      .track_qctx_sqabort_done_valid(track_qctx_sqabort_done_valid),
      .regs_fn_cc(regs_fn_cc),
      .life_fn_gen(life_fn_gen),
      .fw_fn_cfg(fw_fn_cfg),
      .fw_glb_cfg(fw_glb_cfg)
  );

  bnv_arb #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_POOL(NUM_POOL),
      .NUM_TAG(NUM_TAG)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_sync_n),
      .regs_arb_db_valid(regs_arb_db_valid),
      .regs_arb_db_ready(regs_arb_db_ready),
      .regs_arb_db(regs_arb_db),
      .arb_fw_baddb_valid(arb_fw_baddb_valid),
      .arb_fw_baddb(arb_fw_baddb),
      .qctx_init_valid(qctx_init_valid),
      .qctx_init(qctx_init),
      .arb_qctx_init_done(arb_qctx_init_done),
      .arb_fetch_grant_valid(arb_fetch_grant_valid),
      .arb_fetch_grant_ready(arb_fetch_grant_ready),
      .arb_fetch_grant(arb_fetch_grant),
      .fetch_arb_done_valid(fetch_arb_done_valid),
      .fetch_arb_done_ready(fetch_arb_done_ready),
      .fetch_arb_done(fetch_arb_done),
      .fetch_arb_credit_valid(fetch_arb_credit_valid),
      .fetch_arb_credit(fetch_arb_credit),
      .track_arb_credit_valid(track_arb_credit_valid),
      .track_arb_credit(track_arb_credit),
      .track_arb_slot_valid(track_arb_slot_valid),
      .track_arb_slot_ready(track_arb_slot_ready),
      .track_arb_slot(track_arb_slot),
      .arb_track_slot_grant_valid(arb_track_slot_grant_valid),
      .arb_track_slot_grant_tag(arb_track_slot_grant_tag),
      .dma_arb_bytes_valid(dma_arb_bytes_valid),
      .dma_arb_bytes_func(dma_arb_bytes_func),
      .dma_arb_bytes_count(dma_arb_bytes_count),
      .life_fn_state(life_fn_state),
      .life_fn_gen(life_fn_gen),
      .regs_fn_cc(regs_fn_cc),
      .fw_fn_cfg(fw_fn_cfg),
      .fw_glb_cfg(fw_glb_cfg),
      .fw_arb_admit_window(fw_arb_admit_window),
      .fn_mrrs(fn_mrrs),
      .arb_fn_busy(arb_fn_busy)
  );

  bnv_fetch #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_POOL(NUM_POOL)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_sync_n),
      .arb_fetch_grant_valid(arb_fetch_grant_valid),
      .arb_fetch_grant_ready(arb_fetch_grant_ready),
      .arb_fetch_grant(arb_fetch_grant),
      .fetch_arb_done_valid(fetch_arb_done_valid),
      .fetch_arb_done_ready(fetch_arb_done_ready),
      .fetch_arb_done(fetch_arb_done),
      .fetch_arb_credit_valid(fetch_arb_credit_valid),
      .fetch_arb_credit(fetch_arb_credit),
      .fetch_atc_req_valid(fetch_atc_req_valid),
      .fetch_atc_req_ready(fetch_atc_req_ready),
      .fetch_atc_req(fetch_atc_req),
      .atc_fetch_rsp_valid(atc_fetch_rsp_valid),
      .atc_fetch_rsp(atc_fetch_rsp),
      .fetch_atc_rel_valid(fetch_atc_rel_valid),
      .fetch_atc_rel(fetch_atc_rel),
      .fetch_tx_valid(fetch_tx_valid),
      .fetch_tx_ready(fetch_tx_ready),
      .fetch_tx_hdr(fetch_tx_hdr),
      .fetch_tx_data(fetch_tx_data),
      .fetch_tx_last(fetch_tx_last),
      .rx_fetch_cpl_valid(rx_fetch_cpl_valid),
      .rx_cpl_beat(rx_cpl_beat),
      .tx_rd_drop_valid(tx_rd_drop_valid),
      .tx_rd_drop_tag(tx_rd_drop_tag),
      .fetch_track_sqe_valid(fetch_track_sqe_valid),
      .fetch_track_sqe_ready(fetch_track_sqe_ready),
      .fetch_track_sqe(fetch_track_sqe),
      .fetch_track_express_valid(fetch_track_express_valid),
      .fetch_track_express_ready(fetch_track_express_ready),
      .fetch_track_express(fetch_track_express),
      .qctx_init_valid(qctx_init_valid),
      .qctx_init(qctx_init),
      .fetch_qctx_init_done(fetch_qctx_init_done),
      .cpl_fetch_sqhd_valid(cpl_fetch_sqhd_valid),
      .cpl_fetch_sqhd_qid(cpl_fetch_sqhd_qid),
      .fetch_cpl_sqhd(fetch_cpl_sqhd),
      .fetch_life_fatal_valid(fetch_life_fatal_valid),
      .fetch_life_fatal_func(fetch_life_fatal_func),
      .fetch_fn_busy(fetch_fn_busy),
      .life_fn_gen(life_fn_gen),
      .life_fn_state(life_fn_state),
      .fn_rid(fn_rid),
      .fn_bme(fn_bme),
      .fw_glb_cfg(fw_glb_cfg)
  );

  bnv_track #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAG(NUM_TAG)
  ) u_track (
      .clk(clk),
      .rst_n(rst_sync_n),
      .fetch_track_sqe_valid(fetch_track_sqe_valid),
      .fetch_track_sqe_ready(fetch_track_sqe_ready),
      .fetch_track_sqe(fetch_track_sqe),
      .fetch_track_express_valid(fetch_track_express_valid),
      .fetch_track_express_ready(fetch_track_express_ready),
      .fetch_track_express(fetch_track_express),
      .be_cmd_valid(be_cmd_valid),
      .be_cmd_ready(be_cmd_ready),
      .be_cmd(be_cmd),
      .be_rsp_valid(be_rsp_valid),
      .be_rsp_ready(be_rsp_ready),
      .be_rsp(be_rsp),
      .track_qctx_cmd_valid(track_qctx_cmd_valid),
      .track_qctx_cmd_ready(track_qctx_cmd_ready),
      .track_qctx_cmd(track_qctx_cmd),
      .qctx_track_rsp_valid(qctx_track_rsp_valid),
      .qctx_track_rsp_ready(qctx_track_rsp_ready),
      .qctx_track_rsp(qctx_track_rsp),
      .track_dma_xfer_valid(track_dma_xfer_valid),
      .track_dma_xfer_ready(track_dma_xfer_ready),
      .track_dma_xfer(track_dma_xfer),
      .track_dma_abort_valid(track_dma_abort_valid),
      .track_dma_abort_tag(track_dma_abort_tag),
      .dma_track_done_valid(dma_track_done_valid),
      .dma_track_done_ready(dma_track_done_ready),
      .dma_track_done(dma_track_done),
      .track_cpl_cqe_valid(track_cpl_cqe_valid),
      .track_cpl_cqe_ready(track_cpl_cqe_ready),
      .track_cpl_cqe(track_cpl_cqe),
      .cpl_track_free_valid(cpl_track_free_valid),
      .cpl_track_free_tag(cpl_track_free_tag),
      .cpl_track_room(cpl_track_room),
      .track_arb_credit_valid(track_arb_credit_valid),
      .track_arb_credit(track_arb_credit),
      .track_arb_slot_valid(track_arb_slot_valid),
      .track_arb_slot_ready(track_arb_slot_ready),
      .track_arb_slot(track_arb_slot),
      .arb_track_slot_grant_valid(arb_track_slot_grant_valid),
      .arb_track_slot_grant_tag(arb_track_slot_grant_tag),
      .life_track_abort_valid(life_track_abort_valid),
      .life_track_abort_func(life_track_abort_func),
      .track_life_abort_done_valid(track_life_abort_done_valid),
      .track_life_abort_done_func(track_life_abort_done_func),
      .qctx_track_sqabort_valid(qctx_track_sqabort_valid),
      .qctx_track_sqabort_sqid(qctx_track_sqabort_sqid),
      .track_qctx_sqabort_done_valid(track_qctx_sqabort_done_valid),
      .track_fw_event_valid(track_fw_event_valid),
      .track_fw_event_ready(track_fw_event_ready),
      .track_fw_event(track_fw_event),
      .track_fn_busy(track_fn_busy),
      .track_dma_fn_light(track_dma_fn_light),
      .life_fn_gen(life_fn_gen),
      .life_fn_state(life_fn_state),
      .fw_fn_cfg(fw_fn_cfg),
      .fw_glb_cfg(fw_glb_cfg)
  );

  bnv_prp #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAG(NUM_TAG)
  ) u_prp (
      .clk(clk),
      .rst_n(rst_sync_n),
      .dma_prp_req_valid(dma_prp_req_valid),
      .dma_prp_req_ready(dma_prp_req_ready),
      .dma_prp_req(dma_prp_req),
      .prp_dma_seg_valid(prp_dma_seg_valid),
      .prp_dma_seg_ready(prp_dma_seg_ready),
      .prp_dma_seg(prp_dma_seg),
      .dma_prp_ctx_live(dma_prp_ctx_live),
      .prp_atc_req_valid(prp_atc_req_valid),
      .prp_atc_req_ready(prp_atc_req_ready),
      .prp_atc_req(prp_atc_req),
      .atc_prp_rsp_valid(atc_prp_rsp_valid),
      .atc_prp_rsp(atc_prp_rsp),
      .prp_atc_rel_valid(prp_atc_rel_valid),
      .prp_atc_rel(prp_atc_rel),
      .prp_tx_valid(prp_tx_valid),
      .prp_tx_ready(prp_tx_ready),
      .prp_tx_hdr(prp_tx_hdr),
      .prp_tx_data(prp_tx_data),
      .prp_tx_last(prp_tx_last),
      .rx_prp_cpl_valid(rx_prp_cpl_valid),
      .rx_cpl_beat(rx_cpl_beat),
      .tx_rd_drop_valid(tx_rd_drop_valid),
      .tx_rd_drop_tag(tx_rd_drop_tag),
      .tx_prp_hdr_valid(tx_prp_hdr_valid),
      .prp_fn_busy(prp_fn_busy),
      .regs_fn_cc(regs_fn_cc),
      .life_fn_gen(life_fn_gen),
      .fn_bme(fn_bme),
      .fn_mrrs(fn_mrrs),
      .fn_rid(fn_rid),
      .fw_glb_cfg(fw_glb_cfg)
  );

  bnv_dma #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAG(NUM_TAG)
  ) u_dma (
      .clk(clk),
      .rst_n(rst_sync_n),
      .track_dma_xfer_valid(track_dma_xfer_valid),
      .track_dma_xfer_ready(track_dma_xfer_ready),
      .track_dma_xfer(track_dma_xfer),
      .track_dma_abort_valid(track_dma_abort_valid),
      .track_dma_abort_tag(track_dma_abort_tag),
      .dma_track_done_valid(dma_track_done_valid),
      .dma_track_done_ready(dma_track_done_ready),
      .dma_track_done(dma_track_done),
      .dma_prp_req_valid(dma_prp_req_valid),
      .dma_prp_req_ready(dma_prp_req_ready),
      .dma_prp_req(dma_prp_req),
      .prp_dma_seg_valid(prp_dma_seg_valid),
      .prp_dma_seg_ready(prp_dma_seg_ready),
      .prp_dma_seg(prp_dma_seg),
      .dma_prp_ctx_live(dma_prp_ctx_live),
      .dma_atc_req_valid(dma_atc_req_valid),
      .dma_atc_req_ready(dma_atc_req_ready),
      .dma_atc_req(dma_atc_req),
      .atc_dma_rsp_valid(atc_dma_rsp_valid),
      .atc_dma_rsp(atc_dma_rsp),
      .dma_atc_rel_valid(dma_atc_rel_valid),
      .dma_atc_rel(dma_atc_rel),
      .dma_tx_rd_valid(dma_tx_rd_valid),
      .dma_tx_rd_ready(dma_tx_rd_ready),
      .dma_tx_rd_hdr(dma_tx_rd_hdr),
      .dma_tx_rd_data(dma_tx_rd_data),
      .dma_tx_rd_last(dma_tx_rd_last),
      .dma_tx_wr_valid(dma_tx_wr_valid),
      .dma_tx_wr_ready(dma_tx_wr_ready),
      .dma_tx_wr_hdr(dma_tx_wr_hdr),
      .dma_tx_wr_data(dma_tx_wr_data),
      .dma_tx_wr_last(dma_tx_wr_last),
      .rx_dma_cpl_valid(rx_dma_cpl_valid),
      .rx_cpl_beat(rx_cpl_beat),
      .tx_rd_drop_valid(tx_rd_drop_valid),
      .tx_rd_drop_tag(tx_rd_drop_tag),
      .tx_dma_wr_hdr_valid(tx_dma_wr_hdr_valid),
      .tx_dma_wr_hdr_cut(tx_dma_wr_hdr_cut),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .dma_arb_bytes_valid(dma_arb_bytes_valid),
      .dma_arb_bytes_func(dma_arb_bytes_func),
      .dma_arb_bytes_count(dma_arb_bytes_count),
      .dma_fn_busy(dma_fn_busy),
      .track_dma_fn_light(track_dma_fn_light),
      .life_fn_gen(life_fn_gen),
      .life_fn_state(life_fn_state),
      .fn_bme(fn_bme),
      .fn_mps(fn_mps),
      .fn_mrrs(fn_mrrs),
      .fn_rid(fn_rid),
      .fw_fn_cfg(fw_fn_cfg),
      .fw_glb_cfg(fw_glb_cfg)
  );

  bnv_atc #(
      .NUM_FUNC(NUM_FUNC)
  ) u_atc (
      .clk(clk),
      .rst_n(rst_sync_n),
      .fetch_atc_req_valid(fetch_atc_req_valid),
      .fetch_atc_req_ready(fetch_atc_req_ready),
      .fetch_atc_req(fetch_atc_req),
      .atc_fetch_rsp_valid(atc_fetch_rsp_valid),
      .atc_fetch_rsp(atc_fetch_rsp),
      .prp_atc_req_valid(prp_atc_req_valid),
      .prp_atc_req_ready(prp_atc_req_ready),
      .prp_atc_req(prp_atc_req),
      .atc_prp_rsp_valid(atc_prp_rsp_valid),
      .atc_prp_rsp(atc_prp_rsp),
      .dma_atc_req_valid(dma_atc_req_valid),
      .dma_atc_req_ready(dma_atc_req_ready),
      .dma_atc_req(dma_atc_req),
      .atc_dma_rsp_valid(atc_dma_rsp_valid),
      .atc_dma_rsp(atc_dma_rsp),
      .cpl_atc_req_valid(cpl_atc_req_valid),
      .cpl_atc_req_ready(cpl_atc_req_ready),
      .cpl_atc_req(cpl_atc_req),
      .atc_cpl_rsp_valid(atc_cpl_rsp_valid),
      .atc_cpl_rsp(atc_cpl_rsp),
      .fetch_atc_rel_valid(fetch_atc_rel_valid),
      .fetch_atc_rel(fetch_atc_rel),
      .prp_atc_rel_valid(prp_atc_rel_valid),
      .prp_atc_rel(prp_atc_rel),
      .dma_atc_rel_valid(dma_atc_rel_valid),
      .dma_atc_rel(dma_atc_rel),
      .tx_atc_rel_valid(tx_atc_rel_valid),
      .tx_atc_rel(tx_atc_rel),
      .cpl_atc_rel_valid(cpl_atc_rel_valid),
      .cpl_atc_rel(cpl_atc_rel),
      .ats_req_valid(ats_req_valid),
      .ats_req_ready(ats_req_ready),
      .ats_req(ats_req),
      .ats_in_valid(ats_in_valid),
      .ats_in_ready(ats_in_ready),
      .ats_in(ats_in),
      .ats_cpl_valid(ats_cpl_valid),
      .ats_cpl_ready(ats_cpl_ready),
      .ats_cpl(ats_cpl),
      .life_atc_flush_valid(life_atc_flush_valid),
      .life_atc_flush_func(life_atc_flush_func),
      .atc_fn_busy(atc_fn_busy),
      .fn_ats_en(fn_ats_en),
      .fn_bme(fn_bme),
      .life_fn_state(life_fn_state),
      .life_fn_gen(life_fn_gen),
      .fw_fn_cfg(fw_fn_cfg)
  );

  bnv_cpl #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_POOL(NUM_POOL),
      .NUM_TAG(NUM_TAG)
  ) u_cpl (
      .clk(clk),
      .rst_n(rst_sync_n),
      .track_cpl_cqe_valid(track_cpl_cqe_valid),
      .track_cpl_cqe_ready(track_cpl_cqe_ready),
      .track_cpl_cqe(track_cpl_cqe),
      .cpl_track_free_valid(cpl_track_free_valid),
      .cpl_track_free_tag(cpl_track_free_tag),
      .cpl_track_room(cpl_track_room),
      .qctx_init_valid(qctx_init_valid),
      .qctx_init(qctx_init),
      .cpl_qctx_init_done(cpl_qctx_init_done),
      .cpl_fetch_sqhd_valid(cpl_fetch_sqhd_valid),
      .cpl_fetch_sqhd_qid(cpl_fetch_sqhd_qid),
      .fetch_cpl_sqhd(fetch_cpl_sqhd),
      .cpl_atc_req_valid(cpl_atc_req_valid),
      .cpl_atc_req_ready(cpl_atc_req_ready),
      .cpl_atc_req(cpl_atc_req),
      .atc_cpl_rsp_valid(atc_cpl_rsp_valid),
      .atc_cpl_rsp(atc_cpl_rsp),
      .cpl_atc_rel_valid(cpl_atc_rel_valid),
      .cpl_atc_rel(cpl_atc_rel),
      .cpl_tx_valid(cpl_tx_valid),
      .cpl_tx_ready(cpl_tx_ready),
      .cpl_tx_hdr(cpl_tx_hdr),
      .cpl_tx_data(cpl_tx_data),
      .cpl_tx_last(cpl_tx_last),
      .cpl_tx_null(cpl_tx_null),
      .regs_cpl_msix_valid(regs_cpl_msix_valid),
      .regs_cpl_msix(regs_cpl_msix),
      .cpl_regs_msix_rdata_valid(cpl_regs_msix_rdata_valid),
      .cpl_regs_msix_rdata(cpl_regs_msix_rdata),
      .life_cpl_clear_valid(life_cpl_clear_valid),
      .life_cpl_clear_func(life_cpl_clear_func),
      .life_cpl_clear_msix(life_cpl_clear_msix),
      .cpl_life_fatal_valid(cpl_life_fatal_valid),
      .cpl_life_fatal_func(cpl_life_fatal_func),
      .cpl_fn_busy(cpl_fn_busy),
      .life_fn_gen(life_fn_gen),
      .life_fn_state(life_fn_state),
      .fn_bme(fn_bme),
      .fn_ats_en(fn_ats_en),
      .fn_msix_en(fn_msix_en),
      .fn_msix_mask(fn_msix_mask),
      .fw_fn_cfg(fw_fn_cfg)
  );

  bnv_pcie_tx #(
      .NUM_FUNC(NUM_FUNC)
  ) u_pcie_tx (
      .clk(clk),
      .rst_n(rst_sync_n),
      .regs_tx_valid(regs_tx_valid),
      .regs_tx_ready(regs_tx_ready),
      .regs_tx_hdr(regs_tx_hdr),
      .regs_tx_data(regs_tx_data),
      .regs_tx_last(regs_tx_last),
      .cpl_tx_valid(cpl_tx_valid),
      .cpl_tx_ready(cpl_tx_ready),
      .cpl_tx_hdr(cpl_tx_hdr),
      .cpl_tx_data(cpl_tx_data),
      .cpl_tx_last(cpl_tx_last),
      .cpl_tx_null(cpl_tx_null),
      .fetch_tx_valid(fetch_tx_valid),
      .fetch_tx_ready(fetch_tx_ready),
      .fetch_tx_hdr(fetch_tx_hdr),
      .fetch_tx_data(fetch_tx_data),
      .fetch_tx_last(fetch_tx_last),
      .prp_tx_valid(prp_tx_valid),
      .prp_tx_ready(prp_tx_ready),
      .prp_tx_hdr(prp_tx_hdr),
      .prp_tx_data(prp_tx_data),
      .prp_tx_last(prp_tx_last),
      .dma_tx_rd_valid(dma_tx_rd_valid),
      .dma_tx_rd_ready(dma_tx_rd_ready),
      .dma_tx_rd_hdr(dma_tx_rd_hdr),
      .dma_tx_rd_data(dma_tx_rd_data),
      .dma_tx_rd_last(dma_tx_rd_last),
      .dma_tx_wr_valid(dma_tx_wr_valid),
      .dma_tx_wr_ready(dma_tx_wr_ready),
      .dma_tx_wr_hdr(dma_tx_wr_hdr),
      .dma_tx_wr_data(dma_tx_wr_data),
      .dma_tx_wr_last(dma_tx_wr_last),
      .pcie_tx_valid(pcie_tx_valid),
      .pcie_tx_ready(pcie_tx_ready),
      .pcie_tx_data(pcie_tx_data),
      .pcie_tx_sop(pcie_tx_sop),
      .pcie_tx_eop(pcie_tx_eop),
      .pcie_tx_dw_en(pcie_tx_dw_en),
      .tx_atc_rel_valid(tx_atc_rel_valid),
      .tx_atc_rel(tx_atc_rel),
      .tx_rd_drop_valid(tx_rd_drop_valid),
      .tx_rd_drop_tag(tx_rd_drop_tag),
      .tx_dma_wr_hdr_valid(tx_dma_wr_hdr_valid),
      .tx_dma_wr_hdr_cut(tx_dma_wr_hdr_cut),
      .tx_prp_hdr_valid(tx_prp_hdr_valid),
      .fn_bme(fn_bme),
      .fn_rid(fn_rid)
  );

  bnv_fw_regs #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_POOL(NUM_POOL),
      .NUM_TAG(NUM_TAG)
  ) u_fw_regs (
      .clk(clk),
      .rst_n(rst_sync_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .fw_irq(fw_irq),
      .regs_fw_baddb_valid(regs_fw_baddb_valid),
      .regs_fw_baddb(regs_fw_baddb),
      .arb_fw_baddb_valid(arb_fw_baddb_valid),
      .arb_fw_baddb(arb_fw_baddb),
      .track_fw_event_valid(track_fw_event_valid),
      .track_fw_event_ready(track_fw_event_ready),
      .track_fw_event(track_fw_event),
      .life_fw_event_valid(life_fw_event_valid),
      .life_fw_event_ready(life_fw_event_ready),
      .life_fw_event(life_fw_event),
      .rx_fw_drop_valid(rx_fw_drop_valid),
      .fw_life_shn_ack_valid(fw_life_shn_ack_valid),
      .fw_life_shn_ack_func(fw_life_shn_ack_func),
      .life_fn_state(life_fn_state),
      .fw_fn_cfg(fw_fn_cfg),
      .fw_glb_cfg(fw_glb_cfg),
      .fw_arb_admit_window(fw_arb_admit_window)
  );

endmodule
