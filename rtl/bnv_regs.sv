// Register and doorbell target for BAR0 of every function.
// Each MMIO request is decoded in one stage. Controller properties are read through a one-hot
// function select and written one cycle later from a registered one-hot write enable, with the
// pending write forwarded to the next request. Doorbell writes go to the doorbell pipeline and
// MSI-X offsets to the completion engine. Reads are answered in order from a read queue.
module bnv_regs
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_POOL = bnv_pkg::FULL_NUM_POOL
) (
    input logic clk,
    input logic rst_n,
    input logic rx_regs_mmio_valid,
    input mmio_req_t rx_regs_mmio,
    output logic regs_arb_db_valid,
    input logic regs_arb_db_ready,
    output db_event_t regs_arb_db,
    output logic regs_fw_baddb_valid,
    output baddb_t regs_fw_baddb,
    output logic regs_tx_valid,
    input logic regs_tx_ready,
    output tx_hdr_t regs_tx_hdr,
    output logic [TLP_W-1:0] regs_tx_data,
    output logic regs_tx_last,
    output logic regs_cpl_msix_valid,
    output mmio_req_t regs_cpl_msix,
    input logic cpl_regs_msix_rdata_valid,
    input logic [63:0] cpl_regs_msix_rdata,
    output logic regs_life_cc_valid,
    output cc_event_t regs_life_cc,
    output logic [NUM_FUNC-1:0][31:0] regs_fn_cc,
    input csts_t [NUM_FUNC-1:0] life_fn_csts,
    input fn_state_e [NUM_FUNC-1:0] life_fn_state,
    input logic [NUM_FUNC-1:0] life_fn_flr,
    input logic life_regs_clear_valid,
    input logic [FUNC_W-1:0] life_regs_clear_func,
    input logic qctx_init_valid,
    input q_init_t qctx_init,
    output logic regs_qctx_init_done,
    input logic [NUM_FUNC-1:0][15:0] fn_rid,
    input glb_cfg_t fw_glb_cfg,
    input fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg
);

  localparam int unsigned READ_QUEUE_DEPTH = 16;
  localparam int unsigned RQ_CNT_W = $clog2(READ_QUEUE_DEPTH + 1);
  localparam int unsigned QWORD_W = 9;
  localparam int unsigned BASE_W = 52;

  // Controller register qwords, byte offset / 8
  localparam logic [QWORD_W-1:0] QW_CAP = BAR_CAP[BAR_ADDR_W-4:3];
  localparam logic [QWORD_W-1:0] QW_VS = BAR_VS[BAR_ADDR_W-4:3];
  localparam logic [QWORD_W-1:0] QW_CC = BAR_CC[BAR_ADDR_W-4:3];
  localparam logic [QWORD_W-1:0] QW_CSTS = BAR_CSTS[BAR_ADDR_W-4:3];
  localparam logic [QWORD_W-1:0] QW_AQA = BAR_AQA[BAR_ADDR_W-4:3];
  localparam logic [QWORD_W-1:0] QW_ASQ = BAR_ASQ[BAR_ADDR_W-4:3];
  localparam logic [QWORD_W-1:0] QW_ACQ = BAR_ACQ[BAR_ADDR_W-4:3];

  // Writable bits
  localparam logic [31:0] CC_RW_MASK = 32'h00ff_fff1;
  localparam logic [31:0] CC_LIVE_MASK = 32'h0000_c001;
  localparam logic [31:0] AQA_RW_MASK = 32'h0fff_0fff;

  // One MMIO read waiting for its completion
  typedef struct packed {
    logic bad;
    logic wait_msix;
    logic [FUNC_W-1:0] func;
    logic [15:0] req_id;
    logic [7:0] tag;
    logic two_dw;
    logic upper_dw;
    logic [11:0] byte_count;
    logic [6:0] lower_addr;
    logic [63:0] data;
  } read_entry_t;

  localparam int unsigned READ_ENTRY_W = $bits(read_entry_t);

  // Cycles from the last beat of a request on RX to stage 0 here
  localparam int unsigned RX_TO_S0_CYCLES = 3;

  // Per-function state seen by the decode stage
  typedef struct packed {
    logic flr;
    logic flr_at_rx;
    fn_state_e state;
    csts_t csts;
    logic [31:0] cc;
    logic [31:0] aqa;
    logic [BASE_W-1:0] asq;
    logic [BASE_W-1:0] acq;
  } fn_view_t;

  localparam int unsigned FN_VIEW_W = $bits(fn_view_t);

  // Stage 0, decode
  logic mmio_valid_s0;
  mmio_req_t mmio_s0;
  logic [NUM_FUNC-1:0] func_sel_s0;
  fn_view_t [NUM_FUNC-1:0] fn_view;
  fn_view_t view_s0;
  fn_state_e fn_state_s0;
  logic fn_in_flr_s0;
  logic [RX_TO_S0_CYCLES-1:0][NUM_FUNC-1:0] flr_hist_q;
  logic fn_db_ok_s0;
  logic in_ctrl_s0;
  logic in_db_s0;
  logic in_msix_s0;
  logic [QWORD_W-1:0] qword_s0;
  logic live_s0;
  logic ctrl_wr_s0;
  logic cc_wr_s0;
  logic aqa_wr_s0;
  logic asq_wr_s0;
  logic acq_wr_s0;
  logic msix_fwd_s0;
  logic read_s0;
  logic db_req_valid_s0;

  // Register values of the addressed function
  logic [31:0] cc_old_s0;
  logic [31:0] aqa_old_s0;
  logic [63:0] asq_old_s0;
  logic [63:0] acq_old_s0;
  logic [31:0] csts_s0;
  logic [63:0] cap_s0;
  logic [31:0] cc_merged_s0;
  logic [31:0] cc_new_s0;
  logic [31:0] aqa_new_s0;
  logic [63:0] asq_new_s0;
  logic [63:0] acq_new_s0;
  logic clear_same_s0;
  logic wr_any_s0;
  logic [31:0] cc_q_s0;
  logic [31:0] aqa_q_s0;
  logic [BASE_W-1:0] asq_q_s0;
  logic [BASE_W-1:0] acq_q_s0;

  // Stage 1, register write
  logic [NUM_FUNC-1:0] cc_wr_s1;
  logic [NUM_FUNC-1:0] aqa_wr_s1;
  logic [NUM_FUNC-1:0] asq_wr_s1;
  logic [NUM_FUNC-1:0] acq_wr_s1;
  logic [NUM_FUNC-1:0] clear_s1;
  logic cc_pend_s1;
  logic aqa_pend_s1;
  logic asq_pend_s1;
  logic acq_pend_s1;
  logic clear_pend_s1;
  logic [FUNC_W-1:0] wr_func_s1;
  logic [FUNC_W-1:0] clear_func_s1;
  logic [31:0] cc_new_s1;
  logic [31:0] aqa_new_s1;
  logic [BASE_W-1:0] asq_new_s1;
  logic [BASE_W-1:0] acq_new_s1;
  logic wr_same_s0;
  logic clear_hit_s0;

  // Per-function registers
  logic [NUM_FUNC-1:0][31:0] cc_q;
  logic [NUM_FUNC-1:0][31:0] aqa_q;
  logic [NUM_FUNC-1:0][BASE_W-1:0] asq_q;
  logic [NUM_FUNC-1:0][BASE_W-1:0] acq_q;

  // Read completion
  logic [31:0] rd_lo_s0;
  logic [31:0] rd_hi_s0;
  read_entry_t read_entry_s0;
  logic [2:0] be_first_s0;
  logic [2:0] be_last_s0;
  logic read_push_s1;
  read_entry_t read_entry_s1;
  logic rq_push_ready;
  logic rq_pop_valid;
  logic rq_pop_ready;
  read_entry_t rq_head;
  logic [RQ_CNT_W-1:0] rq_count;
  logic md_push_ready;
  logic md_pop_valid;
  logic md_pop_ready;
  logic [63:0] md_head;
  logic [RQ_CNT_W-1:0] md_count;
  logic head_ready;
  logic [63:0] head_qword;

  function automatic logic [31:0] merge_dword(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] byte_en);
    logic [31:0] merged;
    for (int i = 0; i < 4; i++) begin
      merged[8*i+:8] = byte_en[i] ? new_value[8*i+:8] : old_value[8*i+:8];
    end
    return merged;
  endfunction

  // Stage 0 capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mmio_valid_s0 <= 1'b0;
    end else begin
      mmio_valid_s0 <= rx_regs_mmio_valid;
    end
  end

  // The function index is also kept one-hot, so no single net selects among all 64 functions
  always_ff @(posedge clk) begin
    if (rx_regs_mmio_valid) begin
      mmio_s0 <= rx_regs_mmio;
      for (int f = 0; f < NUM_FUNC; f++) begin
        func_sel_s0[f] <= (rx_regs_mmio.func == FUNC_W'(f));
      end
    end
  end

  // FLR flags of the last cycles, so a write is judged by the flag at its last beat on RX
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flr_hist_q <= '0;
    end else begin
      flr_hist_q <= {flr_hist_q[RX_TO_S0_CYCLES-2:0], life_fn_flr};
    end
  end

  // Addressed function, an AND-OR select with one balanced OR per bit
  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      fn_view[f].flr = life_fn_flr[f];
      fn_view[f].flr_at_rx = flr_hist_q[RX_TO_S0_CYCLES-1][f];
      fn_view[f].state = life_fn_state[f];
      fn_view[f].csts = life_fn_csts[f];
      fn_view[f].cc = cc_q[f];
      fn_view[f].aqa = aqa_q[f];
      fn_view[f].asq = asq_q[f];
      fn_view[f].acq = acq_q[f];
    end
  end

  for (genvar b = 0; b < FN_VIEW_W; b++) begin : g_view_bit
    logic [NUM_FUNC-1:0] hit;
    for (genvar f = 0; f < NUM_FUNC; f++) begin : g_func
      assign hit[f] = func_sel_s0[f] && fn_view[f][b];
    end
    assign view_s0[b] = |hit;
  end

  // Region decode. Registers stay live through a controller reset, so the host sees RDY until it
  // ends and a CC.EN write reaches the lifecycle unit, and only an FLR or VF disable hides them.
  assign fn_state_s0 = view_s0.state;
  assign fn_in_flr_s0 = view_s0.flr;
  assign fn_db_ok_s0 = (fn_state_s0 == FN_RUN) || (fn_state_s0 == FN_DRAIN);
  assign live_s0 = mmio_valid_s0 && !mmio_s0.bad && !fn_in_flr_s0;
  assign in_ctrl_s0 = (mmio_s0.addr < BAR_DB_BASE);
  assign in_db_s0 = (mmio_s0.addr >= BAR_DB_BASE) && (mmio_s0.addr <= BAR_DB_END);
  assign in_msix_s0 = (mmio_s0.addr[14:9] == BAR_MSIX_TABLE[14:9]) ||
      (mmio_s0.addr[14:3] == BAR_MSIX_PBA[14:3]);
  assign qword_s0 = mmio_s0.addr[11:3];

  assign db_req_valid_s0 = live_s0 && mmio_s0.write && in_db_s0 && fn_db_ok_s0;
  assign msix_fwd_s0 = live_s0 && in_msix_s0;
  assign read_s0 = mmio_valid_s0 && !mmio_s0.write;

  // Current values. The write or clear still in stage 1 is forwarded, because the arrays take it
  // only at the end of that cycle.
  assign cc_q_s0 = view_s0.cc;
  assign aqa_q_s0 = view_s0.aqa;
  assign asq_q_s0 = view_s0.asq;
  assign acq_q_s0 = view_s0.acq;
  assign clear_hit_s0 = clear_pend_s1 && (clear_func_s1 == mmio_s0.func);
  assign wr_same_s0 = (wr_func_s1 == mmio_s0.func) && !clear_hit_s0;

  always_comb begin
    cc_old_s0  = cc_q_s0;
    aqa_old_s0 = aqa_q_s0;
    asq_old_s0 = {asq_q_s0, 12'd0};
    acq_old_s0 = {acq_q_s0, 12'd0};
    if (clear_hit_s0) begin
      cc_old_s0  = '0;
      aqa_old_s0 = '0;
      asq_old_s0 = '0;
      acq_old_s0 = '0;
    end
    if (wr_same_s0 && cc_pend_s1) begin
      cc_old_s0 = cc_new_s1;
    end
    if (wr_same_s0 && aqa_pend_s1) begin
      aqa_old_s0 = aqa_new_s1;
    end
    if (wr_same_s0 && asq_pend_s1) begin
      asq_old_s0 = {asq_new_s1, 12'd0};
    end
    if (wr_same_s0 && acq_pend_s1) begin
      acq_old_s0 = {acq_new_s1, 12'd0};
    end
  end

  assign csts_s0 = {
    28'd0, view_s0.csts.shst_done, view_s0.csts.shst_busy, view_s0.csts.cfs, view_s0.csts.rdy
  };

  always_comb begin
    cap_s0 = '0;
    cap_s0[15:0] = fw_glb_cfg.cap_mqes;
    cap_s0[16] = 1'b1;
    cap_s0[18:17] = 2'b01;
    cap_s0[31:24] = fw_glb_cfg.cap_to;
    cap_s0[44:37] = 8'h01;
    cap_s0[55:52] = fw_glb_cfg.cap_mpsmax;
  end

  // Writes, only EN and SHN move while CC.EN is set. A controller register write is dropped only
  // when the FLR flag was already up as its last beat was taken on RX. A CC write that beat the
  // FLR to the port then still reaches the lifecycle unit and joins the reset.
  assign ctrl_wr_s0 = mmio_valid_s0 && !mmio_s0.bad && !view_s0.flr_at_rx && mmio_s0.write &&
      in_ctrl_s0;
  assign clear_same_s0 = life_regs_clear_valid && (life_regs_clear_func == mmio_s0.func);
  assign cc_wr_s0 = ctrl_wr_s0 && (qword_s0 == QW_CC) && (mmio_s0.byte_en[7:4] != 4'd0);
  assign aqa_wr_s0 = ctrl_wr_s0 && (qword_s0 == QW_AQA) && (mmio_s0.byte_en[7:4] != 4'd0) &&
      !cc_old_s0[0];
  assign asq_wr_s0 = ctrl_wr_s0 && (qword_s0 == QW_ASQ) && (mmio_s0.byte_en != 8'd0) &&
      !cc_old_s0[0];
  assign acq_wr_s0 = ctrl_wr_s0 && (qword_s0 == QW_ACQ) && (mmio_s0.byte_en != 8'd0) &&
      !cc_old_s0[0];

  assign cc_merged_s0 = merge_dword(
      cc_old_s0, mmio_s0.data[63:32], mmio_s0.byte_en[7:4]
  ) & CC_RW_MASK;
  assign cc_new_s0 = cc_old_s0[0] ?
      ((cc_old_s0 & ~CC_LIVE_MASK) | (cc_merged_s0 & CC_LIVE_MASK)) : cc_merged_s0;
  assign aqa_new_s0 = merge_dword(
      aqa_old_s0, mmio_s0.data[63:32], mmio_s0.byte_en[7:4]
  ) & AQA_RW_MASK;
  assign asq_new_s0 = {
    merge_dword(asq_old_s0[63:32], mmio_s0.data[63:32], mmio_s0.byte_en[7:4]),
    merge_dword(asq_old_s0[31:0], mmio_s0.data[31:0], mmio_s0.byte_en[3:0])
  };
  assign acq_new_s0 = {
    merge_dword(acq_old_s0[63:32], mmio_s0.data[63:32], mmio_s0.byte_en[7:4]),
    merge_dword(acq_old_s0[31:0], mmio_s0.data[31:0], mmio_s0.byte_en[3:0])
  };

  // Stage 1 write enables, one-hot by function. A clear from the lifecycle unit in the same cycle
  // wins over a write, and it takes the same stage, so writes and clears keep their order.
  assign wr_any_s0 = (cc_wr_s0 || aqa_wr_s0 || asq_wr_s0 || acq_wr_s0) && !clear_same_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_wr_s1 <= '0;
      aqa_wr_s1 <= '0;
      asq_wr_s1 <= '0;
      acq_wr_s1 <= '0;
      clear_s1 <= '0;
      cc_pend_s1 <= 1'b0;
      aqa_pend_s1 <= 1'b0;
      asq_pend_s1 <= 1'b0;
      acq_pend_s1 <= 1'b0;
      clear_pend_s1 <= 1'b0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        cc_wr_s1[f]  <= cc_wr_s0 && !clear_same_s0 && func_sel_s0[f];
        aqa_wr_s1[f] <= aqa_wr_s0 && !clear_same_s0 && func_sel_s0[f];
        asq_wr_s1[f] <= asq_wr_s0 && !clear_same_s0 && func_sel_s0[f];
        acq_wr_s1[f] <= acq_wr_s0 && !clear_same_s0 && func_sel_s0[f];
        clear_s1[f]  <= life_regs_clear_valid && (life_regs_clear_func == FUNC_W'(f));
      end
      cc_pend_s1 <= cc_wr_s0 && !clear_same_s0;
      aqa_pend_s1 <= aqa_wr_s0 && !clear_same_s0;
      asq_pend_s1 <= asq_wr_s0 && !clear_same_s0;
      acq_pend_s1 <= acq_wr_s0 && !clear_same_s0;
      clear_pend_s1 <= life_regs_clear_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_any_s0) begin
      wr_func_s1 <= mmio_s0.func;
      cc_new_s1  <= cc_new_s0;
      aqa_new_s1 <= aqa_new_s0;
      asq_new_s1 <= asq_new_s0[63:12];
      acq_new_s1 <= acq_new_s0[63:12];
    end
    if (life_regs_clear_valid) begin
      clear_func_s1 <= life_regs_clear_func;
    end
  end

  // Register state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_q  <= '0;
      aqa_q <= '0;
      asq_q <= '0;
      acq_q <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        if (clear_s1[f]) begin
          cc_q[f]  <= '0;
          aqa_q[f] <= '0;
          asq_q[f] <= '0;
          acq_q[f] <= '0;
        end else begin
          if (cc_wr_s1[f]) begin
            cc_q[f] <= cc_new_s1;
          end
          if (aqa_wr_s1[f]) begin
            aqa_q[f] <= aqa_new_s1;
          end
          if (asq_wr_s1[f]) begin
            asq_q[f] <= asq_new_s1;
          end
          if (acq_wr_s1[f]) begin
            acq_q[f] <= acq_new_s1;
          end
        end
      end
    end
  end

  assign regs_fn_cc = cc_q;

  // Configuration event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_life_cc_valid <= 1'b0;
    end else begin
      regs_life_cc_valid <= cc_wr_s0 && !clear_same_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (cc_wr_s0) begin
      regs_life_cc.func <= mmio_s0.func;
      regs_life_cc.cc_old <= cc_old_s0;
      regs_life_cc.cc_new <= cc_new_s0;
      regs_life_cc.aqa <= aqa_old_s0;
      regs_life_cc.asq <= asq_old_s0;
      regs_life_cc.acq <= acq_old_s0;
      regs_life_cc.bme <= mmio_s0.bme;
    end
  end

  // MSI-X table and PBA belong to the completion engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cpl_msix_valid <= 1'b0;
    end else begin
      regs_cpl_msix_valid <= msix_fwd_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (msix_fwd_s0) begin
      regs_cpl_msix <= mmio_s0;
    end
  end

  // Doorbells
  bnv_regs_db #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_POOL(NUM_POOL)
  ) u_db (
      .clk(clk),
      .rst_n(rst_n),
      .db_req_valid_s0(db_req_valid_s0),
      .db_req_s0(mmio_s0),
      .fw_fn_cfg(fw_fn_cfg),
      .qctx_init_valid(qctx_init_valid),
      .qctx_init(qctx_init),
      .regs_qctx_init_done(regs_qctx_init_done),
      .regs_arb_db_valid(regs_arb_db_valid),
      .regs_arb_db_ready(regs_arb_db_ready),
      .regs_arb_db(regs_arb_db),
      .regs_fw_baddb_valid(regs_fw_baddb_valid),
      .regs_fw_baddb(regs_fw_baddb)
  );

  // Read data
  always_comb begin
    rd_lo_s0 = '0;
    rd_hi_s0 = '0;
    if (in_ctrl_s0 && !fn_in_flr_s0) begin
      case (qword_s0)
        QW_CAP: begin
          rd_lo_s0 = cap_s0[31:0];
          rd_hi_s0 = cap_s0[63:32];
        end
        QW_VS:   rd_lo_s0 = NVME_VS;
        QW_CC:   rd_hi_s0 = cc_old_s0;
        QW_CSTS: rd_hi_s0 = csts_s0;
        QW_AQA:  rd_hi_s0 = aqa_old_s0;
        QW_ASQ: begin
          rd_lo_s0 = asq_old_s0[31:0];
          rd_hi_s0 = asq_old_s0[63:32];
        end
        QW_ACQ: begin
          rd_lo_s0 = acq_old_s0[31:0];
          rd_hi_s0 = acq_old_s0[63:32];
        end
        default: begin
        end
      endcase
    end
  end

  // First and last enabled byte of the qword
  always_comb begin
    logic found;
    found = 1'b0;
    be_first_s0 = '0;
    be_last_s0 = '0;
    for (int unsigned i = 0; i < 8; i++) begin
      if (mmio_s0.byte_en[i] && !found) begin
        be_first_s0 = 3'(i);
        found = 1'b1;
      end
      if (mmio_s0.byte_en[i]) begin
        be_last_s0 = 3'(i);
      end
    end
  end

  // A zero-length read still returns one dword, and a UR completion carries a byte count of 4
  always_comb begin
    read_entry_s0.bad = mmio_s0.bad;
    read_entry_s0.wait_msix = msix_fwd_s0;
    read_entry_s0.func = mmio_s0.func;
    read_entry_s0.req_id = mmio_s0.req_id;
    read_entry_s0.tag = mmio_s0.tag;
    read_entry_s0.two_dw = (mmio_s0.byte_en[7:4] != 4'd0) && (mmio_s0.byte_en[3:0] != 4'd0);
    read_entry_s0.upper_dw = mmio_s0.addr[2];
    read_entry_s0.data = {rd_hi_s0, rd_lo_s0};
    if (mmio_s0.bad) begin
      read_entry_s0.byte_count = 12'd4;
      read_entry_s0.lower_addr = '0;
    end else if (mmio_s0.byte_en == 8'd0) begin
      read_entry_s0.byte_count = 12'd1;
      read_entry_s0.lower_addr = {mmio_s0.addr[6:2], 2'b00};
    end else begin
      read_entry_s0.byte_count = 12'(be_last_s0 - be_first_s0) + 12'd1;
      read_entry_s0.lower_addr = {mmio_s0.addr[6:3], be_first_s0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_push_s1 <= 1'b0;
    end else begin
      read_push_s1 <= read_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_s0) begin
      read_entry_s1 <= read_entry_s0;
    end
  end

  // The host keeps at most 16 reads outstanding, so neither queue can overflow
  bnv_fifo #(
      .DEPTH(READ_QUEUE_DEPTH),
      .WIDTH(READ_ENTRY_W)
  ) u_read_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(read_push_s1),
      .push_ready(rq_push_ready),
      .push_data(read_entry_s1),
      .pop_valid(rq_pop_valid),
      .pop_ready(rq_pop_ready),
      .pop_data(rq_head),
      .count(rq_count)
  );

  bnv_fifo #(
      .DEPTH(READ_QUEUE_DEPTH),
      .WIDTH(64)
  ) u_msix_data (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(cpl_regs_msix_rdata_valid),
      .push_ready(md_push_ready),
      .push_data(cpl_regs_msix_rdata),
      .pop_valid(md_pop_valid),
      .pop_ready(md_pop_ready),
      .pop_data(md_head),
      .count(md_count)
  );

  // Completion to the transmit arbiter
  assign head_ready = rq_pop_valid && (!rq_head.wait_msix || md_pop_valid);
  assign head_qword = rq_head.wait_msix ? md_head : rq_head.data;
  assign rq_pop_ready = regs_tx_ready && head_ready;
  assign md_pop_ready = regs_tx_ready && head_ready && rq_head.wait_msix;
  assign regs_tx_valid = head_ready;
  assign regs_tx_last = 1'b1;

  always_comb begin
    regs_tx_data = '0;
    if (!rq_head.bad) begin
      if (rq_head.two_dw) begin
        regs_tx_data[63:0] = head_qword;
      end else if (rq_head.upper_dw) begin
        regs_tx_data[31:0] = head_qword[63:32];
      end else begin
        regs_tx_data[31:0] = head_qword[31:0];
      end
    end
  end

  always_comb begin
    regs_tx_hdr = '0;
    regs_tx_hdr.kind = rq_head.bad ? TX_CPL : TX_CPLD;
    regs_tx_hdr.func = rq_head.func;
    regs_tx_hdr.len_dw = rq_head.bad ? 10'd0 : (rq_head.two_dw ? 10'd2 : 10'd1);
    regs_tx_hdr.tag = rq_head.tag;
    regs_tx_hdr.req_id = rq_head.req_id;
    regs_tx_hdr.byte_count = rq_head.byte_count;
    regs_tx_hdr.lower_addr = rq_head.lower_addr;
    regs_tx_hdr.cpl_status = rq_head.bad ? CPL_UR : CPL_SC;
  end

  // Requester ID of a completion is the function's own, added by the transmit unit
  wire unused_regs;
  assign unused_regs = ^{fn_rid, rq_count, md_count, rq_push_ready, md_push_ready, mmio_s0.tc,
                         mmio_s0.attr, asq_new_s0[11:0], acq_new_s0[11:0],
                         fw_glb_cfg.quantum_scale, fw_glb_cfg.read_timeout,
                         fw_glb_cfg.quarantine_timeout, fw_glb_cfg.timeout_unit};

endmodule
