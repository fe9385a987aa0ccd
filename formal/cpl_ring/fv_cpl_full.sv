// Full-CQ rule of the completion engine on one 2-entry CQ, deep enough to pass a wrap
module fv_cpl_full
  import bnv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_req_go,
    input logic in_req_tag,
    input logic in_req_stale,
    input logic in_tx_ready,
    input logic in_host_pop
);

  localparam int unsigned NUM_FUNC = 1;
  localparam int unsigned NUM_POOL = 1;
  localparam int unsigned NUM_TAG = 16;
  localparam int unsigned NUM_T = 2;
  localparam int unsigned CQ_ID = 1;
  localparam int unsigned PHASE_BIT = 112;
  localparam int unsigned CID_LSB = 96;
  localparam logic [ADDR_W-1:0] CQ_BASE = ADDR_W'(32'h0000_2000);

  logic track_cpl_cqe_valid;
  logic track_cpl_cqe_ready;
  cqe_req_t track_cpl_cqe;
  logic cpl_track_free_valid;
  logic [TAG_W-1:0] cpl_track_free_tag;
  logic qctx_init_valid;
  q_init_t qctx_init;
  logic cpl_qctx_init_done;
  logic cpl_atc_req_valid;
  logic cpl_tx_valid;
  tx_hdr_t cpl_tx_hdr;
  logic [TLP_W-1:0] cpl_tx_data;
  logic cpl_life_fatal_valid;

  // The CQ is made at reset with interrupts off and no translation, which leaves the slot
  // arithmetic alone and keeps the unrolled model small enough for the wrap
  bnv_cpl #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_POOL(NUM_POOL),
      .NUM_TAG (NUM_TAG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .track_cpl_cqe_valid(track_cpl_cqe_valid),
      .track_cpl_cqe_ready(track_cpl_cqe_ready),
      .track_cpl_cqe(track_cpl_cqe),
      .cpl_track_free_valid(cpl_track_free_valid),
      .cpl_track_free_tag(cpl_track_free_tag),
      .cpl_track_room(),
      .qctx_init_valid(qctx_init_valid),
      .qctx_init(qctx_init),
      .cpl_qctx_init_done(cpl_qctx_init_done),
      .cpl_fetch_sqhd_valid(),
      .cpl_fetch_sqhd_qid(),
      .fetch_cpl_sqhd('0),
      .cpl_atc_req_valid(cpl_atc_req_valid),
      .cpl_atc_req_ready(1'b1),
      .cpl_atc_req(),
      .atc_cpl_rsp_valid(1'b0),
      .atc_cpl_rsp('0),
      .cpl_atc_rel_valid(),
      .cpl_atc_rel(),
      .cpl_tx_valid(cpl_tx_valid),
      .cpl_tx_ready(in_tx_ready),
      .cpl_tx_hdr(cpl_tx_hdr),
      .cpl_tx_data(cpl_tx_data),
      .cpl_tx_last(),
      .cpl_tx_null(),
      .regs_cpl_msix_valid(1'b0),
      .regs_cpl_msix('0),
      .cpl_regs_msix_rdata_valid(),
      .cpl_regs_msix_rdata(),
      .life_cpl_clear_valid(1'b0),
      .life_cpl_clear_func('0),
      .life_cpl_clear_msix(1'b0),
      .cpl_life_fatal_valid(cpl_life_fatal_valid),
      .cpl_life_fatal_func(),
      .cpl_fn_busy(),
      .life_fn_gen('0),
      .life_fn_state(FN_RUN),
      .fn_bme(1'b1),
      .fn_ats_en(1'b0),
      .fn_msix_en(1'b0),
      .fn_msix_mask(1'b0),
      .fw_fn_cfg('0)
  );

  // Reset in the first cycle only
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end

  // Create the CQ once
  logic init_sent_q;
  logic cq_live_q;

  always_comb begin
    qctx_init_valid = rst_n && !init_sent_q;
    qctx_init = '0;
    qctx_init.is_cq = 1'b1;
    qctx_init.qid = QID_W'(CQ_ID);
    qctx_init.host_qid = HQID_W'(CQ_ID);
    qctx_init.size = QPTR_W'(1);
    qctx_init.base = CQ_BASE;
  end

  // Tracker: one request register, tags reserved against the host head
  logic req_valid_q;
  cqe_req_t req_q;
  logic req_load;
  logic req_fire;
  logic [NUM_T-1:0] tag_use_q;
  logic [NUM_T-1:0] tag_stale_q;
  logic [NUM_T-1:0] tag_written_q;
  logic [NUM_T-1:0] tag_slot_q;
  logic [NUM_T-1:0] tag_phase_q;
  logic shadow_tail_q;
  logic shadow_phase_q;

  // Host ring
  logic host_head_q;
  logic host_phase_q;
  logic [1:0] host_full_q;
  logic [1:0] host_pbit_q;
  logic [1:0] host_out_q;
  logic host_pop;

  assign host_pop = in_host_pop && host_full_q[host_head_q];
  assign req_load = rst_n && cq_live_q && (!req_valid_q || track_cpl_cqe_ready) && in_req_go &&
      !tag_use_q[in_req_tag] && (in_req_stale || ((host_out_q - 2'(host_pop)) == '0));
  assign req_fire = req_valid_q && track_cpl_cqe_ready;
  assign track_cpl_cqe_valid = req_valid_q;
  assign track_cpl_cqe = req_q;

  // CQE writes
  logic tx_cqe_fire;
  logic tx_tag;
  logic tx_slot;
  logic tx_phase;

  assign tx_cqe_fire = rst_n && cpl_tx_valid && in_tx_ready && (cpl_tx_hdr.len_dw == 10'd4);
  assign tx_tag = cpl_tx_data[CID_LSB];
  assign tx_slot = cpl_tx_hdr.addr[4];
  assign tx_phase = cpl_tx_data[PHASE_BIT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_sent_q <= 1'b0;
      cq_live_q <= 1'b0;
      req_valid_q <= 1'b0;
      req_q <= '0;
      tag_use_q <= '0;
      tag_stale_q <= '0;
      tag_written_q <= '0;
      tag_slot_q <= '0;
      tag_phase_q <= '0;
      shadow_tail_q <= 1'b0;
      shadow_phase_q <= 1'b1;
      host_head_q <= 1'b0;
      host_phase_q <= 1'b1;
      host_full_q <= '0;
      host_pbit_q <= '0;
      host_out_q <= '0;
    end else begin
      if (qctx_init_valid) init_sent_q <= 1'b1;
      if (cpl_qctx_init_done) cq_live_q <= 1'b1;

      if (req_load) begin
        req_valid_q <= 1'b1;
        req_q <= '0;
        req_q.tag <= TAG_W'(in_req_tag);
        req_q.gen <= GEN_W'(in_req_stale);
        req_q.cqid <= QID_W'(CQ_ID);
        req_q.sqid <= QID_W'(CQ_ID);
        req_q.host_sqid <= HQID_W'(CQ_ID);
        req_q.cid <= 16'(in_req_tag);
        tag_use_q[in_req_tag] <= 1'b1;
        tag_stale_q[in_req_tag] <= in_req_stale;
        tag_written_q[in_req_tag] <= 1'b0;
      end else if (req_fire) begin
        req_valid_q <= 1'b0;
      end

      // Tail and phase that a live completion must get
      if (req_fire && !tag_stale_q[req_q.tag[0]]) begin
        tag_slot_q[req_q.tag[0]] <= shadow_tail_q;
        tag_phase_q[req_q.tag[0]] <= shadow_phase_q;
        shadow_tail_q <= !shadow_tail_q;
        if (shadow_tail_q) shadow_phase_q <= !shadow_phase_q;
      end

      if (tx_cqe_fire) begin
        tag_written_q[tx_tag] <= 1'b1;
        host_full_q[tx_slot] <= 1'b1;
        host_pbit_q[tx_slot] <= tx_phase;
      end
      if (cpl_track_free_valid) tag_use_q[cpl_track_free_tag[0]] <= 1'b0;

      if (host_pop) begin
        host_full_q[host_head_q] <= 1'b0;
        host_head_q <= !host_head_q;
        if (host_head_q) host_phase_q <= !host_phase_q;
      end
      host_out_q <= host_out_q + 2'(req_load && !in_req_stale) - 2'(host_pop);
    end
  end

  // Ring rules
  always_comb begin
    if (rst_n && tx_cqe_fire) begin
      assert (cpl_tx_data[CID_LSB+15:CID_LSB+1] == '0);
      assert (tag_use_q[tx_tag] && !tag_stale_q[tx_tag] && !tag_written_q[tx_tag]);
      assert (cpl_tx_hdr.addr == CQ_BASE + ADDR_W'({tag_slot_q[tx_tag], 4'h0}));
      assert (tx_phase == tag_phase_q[tx_tag]);
      // A 2-entry CQ holds one CQE, so the slot must be empty and must be the head
      assert (!host_full_q[tx_slot]);
      assert (tx_slot == host_head_q);
    end
    if (rst_n && cpl_track_free_valid) begin
      assert (cpl_track_free_tag[TAG_W-1:1] == '0);
      assert (tag_use_q[cpl_track_free_tag[0]]);
      assert (tag_stale_q[cpl_track_free_tag[0]] || tag_written_q[cpl_track_free_tag[0]] ||
              (tx_cqe_fire && (tx_tag == cpl_track_free_tag[0])));
    end
    if (rst_n && host_pop) assert (host_pbit_q[host_head_q] == host_phase_q);
    if (rst_n) assert (!cpl_life_fatal_valid && !cpl_atc_req_valid);
  end

  // Reachability: the third CQE lands in slot 0 with phase 0, after the host drained both
  logic [1:0] cqes_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cqes_q <= '0;
    else if (tx_cqe_fire && (cqes_q != 2'd3)) cqes_q <= cqes_q + 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      cover (cpl_track_free_valid && tag_stale_q[cpl_track_free_tag[0]]);
      cover (tx_cqe_fire && (cqes_q == 2'd2) && !tx_slot && !tx_phase);
    end
  end

endmodule
