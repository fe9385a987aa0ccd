// PRP list fetcher for the transfer contexts of the PRP engine.
// Each context keeps a ring of 128 list entries (two 512-byte blocks) and reads the next block,
// translated through the cache, while it has room for a full block, so the walker rarely waits.
// A block never crosses the list page end or a 4 KiB granule, and when it ends on the last qword of
// a list page that still has data behind it, that qword is the chain to the next list page.
// List reads take their tags from a pool of 32, so a tag quarantined after a timeout holds back
// only itself. A read still open when its walk ends is handed to its tag, which then drops the
// completion, times the read out and releases its translation, and the context is free at once.
module bnv_prp_fetch
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    localparam int unsigned NUM_CTX = bnv_pkg::NUM_XCTX,
    localparam int unsigned CTX_W = bnv_pkg::XCTX_W,
    localparam int unsigned RING_PTR_W = 8,
    localparam int unsigned ROW_W = CTX_W + 4,
    localparam int unsigned LEFT_W = 21
) (
    input logic clk,
    input logic rst_n,

    // Walk start from the walker
    input logic start_valid,
    input logic [CTX_W-1:0] start_ctx,
    input logic start_list,
    input logic [ADDR_W-1:0] start_addr,
    input logic [LEFT_W-1:0] start_left,
    input logic [FUNC_W-1:0] start_func,
    input logic [GEN_W-1:0] start_gen,
    input logic [NUM_CTX-1:0] ctx_run,
    input logic [NUM_CTX-1:0] ctx_active,
    input logic [NUM_CTX-1:0] ctx_live,
    input logic [NUM_CTX-1:0] ctx_busy,
    input logic [NUM_CTX-1:0][RING_PTR_W-1:0] ring_rp,
    input logic [NUM_CTX-1:0][31:0] ctx_mask,

    // Ring state to the walker
    output logic [NUM_CTX-1:0][RING_PTR_W-1:0] ring_fill,
    output logic [NUM_CTX-1:0] fetch_err,
    output logic [NUM_CTX-1:0][STATUS_W-1:0] fetch_err_status,
    output logic [NUM_CTX-1:0] ctx_tx_wait,

    // Ring read port, data one cycle after the request
    input logic ring_rd_en,
    input logic [ROW_W-1:0] ring_rd_row,
    input logic [2:0] ring_rd_bank,
    output logic [63:0] ring_rd_data,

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
    output logic [CTX_W-1:0] prp_tx_ctx,
    input logic rx_prp_cpl_valid,
    // Beat position comes from the byte count, so the lower address is not needed, and the tag
    // range is decoded by the receiver
    /* verilator lint_off UNUSEDSIGNAL */
    input rx_cpl_t rx_cpl_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic tx_rd_drop_valid,
    input logic [RD_TAG_W-1:0] tx_rd_drop_tag,
    output logic [NUM_FUNC-1:0] prp_fn_busy,
    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,
    input logic [NUM_FUNC-1:0] fn_bme,
    input logic [NUM_FUNC-1:0][2:0] fn_mrrs,
    input logic [NUM_FUNC-1:0][15:0] fn_rid,
    // Only the two read timers are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input glb_cfg_t fw_glb_cfg
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned RING_DEPTH = 128;
  localparam int unsigned BLOCK_MAX_QW = 64;
  localparam int unsigned BANK_DEPTH = NUM_CTX * 16;
  localparam int unsigned QW_W = 7;
  localparam int unsigned BYTES_W = 10;
  localparam int unsigned TIMER_W = 24;
  localparam int unsigned NUM_LIST_TAG = DATA_TAG_BASE - PRP_TAG_BASE;
  localparam int unsigned LIST_TAG_W = $clog2(NUM_LIST_TAG);
  localparam int unsigned STAMP_W = 25;
  localparam int unsigned FUNC_IDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;

  typedef enum logic [2:0] {
    FETCH_IDLE = 3'd0,
    FETCH_CALC = 3'd1,
    FETCH_ATC  = 3'd2,
    FETCH_TX   = 3'd3,
    FETCH_READ = 3'd4
  } fetch_state_e;

  typedef enum logic [1:0] {
    TAG_FREE   = 2'd0,
    TAG_READ   = 2'd1,
    TAG_QUAR   = 2'd2,
    TAG_ORPHAN = 2'd3
  } tag_state_e;

  // Per-context fetch state
  fetch_state_e [NUM_CTX-1:0] state_q;
  logic [NUM_CTX-1:0][FUNC_W-1:0] func_q;
  logic [NUM_CTX-1:0][GEN_W-1:0] gen_q;
  logic [NUM_CTX-1:0] list_q;
  logic [NUM_CTX-1:0][ADDR_W-1:0] addr_q;
  logic [NUM_CTX-1:0][ADDR_W-1:0] rd_addr_q;
  logic [NUM_CTX-1:0][FUNC_W-1:0] rd_func_q;
  logic [NUM_CTX-1:0][GEN_W-1:0] rd_gen_q;
  logic [NUM_CTX-1:0][LEFT_W-1:0] left_q;
  logic [NUM_CTX-1:0][RING_PTR_W-1:0] wp_q;
  logic [NUM_CTX-1:0][RING_PTR_W-1:0] fill_q;
  logic [NUM_CTX-1:0][QW_W:0] block_qw_q;
  logic [NUM_CTX-1:0] block_chain_q;
  logic [NUM_CTX-1:0][RING_PTR_W-1:0] block_base_q;
  logic [NUM_CTX-1:0][BYTES_W-1:0] recv_q;
  logic [NUM_CTX-1:0][10:0] tlp_dw_left_q;
  logic [NUM_CTX-1:0][RING_PTR_W-1:0] cpl_pos_q;
  logic [NUM_CTX-1:0][PAGE_W-1:0] xpage_q;
  logic [NUM_CTX-1:0] xat_q;
  logic [NUM_CTX-1:0][EPOCH_W-1:0] epoch_q;
  logic [NUM_CTX-1:0] discard_q;
  logic [NUM_CTX-1:0] err_q;
  logic [NUM_CTX-1:0][STATUS_W-1:0] err_status_q;
  logic [NUM_CTX-1:0][TIMER_W-1:0] timer_q;
  logic [NUM_CTX-1:0][63:0] chain_q;
  logic [NUM_CTX-1:0] chained_q;
  logic [NUM_CTX-1:0][LIST_TAG_W-1:0] rd_tag_q;

  // List read tags
  tag_state_e [NUM_LIST_TAG-1:0] tag_state_q;
  logic [NUM_LIST_TAG-1:0][CTX_W-1:0] tag_ctx_q;
  logic [NUM_LIST_TAG-1:0][STAMP_W-1:0] tag_stamp_q;
  logic [NUM_LIST_TAG-1:0][FUNC_W-1:0] tag_func_q;
  logic [NUM_LIST_TAG-1:0][EPOCH_W-1:0] tag_epoch_q;
  logic [NUM_LIST_TAG-1:0] tag_owed_q;
  logic [NUM_LIST_TAG-1:0] tag_handoff;
  logic [NUM_LIST_TAG-1:0] tag_stamp_wr;
  logic [NUM_LIST_TAG-1:0] tag_ended;
  logic [LIST_TAG_W-1:0] next_tag_q;
  logic next_tag_ok_q;
  logic [LIST_TAG_W-1:0] free_tag;
  logic free_found;
  logic [STAMP_W-1:0] now_q;
  logic end_valid;
  logic end_quar;
  logic [LIST_TAG_W-1:0] end_tag;
  logic [LIST_TAG_W-1:0] sweep_ptr_q;
  logic sweep_restamp_s1_q;
  logic [LIST_TAG_W-1:0] sweep_tag_s1_q;
  logic [STAMP_W-1:0] sweep_elapsed_s1_q;
  logic sweep_free;
  logic sweep_expire;
  logic orphan_cut;
  logic owed_found;
  logic [LIST_TAG_W-1:0] owed_tag;

  // Block selection
  logic [NUM_CTX-1:0] want;
  logic [NUM_CTX-1:0] want_block;
  logic [NUM_CTX-1:0] no_bme;
  logic [NUM_CTX-1:0] stale;
  logic [NUM_CTX-1:0] abandon;
  logic [NUM_CTX-1:0] unsent_drop;
  logic [NUM_CTX-1:0] dead;
  logic cut_hit;
  logic [CTX_W-1:0] cut_ctx;
  logic [NUM_CTX-1:0] cut_q;
  logic [CTX_W-1:0] pick_ctx;
  logic pick_found;
  logic [CTX_W-1:0] rr_ptr_q;
  logic calc_busy_q;
  logic calc_s1_q;
  logic [CTX_W-1:0] calc_ctx_q;
  logic [31:0] calc_page_left_q;
  logic [9:0] calc_gran_qw_q;
  logic [QW_W:0] calc_cap_qw_q;
  logic calc_bad_q;
  logic [31:0] calc_need;
  logic calc_chain_case;
  logic [31:0] calc_block;
  logic calc_has_chain;
  logic calc_done;

  // Translation request
  logic atc_req_q;

  // Read issue
  logic [NUM_CTX-1:0] tx_want;
  logic [CTX_W-1:0] tx_ctx;
  logic tx_found;
  logic tx_fire;
  logic tx_hold_q;
  logic [CTX_W-1:0] tx_hold_ctx_q;

  // Completion pipeline
  logic cpl_s0_valid;
  logic [LIST_TAG_W-1:0] cpl_s0_tag;
  logic [CTX_W-1:0] cpl_s0_ctx;
  logic cpl_s0_own;
  logic cpl_s0_late_end;
  logic cur_ok_q;
  logic [CTX_W-1:0] cur_ctx_q;
  logic cpl_s0_bad;
  logic [RING_PTR_W-1:0] cpl_s0_pos;
  logic [10:0] cpl_s0_dw_left;
  logic [12:0] cpl_s0_byte_count;
  logic [10:0] cpl_s0_len_dw;
  logic [3:0] cpl_s0_qw;
  logic cpl_s0_final;
  logic cpl_s0_tlp_final;
  logic cpl_s1_tlp_final_q;
  logic cpl_s1_valid_q;
  logic cpl_s1_write_q;
  logic [CTX_W-1:0] cpl_s1_ctx_q;
  logic [RING_PTR_W-1:0] cpl_s1_pos_q;
  logic [3:0] cpl_s1_qw_q;
  logic [TLP_W-1:0] cpl_s1_data_q;
  logic cpl_s1_done_q;
  logic cpl_s1_bad_q;
  logic [63:0] cpl_s1_chain;
  logic cpl_s1_chain_hit;

  // Ring banks
  logic [7:0] bank_wr_en;
  logic [7:0][ROW_W-1:0] bank_wr_row;
  logic [7:0][63:0] bank_wr_data;
  logic [7:0][63:0] bank_rd_data;
  logic [2:0] rd_bank_q;

  // Release and timeouts
  logic [NUM_CTX-1:0] timeout_read;
  logic [NUM_CTX-1:0] timeout_take;
  logic [NUM_CTX-1:0] handoff;

  logic rel_pending;
  logic rel_ctx_valid;
  logic [CTX_W-1:0] rel_ctx;

  logic [NUM_CTX-1:0] ctx_bme_q;
  logic [NUM_CTX-1:0] ctx_gen_ok_q;
  logic [NUM_CTX-1:0] ctx_fresh_q;

  // Selection of a context that needs a block. Without bus mastering, or once the function has
  // been reset, no list read is started and the walk fails once it runs out of entries, so its
  // transfer can end. A reset walk must fail rather than wait, because its DMA context holds the
  // function's reset until the chunk it asked for is closed. A walk whose transfer the DMA engine
  // has stopped reads a block only when its ring is empty, to close its chunk without an error of
  // its own.
  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      want_block[c] = ctx_run[c] && list_q[c] && !(start_valid && (start_ctx == CTX_W'(c))) &&
          (state_q[c] == FETCH_IDLE) && !err_q[c] && (left_q[c] != '0) && !ctx_fresh_q[c] &&
          ((wp_q[c] - ring_rp[c]) <= RING_PTR_W'(RING_DEPTH - BLOCK_MAX_QW)) &&
          (ctx_live[c] || (wp_q[c] == ring_rp[c]));
      stale[c] = want_block[c] && !ctx_gen_ok_q[c];
      want[c] = want_block[c] && !stale[c] && ctx_bme_q[c];
      no_bme[c] = want_block[c] && !stale[c] && !ctx_bme_q[c];
    end
  end

  always_comb begin
    pick_found = 1'b0;
    pick_ctx   = '0;
    for (int unsigned i = 0; i < NUM_CTX; i++) begin
      logic [CTX_W-1:0] idx;
      idx = rr_ptr_q + CTX_W'(i);
      if (!pick_found && want[idx]) begin
        pick_found = 1'b1;
        pick_ctx   = idx;
      end
    end
  end

  // Block size: list page end, granule end, read request size, data left
  always_comb begin
    calc_chain_case = 32'(left_q[calc_ctx_q]) > calc_page_left_q;
    calc_need = calc_chain_case ? calc_page_left_q : 32'(left_q[calc_ctx_q]);
    calc_block = calc_need;
    if (calc_block > 32'(calc_gran_qw_q)) begin
      calc_block = 32'(calc_gran_qw_q);
    end
    if (calc_block > 32'(calc_cap_qw_q)) begin
      calc_block = 32'(calc_cap_qw_q);
    end
    calc_has_chain = calc_chain_case && (calc_block == calc_need);
  end

  assign calc_done = calc_s1_q && !atc_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_ptr_q <= '0;
      calc_busy_q <= 1'b0;
      calc_s1_q <= 1'b0;
      calc_ctx_q <= '0;
      atc_req_q <= 1'b0;
    end else begin
      if (!calc_busy_q && pick_found) begin
        calc_busy_q <= 1'b1;
        calc_s1_q <= 1'b1;
        calc_ctx_q <= pick_ctx;
        rr_ptr_q <= pick_ctx + 1'b1;
      end
      if (calc_done) begin
        calc_s1_q <= 1'b0;
        if (calc_bad_q) begin
          calc_busy_q <= 1'b0;
        end else begin
          atc_req_q <= 1'b1;
        end
      end
      if (atc_req_q && prp_atc_req_ready) begin
        atc_req_q   <= 1'b0;
        calc_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!calc_busy_q && pick_found) begin
      calc_page_left_q <= ((~addr_q[pick_ctx][31:0] & ctx_mask[pick_ctx]) + 32'd1) >> 3;
      calc_gran_qw_q <= 10'(({1'b0, ~addr_q[pick_ctx][11:0]} + 13'd1) >> 3);
      calc_cap_qw_q <= (fn_mrrs[func_q[pick_ctx]] >= 3'd2) ? (QW_W + 1)'(BLOCK_MAX_QW) :
          (QW_W + 1)'(5'd16 << fn_mrrs[func_q[pick_ctx]]);
      // The walker refuses a next list page pointer with an offset, so nothing behind it is read
      calc_bad_q <= (addr_q[pick_ctx][2:0] != 3'd0) ||
          (chained_q[pick_ctx] && ((addr_q[pick_ctx][31:0] & ctx_mask[pick_ctx]) != '0));
    end
  end

  always_comb begin
    prp_atc_req_valid = atc_req_q;
    prp_atc_req = '0;
    prp_atc_req.func = rd_func_q[calc_ctx_q];
    prp_atc_req.gen = rd_gen_q[calc_ctx_q];
    prp_atc_req.page = rd_addr_q[calc_ctx_q][ADDR_W-1:12];
    prp_atc_req.write = 1'b0;
    prp_atc_req.id = ATC_REQ_ID_W'(calc_ctx_q);
  end

  // A block whose walk has ended or been replaced is never sent. A read is also held back while
  // the walker has a segment of its context in flight, because that segment can end the walk, and
  // while the walk has no chunk open. The walker then cannot close the chunk before the read has
  // left the block, so the read always leaves ahead of the transfer's XFER_DONE.
  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      dead[c] = !ctx_run[c] || discard_q[c] || (start_valid && (start_ctx == CTX_W'(c)));
      ctx_tx_wait[c] = (state_q[c] == FETCH_TX);
    end
  end

  // Tag pool. The next free tag is chosen a cycle ahead, so a read waiting for ready keeps its tag.
  always_comb begin
    free_found = 1'b0;
    free_tag   = '0;
    for (int unsigned t = 0; t < NUM_LIST_TAG; t++) begin
      if (!free_found && (tag_state_q[t] == TAG_FREE) && !tag_owed_q[t] &&
          !(next_tag_ok_q && (next_tag_q == LIST_TAG_W'(t)))) begin
        free_found = 1'b1;
        free_tag   = LIST_TAG_W'(t);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_tag_q <= '0;
      next_tag_ok_q <= 1'b0;
    end else if (!next_tag_ok_q || tx_fire) begin
      next_tag_q <= free_tag;
      next_tag_ok_q <= free_found;
    end
  end

  // List read issue
  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      tx_want[c] = (state_q[c] == FETCH_TX) && next_tag_ok_q && ctx_active[c] &&
          fn_bme[rd_func_q[c][FUNC_IDX_W-1:0]] && !dead[c] && !ctx_busy[c];
    end
    tx_found = 1'b0;
    tx_ctx   = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      if (!tx_found && tx_want[c]) begin
        tx_found = 1'b1;
        tx_ctx   = CTX_W'(c);
      end
    end
    // A read waiting for ready keeps its context
    if (tx_hold_q) begin
      tx_found = 1'b1;
      tx_ctx   = tx_hold_ctx_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_hold_q <= 1'b0;
      tx_hold_ctx_q <= '0;
    end else begin
      tx_hold_q <= prp_tx_valid && !prp_tx_ready;
      tx_hold_ctx_q <= tx_ctx;
    end
  end

  always_comb begin
    prp_tx_valid = tx_found;
    prp_tx_hdr = '0;
    prp_tx_hdr.kind = TX_MRD;
    prp_tx_hdr.func = rd_func_q[tx_ctx];
    prp_tx_hdr.addr = {xpage_q[tx_ctx], rd_addr_q[tx_ctx][11:0]};
    prp_tx_hdr.at = xat_q[tx_ctx];
    prp_tx_hdr.len_dw = 10'({block_qw_q[tx_ctx], 1'b0});
    prp_tx_hdr.first_be = 4'hf;
    prp_tx_hdr.last_be = 4'hf;
    prp_tx_hdr.tag = 8'(PRP_TAG_BASE) + 8'(next_tag_q);
    prp_tx_hdr.req_id = fn_rid[rd_func_q[tx_ctx]];
    prp_tx_data = '0;
    prp_tx_last = 1'b1;
    prp_tx_ctx = tx_ctx;
  end

  assign tx_fire = prp_tx_valid && prp_tx_ready;

  // Completion stage 0: locate the beat in the block
  always_comb begin
    logic [11:0] block_bytes;
    logic [ 3:0] beat_qw;
    cpl_s0_tag = rx_cpl_beat.tag[LIST_TAG_W-1:0];
    cpl_s0_ctx = tag_ctx_q[cpl_s0_tag];
    cpl_s0_valid = rx_prp_cpl_valid;
    // A later beat is used only when the first beat of its completion was
    cpl_s0_own = cpl_s0_valid && (tag_state_q[cpl_s0_tag] == TAG_READ) &&
        (rx_cpl_beat.first || cur_ok_q);
    block_bytes = 12'({block_qw_q[cpl_s0_ctx], 3'b000});
    // Raw completion fields: a byte count of 0 is 4,096 and a length of 0 is 1,024 dwords
    cpl_s0_byte_count = (rx_cpl_beat.byte_count == '0) ? 13'd4096 : 13'(rx_cpl_beat.byte_count);
    cpl_s0_len_dw = (rx_cpl_beat.len_dw == '0) ? 11'd1024 : 11'(rx_cpl_beat.len_dw);
    cpl_s0_dw_left = rx_cpl_beat.first ? cpl_s0_len_dw : tlp_dw_left_q[cpl_s0_ctx];
    beat_qw = (cpl_s0_dw_left >= 11'd16) ? 4'd8 : 4'(cpl_s0_dw_left[4:1]);
    cpl_s0_qw = rx_cpl_beat.has_data ? beat_qw : 4'd0;
    cpl_s0_pos = rx_cpl_beat.first ?
        block_base_q[cpl_s0_ctx] + RING_PTR_W'((13'(block_bytes) - cpl_s0_byte_count) >> 3) :
        cpl_pos_q[cpl_s0_ctx];
    cpl_s0_bad = 1'b0;
    if (rx_cpl_beat.first) begin
      cpl_s0_bad = (rx_cpl_beat.status != CPL_SC) || !rx_cpl_beat.has_data ||
          (rx_cpl_beat.req_id != fn_rid[rd_func_q[cpl_s0_ctx]]) ||
          (cpl_s0_byte_count != 13'(block_bytes - 12'(recv_q[cpl_s0_ctx]))) ||
          (cpl_s0_len_dw[0] != 1'b0) ||
          ({cpl_s0_len_dw, 2'b00} > cpl_s0_byte_count);
    end
    cpl_s0_final = rx_cpl_beat.last &&
        ((recv_q[cpl_s0_ctx] + BYTES_W'({cpl_s0_qw, 3'b000})) == BYTES_W'(block_bytes));
    // A completion whose byte count fits in its own payload ends the request
    cpl_s0_tlp_final = rx_cpl_beat.last &&
        ((rx_cpl_beat.status != CPL_SC) || !rx_cpl_beat.has_data ||
         (cpl_s0_byte_count <= {cpl_s0_len_dw, 2'b00}));
    // Late completion of a quarantined or handed-off tag, dropped
    cpl_s0_late_end = cpl_s0_valid && cpl_s0_tlp_final &&
        ((tag_state_q[cpl_s0_tag] == TAG_QUAR) || (tag_state_q[cpl_s0_tag] == TAG_ORPHAN));
  end

  // Whether the completion in progress had its first beat accepted. A read that ends between its
  // beats clears it, because its tag may be given to another read before the rest arrives.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_ok_q  <= 1'b0;
      cur_ctx_q <= '0;
    end else if (cpl_s0_valid) begin
      if (rx_cpl_beat.first) begin
        cur_ok_q  <= cpl_s0_own && !cpl_s0_bad && !rx_cpl_beat.last;
        cur_ctx_q <= cpl_s0_ctx;
      end else begin
        cur_ok_q <= cur_ok_q && !rx_cpl_beat.last;
      end
    end else if (timeout_take[cur_ctx_q] || handoff[cur_ctx_q]) begin
      cur_ok_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_s1_valid_q <= 1'b0;
      cpl_s1_write_q <= 1'b0;
      cpl_s1_done_q <= 1'b0;
      cpl_s1_bad_q <= 1'b0;
      cpl_s1_tlp_final_q <= 1'b0;
      cpl_s1_ctx_q <= '0;
      cpl_s1_pos_q <= '0;
      cpl_s1_qw_q <= '0;
    end else begin
      cpl_s1_valid_q <= cpl_s0_own;
      cpl_s1_write_q <= cpl_s0_own && !cpl_s0_bad && !discard_q[cpl_s0_ctx];
      cpl_s1_done_q <= cpl_s0_own && !cpl_s0_bad && cpl_s0_final;
      cpl_s1_bad_q <= cpl_s0_own && cpl_s0_bad;
      cpl_s1_tlp_final_q <= cpl_s0_tlp_final;
      if (cpl_s0_own) begin
        cpl_s1_ctx_q <= cpl_s0_ctx;
        cpl_s1_pos_q <= cpl_s0_pos;
        cpl_s1_qw_q  <= cpl_s0_qw;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_s0_own) begin
      cpl_s1_data_q <= rx_cpl_beat.data;
    end
  end

  // Completion stage 1: rotate qwords onto the ring banks
  always_comb begin
    logic [RING_PTR_W-1:0] slot;
    logic [RING_PTR_W-1:0] chain_slot;
    chain_slot = block_base_q[cpl_s1_ctx_q] + block_qw_q[cpl_s1_ctx_q] - 1'b1;
    cpl_s1_chain = chain_q[cpl_s1_ctx_q];
    cpl_s1_chain_hit = 1'b0;
    for (int unsigned b = 0; b < 8; b++) begin
      logic [2:0] lane;
      lane = 3'(b) - cpl_s1_pos_q[2:0];
      slot = cpl_s1_pos_q + RING_PTR_W'(lane);
      bank_wr_en[b] = cpl_s1_write_q && (4'(lane) < cpl_s1_qw_q);
      bank_wr_row[b] = {cpl_s1_ctx_q, slot[6:3]};
      bank_wr_data[b] = cpl_s1_data_q[{lane, 6'd0}+:64];
      if (bank_wr_en[b] && (slot == chain_slot)) begin
        cpl_s1_chain = cpl_s1_data_q[{lane, 6'd0}+:64];
        cpl_s1_chain_hit = 1'b1;
      end
    end
  end

  for (genvar b = 0; b < 8; b++) begin : g_bank
    bnv_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(64)
    ) u_ring_bank (
        .clk(clk),
        .rd_en(ring_rd_en),
        .rd_addr(ring_rd_row),
        .rd_data(bank_rd_data[b]),
        .wr_en(bank_wr_en[b]),
        .wr_addr(bank_wr_row[b]),
        .wr_data(bank_wr_data[b])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bank_q <= '0;
    end else if (ring_rd_en) begin
      rd_bank_q <= ring_rd_bank;
    end
  end

  assign ring_rd_data = bank_rd_data[rd_bank_q];

  // A list read cut at TX by bus master off never gets a completion. It is abandoned like a read
  // that was never sent, without quarantine.
  assign cut_hit = tx_rd_drop_valid && (tx_rd_drop_tag >= RD_TAG_W'(PRP_TAG_BASE)) &&
      (tx_rd_drop_tag < RD_TAG_W'(DATA_TAG_BASE)) &&
      (tag_state_q[tx_rd_drop_tag[LIST_TAG_W-1:0]] == TAG_READ);
  assign cut_ctx = tag_ctx_q[tx_rd_drop_tag[LIST_TAG_W-1:0]];
  assign orphan_cut = tx_rd_drop_valid && (tx_rd_drop_tag >= RD_TAG_W'(PRP_TAG_BASE)) &&
      (tx_rd_drop_tag < RD_TAG_W'(DATA_TAG_BASE)) &&
      (tag_state_q[tx_rd_drop_tag[LIST_TAG_W-1:0]] == TAG_ORPHAN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        if (state_q[c] != FETCH_READ) begin
          cut_q[c] <= 1'b0;
        end else if (cut_hit && (cut_ctx == CTX_W'(c))) begin
          cut_q[c] <= 1'b1;
        end
      end
    end
  end

  // Timeouts
  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      timeout_read[c] = (state_q[c] == FETCH_READ) && (timer_q[c] >= fw_glb_cfg.read_timeout);
      // A translated read that bus mastering no longer allows, or whose walk is gone, is dropped
      // before it is sent
      abandon[c] = ((state_q[c] == FETCH_TX) && (!fn_bme[rd_func_q[c][FUNC_IDX_W-1:0]] || dead[c]) &&
          !(tx_hold_q && (tx_hold_ctx_q == CTX_W'(c)))) || ((state_q[c] == FETCH_READ) && cut_q[c]);
      unsent_drop[c] = (state_q[c] == FETCH_TX) && dead[c];
      // A sent read whose walk is gone goes to its tag. It waits while a beat of it is in the
      // completion pipeline, and a timeout or cut in the same cycle ends it here instead.
      handoff[c] = (state_q[c] == FETCH_READ) && dead[c] && !timeout_read[c] && !cut_q[c] &&
          !(cut_hit && (cut_ctx == CTX_W'(c))) &&
          !(cpl_s0_valid && (cpl_s0_ctx == CTX_W'(c))) &&
          !(cpl_s1_valid_q && (cpl_s1_ctx_q == CTX_W'(c)));
    end
  end

  // One release per list read: on its last completion, on an error or on its timeout. Reads held
  // by a context go first, and a handed-off read releases from its tag when the port is free.
  always_comb begin
    rel_ctx_valid = 1'b0;
    rel_ctx = cpl_s1_ctx_q;
    if (cpl_s1_done_q || cpl_s1_bad_q) begin
      rel_ctx_valid = 1'b1;
    end else begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        if (!rel_ctx_valid && (timeout_read[c] || abandon[c]) &&
            !(cpl_s0_valid && (cpl_s0_ctx == CTX_W'(c))) &&
            !(cpl_s1_valid_q && (cpl_s1_ctx_q == CTX_W'(c)))) begin
          rel_ctx_valid = 1'b1;
          rel_ctx = CTX_W'(c);
        end
      end
    end
  end

  always_comb begin
    owed_found = 1'b0;
    owed_tag   = '0;
    for (int unsigned t = 0; t < NUM_LIST_TAG; t++) begin
      if (!owed_found && tag_owed_q[t]) begin
        owed_found = 1'b1;
        owed_tag   = LIST_TAG_W'(t);
      end
    end
  end

  assign rel_pending = rel_ctx_valid || owed_found;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      timeout_take[c] = rel_ctx_valid && (timeout_read[c] || abandon[c]) &&
          !(cpl_s1_done_q || cpl_s1_bad_q) && (rel_ctx == CTX_W'(c));
    end
  end

  // The release leaves from a register, so bus mastering and the completion input stay off the
  // ATC port. It is taken a cycle later, which only delays the epoch's drain.
  logic rel_valid_q;
  epoch_rel_t rel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_q <= 1'b0;
      rel_q <= '0;
    end else begin
      rel_valid_q <= rel_pending;
      if (rel_ctx_valid) begin
        rel_q.func  <= rd_func_q[rel_ctx];
        rel_q.epoch <= epoch_q[rel_ctx];
      end else if (owed_found) begin
        rel_q.func  <= tag_func_q[owed_tag];
        rel_q.epoch <= tag_epoch_q[owed_tag];
      end
    end
  end

  assign prp_atc_rel_valid = rel_valid_q;
  assign prp_atc_rel = rel_q;

  // A read that ends frees its tag, or quarantines it when a completion can still arrive
  always_comb begin
    end_valid = rel_ctx_valid && (state_q[rel_ctx] == FETCH_READ);
    end_tag   = rd_tag_q[rel_ctx];
    if (cpl_s1_done_q) begin
      end_quar = 1'b0;
    end else if (cpl_s1_bad_q) begin
      end_quar = !cpl_s1_tlp_final_q;
    end else begin
      end_quar = !abandon[rel_ctx];
    end
  end

  // Per-tag events. A handed-off read ends on its last completion, on a cut at TX or on its read
  // timeout, and then owes its release.
  always_comb begin
    for (int unsigned t = 0; t < NUM_LIST_TAG; t++) begin
      tag_handoff[t] = (tag_state_q[t] == TAG_READ) && handoff[tag_ctx_q[t]];
      tag_stamp_wr[t] = (tx_fire && (next_tag_q == LIST_TAG_W'(t))) ||
          (end_valid && end_quar && (end_tag == LIST_TAG_W'(t))) ||
          (sweep_expire && (sweep_tag_s1_q == LIST_TAG_W'(t)));
      tag_ended[t] = (tag_state_q[t] == TAG_ORPHAN) &&
          ((cpl_s0_late_end && (cpl_s0_tag == LIST_TAG_W'(t))) ||
           (orphan_cut && (tx_rd_drop_tag[LIST_TAG_W-1:0] == LIST_TAG_W'(t))) ||
           (sweep_expire && (sweep_tag_s1_q == LIST_TAG_W'(t))));
    end
  end

  // Timeout sweep, one tag per cycle. A stamp holds the issue cycle of a read and the start of a
  // quarantine, so the sweep times both.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_ptr_q <= '0;
      sweep_tag_s1_q <= '0;
      sweep_elapsed_s1_q <= '0;
      sweep_restamp_s1_q <= 1'b0;
    end else begin
      sweep_ptr_q <= sweep_ptr_q + 1'b1;
      sweep_tag_s1_q <= sweep_ptr_q;
      sweep_elapsed_s1_q <= now_q - tag_stamp_q[sweep_ptr_q];
      // Only a quarantine can restamp a tag the sweep acts on, as a read's issue makes it READ and
      // the sweep's own restamp is of the tag behind the pointer
      sweep_restamp_s1_q <= end_valid && end_quar && (end_tag == sweep_ptr_q);
    end
  end

  assign sweep_free = !sweep_restamp_s1_q && (tag_state_q[sweep_tag_s1_q] == TAG_QUAR) &&
      (sweep_elapsed_s1_q >= STAMP_W'(fw_glb_cfg.quarantine_timeout));
  assign sweep_expire = !sweep_restamp_s1_q && (tag_state_q[sweep_tag_s1_q] == TAG_ORPHAN) &&
      (sweep_elapsed_s1_q >= STAMP_W'(fw_glb_cfg.read_timeout));

  // Tag states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
      for (int unsigned t = 0; t < NUM_LIST_TAG; t++) begin
        tag_state_q[t] <= TAG_FREE;
        tag_ctx_q[t]   <= '0;
        tag_stamp_q[t] <= '0;
        tag_func_q[t]  <= '0;
        tag_epoch_q[t] <= '0;
        tag_owed_q[t]  <= 1'b0;
      end
    end else begin
      now_q <= now_q + 1'b1;
      for (int unsigned t = 0; t < NUM_LIST_TAG; t++) begin
        if (tag_stamp_wr[t]) begin
          tag_stamp_q[t] <= now_q;
        end

        // Release owed by a handed-off read
        if (tag_ended[t]) begin
          tag_owed_q[t] <= 1'b1;
        end else if (!rel_ctx_valid && owed_found && (owed_tag == LIST_TAG_W'(t))) begin
          tag_owed_q[t] <= 1'b0;
        end

        if (sweep_expire && (sweep_tag_s1_q == LIST_TAG_W'(t))) begin
          tag_state_q[t] <= TAG_QUAR;
        end
        if ((cpl_s0_late_end && (cpl_s0_tag == LIST_TAG_W'(t))) ||
            (orphan_cut && (tx_rd_drop_tag[LIST_TAG_W-1:0] == LIST_TAG_W'(t))) ||
            (sweep_free && (sweep_tag_s1_q == LIST_TAG_W'(t)))) begin
          tag_state_q[t] <= TAG_FREE;
        end
        if (tag_handoff[t]) begin
          tag_state_q[t] <= TAG_ORPHAN;
        end
        if (end_valid && (end_tag == LIST_TAG_W'(t))) begin
          tag_state_q[t] <= end_quar ? TAG_QUAR : TAG_FREE;
        end
        if (tx_fire && (next_tag_q == LIST_TAG_W'(t))) begin
          tag_state_q[t] <= TAG_READ;
          tag_ctx_q[t]   <= tx_ctx;
          tag_func_q[t]  <= rd_func_q[tx_ctx];
          tag_epoch_q[t] <= epoch_q[tx_ctx];
        end
      end
    end
  end

  // Per-context state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        state_q[c] <= FETCH_IDLE;
        func_q[c] <= '0;
        gen_q[c] <= '0;
        list_q[c] <= 1'b0;
        addr_q[c] <= '0;
        rd_addr_q[c] <= '0;
        rd_func_q[c] <= '0;
        rd_gen_q[c] <= '0;
        left_q[c] <= '0;
        wp_q[c] <= '0;
        fill_q[c] <= '0;
        block_qw_q[c] <= '0;
        block_chain_q[c] <= 1'b0;
        block_base_q[c] <= '0;
        recv_q[c] <= '0;
        tlp_dw_left_q[c] <= '0;
        cpl_pos_q[c] <= '0;
        xpage_q[c] <= '0;
        xat_q[c] <= 1'b0;
        epoch_q[c] <= '0;
        discard_q[c] <= 1'b0;
        err_q[c] <= 1'b0;
        err_status_q[c] <= ST_SUCCESS;
        timer_q[c] <= '0;
        chain_q[c] <= '0;
        chained_q[c] <= 1'b0;
        rd_tag_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        if (state_q[c] == FETCH_READ) begin
          timer_q[c] <= timer_q[c] + 1'b1;
        end

        if (state_q[c] == FETCH_IDLE) begin
          discard_q[c] <= 1'b0;
        end

        // Block chosen, from the walk state sampled at the pick
        if (calc_done && (calc_ctx_q == CTX_W'(c))) begin
          if (calc_bad_q) begin
            state_q[c] <= FETCH_IDLE;
            if (!discard_q[c]) begin
              err_q[c] <= 1'b1;
              err_status_q[c] <= ST_INVALID_PRP_OFFSET;
            end
          end else begin
            state_q[c] <= FETCH_ATC;
            block_qw_q[c] <= (QW_W + 1)'(calc_block);
            block_chain_q[c] <= calc_has_chain;
            recv_q[c] <= '0;
            if (!discard_q[c]) begin
              block_base_q[c] <= wp_q[c];
              wp_q[c] <= wp_q[c] + RING_PTR_W'(calc_block);
            end
          end
        end
        if (!calc_busy_q && pick_found && (pick_ctx == CTX_W'(c))) begin
          state_q[c]   <= FETCH_CALC;
          rd_addr_q[c] <= addr_q[c];
          rd_func_q[c] <= func_q[c];
          rd_gen_q[c]  <= gen_q[c];
        end

        // Translation answer
        if (atc_prp_rsp_valid && (atc_prp_rsp.id == ATC_REQ_ID_W'(c)) &&
            (state_q[c] == FETCH_ATC)) begin
          if (atc_prp_rsp.ok) begin
            state_q[c] <= FETCH_TX;
            xpage_q[c] <= atc_prp_rsp.page;
            xat_q[c]   <= atc_prp_rsp.at;
            epoch_q[c] <= atc_prp_rsp.epoch;
          end else begin
            state_q[c] <= FETCH_IDLE;
            if (!discard_q[c]) begin
              err_q[c] <= 1'b1;
              err_status_q[c] <= ST_DATA_XFER_ERROR;
            end
          end
        end

        // Read sent
        if (tx_fire && (tx_ctx == CTX_W'(c))) begin
          state_q[c]  <= FETCH_READ;
          timer_q[c]  <= '0;
          rd_tag_q[c] <= next_tag_q;
        end

        // Completion beats
        if (cpl_s0_own && (cpl_s0_ctx == CTX_W'(c))) begin
          recv_q[c] <= recv_q[c] + BYTES_W'({cpl_s0_qw, 3'b000});
          cpl_pos_q[c] <= cpl_s0_pos + RING_PTR_W'(cpl_s0_qw);
          tlp_dw_left_q[c] <= cpl_s0_dw_left - 11'd16;
        end
        if (cpl_s1_valid_q && (cpl_s1_ctx_q == CTX_W'(c)) && cpl_s1_write_q &&
            cpl_s1_chain_hit) begin
          chain_q[c] <= cpl_s1_chain;
        end
        if (cpl_s1_bad_q && (cpl_s1_ctx_q == CTX_W'(c))) begin
          if (!discard_q[c]) begin
            err_q[c] <= 1'b1;
            err_status_q[c] <= ST_DATA_XFER_ERROR;
          end
          state_q[c] <= FETCH_IDLE;
        end
        if (cpl_s1_done_q && (cpl_s1_ctx_q == CTX_W'(c))) begin
          state_q[c] <= FETCH_IDLE;
          if (!discard_q[c]) begin
            fill_q[c] <= block_base_q[c] + block_qw_q[c];
            chained_q[c] <= block_chain_q[c];
            if (block_chain_q[c]) begin
              addr_q[c] <= cpl_s1_chain_hit ? cpl_s1_chain : chain_q[c];
              left_q[c] <= left_q[c] - LEFT_W'(block_qw_q[c]) + 1'b1;
            end else begin
              addr_q[c] <= addr_q[c] + ADDR_W'({block_qw_q[c], 3'b000});
              left_q[c] <= left_q[c] - LEFT_W'(block_qw_q[c]);
            end
          end
        end

        // Read handed to its tag. The block it was to fill is given back, so the walk stays
        // consistent should it be continued.
        if (handoff[c]) begin
          state_q[c] <= FETCH_IDLE;
          if (!discard_q[c]) begin
            wp_q[c] <= block_base_q[c];
          end
        end

        // Read timeout or abandon. The tag alone stays quarantined. A block dropped unsent because
        // its walk is gone is given back instead of failing, because a chunk request already on its
        // way after a stop can still continue the walk, and then reads the block again.
        if (timeout_take[c]) begin
          state_q[c] <= FETCH_IDLE;
          if (!discard_q[c]) begin
            if (unsent_drop[c]) begin
              wp_q[c] <= block_base_q[c];
            end else begin
              err_q[c] <= 1'b1;
              err_status_q[c] <= ST_DATA_XFER_ERROR;
            end
          end
        end
        if (no_bme[c] && !discard_q[c]) begin
          err_q[c] <= 1'b1;
          err_status_q[c] <= ST_DATA_XFER_ERROR;
        end
        if (stale[c] && !discard_q[c]) begin
          err_q[c] <= 1'b1;
          err_status_q[c] <= ST_ABORT_REQUESTED;
        end

        // A new walk takes over the context, and a read still open goes to its tag once no beat of
        // it is in the pipeline
        if (start_valid && (start_ctx == CTX_W'(c))) begin
          func_q[c] <= start_func;
          gen_q[c] <= start_gen;
          list_q[c] <= start_list;
          addr_q[c] <= start_addr;
          left_q[c] <= start_left;
          chained_q[c] <= 1'b0;
          wp_q[c] <= '0;
          fill_q[c] <= '0;
          err_q[c] <= 1'b0;
          err_status_q[c] <= ST_SUCCESS;
          discard_q[c] <= (state_q[c] != FETCH_IDLE) && !handoff[c] &&
              !((cpl_s1_done_q || cpl_s1_bad_q) && (cpl_s1_ctx_q == CTX_W'(c)));
        end
      end
    end
  end

  // Outputs to the walker
  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      ring_fill[c] = fill_q[c];
      fetch_err[c] = err_q[c];
      fetch_err_status[c] = err_status_q[c];
    end
  end

  // Bus mastering and generation per context, a cycle old, so the function arrays stay off the
  // block pick. A walk started in the previous cycle waits a cycle for flags of its own function.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_bme_q <= '0;
      ctx_gen_ok_q <= '0;
      ctx_fresh_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        ctx_bme_q[c] <= fn_bme[func_q[c][FUNC_IDX_W-1:0]];
        ctx_gen_ok_q[c] <= (gen_q[c] == life_fn_gen[func_q[c]]);
        ctx_fresh_q[c] <= start_valid && (start_ctx == CTX_W'(c));
      end
    end
  end

  // Busy while a list read of the function waits for data or its release, also once handed to its
  // tag. A quarantined tag takes none, so it does not hold the function's reset.
  always_comb begin
    prp_fn_busy = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      if (state_q[c] != FETCH_IDLE) begin
        prp_fn_busy[rd_func_q[c][FUNC_IDX_W-1:0]] = 1'b1;
      end
    end
    for (int unsigned t = 0; t < NUM_LIST_TAG; t++) begin
      if ((tag_state_q[t] == TAG_ORPHAN) || tag_owed_q[t]) begin
        prp_fn_busy[tag_func_q[t][FUNC_IDX_W-1:0]] = 1'b1;
      end
    end
  end

endmodule
