// SQ fetch engine. Every grant takes one of 64 slots, whose index is also the
// PCIe read tag, translates the SQ page and issues one MRd for the granted
// SQEs. Completions land in the slot buffer in any order across slots, and a
// per-slot predecessor link keeps each SQ's slots leaving in issue order. A
// sweep checks one slot per cycle for read timeouts, and a timed-out tag stays
// quarantined until its late completion arrives or a second timer ends.
module bnv_fetch
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_POOL = bnv_pkg::FULL_NUM_POOL
) (
    input logic clk,
    input logic rst_n,
    input logic arb_fetch_grant_valid,
    output logic arb_fetch_grant_ready,
    input grant_t arb_fetch_grant,
    output logic fetch_arb_done_valid,
    input logic fetch_arb_done_ready,
    output fetch_done_t fetch_arb_done,
    output logic fetch_arb_credit_valid,
    output credit_rel_t fetch_arb_credit,
    output logic fetch_atc_req_valid,
    input logic fetch_atc_req_ready,
    output atc_req_t fetch_atc_req,
    input logic atc_fetch_rsp_valid,
    input atc_rsp_t atc_fetch_rsp,
    output logic fetch_atc_rel_valid,
    output epoch_rel_t fetch_atc_rel,
    output logic fetch_tx_valid,
    input logic fetch_tx_ready,
    output tx_hdr_t fetch_tx_hdr,
    output logic [TLP_W-1:0] fetch_tx_data,
    output logic fetch_tx_last,
    input logic rx_fetch_cpl_valid,
    input rx_cpl_t rx_cpl_beat,
    input logic tx_rd_drop_valid,
    input logic [RD_TAG_W-1:0] tx_rd_drop_tag,
    output logic fetch_track_sqe_valid,
    input logic fetch_track_sqe_ready,
    output sqe_msg_t fetch_track_sqe,
    output logic fetch_track_express_valid,
    input logic fetch_track_express_ready,
    output sqe_msg_t fetch_track_express,
    input logic qctx_init_valid,
    input q_init_t qctx_init,
    output logic fetch_qctx_init_done,
    input logic cpl_fetch_sqhd_valid,
    input logic [QID_W-1:0] cpl_fetch_sqhd_qid,
    output logic [QPTR_W-1:0] fetch_cpl_sqhd,
    output logic fetch_life_fatal_valid,
    output logic [FUNC_W-1:0] fetch_life_fatal_func,
    output logic [NUM_FUNC-1:0] fetch_fn_busy,
    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,
    input fn_state_e [NUM_FUNC-1:0] life_fn_state,
    input logic [NUM_FUNC-1:0][15:0] fn_rid,
    input logic [NUM_FUNC-1:0] fn_bme,
    // Only the two read timers are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input glb_cfg_t fw_glb_cfg
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NUM_QUEUE = NUM_FUNC + NUM_POOL;
  localparam int unsigned QADDR_W = $clog2(NUM_QUEUE);
  localparam int unsigned NUM_SLOT = FETCH_TAG_NUM;
  localparam int unsigned SLOT_W = $clog2(NUM_SLOT);
  localparam int unsigned LINE_W = 3;
  localparam int unsigned LINES_W = LINE_W + 1;
  localparam int unsigned STAMP_W = 25;
  localparam int unsigned BUSY_W = SLOT_W + 1;
  localparam int unsigned LINE_BYTES_LOG2 = 6;
  localparam int unsigned PAGE_LINES_W = 12 - LINE_BYTES_LOG2;
  localparam int unsigned SQHD_LANES = 4;

  typedef enum logic [2:0] {
    SLOT_FREE  = 3'd0,
    SLOT_XLATE = 3'd1,
    SLOT_ISSUE = 3'd2,
    SLOT_READ  = 3'd3,
    SLOT_DONE  = 3'd4,
    SLOT_QUAR  = 3'd5
  } slot_state_e;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [FUNC_W-1:0] func;
    logic [GRANT_W-1:0] count;
    logic [PAGE_LINES_W-1:0] offset;
    logic [EPOCH_W-1:0] epoch;
    logic [PAGE_W-1:0] page;
    logic at;
  } issue_entry_t;

  typedef struct packed {
    logic [PAGE_W-1:0] base;
    logic [SLOT_W-1:0] last;
  } sq_word_t;

  // Slot table
  slot_state_e [NUM_SLOT-1:0] slot_state_q;
  slot_state_e [NUM_SLOT-1:0] slot_state_d;
  logic [NUM_SLOT-1:0][FUNC_W-1:0] slot_func_q;
  logic [NUM_SLOT-1:0][GEN_W-1:0] slot_gen_q;
  logic [NUM_SLOT-1:0][QID_W-1:0] slot_sqid_q;
  logic [NUM_SLOT-1:0][GRANT_W-1:0] slot_count_q;
  logic [NUM_SLOT-1:0][LINES_W-1:0] slot_remain_q;
  logic [NUM_SLOT-1:0][LINES_W-1:0] slot_remain_d;
  logic [NUM_SLOT-1:0][PAGE_LINES_W-1:0] slot_offset_q;
  logic [NUM_SLOT-1:0] slot_err_q;
  logic [NUM_SLOT-1:0] slot_err_d;
  logic [NUM_SLOT-1:0] slot_quar_q;
  logic [NUM_SLOT-1:0] slot_quar_d;
  logic [NUM_SLOT-1:0] slot_epoch_held_q;
  logic [NUM_SLOT-1:0] slot_epoch_held_d;
  logic [NUM_SLOT-1:0] slot_cut_q;
  logic [NUM_SLOT-1:0] slot_cut_d;
  logic [NUM_SLOT-1:0][EPOCH_W-1:0] slot_epoch_q;
  logic [NUM_SLOT-1:0][SLOT_W-1:0] slot_pred_q;
  logic [NUM_SLOT-1:0] slot_pred_valid_q;
  logic [NUM_SLOT-1:0] slot_pred_valid_d;
  logic [NUM_SLOT-1:0] slot_unrel_q;
  logic [NUM_SLOT-1:0] slot_unrel_d;
  logic [NUM_SLOT-1:0] slot_express_q;
  logic [NUM_SLOT-1:0][STAMP_W-1:0] slot_stamp_q;
  logic [NUM_SLOT-1:0] slot_stamp_wr;
  logic [NUM_SLOT-1:0] slot_free;
  logic [NUM_SLOT-1:0] rel_cand;

  logic [STAMP_W-1:0] now_q;

  logic run_q;

  // Grant pipeline
  logic free_any;
  logic [SLOT_W-1:0] alloc_slot;
  logic alloc_en;
  logic g1_valid_q;
  grant_t g1_grant_q;
  logic [SLOT_W-1:0] g1_slot_q;
  logic g1_fwd_hit_q;
  logic [SLOT_W-1:0] g1_fwd_slot_q;
  logic g1_fire;
  logic [PAGE_W-1:0] g1_base_page;
  logic [PAGE_W-1:0] g1_page;
  logic [SLOT_W-1:0] g1_last_rd;
  sq_word_t g1_sq_word;
  logic sq_wr_en;
  logic [QADDR_W-1:0] sq_wr_addr;
  sq_word_t sq_wr_data;
  sq_word_t sq_wr_mask;
  logic [SLOT_W-1:0] g1_last;
  logic g1_pred_valid;
  logic [QPTR_W:0] g1_head_sum;
  logic [QPTR_W-1:0] g1_head_next;
  logic g1_cut;
  logic g2_free;
  logic g2_valid_q;
  atc_req_t g2_req_q;

  // Queue initialise events
  logic init_pend_q;
  // Only the SQ fields of an initialise event are kept
  /* verilator lint_off UNUSEDSIGNAL */
  q_init_t init_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic init_fire;
  logic init_sqhd;
  logic init_rel_hold;
  logic init_done_q;

  // Translation responses and issue queue
  logic [SLOT_W-1:0] rsp_in_slot;
  logic rsp_valid_q;
  atc_rsp_t rsp_q;
  logic [NUM_FUNC-1:0] rsp_func_sel_q;
  logic [NUM_FUNC-1:0] rsp_gen_moved;
  logic [GEN_W-1:0] rsp_gen_q;
  logic [FUNC_W-1:0] rsp_func_q;
  logic [GRANT_W-1:0] rsp_count_q;
  logic [PAGE_LINES_W-1:0] rsp_offset_q;
  logic rsp_en;
  logic [SLOT_W-1:0] rsp_slot;
  logic rsp_stale;
  logic rsp_issue;
  logic iq_rd_en;
  logic iq_pend_q;
  logic [SLOT_W-1:0] iq_wr_ptr_q;
  logic [SLOT_W-1:0] iq_rd_ptr_q;
  logic [SLOT_W:0] iq_count_q;
  issue_entry_t iq_wr_data;
  issue_entry_t iq_rd_data;
  logic [FUNC_W-1:0] iq_func;
  logic iq_load_ok;
  logic iq_load_drop;
  logic iq_load_cut;
  logic tx_valid_q;
  tx_hdr_t tx_hdr_q;
  logic [SLOT_W-1:0] tx_slot_q;
  logic [GRANT_W-1:0] tx_count_q;
  logic tx_fire;
  logic [SLOT_W-1:0] cut_slot;
  logic cut_read;

  // Completion reassembly
  logic x0_valid_q;
  // Lower address is not needed, since byte count places every completion
  /* verilator lint_off UNUSEDSIGNAL */
  rx_cpl_t x0_beat_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLOT_W-1:0] x_slot;
  slot_state_e x_state;
  logic [LINES_W-1:0] x_remain;
  logic [LINES_W-1:0] x_len_lines;
  logic [11:0] x_len_bytes;
  logic x_rid_ok;
  logic x_len_ok;
  logic x_final;
  logic x_good;
  logic x_hdr_read;
  logic x_hdr_quar;
  logic x_hdr_accept;
  logic x_hdr_err;
  logic x_hdr_quar_end;
  logic x_hdr_end_done;
  logic [LINE_W-1:0] x_start_line;
  logic x_accept;
  logic x_end_done;
  logic [SLOT_W-1:0] x_cur_slot;
  logic [LINE_W-1:0] x_cur_line;
  logic x_wr_en;
  logic tlp_active_q;
  logic tlp_ok_q;
  logic tlp_end_done_q;
  logic [SLOT_W-1:0] tlp_slot_q;
  logic [LINE_W-1:0] tlp_line_q;

  // Timeout sweep
  logic [SLOT_W-1:0] sweep_ptr_q;
  logic sweep_valid_s1;
  logic [SLOT_W-1:0] sweep_slot_s1;
  logic [STAMP_W-1:0] sweep_elapsed_s1;
  logic sweep_stamp_changed_s1;
  logic sweep_act;
  logic sweep_timeout;
  logic sweep_quar_end;

  // Release engine
  logic [SLOT_W-1:0] rel_pick_slot;
  logic rel_finish_valid;
  logic [SLOT_W-1:0] rel_finish_slot;
  logic [FUNC_W-1:0] rel_finish_func;
  logic rel_finish_discard;
  logic fin_valid_q;
  logic [SLOT_W-1:0] fin_slot_q;
  logic [FUNC_W-1:0] fin_func_q;
  logic fin_discard_q;
  logic rel_leave_valid;
  logic [FUNC_W-1:0] rel_leave_func;
  logic fin_quar;
  logic rel_sqhd_wr_en;
  logic [QID_W-1:0] rel_sqhd_wr_qid;
  logic [QPTR_W-1:0] rel_sqhd_wr_value;

  // Consumed head array
  logic sqhd_wr_en;
  logic [QADDR_W-1:0] sqhd_wr_addr;
  logic [QPTR_W-1:0] sqhd_wr_data;
  logic [QPTR_W-1:0] sqhd_rd_data;
  logic sqhd_fwd_q;
  logic [QPTR_W-1:0] sqhd_fwd_data_q;

  // Busy counters
  logic [NUM_FUNC-1:0][BUSY_W-1:0] fn_busy_count_q;
  logic discard_leave_en;
  logic [FUNC_W-1:0] discard_leave_func;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Free slot pick
  always_comb begin
    alloc_slot = '0;
    for (int i = NUM_SLOT - 1; i >= 0; i--) begin
      slot_free[i] = (slot_state_q[i] == SLOT_FREE);
      if (slot_free[i]) begin
        alloc_slot = SLOT_W'(i);
      end
    end
    free_any = |slot_free;
  end

  // Grant acceptance
  assign g2_free = !g2_valid_q || fetch_atc_req_ready;
  assign arb_fetch_grant_ready = run_q && free_any && !init_pend_q && (!g1_valid_q || g2_free);
  assign alloc_en = arb_fetch_grant_valid && arb_fetch_grant_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid_q   <= 1'b0;
      g1_fwd_hit_q <= 1'b0;
    end else begin
      if (alloc_en) begin
        g1_valid_q   <= 1'b1;
        g1_fwd_hit_q <= g1_fire && (g1_grant_q.sqid == arb_fetch_grant.sqid);
      end else if (g1_fire) begin
        g1_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_en) begin
      g1_grant_q <= arb_fetch_grant;
      g1_slot_q <= alloc_slot;
      g1_fwd_slot_q <= g1_slot_q;
    end
  end

  // SQ base page and last slot share one word per SQ. A grant rewrites only the last slot, and an
  // initialise event never meets a grant, so the word has one writer per cycle.
  assign sq_wr_en = g1_fire || (init_fire && !init_q.is_cq);
  assign sq_wr_addr = g1_fire ? g1_grant_q.sqid[QADDR_W-1:0] : init_q.qid[QADDR_W-1:0];
  assign sq_wr_data.base = init_q.base[ADDR_W-1-:PAGE_W];
  assign sq_wr_data.last = g1_fire ? g1_slot_q : '0;
  assign sq_wr_mask.base = (!g1_fire && !init_q.del) ? '1 : '0;
  assign sq_wr_mask.last = '1;

  bnv_ram_1r1w_mask #(
      .DEPTH(NUM_QUEUE),
      .WIDTH($bits(sq_word_t))
  ) u_sq_ram (
      .clk(clk),
      .rd_en(alloc_en),
      .rd_addr(arb_fetch_grant.sqid[QADDR_W-1:0]),
      .rd_data(g1_sq_word),
      .wr_en(sq_wr_en),
      .wr_addr(sq_wr_addr),
      .wr_mask(sq_wr_mask),
      .wr_data(sq_wr_data)
  );

  assign g1_base_page = g1_sq_word.base;
  assign g1_last_rd = g1_sq_word.last;

  // Translation request. The page sum is registered before it reaches the cache, for timing.
  assign g1_page = g1_base_page + PAGE_W'(g1_grant_q.head[QPTR_W-1:PAGE_LINES_W]);
  assign g1_fire = g1_valid_q && g2_free;

  // A grant of a function without bus mastering asks for no translation and is released unread
  assign g1_cut = !fn_bme[g1_grant_q.func];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g2_valid_q <= 1'b0;
    end else begin
      if (g1_fire && !g1_cut) begin
        g2_valid_q <= 1'b1;
      end else if (fetch_atc_req_ready) begin
        g2_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (g1_fire) begin
      g2_req_q.func <= g1_grant_q.func;
      g2_req_q.gen <= g1_grant_q.gen;
      g2_req_q.page <= g1_page;
      g2_req_q.write <= 1'b0;
      g2_req_q.id <= ATC_REQ_ID_W'(g1_slot_q);
    end
  end

  assign fetch_atc_req_valid = g2_valid_q;
  assign fetch_atc_req = g2_req_q;

  // The previous slot of this SQ is a predecessor while it has not left
  assign g1_last = g1_fwd_hit_q ? g1_fwd_slot_q : g1_last_rd;
  assign g1_pred_valid = slot_unrel_q[g1_last] && (slot_sqid_q[g1_last] == g1_grant_q.sqid) &&
      (g1_last != g1_slot_q) && !(fin_valid_q && (fin_slot_q == g1_last));

  // The grant never crosses the ring end, so the sum is at most size + 1
  assign g1_head_sum = {1'b0, g1_grant_q.head} + (QPTR_W + 1)'(g1_grant_q.count);
  assign g1_head_next = (g1_head_sum > {1'b0, g1_grant_q.size}) ? '0 : g1_head_sum[QPTR_W-1:0];

  // Translation response. The slot's function (one-hot) and generation are looked up in a register
  // stage of their own and compared with every function's current generation in the next cycle,
  // for timing. A slot waits in SLOT_XLATE until its one response, so the lookup cannot go stale
  // in between.
  assign rsp_in_slot = atc_fetch_rsp.id[SLOT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= atc_fetch_rsp_valid && (slot_state_q[rsp_in_slot] == SLOT_XLATE);
    end
  end

  always_ff @(posedge clk) begin
    if (atc_fetch_rsp_valid) begin
      rsp_q <= atc_fetch_rsp;
      rsp_gen_q <= slot_gen_q[rsp_in_slot];
      rsp_func_q <= slot_func_q[rsp_in_slot];
      rsp_count_q <= slot_count_q[rsp_in_slot];
      rsp_offset_q <= slot_offset_q[rsp_in_slot];
      for (int f = 0; f < NUM_FUNC; f++) begin
        rsp_func_sel_q[f] <= (slot_func_q[rsp_in_slot] == FUNC_W'(f));
      end
    end
  end

  assign rsp_slot = rsp_q.id[SLOT_W-1:0];
  assign rsp_en = rsp_valid_q;
  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      rsp_gen_moved[f] = (life_fn_gen[f] != rsp_gen_q);
    end
  end

  assign rsp_stale = |(rsp_func_sel_q & rsp_gen_moved);
  assign rsp_issue = rsp_en && rsp_q.ok && !rsp_stale;

  // Issue queue, one entry per translated slot. The entry carries every slot field that the MRd
  // needs, so the issue stage reads no slot table.
  assign iq_wr_data.slot = rsp_slot;
  assign iq_wr_data.func = rsp_func_q;
  assign iq_wr_data.count = rsp_count_q;
  assign iq_wr_data.offset = rsp_offset_q;
  assign iq_wr_data.epoch = rsp_q.epoch;
  assign iq_wr_data.page = rsp_q.page;
  assign iq_wr_data.at = rsp_q.at;
  assign iq_rd_en = (iq_count_q != '0) && !iq_pend_q && (!tx_valid_q || fetch_tx_ready);

  bnv_ram_1r1w #(
      .DEPTH(NUM_SLOT),
      .WIDTH($bits(issue_entry_t))
  ) u_issue_ram (
      .clk(clk),
      .rd_en(iq_rd_en),
      .rd_addr(iq_rd_ptr_q),
      .rd_data(iq_rd_data),
      .wr_en(rsp_issue),
      .wr_addr(iq_wr_ptr_q),
      .wr_data(iq_wr_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_wr_ptr_q <= '0;
      iq_rd_ptr_q <= '0;
      iq_count_q  <= '0;
      iq_pend_q   <= 1'b0;
    end else begin
      iq_pend_q <= iq_rd_en;
      if (rsp_issue) begin
        iq_wr_ptr_q <= iq_wr_ptr_q + 1'b1;
      end
      if (iq_rd_en) begin
        iq_rd_ptr_q <= iq_rd_ptr_q + 1'b1;
      end
      if (rsp_issue != iq_rd_en) begin
        iq_count_q <= rsp_issue ? iq_count_q + 1'b1 : iq_count_q - 1'b1;
      end
    end
  end

  // MRd output stage. A read of a function without bus mastering is never offered to TX.
  assign iq_func = iq_rd_data.func;
  assign iq_load_cut = iq_pend_q && !fn_bme[iq_func];
  assign iq_load_ok = iq_pend_q && fn_bme[iq_func] &&
      ((life_fn_state[iq_func] == FN_RUN) || (life_fn_state[iq_func] == FN_DRAIN));
  assign iq_load_drop = iq_pend_q && !iq_load_ok;
  assign tx_fire = tx_valid_q && fetch_tx_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid_q <= 1'b0;
    end else begin
      if (iq_load_ok) begin
        tx_valid_q <= 1'b1;
      end else if (tx_fire) begin
        tx_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (iq_load_ok) begin
      tx_slot_q <= iq_rd_data.slot;
      tx_count_q <= iq_rd_data.count;
      tx_hdr_q.kind <= TX_MRD;
      tx_hdr_q.func <= iq_func;
      tx_hdr_q.addr <= {iq_rd_data.page, iq_rd_data.offset, LINE_BYTES_LOG2'(0)};
      tx_hdr_q.at <= iq_rd_data.at;
      tx_hdr_q.len_dw <= 10'({iq_rd_data.count, 4'b0000});
      tx_hdr_q.first_be <= 4'hf;
      tx_hdr_q.last_be <= 4'hf;
      tx_hdr_q.tag <= RD_TAG_W'(FETCH_TAG_BASE) + RD_TAG_W'(iq_rd_data.slot);
      tx_hdr_q.req_id <= fn_rid[iq_func];
      tx_hdr_q.byte_count <= '0;
      tx_hdr_q.lower_addr <= '0;
      tx_hdr_q.cpl_status <= CPL_SC;
      tx_hdr_q.epoch_release <= 1'b0;
      tx_hdr_q.epoch <= iq_rd_data.epoch;
    end
  end

  // A read cut at TX by bus master off never gets a completion, so it ends here without quarantine
  assign cut_slot = SLOT_W'(tx_rd_drop_tag - RD_TAG_W'(FETCH_TAG_BASE));
  assign cut_read = tx_rd_drop_valid && (tx_rd_drop_tag < RD_TAG_W'(FETCH_TAG_BASE + NUM_SLOT)) &&
      (slot_state_q[cut_slot] == SLOT_READ);

  assign fetch_tx_valid = tx_valid_q;
  assign fetch_tx_hdr   = tx_hdr_q;
  assign fetch_tx_data  = '0;
  assign fetch_tx_last  = 1'b1;

  // Completion input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x0_valid_q <= 1'b0;
    end else begin
      x0_valid_q <= rx_fetch_cpl_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_fetch_cpl_valid) begin
      x0_beat_q <= rx_cpl_beat;
    end
  end

  // Completion header checks
  assign x_slot = x0_beat_q.tag[SLOT_W-1:0];
  assign x_state = slot_state_q[x_slot];
  assign x_remain = slot_remain_q[x_slot];
  assign x_len_lines = LINES_W'(x0_beat_q.len_dw[9:4]);
  assign x_len_bytes = {x0_beat_q.len_dw, 2'b00};
  assign x_rid_ok = (x0_beat_q.req_id == fn_rid[slot_func_q[x_slot]]);
  assign x_len_ok = (x0_beat_q.len_dw[3:0] == 4'd0) && (x0_beat_q.len_dw[9:4] != '0) &&
      (x0_beat_q.len_dw[9:4] <= 6'(x_remain));
  assign x_final = (x0_beat_q.status != CPL_SC) || (x0_beat_q.byte_count == x_len_bytes);
  assign x_good = (x0_beat_q.status == CPL_SC) && x_rid_ok && x_len_ok &&
      (x0_beat_q.has_data || !x0_beat_q.last) &&
      (x0_beat_q.byte_count == {2'b00, x_remain, LINE_BYTES_LOG2'(0)});
  assign x_hdr_read = x0_valid_q && x0_beat_q.first && (x_state == SLOT_READ);
  assign x_hdr_quar = x0_valid_q && x0_beat_q.first &&
      ((x_state == SLOT_QUAR) || ((x_state == SLOT_DONE) && slot_quar_q[x_slot]));
  assign x_hdr_accept = x_hdr_read && x_good;
  assign x_hdr_err = x_hdr_read && !x_good;
  assign x_hdr_quar_end = x_hdr_quar && x_final;
  assign x_hdr_end_done = (x_remain == x_len_lines);
  assign x_start_line = LINE_W'(LINES_W'(slot_count_q[x_slot]) - x_remain);

  // Payload beats
  assign x_cur_slot = x0_beat_q.first ? x_slot : tlp_slot_q;
  assign x_cur_line = x0_beat_q.first ? x_start_line : tlp_line_q;
  assign x_accept = x0_beat_q.first ? x_hdr_accept : tlp_ok_q;
  assign x_wr_en = x0_valid_q && x0_beat_q.has_data && x_accept;
  assign x_end_done = x0_valid_q && x0_beat_q.last && x_accept &&
      (x0_beat_q.first ? x_hdr_end_done : tlp_end_done_q) &&
      (slot_state_q[x_cur_slot] == SLOT_READ);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlp_active_q <= 1'b0;
      tlp_ok_q <= 1'b0;
      tlp_end_done_q <= 1'b0;
      tlp_slot_q <= '0;
      tlp_line_q <= '0;
    end else if (x0_valid_q) begin
      tlp_active_q <= !x0_beat_q.last;
      if (x0_beat_q.first) begin
        tlp_ok_q <= x_hdr_accept;
        tlp_end_done_q <= x_hdr_end_done;
        tlp_slot_q <= x_slot;
      end
      if (x_wr_en) begin
        tlp_line_q <= x_cur_line + 1'b1;
      end else if (x0_beat_q.first) begin
        tlp_line_q <= x_start_line;
      end
    end
  end

  // Timeout sweep, one slot per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_ptr_q <= '0;
      sweep_valid_s1 <= 1'b0;
      sweep_slot_s1 <= '0;
      sweep_elapsed_s1 <= '0;
      sweep_stamp_changed_s1 <= 1'b0;
    end else begin
      sweep_ptr_q <= sweep_ptr_q + 1'b1;
      sweep_valid_s1 <= 1'b1;
      sweep_slot_s1 <= sweep_ptr_q;
      sweep_elapsed_s1 <= now_q - slot_stamp_q[sweep_ptr_q];
      sweep_stamp_changed_s1 <= slot_stamp_wr[sweep_ptr_q];
    end
  end

  // A slot that the completion path touches in this cycle is left for the next lap
  assign sweep_act = sweep_valid_s1 && !sweep_stamp_changed_s1 &&
      !(x0_valid_q && (x_cur_slot == sweep_slot_s1)) &&
      !(tlp_active_q && (tlp_slot_q == sweep_slot_s1));
  assign sweep_timeout = sweep_act && (slot_state_q[sweep_slot_s1] == SLOT_READ) &&
      (sweep_elapsed_s1 >= STAMP_W'(fw_glb_cfg.read_timeout));
  assign sweep_quar_end = sweep_act && slot_quar_q[sweep_slot_s1] &&
      ((slot_state_q[sweep_slot_s1] == SLOT_QUAR) || (slot_state_q[sweep_slot_s1] == SLOT_DONE)) &&
      (sweep_elapsed_s1 >= STAMP_W'(fw_glb_cfg.quarantine_timeout));

  // The release finish reaches the slot table one cycle late for timing. The slot stays in
  // SLOT_DONE meanwhile and is masked from the release candidates.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid_q <= 1'b0;
      fin_slot_q <= '0;
      fin_func_q <= '0;
      fin_discard_q <= 1'b0;
    end else begin
      fin_valid_q <= rel_finish_valid;
      if (rel_finish_valid) begin
        fin_slot_q <= rel_finish_slot;
        fin_func_q <= rel_finish_func;
        fin_discard_q <= rel_finish_discard;
      end
    end
  end

  // Release finish keeps the slot quarantined unless its late completion ended this cycle
  assign fin_quar = slot_quar_q[fin_slot_q] &&
      !(x_hdr_quar_end && (x_slot == fin_slot_q)) &&
      !(sweep_quar_end && (sweep_slot_s1 == fin_slot_q));

  // Slot next state
  always_comb begin
    slot_state_d = slot_state_q;
    slot_remain_d = slot_remain_q;
    slot_err_d = slot_err_q;
    slot_quar_d = slot_quar_q;
    slot_epoch_held_d = slot_epoch_held_q;
    slot_cut_d = slot_cut_q;
    slot_pred_valid_d = slot_pred_valid_q;
    slot_unrel_d = slot_unrel_q;
    slot_stamp_wr = '0;

    for (int i = 0; i < NUM_SLOT; i++) begin
      // Predecessor leaves
      if (fin_valid_q && (slot_pred_q[i] == fin_slot_q)) begin
        slot_pred_valid_d[i] = 1'b0;
      end
    end

    if (alloc_en) begin
      slot_state_d[alloc_slot] = SLOT_XLATE;
      slot_err_d[alloc_slot] = 1'b0;
      slot_quar_d[alloc_slot] = 1'b0;
      slot_epoch_held_d[alloc_slot] = 1'b0;
      slot_cut_d[alloc_slot] = 1'b0;
      slot_pred_valid_d[alloc_slot] = 1'b0;
      slot_unrel_d[alloc_slot] = 1'b1;
    end

    if (g1_fire) begin
      slot_pred_valid_d[g1_slot_q] = g1_pred_valid;
      if (g1_cut) begin
        slot_state_d[g1_slot_q] = SLOT_DONE;
        slot_cut_d[g1_slot_q] = 1'b1;
      end
    end

    if (rsp_en) begin
      slot_state_d[rsp_slot] = rsp_issue ? SLOT_ISSUE : SLOT_DONE;
      slot_err_d[rsp_slot] = !rsp_q.ok && !rsp_stale;
      slot_epoch_held_d[rsp_slot] = rsp_q.ok;
    end

    if (iq_load_drop) begin
      slot_state_d[iq_rd_data.slot] = SLOT_DONE;
      slot_cut_d[iq_rd_data.slot] = iq_load_cut;
    end

    if (tx_fire) begin
      slot_state_d[tx_slot_q]  = SLOT_READ;
      slot_remain_d[tx_slot_q] = LINES_W'(tx_count_q);
      slot_stamp_wr[tx_slot_q] = 1'b1;
    end

    if (x_hdr_accept) begin
      slot_remain_d[x_slot] = x_remain - x_len_lines;
    end
    if (x_hdr_err) begin
      slot_state_d[x_slot] = SLOT_DONE;
      slot_err_d[x_slot] = 1'b1;
      slot_quar_d[x_slot] = !x_final;
      slot_stamp_wr[x_slot] = 1'b1;
    end
    if (x_hdr_quar_end) begin
      slot_quar_d[x_slot] = 1'b0;
      if (x_state == SLOT_QUAR) begin
        slot_state_d[x_slot] = SLOT_FREE;
      end
    end
    if (x_end_done) begin
      slot_state_d[x_cur_slot] = SLOT_DONE;
    end

    if (sweep_timeout) begin
      slot_state_d[sweep_slot_s1] = SLOT_DONE;
      slot_err_d[sweep_slot_s1] = 1'b1;
      slot_quar_d[sweep_slot_s1] = 1'b1;
      slot_stamp_wr[sweep_slot_s1] = 1'b1;
    end
    if (sweep_quar_end) begin
      slot_quar_d[sweep_slot_s1] = 1'b0;
      if (slot_state_q[sweep_slot_s1] == SLOT_QUAR) begin
        slot_state_d[sweep_slot_s1] = SLOT_FREE;
      end
    end

    if (cut_read) begin
      slot_state_d[cut_slot] = SLOT_DONE;
      slot_cut_d[cut_slot] = 1'b1;
      slot_err_d[cut_slot] = 1'b0;
      slot_quar_d[cut_slot] = 1'b0;
    end

    if (fin_valid_q) begin
      slot_state_d[fin_slot_q] = fin_quar ? SLOT_QUAR : SLOT_FREE;
      slot_quar_d[fin_slot_q] = fin_quar;
      slot_epoch_held_d[fin_slot_q] = 1'b0;
      slot_unrel_d[fin_slot_q] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state_q <= {NUM_SLOT{SLOT_FREE}};
      slot_remain_q <= '0;
      slot_err_q <= '0;
      slot_quar_q <= '0;
      slot_epoch_held_q <= '0;
      slot_cut_q <= '0;
      slot_pred_valid_q <= '0;
      slot_unrel_q <= '0;
      slot_express_q <= '0;
      slot_func_q <= '0;
      slot_gen_q <= '0;
      slot_sqid_q <= '0;
      slot_count_q <= '0;
      slot_pred_q <= '0;
      slot_offset_q <= '0;
      slot_epoch_q <= '0;
      slot_stamp_q <= '0;
    end else begin
      slot_state_q <= slot_state_d;
      slot_remain_q <= slot_remain_d;
      slot_err_q <= slot_err_d;
      slot_quar_q <= slot_quar_d;
      slot_epoch_held_q <= slot_epoch_held_d;
      slot_cut_q <= slot_cut_d;
      slot_pred_valid_q <= slot_pred_valid_d;
      slot_unrel_q <= slot_unrel_d;
      if (alloc_en) begin
        slot_func_q[alloc_slot]  <= arb_fetch_grant.func;
        slot_gen_q[alloc_slot]   <= arb_fetch_grant.gen;
        slot_sqid_q[alloc_slot]  <= arb_fetch_grant.sqid;
        slot_count_q[alloc_slot] <= arb_fetch_grant.count;
      end
      if (g1_fire) begin
        slot_pred_q[g1_slot_q] <= g1_last;
        slot_offset_q[g1_slot_q] <= g1_grant_q.head[PAGE_LINES_W-1:0];
        slot_express_q[g1_slot_q] <= g1_grant_q.express;
      end
      if (rsp_en) begin
        slot_epoch_q[rsp_slot] <= rsp_q.epoch;
      end
      for (int i = 0; i < NUM_SLOT; i++) begin
        if (slot_stamp_wr[i]) begin
          slot_stamp_q[i] <= now_q;
        end
      end
    end
  end

  // Release candidates
  always_comb begin
    for (int i = 0; i < NUM_SLOT; i++) begin
      rel_cand[i] = (slot_state_q[i] == SLOT_DONE) && !slot_pred_valid_q[i] &&
          !(fin_valid_q && (fin_slot_q == SLOT_W'(i)));
    end
  end

  bnv_fetch_rel #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_SLOT(NUM_SLOT)
  ) u_rel (
      .clk(clk),
      .rst_n(rst_n),
      .rel_hold(init_rel_hold),
      .rel_cand(rel_cand),
      .rel_express(rel_cand & slot_express_q),
      .rel_pick_slot(rel_pick_slot),
      .rel_pick_func(slot_func_q[rel_pick_slot]),
      .rel_pick_sqid(slot_sqid_q[rel_pick_slot]),
      .rel_pick_gen(slot_gen_q[rel_pick_slot]),
      .rel_pick_err(slot_err_q[rel_pick_slot]),
      .rel_pick_cut(slot_cut_q[rel_pick_slot]),
      .rel_pick_epoch_held(slot_epoch_held_q[rel_pick_slot]),
      .rel_pick_epoch(slot_epoch_q[rel_pick_slot]),
      .rel_finish_valid(rel_finish_valid),
      .rel_finish_slot(rel_finish_slot),
      .rel_finish_func(rel_finish_func),
      .rel_finish_discard(rel_finish_discard),
      .rel_leave_valid(rel_leave_valid),
      .rel_leave_func(rel_leave_func),
      .info_wr_en(g1_fire),
      .info_wr_slot(g1_slot_q),
      .info_wr_data({
        g1_grant_q.sqid,
        g1_grant_q.count,
        g1_grant_q.host_sqid,
        g1_grant_q.cqid,
        g1_grant_q.head,
        g1_head_next
      }),
      .buf_wr_en(x_wr_en),
      .buf_wr_addr({x_cur_slot, x_cur_line}),
      .buf_wr_data(x0_beat_q.data),
      .rel_sqhd_wr_en(rel_sqhd_wr_en),
      .rel_sqhd_wr_qid(rel_sqhd_wr_qid),
      .rel_sqhd_wr_value(rel_sqhd_wr_value),
      .fetch_track_sqe_valid(fetch_track_sqe_valid),
      .fetch_track_sqe_ready(fetch_track_sqe_ready),
      .fetch_track_sqe(fetch_track_sqe),
      .fetch_track_express_valid(fetch_track_express_valid),
      .fetch_track_express_ready(fetch_track_express_ready),
      .fetch_track_express(fetch_track_express),
      .fetch_arb_done_valid(fetch_arb_done_valid),
      .fetch_arb_done_ready(fetch_arb_done_ready),
      .fetch_arb_done(fetch_arb_done),
      .fetch_arb_credit_valid(fetch_arb_credit_valid),
      .fetch_arb_credit(fetch_arb_credit),
      .fetch_atc_rel_valid(fetch_atc_rel_valid),
      .fetch_atc_rel(fetch_atc_rel),
      .fetch_life_fatal_valid(fetch_life_fatal_valid),
      .fetch_life_fatal_func(fetch_life_fatal_func),
      .life_fn_gen(life_fn_gen),
      .life_fn_state(life_fn_state)
  );

  // Queue initialise events wait for a cycle free of array writes. Only an SQ create writes SQHD,
  // and it holds new releases meanwhile, so the SQE stream to the tracker pauses and frees the port.
  assign init_sqhd = !init_q.is_cq && !init_q.del;
  assign init_rel_hold = init_pend_q && init_sqhd;
  assign init_fire = init_pend_q && !g1_fire && !(init_sqhd && rel_sqhd_wr_en);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_pend_q <= 1'b0;
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_fire;
      if (qctx_init_valid) begin
        init_pend_q <= 1'b1;
      end else if (init_fire) begin
        init_pend_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (qctx_init_valid) begin
      init_q <= qctx_init;
    end
  end

  assign fetch_qctx_init_done = init_done_q;

  // Consumed head per SQ. A delete leaves it alone, because CQEs of the SQ's last commands are
  // still built after the delete event.
  assign sqhd_wr_en = rel_sqhd_wr_en || (init_fire && init_sqhd);
  assign sqhd_wr_addr = rel_sqhd_wr_en ? rel_sqhd_wr_qid[QADDR_W-1:0] : init_q.qid[QADDR_W-1:0];
  assign sqhd_wr_data = rel_sqhd_wr_en ? rel_sqhd_wr_value : '0;

  // Four heads to a word, so the table takes a quarter of the macros
  if ((NUM_QUEUE % SQHD_LANES) != 0) begin : g_sqhd_lanes_check
    $error("bnv_fetch: the queue count must be a multiple of SQHD_LANES");
  end

  bnv_ram_1r1w_lane #(
      .DEPTH(NUM_QUEUE),
      .WIDTH(QPTR_W),
      .LANES(SQHD_LANES)
  ) u_sqhd_ram (
      .clk(clk),
      .rd_en(cpl_fetch_sqhd_valid),
      .rd_addr(cpl_fetch_sqhd_qid[QADDR_W-1:0]),
      .rd_data(sqhd_rd_data),
      .wr_en(sqhd_wr_en),
      .wr_addr(sqhd_wr_addr),
      .wr_data(sqhd_wr_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sqhd_fwd_q <= 1'b0;
      sqhd_fwd_data_q <= '0;
    end else if (cpl_fetch_sqhd_valid) begin
      sqhd_fwd_q <= sqhd_wr_en && (sqhd_wr_addr == cpl_fetch_sqhd_qid[QADDR_W-1:0]);
      sqhd_fwd_data_q <= sqhd_wr_data;
    end
  end

  assign fetch_cpl_sqhd = sqhd_fwd_q ? sqhd_fwd_data_q : sqhd_rd_data;

  // Busy per function, SQEs on their way to the tracker included. A discarded slot leaves the
  // count when it is released, even if it stays quarantined. It takes no data and drops its late
  // completion, and holding the function's reset for it could take QUARANTINE_TIMEOUT cycles.
  assign discard_leave_en = fin_valid_q && fin_discard_q;
  assign discard_leave_func = fin_func_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_busy_count_q <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        fn_busy_count_q[f] <= fn_busy_count_q[f] +
            BUSY_W'(alloc_en && (arb_fetch_grant.func == FUNC_W'(f))) -
            BUSY_W'(discard_leave_en && (discard_leave_func == FUNC_W'(f))) -
            BUSY_W'(rel_leave_valid && (rel_leave_func == FUNC_W'(f)));
      end
    end
  end

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      fetch_fn_busy[f] = (fn_busy_count_q[f] != '0);
    end
  end

endmodule
