// PRP engine: turns a transfer's byte range into host segments of at most one 4 KiB granule.
// Each DMA context owns one walk here. A request either continues the walk its context already
// holds, or starts from PRP1 (offset 0), or reloads the per-tag cursor left by the previous
// transfer of the command. One shared four-stage pipeline emits a segment per cycle across contexts,
// and list entries come from the prefetch ring kept by bnv_prp_fetch.
module bnv_prp
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_TAG  = bnv_pkg::FULL_NUM_TAG
) (
    input logic clk,
    input logic rst_n,
    input logic dma_prp_req_valid,
    output logic dma_prp_req_ready,
    input prp_req_t dma_prp_req,
    output logic prp_dma_seg_valid,
    input logic prp_dma_seg_ready,
    output prp_seg_t prp_dma_seg,
    input logic [NUM_XCTX-1:0] dma_prp_ctx_live,
    output logic prp_atc_req_valid,
    input logic prp_atc_req_ready,
    output atc_req_t prp_atc_req,
    input logic atc_prp_rsp_valid,
    input atc_rsp_t atc_prp_rsp,
    output logic prp_atc_rel_valid,
    output epoch_rel_t prp_atc_rel,
    output logic prp_tx_valid,
    input logic prp_tx_ready,
    output tx_hdr_t prp_tx_hdr,
    output logic [TLP_W-1:0] prp_tx_data,
    output logic prp_tx_last,
    input logic rx_prp_cpl_valid,
    input rx_cpl_t rx_cpl_beat,
    input logic tx_rd_drop_valid,
    input logic [RD_TAG_W-1:0] tx_rd_drop_tag,
    input logic tx_prp_hdr_valid,
    output logic [NUM_FUNC-1:0] prp_fn_busy,
    input logic [NUM_FUNC-1:0][31:0] regs_fn_cc,
    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,
    input logic [NUM_FUNC-1:0] fn_bme,
    input logic [NUM_FUNC-1:0][2:0] fn_mrrs,
    input logic [NUM_FUNC-1:0][15:0] fn_rid,
    input glb_cfg_t fw_glb_cfg
);

  logic run_q;
  localparam int unsigned NUM_CTX = NUM_XCTX;
  localparam int unsigned CTX_W = XCTX_W;
  localparam int unsigned TAG_IDX_W = $clog2(NUM_TAG);
  localparam int unsigned RING_PTR_W = 8;
  localparam int unsigned ROW_W = CTX_W + 4;
  localparam int unsigned LEFT_W = 21;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned TX_UNIT_DEPTH = 2;

  typedef enum logic [1:0] {
    PHASE_PRP1 = 2'd0,
    PHASE_PRP2 = 2'd1,
    PHASE_LIST = 2'd2
  } phase_e;

  typedef enum logic [2:0] {
    STEP_ERR   = 3'd0,
    STEP_CUR   = 3'd1,
    STEP_PRP2  = 3'd2,
    STEP_ENTRY = 3'd3,
    STEP_CHAIN = 3'd4
  } step_e;

  // Cursor left per tag at the end of each request
  typedef struct packed {
    logic valid;
    logic [31:0] next_offset;
    logic [PAGE_W-1:0] cur_page;
    logic cur_ok;
    phase_e phase;
    logic [ADDR_W-1:0] list_addr;
    logic [LEFT_W-1:0] list_left;
  } cursor_t;

  // Walk state per context
  logic [NUM_CTX-1:0] active_q;
  logic [NUM_CTX-1:0] keep_q;
  logic [NUM_CTX-1:0] busy_q;
  logic [NUM_CTX-1:0][TAG_W-1:0] tag_q;
  logic [NUM_CTX-1:0][31:0] mask_q;
  logic [NUM_CTX-1:0][31:0] off1_q;
  logic [NUM_CTX-1:0][31:0] pos_q;
  logic [NUM_CTX-1:0][31:0] end_q;
  logic [NUM_CTX-1:0][ADDR_W-1:0] prp2_q;
  phase_e [NUM_CTX-1:0] phase_q;
  logic [NUM_CTX-1:0][PAGE_W-1:0] cur_q;
  logic [NUM_CTX-1:0] cur_ok_q;
  logic [NUM_CTX-1:0] err_q;
  logic [NUM_CTX-1:0][STATUS_W-1:0] err_status_q;
  logic [NUM_CTX-1:0][ADDR_W-1:0] list_addr_q;
  logic [NUM_CTX-1:0][LEFT_W-1:0] list_left_q;
  logic [NUM_CTX-1:0][RING_PTR_W-1:0] rp_q;

  // List read header register
  logic fetch_tx_valid;
  logic fetch_tx_ready;
  tx_hdr_t fetch_tx_hdr;
  // The list fetcher drives a constant payload
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TLP_W-1:0] fetch_tx_data;
  logic fetch_tx_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CTX_W-1:0] fetch_tx_ctx;
  logic tx_valid_q;
  tx_hdr_t tx_hdr_q;
  logic [CTX_W-1:0] tx_ctx_q;
  logic tx_valid_d;
  logic [CTX_W-1:0] tx_ctx_d;

  // List reads taken by the transmit unit and not yet sent or cut there, oldest first
  logic tx_take;
  logic [TX_UNIT_DEPTH-1:0] tx_unit_valid_q;
  logic [TX_UNIT_DEPTH-1:0][CTX_W-1:0] tx_unit_ctx_q;
  logic [TX_UNIT_DEPTH-1:0] tx_unit_valid_d;
  logic [TX_UNIT_DEPTH-1:0][CTX_W-1:0] tx_unit_ctx_d;
  logic [NUM_CTX-1:0] tx_wait_q;
  logic [NUM_CTX-1:0] tx_wait_d;

  // Fetcher interface
  logic start_valid;
  logic [CTX_W-1:0] start_ctx;
  logic start_list;
  logic [ADDR_W-1:0] start_addr;
  logic [LEFT_W-1:0] start_left;
  logic [FUNC_W-1:0] start_func;
  logic [GEN_W-1:0] start_gen;
  logic [NUM_CTX-1:0][RING_PTR_W-1:0] ring_fill;
  logic [NUM_CTX-1:0] fetch_err;
  logic [NUM_CTX-1:0][STATUS_W-1:0] fetch_err_status;
  logic [NUM_CTX-1:0] fetch_tx_wait;
  logic ring_rd_en;
  logic [ROW_W-1:0] ring_rd_row;
  logic [2:0] ring_rd_bank;
  logic [63:0] ring_rd_data;

  // Intake
  logic in_fire;
  logic in_s1_valid_q;
  prp_req_t in_s1_req_q;
  logic in_s1_fwd_q;
  cursor_t in_s1_fwd_data_q;
  cursor_t in_s1_cursor;
  logic [31:0] in_s1_mask;
  logic [31:0] in_s1_off1;
  logic [3:0] in_s1_mps;
  logic in_s2_valid_q;
  // The command total is used up in stage 1
  /* verilator lint_off UNUSEDSIGNAL */
  prp_req_t in_s2_req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  cursor_t in_s2_cursor_q;
  logic [31:0] in_s2_mask_q;
  logic [31:0] in_s2_off1_q;
  logic [3:0] in_s2_mps_q;
  logic [32:0] in_s2_last_q;
  logic in_s2_keep_q;
  logic [LEFT_W-1:0] in_s2_pages;
  logic in_s2_bad;

  // Cursor RAM
  logic cursor_wr_en;
  logic [TAG_IDX_W-1:0] cursor_wr_addr;
  cursor_t cursor_wr_data;
  cursor_t cursor_rd_data;

  // Segment pipeline
  logic [NUM_CTX-1:0] ready;
  logic pick_found;
  logic [CTX_W-1:0] pick_ctx;
  logic [CTX_W-1:0] rr_ptr_q;
  logic [OUT_CNT_W-1:0] out_count;
  logic [2:0] pipe_count;
  logic out_push_valid;
  // Never low when a segment is pushed, because stage 0 counts the pipeline; the bound checker
  // asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  prp_seg_t out_push;
  logic s1_valid_q;
  logic [CTX_W-1:0] s1_ctx_q;
  step_e s1_step;
  logic [ADDR_W-1:0] s1_ptr;
  logic s1_bad;
  logic [STATUS_W-1:0] s1_bad_status;
  logic s2_valid_q;
  logic [CTX_W-1:0] s2_ctx_q;
  step_e s2_step_q;
  logic [ADDR_W-1:0] s2_ptr_q;
  logic [31:0] s2_in_page_q;
  logic [31:0] s2_rem_q;
  logic [STATUS_W-1:0] s2_status_q;
  logic [12:0] s2_gran;
  logic [12:0] s2_len;
  logic s2_last;
  logic s2_page_end;
  logic s3_valid_q;
  logic [CTX_W-1:0] s3_ctx_q;
  step_e s3_step_q;
  logic [ADDR_W-1:0] s3_ptr_q;
  logic [ADDR_W-1:0] s3_host_q;
  logic [12:0] s3_len_q;
  logic s3_last_q;
  logic s3_page_end_q;
  logic [STATUS_W-1:0] s3_status_q;
  logic s3_end;

  // Ready only once out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Intake stage 0: cursor read
  assign dma_prp_req_ready = run_q;
  assign in_fire = dma_prp_req_valid && dma_prp_req_ready;

  bnv_ram_1r1w #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(cursor_t))
  ) u_cursor (
      .clk(clk),
      .rd_en(in_fire),
      .rd_addr(dma_prp_req.tag[TAG_IDX_W-1:0]),
      .rd_data(cursor_rd_data),
      .wr_en(cursor_wr_en),
      .wr_addr(cursor_wr_addr),
      .wr_data(cursor_wr_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_s1_valid_q <= 1'b0;
      in_s1_fwd_q   <= 1'b0;
      in_s2_valid_q <= 1'b0;
      in_s2_keep_q  <= 1'b0;
    end else begin
      in_s1_valid_q <= in_fire;
      in_s1_fwd_q <= in_fire && cursor_wr_en && (cursor_wr_addr == dma_prp_req.tag[TAG_IDX_W-1:0]);
      in_s2_valid_q <= in_s1_valid_q;
      if (in_s1_valid_q) begin
        in_s2_keep_q <= keep_q[in_s1_req_q.ctx] && (tag_q[in_s1_req_q.ctx] == in_s1_req_q.tag) &&
            (pos_q[in_s1_req_q.ctx] == in_s1_req_q.offset) && (in_s1_req_q.offset != '0);
      end
    end
  end

  // The RAM returns the old word when the same tag is written in the read cycle
  always_ff @(posedge clk) begin
    if (in_fire) begin
      in_s1_req_q <= dma_prp_req;
      in_s1_fwd_data_q <= cursor_wr_data;
    end
  end

  // Intake stage 1: page geometry
  assign in_s1_cursor = in_s1_fwd_q ? in_s1_fwd_data_q : cursor_rd_data;
  assign in_s1_mps = regs_fn_cc[in_s1_req_q.func][10:7];
  assign in_s1_mask = ~(32'hffff_ffff << (5'd12 + 5'(in_s1_mps)));
  assign in_s1_off1 = in_s1_req_q.prp1[31:0] & in_s1_mask;

  always_ff @(posedge clk) begin
    if (in_s1_valid_q) begin
      in_s2_req_q <= in_s1_req_q;
      in_s2_cursor_q <= in_s1_cursor;
      in_s2_mask_q <= in_s1_mask;
      in_s2_off1_q <= in_s1_off1;
      in_s2_mps_q <= in_s1_mps;
      in_s2_last_q <= 33'(in_s1_off1) + 33'(in_s1_req_q.total) - 33'd1;
    end
  end

  // Intake stage 2: data pages behind PRP1, decided by the command total
  // Pages after PRP1's, from the offset of the last byte: 0 leaves PRP2 unused, 1 makes it a data
  // pointer, more make it a list pointer
  assign in_s2_pages = LEFT_W'(in_s2_last_q >> (5'd12 + 5'(in_s2_mps_q)));

  // A request that fails at intake (PRP1 off dword alignment, or a walk that does not continue the
  // command's) starts no list fetch
  always_comb begin
    start_valid = in_s2_valid_q && !in_s2_keep_q;
    start_ctx   = in_s2_req_q.ctx;
    start_func  = in_s2_req_q.func;
    start_gen   = in_s2_req_q.gen;
    if (in_s2_req_q.offset == '0) begin
      in_s2_bad  = (in_s2_req_q.prp1[1:0] != 2'd0);
      start_list = (in_s2_pages > LEFT_W'(1)) && !in_s2_bad;
      start_addr = in_s2_req_q.prp2;
      start_left = in_s2_pages;
    end else begin
      in_s2_bad  = !in_s2_cursor_q.valid || (in_s2_cursor_q.next_offset != in_s2_req_q.offset);
      start_list = (in_s2_cursor_q.phase == PHASE_LIST) && !in_s2_bad;
      start_addr = in_s2_cursor_q.list_addr;
      start_left = in_s2_cursor_q.list_left;
    end
  end

  bnv_prp_fetch #(
      .NUM_FUNC(NUM_FUNC)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(start_valid),
      .start_ctx(start_ctx),
      .start_list(start_list),
      .start_addr(start_addr),
      .start_left(start_left),
      .start_func(start_func),
      .start_gen(start_gen),
      .ctx_run(active_q | (keep_q & dma_prp_ctx_live)),
      .ctx_active(active_q),
      .ctx_live(dma_prp_ctx_live),
      .ctx_busy(busy_q),
      .ring_rp(rp_q),
      .ctx_mask(mask_q),
      .ring_fill(ring_fill),
      .fetch_err(fetch_err),
      .fetch_err_status(fetch_err_status),
      .ctx_tx_wait(fetch_tx_wait),
      .ring_rd_en(ring_rd_en),
      .ring_rd_row(ring_rd_row),
      .ring_rd_bank(ring_rd_bank),
      .ring_rd_data(ring_rd_data),
      .prp_atc_req_valid(prp_atc_req_valid),
      .prp_atc_req_ready(prp_atc_req_ready),
      .prp_atc_req(prp_atc_req),
      .atc_prp_rsp_valid(atc_prp_rsp_valid),
      .atc_prp_rsp(atc_prp_rsp),
      .prp_atc_rel_valid(prp_atc_rel_valid),
      .prp_atc_rel(prp_atc_rel),
      .prp_tx_valid(fetch_tx_valid),
      .prp_tx_ready(fetch_tx_ready),
      .prp_tx_hdr(fetch_tx_hdr),
      .prp_tx_data(fetch_tx_data),
      .prp_tx_last(fetch_tx_last),
      .prp_tx_ctx(fetch_tx_ctx),
      .rx_prp_cpl_valid(rx_prp_cpl_valid),
      .rx_cpl_beat(rx_cpl_beat),
      .tx_rd_drop_valid(tx_rd_drop_valid),
      .tx_rd_drop_tag(tx_rd_drop_tag),
      .prp_fn_busy(prp_fn_busy),
      .life_fn_gen(life_fn_gen),
      .fn_bme(fn_bme),
      .fn_mrrs(fn_mrrs),
      .fn_rid(fn_rid),
      .fw_glb_cfg(fw_glb_cfg)
  );

  // The list read's header leaves from a register, so bus mastering and the context choice of the
  // fetcher stay off the TX port
  assign fetch_tx_ready = !tx_valid_q || prp_tx_ready;
  assign tx_valid_d = fetch_tx_ready ? fetch_tx_valid : tx_valid_q;
  assign tx_ctx_d = fetch_tx_ready ? fetch_tx_ctx : tx_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid_q <= 1'b0;
      tx_ctx_q   <= '0;
    end else if (fetch_tx_ready) begin
      tx_valid_q <= fetch_tx_valid;
      tx_ctx_q   <= fetch_tx_ctx;
    end
  end

  // Reads in the transmit unit's hold and output registers. Each leaves in order with one report,
  // as its header is sent or a cycle after it is cut.
  assign tx_take = tx_valid_q && prp_tx_ready;

  always_comb begin
    tx_unit_valid_d = tx_unit_valid_q;
    tx_unit_ctx_d   = tx_unit_ctx_q;
    if (tx_prp_hdr_valid) begin
      tx_unit_valid_d  = {1'b0, tx_unit_valid_q[1]};
      tx_unit_ctx_d[0] = tx_unit_ctx_q[1];
    end
    if (tx_take) begin
      if (tx_unit_valid_d[0]) begin
        tx_unit_valid_d[1] = 1'b1;
        tx_unit_ctx_d[1]   = tx_ctx_q;
      end else begin
        tx_unit_valid_d[0] = 1'b1;
        tx_unit_ctx_d[0]   = tx_ctx_q;
      end
    end
  end

  // Contexts with a list read in the header register or in the transmit unit
  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      tx_wait_d[c] = (tx_valid_d && (tx_ctx_d == CTX_W'(c))) ||
          (tx_unit_valid_d[0] && (tx_unit_ctx_d[0] == CTX_W'(c))) ||
          (tx_unit_valid_d[1] && (tx_unit_ctx_d[1] == CTX_W'(c)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_unit_valid_q <= '0;
      tx_unit_ctx_q <= '0;
      tx_wait_q <= '0;
    end else begin
      tx_unit_valid_q <= tx_unit_valid_d;
      tx_unit_ctx_q <= tx_unit_ctx_d;
      tx_wait_q <= tx_wait_d;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_tx_valid && fetch_tx_ready) begin
      tx_hdr_q <= fetch_tx_hdr;
    end
  end

  assign prp_tx_valid = tx_valid_q;
  assign prp_tx_hdr   = tx_hdr_q;
  assign prp_tx_data  = '0;
  assign prp_tx_last  = 1'b1;

  // Segment stage 0: pick a context that can make progress. A context whose list read is about to
  // be sent, waits in the header register or is still inside the transmit unit is not picked, so
  // no segment can end its walk before the read has left the block.
  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      ready[c] = active_q[c] && !busy_q[c] && !fetch_tx_wait[c] && !tx_wait_q[c] &&
          !((phase_q[c] == PHASE_LIST) && !cur_ok_q[c] && !err_q[c] && (list_left_q[c] != '0) &&
            (ring_fill[c] == rp_q[c]) && !fetch_err[c]);
    end
    pick_found = 1'b0;
    pick_ctx   = '0;
    for (int unsigned i = 0; i < NUM_CTX; i++) begin
      logic [CTX_W-1:0] idx;
      idx = rr_ptr_q + CTX_W'(i);
      if (!pick_found && ready[idx]) begin
        pick_found = 1'b1;
        pick_ctx   = idx;
      end
    end
    pick_found = pick_found && ((out_count + pipe_count) < 3'(OUT_DEPTH));
  end

  assign pipe_count   = 3'(s1_valid_q) + 3'(s2_valid_q) + 3'(s3_valid_q);
  assign ring_rd_en   = pick_found;
  assign ring_rd_row  = {pick_ctx, rp_q[pick_ctx][6:3]};
  assign ring_rd_bank = rp_q[pick_ctx][2:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_ptr_q   <= '0;
      s1_valid_q <= 1'b0;
      s1_ctx_q   <= '0;
    end else begin
      s1_valid_q <= pick_found;
      if (pick_found) begin
        s1_ctx_q <= pick_ctx;
        rr_ptr_q <= pick_ctx + 1'b1;
      end
    end
  end

  // Segment stage 1: choose the data pointer and check its offset
  always_comb begin
    logic ring_empty;
    logic chain_slot;
    ring_empty = (ring_fill[s1_ctx_q] == rp_q[s1_ctx_q]);
    chain_slot = ((list_addr_q[s1_ctx_q][31:0] & mask_q[s1_ctx_q]) == (mask_q[s1_ctx_q] - 32'd7)) &&
        (list_left_q[s1_ctx_q] > LEFT_W'(1'b1));
    s1_ptr = '0;
    s1_bad = 1'b0;
    s1_bad_status = ST_INVALID_PRP_OFFSET;
    if (err_q[s1_ctx_q]) begin
      s1_step = STEP_ERR;
      s1_bad = 1'b1;
      s1_bad_status = err_status_q[s1_ctx_q];
    end else if (cur_ok_q[s1_ctx_q]) begin
      s1_step = STEP_CUR;
      s1_ptr  = {cur_q[s1_ctx_q], 12'd0};
    end else if (phase_q[s1_ctx_q] == PHASE_PRP2) begin
      s1_step = STEP_PRP2;
      s1_ptr  = prp2_q[s1_ctx_q];
      s1_bad  = (prp2_q[s1_ctx_q][31:0] & mask_q[s1_ctx_q]) != '0;
    end else if ((phase_q[s1_ctx_q] == PHASE_PRP1) || (list_left_q[s1_ctx_q] == '0)) begin
      // Asked past the command total
      s1_step = STEP_ERR;
      s1_bad = 1'b1;
      s1_bad_status = ST_DATA_XFER_ERROR;
    end else if (ring_empty) begin
      s1_step = STEP_ERR;
      s1_bad = 1'b1;
      s1_bad_status = fetch_err_status[s1_ctx_q];
    end else if (chain_slot) begin
      // The pointer to the next list page is a list entry, so it must be page aligned too
      s1_step = STEP_CHAIN;
      s1_ptr  = ring_rd_data;
      s1_bad  = (ring_rd_data[31:0] & mask_q[s1_ctx_q]) != '0;
    end else begin
      s1_step = STEP_ENTRY;
      s1_ptr  = ring_rd_data;
      s1_bad  = (ring_rd_data[31:0] & mask_q[s1_ctx_q]) != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_ctx_q   <= '0;
      s2_step_q  <= STEP_ERR;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_ctx_q  <= s1_ctx_q;
        s2_step_q <= s1_bad ? STEP_ERR : s1_step;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_ptr_q <= s1_ptr;
      s2_in_page_q <= (pos_q[s1_ctx_q] + off1_q[s1_ctx_q]) & mask_q[s1_ctx_q];
      s2_rem_q <= end_q[s1_ctx_q] - pos_q[s1_ctx_q];
      s2_status_q <= s1_bad_status;
    end
  end

  // Segment stage 2: clip at the granule and at the request end
  assign s2_gran = 13'd4096 - 13'(s2_in_page_q[11:0]);
  assign s2_last = (s2_rem_q <= 32'(s2_gran));
  assign s2_len = s2_last ? 13'(s2_rem_q) : s2_gran;
  assign s2_page_end = (s2_len == s2_gran) && (s2_in_page_q[31:12] == mask_q[s2_ctx_q][31:12]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_ctx_q   <= '0;
      s3_step_q  <= STEP_ERR;
    end else begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        s3_ctx_q  <= s2_ctx_q;
        s3_step_q <= s2_step_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_ptr_q <= s2_ptr_q;
      s3_host_q <= {s2_ptr_q[ADDR_W-1:32], s2_ptr_q[31:0] & ~mask_q[s2_ctx_q]} |
          ADDR_W'(s2_in_page_q);
      s3_len_q <= s2_len;
      s3_last_q <= s2_last;
      s3_page_end_q <= s2_page_end;
      s3_status_q <= s2_status_q;
    end
  end

  // Segment stage 3: emit and write the walk back
  always_comb begin
    out_push_valid = s3_valid_q && (s3_step_q != STEP_CHAIN);
    out_push = '0;
    out_push.ctx = s3_ctx_q;
    if (s3_step_q == STEP_ERR) begin
      out_push.last = 1'b1;
      out_push.err = 1'b1;
      out_push.status = s3_status_q;
    end else begin
      out_push.addr = s3_host_q;
      out_push.len = s3_len_q;
      out_push.last = s3_last_q;
      out_push.status = ST_SUCCESS;
    end
  end

  assign s3_end = s3_valid_q && ((s3_step_q == STEP_ERR) ||
                                 ((s3_step_q != STEP_CHAIN) && s3_last_q));

  bnv_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(prp_seg_t))
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(out_push_valid),
      .push_ready(out_push_ready),
      .push_data(out_push),
      .pop_valid(prp_dma_seg_valid),
      .pop_ready(prp_dma_seg_ready),
      .pop_data(prp_dma_seg),
      .count(out_count)
  );

  // Cursor written at the end of every request, invalid after an error
  always_comb begin
    logic [31:0] pos_next;
    pos_next = pos_q[s3_ctx_q] + 32'(s3_len_q);
    cursor_wr_en = s3_end;
    cursor_wr_addr = tag_q[s3_ctx_q][TAG_IDX_W-1:0];
    cursor_wr_data.valid = (s3_step_q != STEP_ERR);
    cursor_wr_data.next_offset = pos_next;
    cursor_wr_data.cur_page = s3_ptr_q[ADDR_W-1:12];
    cursor_wr_data.cur_ok = !s3_page_end_q;
    cursor_wr_data.phase = phase_q[s3_ctx_q];
    cursor_wr_data.list_addr = list_addr_q[s3_ctx_q];
    cursor_wr_data.list_left = list_left_q[s3_ctx_q];
    if (s3_step_q == STEP_ENTRY) begin
      cursor_wr_data.list_addr = list_addr_q[s3_ctx_q] + ADDR_W'(4'd8);
      cursor_wr_data.list_left = list_left_q[s3_ctx_q] - 1'b1;
    end
  end

  // Walk state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        active_q[c] <= 1'b0;
        keep_q[c] <= 1'b0;
        busy_q[c] <= 1'b0;
        tag_q[c] <= '0;
        mask_q[c] <= '0;
        off1_q[c] <= '0;
        pos_q[c] <= '0;
        end_q[c] <= '0;
        prp2_q[c] <= '0;
        phase_q[c] <= PHASE_PRP1;
        cur_q[c] <= '0;
        cur_ok_q[c] <= 1'b0;
        err_q[c] <= 1'b0;
        err_status_q[c] <= ST_SUCCESS;
        list_addr_q[c] <= '0;
        list_left_q[c] <= '0;
        rp_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        if (pick_found && (pick_ctx == CTX_W'(c))) begin
          busy_q[c] <= 1'b1;
        end

        // Write back from stage 3
        if (s3_valid_q && (s3_ctx_q == CTX_W'(c))) begin
          busy_q[c] <= 1'b0;
          unique case (s3_step_q)
            STEP_ERR: begin
              active_q[c] <= 1'b0;
              keep_q[c]   <= 1'b0;
            end
            STEP_CHAIN: begin
              list_addr_q[c] <= s3_ptr_q;
              rp_q[c] <= rp_q[c] + 1'b1;
            end
            STEP_CUR, STEP_PRP2, STEP_ENTRY: begin
              pos_q[c] <= pos_q[c] + 32'(s3_len_q);
              cur_q[c] <= s3_ptr_q[ADDR_W-1:12];
              cur_ok_q[c] <= !s3_page_end_q;
              if (s3_step_q == STEP_ENTRY) begin
                list_addr_q[c] <= list_addr_q[c] + ADDR_W'(4'd8);
                list_left_q[c] <= list_left_q[c] - 1'b1;
                rp_q[c] <= rp_q[c] + 1'b1;
              end
              if (s3_last_q) begin
                active_q[c] <= 1'b0;
                keep_q[c]   <= 1'b1;
              end
            end
          endcase
        end

        // A walk kept for the next chunk is dropped once the DMA engine ends or stops its transfer,
        // because the host may free the list after the XFER_DONE
        if (!dma_prp_ctx_live[c]) begin
          keep_q[c] <= 1'b0;
        end

        // Another context taking over the tag makes this walk stale
        if (in_s2_valid_q && !in_s2_keep_q && (in_s2_req_q.ctx != CTX_W'(c)) &&
            (tag_q[c] == in_s2_req_q.tag)) begin
          keep_q[c] <= 1'b0;
        end

        // New request
        if (in_s2_valid_q && (in_s2_req_q.ctx == CTX_W'(c))) begin
          active_q[c] <= 1'b1;
          keep_q[c] <= 1'b0;
          end_q[c] <= in_s2_req_q.offset + 32'(in_s2_req_q.length);
          if (!in_s2_keep_q) begin
            tag_q[c] <= in_s2_req_q.tag;
            mask_q[c] <= in_s2_mask_q;
            off1_q[c] <= in_s2_off1_q;
            prp2_q[c] <= in_s2_req_q.prp2;
            pos_q[c] <= in_s2_req_q.offset;
            rp_q[c] <= '0;
            err_q[c] <= 1'b0;
            err_status_q[c] <= ST_SUCCESS;
            if (in_s2_req_q.offset == '0) begin
              cur_q[c] <= in_s2_req_q.prp1[ADDR_W-1:12];
              cur_ok_q[c] <= 1'b1;
              list_addr_q[c] <= in_s2_req_q.prp2;
              list_left_q[c] <= in_s2_pages;
              if (in_s2_pages == '0) begin
                phase_q[c] <= PHASE_PRP1;
              end else if (in_s2_pages == LEFT_W'(1)) begin
                phase_q[c] <= PHASE_PRP2;
              end else begin
                phase_q[c] <= PHASE_LIST;
              end
              if (in_s2_bad) begin
                err_q[c] <= 1'b1;
                err_status_q[c] <= ST_INVALID_PRP_OFFSET;
              end
            end else begin
              cur_q[c] <= in_s2_cursor_q.cur_page;
              cur_ok_q[c] <= in_s2_cursor_q.cur_ok;
              phase_q[c] <= in_s2_cursor_q.phase;
              list_addr_q[c] <= in_s2_cursor_q.list_addr;
              list_left_q[c] <= in_s2_cursor_q.list_left;
              // The transfer does not continue where the command's walk stopped
              if (in_s2_bad) begin
                err_q[c] <= 1'b1;
                err_status_q[c] <= ST_DATA_XFER_ERROR;
              end
            end
          end
        end
      end
    end
  end

endmodule
