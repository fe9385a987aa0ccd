// Two-level arbiter: SQ ready lists, function scheduler and CQ slot reservation
// Each cycle one operation enters the SQ pipeline. A grant pop chosen by the function scheduler
// always goes first, and the scheduler offers one at most every other cycle. The cycles left are
// shared by round robin among queue init and list moves, wake-list pops, relist checks after fetch
// done, doorbells and slot requests. Doorbells are taken every cycle into a store that keeps the
// latest value per queue, and fetch done is counted on a path of its own, so neither waits for the pipeline. A
// doorbell to an idle SQ reaches the fetch engine 6 cycles after it is accepted.
module bnv_arb
  import bnv_pkg::*;
  import bnv_arb_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_POOL = bnv_pkg::FULL_NUM_POOL,
    parameter int unsigned NUM_TAG  = bnv_pkg::FULL_NUM_TAG
) (
    input logic clk,
    input logic rst_n,
    input logic regs_arb_db_valid,
    output logic regs_arb_db_ready,
    input db_event_t regs_arb_db,
    output logic arb_fw_baddb_valid,
    output baddb_t arb_fw_baddb,
    input logic qctx_init_valid,
    input q_init_t qctx_init,
    output logic arb_qctx_init_done,
    output logic arb_fetch_grant_valid,
    input logic arb_fetch_grant_ready,
    output grant_t arb_fetch_grant,
    input logic fetch_arb_done_valid,
    output logic fetch_arb_done_ready,
    input fetch_done_t fetch_arb_done,
    input logic fetch_arb_credit_valid,
    input credit_rel_t fetch_arb_credit,
    input logic track_arb_credit_valid,
    input credit_rel_t track_arb_credit,
    input logic track_arb_slot_valid,
    output logic track_arb_slot_ready,
    input slot_req_t track_arb_slot,
    output logic arb_track_slot_grant_valid,
    output logic [TAG_W-1:0] arb_track_slot_grant_tag,
    input logic dma_arb_bytes_valid,
    input logic [FUNC_W-1:0] dma_arb_bytes_func,
    input logic [12:0] dma_arb_bytes_count,
    input fn_state_e [NUM_FUNC-1:0] life_fn_state,
    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,
    input logic [NUM_FUNC-1:0][31:0] regs_fn_cc,
    input fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg,
    // Only the quantum scale of the global configuration is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input glb_cfg_t fw_glb_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ADMIT_W-1:0] fw_arb_admit_window,
    input logic [NUM_FUNC-1:0][2:0] fn_mrrs,
    output logic [NUM_FUNC-1:0] arb_fn_busy
);

  localparam int unsigned NUM_LIST = NUM_FUNC * NUM_CLASS + 1;
  localparam int unsigned LIST_W = $clog2(NUM_LIST);
  localparam logic [LIST_W-1:0] WAKE_LIST = LIST_W'(NUM_FUNC * NUM_CLASS);
  localparam int unsigned GRANT_FIFO_DEPTH = 4;
  localparam int unsigned GFIFO_CNT_W = $clog2(GRANT_FIFO_DEPTH + 1);
  localparam int unsigned RELIST_DEPTH = 8 + RELIST_AHEAD;
  localparam int unsigned RELIST_CNT_W = $clog2(RELIST_DEPTH + 1);
  localparam int unsigned NUM_QUEUE = NUM_FUNC + NUM_POOL;
  localparam int unsigned BUSY_W = 3;

  // Round-robin sources of the cycles that grants leave
  typedef enum logic [2:0] {
    SRC_RARE = 3'd0,
    SRC_WAKE = 3'd1,
    SRC_RELIST = 3'd2,
    SRC_DB = 3'd3,
    SRC_SLOT = 3'd4
  } src_e;
  localparam int unsigned NUM_SRC = 5;

  // Scheduler
  logic [NUM_FUNC-1:0][NUM_CLASS-1:0] fn_nonempty;
  logic [NUM_FUNC-1:0] fn_block;
  logic [NUM_FUNC-1:0][NUM_CLASS-1:0] fn_pending;
  logic fn_pop_req;
  logic fn_pop_take;
  logic [FUNC_W-1:0] fn_pop_func;
  logic [CLASS_W-1:0] fn_pop_class;
  logic [BUDGET_W-1:0] fn_pop_budget;
  logic fn_pop_express;
  logic fn_pop_blocked;
  logic [NUM_FUNC-1:0] fn_reset;

  // Lists
  logic list_pop_valid;
  logic [LIST_W-1:0] list_pop_list;
  list_node_t list_pop_node;
  logic [NUM_LIST-1:0] list_nonempty;
  logic list_pend_valid;
  logic [LIST_W-1:0] list_pend_list;

  // Pipeline. Only the kind and function of the ops in stages B and C are looked at here.
  logic op_valid;
  arb_op_t op;
  logic b_valid;
  logic c_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  arb_op_t b_op;
  arb_op_t c_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sq_grant_valid;
  grant_t sq_grant;
  logic res_valid;
  logic [FUNC_W-1:0] res_func;
  logic [BUDGET_W-1:0] res_refund;
  logic app_valid;
  logic [LIST_W-1:0] app_list;
  list_node_t app_first;
  logic [QID_W-1:0] app_last;
  logic flush_valid;
  logic [LIST_W-1:0] flush_list;
  logic link_wr_valid;
  logic [QID_W-1:0] link_wr_addr;
  list_node_t link_wr_data;
  logic flush_req_valid;
  logic [LIST_W-1:0] flush_req_list;
  logic splice_req_valid;
  logic [QID_W-1:0] splice_req_cqid;
  logic [NUM_FUNC-1:0] aer_retry;
  logic [NUM_FUNC-1:0] fn_gone;
  logic del_start_valid;
  logic [FUNC_W-1:0] del_start_func;

  // Grant queue to the fetch engine. Grant pops are issued only while the queue has room for
  // every grant in flight, so the push side never sees it full.
  /* verilator lint_off UNUSEDSIGNAL */
  logic gfifo_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GFIFO_CNT_W-1:0] gfifo_count;
  logic [1:0] grants_in_flight;

  // Doorbells waiting for the pipeline
  logic db_pop_valid;
  logic db_pop_ready;
  db_event_t db_pop;
  logic db_kill_valid;
  logic db_kill_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][$clog2(NUM_QUEUE + 1)-1:0] db_queued_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fetch done and the SQs to check again after it
  logic done_fire;
  logic relist_push;
  logic [QID_W-1:0] relist_push_sqid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic relist_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic relist_pop_valid;
  logic relist_pop_ready;
  logic [QID_W-1:0] relist_pop_sqid;
  logic [RELIST_CNT_W-1:0] relist_count;

  // Grants of each function not yet taken by the fetch engine
  logic [NUM_FUNC-1:0][BUSY_W-1:0] fn_busy_q;

  // Set on the first clock edge after reset, so no port takes a transfer while in reset
  logic run_q;

  // Pending rare work
  logic init_pend_q;
  // Base address, vector and interrupt enable of a queue are not kept by the arbiter
  /* verilator lint_off UNUSEDSIGNAL */
  q_init_t init_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic splice_pend_q;
  logic [QID_W-1:0] splice_cqid_q;
  logic [NUM_FUNC-1:0][NUM_CLASS-1:0] flush_pend_q;

  // Source selection
  logic sel_grant;
  logic [NUM_SRC-1:0] src_req;
  logic [2:0] src_ptr_q;
  logic [2:0] src_pick;
  logic src_any;
  logic rare_any;
  logic aer_busy;
  logic flush_any;
  logic [FUNC_W-1:0] flush_func;
  logic [CLASS_W-1:0] flush_class;
  logic [FUNC_W-1:0] aer_func;
  logic sel_init;
  logic sel_splice;
  logic sel_flush;
  logic sel_aer;
  logic sel_src;

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_fn_lists
    assign fn_nonempty[f] = list_nonempty[f*NUM_CLASS+:NUM_CLASS];
    for (genvar k = 0; k < NUM_CLASS; k++) begin : g_class
      assign fn_pending[f][k] = (b_valid && (b_op.kind == OP_GRANT) &&
                                 (b_op.func == FUNC_W'(unsigned'(f))) && (b_op.list_class == CLASS_W'(unsigned'(k)))) ||
          (c_valid && (c_op.kind == OP_GRANT) && (c_op.func == FUNC_W'(unsigned'(f))) &&
           (c_op.list_class == CLASS_W'(unsigned'(k))));
    end
    assign fn_block[f] = (b_valid && (b_op.kind == OP_FLUSH) && (b_op.func == FUNC_W'(unsigned'(f)))) ||
        (c_valid && (c_op.kind == OP_FLUSH) && (c_op.func == FUNC_W'(unsigned'(f))));
  end

  assign grants_in_flight = ((b_valid && (b_op.kind == OP_GRANT)) ? 2'd1 : 2'd0) +
      ((c_valid && (c_op.kind == OP_GRANT)) ? 2'd1 : 2'd0);
  assign aer_busy = (b_valid && ((b_op.kind == OP_SLOT_REQ) || (b_op.kind == OP_AER_RETRY))) ||
      (c_valid && ((c_op.kind == OP_SLOT_REQ) || (c_op.kind == OP_AER_RETRY)));

  // Rare work in its own order: init, splice, flush, event slot retry
  always_comb begin
    logic [63:0] flush_fn_vec;
    logic [63:0] aer_vec;
    flush_fn_vec = '0;
    aer_vec = '0;
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      flush_fn_vec[f] = |flush_pend_q[f];
      aer_vec[f] = aer_retry[f];
    end
    flush_any   = (flush_fn_vec != '0);
    flush_func  = rr_first(flush_fn_vec, '0);
    flush_class = '0;
    for (int k = NUM_CLASS - 1; k >= 0; k--) begin
      if (flush_pend_q[flush_func][k]) flush_class = CLASS_W'(unsigned'(k));
    end
    aer_func = rr_first(aer_vec, '0);
    rare_any = init_pend_q || splice_pend_q || flush_any || ((aer_vec != '0) && !aer_busy);
  end

  // A grant pop takes every cycle it is offered. The function scheduler offers one at most every
  // other cycle, so the other sources get at least every second cycle. A pick whose function has
  // a flush entering the pipeline behind it is dropped and made again.
  assign fn_pop_blocked = (b_valid && (b_op.kind == OP_FLUSH) && (b_op.func == fn_pop_func)) ||
      (c_valid && (c_op.kind == OP_FLUSH) && (c_op.func == fn_pop_func));
  assign sel_grant = fn_pop_req && !fn_pop_blocked &&
      ((32'(gfifo_count) + 32'(grants_in_flight)) < GRANT_FIFO_DEPTH);

  // Round robin over rare work, wake pops, relist checks, doorbells and slot requests
  always_comb begin
    src_req[SRC_RARE] = rare_any;
    src_req[SRC_WAKE] = list_nonempty[WAKE_LIST] &&
        !(list_pend_valid && (list_pend_list == WAKE_LIST));
    src_req[SRC_RELIST] = relist_pop_valid;
    src_req[SRC_DB] = db_pop_valid;
    src_req[SRC_SLOT] = run_q && track_arb_slot_valid && (!track_arb_slot.reserve || !aer_busy);
    src_any = (src_req != '0);
    src_pick = src_ptr_q;
    for (int i = NUM_SRC - 1; i >= 0; i--) begin
      logic [2:0] idx;
      idx = ((32'(src_ptr_q) + 32'(i)) >= NUM_SRC) ? 3'(32'(src_ptr_q) + 32'(i) - NUM_SRC) :
          3'(32'(src_ptr_q) + 32'(i));
      if (src_req[idx]) src_pick = idx;
    end
    sel_src = src_any && !sel_grant;
    sel_init = sel_src && (src_pick == SRC_RARE) && init_pend_q;
    sel_splice = sel_src && (src_pick == SRC_RARE) && !init_pend_q && splice_pend_q;
    sel_flush = sel_src && (src_pick == SRC_RARE) && !init_pend_q && !splice_pend_q && flush_any;
    sel_aer = sel_src && (src_pick == SRC_RARE) && !init_pend_q && !splice_pend_q && !flush_any;
  end

  assign fn_pop_take = sel_grant;
  assign list_pop_valid = sel_grant || (sel_src && (src_pick == SRC_WAKE));
  assign list_pop_list = sel_grant ?
      (LIST_W'(fn_pop_func) * LIST_W'(NUM_CLASS) + LIST_W'(fn_pop_class)) : WAKE_LIST;
  assign db_pop_ready = sel_src && (src_pick == SRC_DB);
  assign relist_pop_ready = sel_src && (src_pick == SRC_RELIST);
  assign track_arb_slot_ready = sel_src && (src_pick == SRC_SLOT);

  // Doorbells are refused only in the cycle after a queue init is taken, when the store writes
  // that queue's dead word
  assign regs_arb_db_ready = run_q && !db_kill_busy;

  // A queue init drops the doorbells of that queue still in the store
  assign db_kill_valid = sel_init;

  // Fetch done is taken while the relist queue has room for it and for the dones still in
  // bnv_arb_sq, whose relist checks leave RELIST_AHEAD cycles after they were taken. It is also
  // held off while an SQ create waits, so the create finds the fetched-count write port free.
  assign fetch_arb_done_ready = run_q && (32'(relist_count) < RELIST_DEPTH - RELIST_AHEAD) &&
      !(init_pend_q && !init_q.is_cq && !init_q.del);
  assign done_fire = fetch_arb_done_valid && fetch_arb_done_ready;

  // Operation entering stage A
  always_comb begin
    op = '0;
    op_valid = sel_grant || sel_src;
    if (sel_init) begin
      op.func = init_q.func;
      op.host_qid = init_q.host_qid;
      op.value = init_q.size;
      op.prio = init_q.prio;
      op.sqid = init_q.qid;
      op.cqid = init_q.is_cq ? init_q.qid : init_q.cqid;
      if (init_q.is_cq) begin
        op.kind = init_q.del ? OP_CQ_DELETE : OP_CQ_CREATE;
      end else begin
        op.kind = init_q.del ? OP_SQ_DELETE : OP_SQ_CREATE;
      end
    end else if (sel_splice) begin
      op.kind = OP_SPLICE;
      op.cqid = splice_cqid_q;
    end else if (sel_flush) begin
      op.kind = OP_FLUSH;
      op.func = flush_func;
      op.list_class = flush_class;
    end else if (sel_aer) begin
      op.kind = OP_AER_RETRY;
      op.cqid = QID_W'(aer_func);
    end else if (sel_grant) begin
      op.kind = OP_GRANT;
      op.sqid = list_pop_node.sqid;
      op.cqid = list_pop_node.cqid;
      op.func = fn_pop_func;
      op.list_class = fn_pop_class;
      op.budget = fn_pop_budget;
      op.express = fn_pop_express;
    end else begin
      case (src_pick)
        SRC_WAKE: begin
          op.kind = OP_RELIST;
          op.sqid = list_pop_node.sqid;
          op.cqid = list_pop_node.cqid;
        end
        SRC_RELIST: begin
          op.kind = OP_DONE;
          op.sqid = relist_pop_sqid;
        end
        SRC_DB: begin
          op.kind  = db_pop.is_cq ? OP_DB_CQ : OP_DB_SQ;
          op.sqid  = db_pop.qid;
          op.cqid  = db_pop.qid;
          op.func  = db_pop.func;
          op.value = db_pop.value;
        end
        default: begin
          op.kind = track_arb_slot.reserve ? OP_SLOT_REQ : OP_SLOT_RET;
          op.cqid = track_arb_slot.cqid;
          op.tag  = track_arb_slot.tag;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      src_ptr_q <= '0;
      init_pend_q <= 1'b0;
      splice_pend_q <= 1'b0;
      splice_cqid_q <= '0;
      flush_pend_q <= '0;
    end else begin
      run_q <= 1'b1;
      if (sel_src) begin
        src_ptr_q <= (src_pick == 3'(NUM_SRC - 1)) ? '0 : src_pick + 1'b1;
      end
      if (qctx_init_valid) begin
        init_pend_q <= 1'b1;
      end else if (sel_init) begin
        init_pend_q <= 1'b0;
      end
      if (splice_req_valid) begin
        splice_pend_q <= 1'b1;
        splice_cqid_q <= splice_req_cqid;
      end else if (sel_splice) begin
        splice_pend_q <= 1'b0;
      end
      for (int unsigned f = 0; f < NUM_FUNC; f++) begin
        for (int unsigned k = 0; k < NUM_CLASS; k++) begin
          if (fn_reset[f] || (flush_req_valid &&
                              (flush_req_list == LIST_W'(f * NUM_CLASS + k)))) begin
            flush_pend_q[f][k] <= 1'b1;
          end else if (sel_flush && (flush_func == FUNC_W'(unsigned'(f))) && (flush_class == CLASS_W'(unsigned'(k)))) begin
            flush_pend_q[f][k] <= 1'b0;
          end
        end
      end
    end
  end

  // Init payload, guarded by init_pend_q
  always_ff @(posedge clk) begin
    if (qctx_init_valid) begin
      init_q <= qctx_init;
    end
  end

  bnv_arb_db #(
      .NUM_QUEUE(NUM_QUEUE)
  ) u_db (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(regs_arb_db_valid && regs_arb_db_ready),
      .push_data(regs_arb_db),
      .pop_valid(db_pop_valid),
      .pop_ready(db_pop_ready),
      .pop_data(db_pop),
      .kill_valid(db_kill_valid),
      .kill_is_cq(init_q.is_cq),
      .kill_qid(init_q.qid),
      .queued_count(db_queued_count),
      .kill_busy(db_kill_busy)
  );

  bnv_fifo #(
      .DEPTH(RELIST_DEPTH),
      .WIDTH(QID_W)
  ) u_relist_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(relist_push),
      .push_ready(relist_push_ready),
      .push_data(relist_push_sqid),
      .pop_valid(relist_pop_valid),
      .pop_ready(relist_pop_ready),
      .pop_data(relist_pop_sqid),
      .count(relist_count)
  );

  // Busy per function from the grant pop until the fetch engine takes the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_busy_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FUNC; f++) begin
        fn_busy_q[f] <= fn_busy_q[f] +
            BUSY_W'(sel_grant && (fn_pop_func == FUNC_W'(f))) -
            BUSY_W'(res_valid && !sq_grant_valid && (res_func == FUNC_W'(f))) -
            BUSY_W'(arb_fetch_grant_valid && arb_fetch_grant_ready &&
                    (arb_fetch_grant.func == FUNC_W'(f)));
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      arb_fn_busy[f] = (fn_busy_q[f] != '0);
      fn_gone[f] = (life_fn_state[f] == FN_RESET) || (life_fn_state[f] == FN_OFF);
    end
  end

  bnv_arb_fn #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAG (NUM_TAG)
  ) u_fn (
      .clk(clk),
      .rst_n(rst_n),
      .fn_nonempty(fn_nonempty),
      .fn_block(fn_block),
      .fn_pending(fn_pending),
      .pop_req(fn_pop_req),
      .pop_take(fn_pop_take),
      .pop_func(fn_pop_func),
      .pop_class(fn_pop_class),
      .pop_budget(fn_pop_budget),
      .pop_express(fn_pop_express),
      .res_valid(res_valid),
      .res_func(res_func),
      .res_class(c_op.list_class),
      .res_refund(res_refund),
      .fetch_arb_credit_valid(fetch_arb_credit_valid),
      .fetch_arb_credit(fetch_arb_credit),
      .track_arb_credit_valid(track_arb_credit_valid),
      .track_arb_credit(track_arb_credit),
      .dma_arb_bytes_valid(dma_arb_bytes_valid),
      .dma_arb_bytes_func(dma_arb_bytes_func),
      .dma_arb_bytes_count(dma_arb_bytes_count),
      .del_valid(del_start_valid),
      .del_func(del_start_func),
      .fn_reset(fn_reset),
      .life_fn_state(life_fn_state),
      .life_fn_gen(life_fn_gen),
      .regs_fn_cc(regs_fn_cc),
      .fw_fn_cfg(fw_fn_cfg),
      .quantum_scale(fw_glb_cfg.quantum_scale),
      .admit_window(fw_arb_admit_window),
      .fn_mrrs(fn_mrrs)
  );

  bnv_arb_list #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_POOL(NUM_POOL)
  ) u_list (
      .clk(clk),
      .rst_n(rst_n),
      .pop_valid(list_pop_valid),
      .pop_list(list_pop_list),
      .pop_node(list_pop_node),
      .list_nonempty(list_nonempty),
      .pend_valid(list_pend_valid),
      .pend_list(list_pend_list),
      .app_valid(app_valid),
      .app_list(app_list),
      .app_first(app_first),
      .app_last(app_last),
      .flush_valid(flush_valid),
      .flush_list(flush_list),
      .link_wr_valid(link_wr_valid),
      .link_wr_addr(link_wr_addr),
      .link_wr_data(link_wr_data)
  );

  bnv_arb_sq #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_POOL(NUM_POOL)
  ) u_sq (
      .clk(clk),
      .rst_n(rst_n),
      .op_valid(op_valid),
      .op(op),
      .b_valid(b_valid),
      .b_op(b_op),
      .c_valid(c_valid),
      .c_op(c_op),
      .grant_valid(sq_grant_valid),
      .grant(sq_grant),
      .res_valid(res_valid),
      .res_func(res_func),
      .res_refund(res_refund),
      .app_valid(app_valid),
      .app_list(app_list),
      .app_first(app_first),
      .app_last(app_last),
      .flush_valid(flush_valid),
      .flush_list(flush_list),
      .link_wr_valid(link_wr_valid),
      .link_wr_addr(link_wr_addr),
      .link_wr_data(link_wr_data),
      .flush_req_valid(flush_req_valid),
      .flush_req_list(flush_req_list),
      .splice_req_valid(splice_req_valid),
      .splice_req_cqid(splice_req_cqid),
      .baddb_valid(arb_fw_baddb_valid),
      .baddb(arb_fw_baddb),
      .init_done(arb_qctx_init_done),
      .slot_grant_valid(arb_track_slot_grant_valid),
      .slot_grant_tag(arb_track_slot_grant_tag),
      .aer_retry(aer_retry),
      .done_valid(done_fire),
      .done_sqid(fetch_arb_done.sqid),
      .done_count(fetch_arb_done.count),
      .relist_valid(relist_push),
      .relist_sqid(relist_push_sqid),
      .del_start_valid(del_start_valid),
      .del_start_func(del_start_func),
      .fn_gone(fn_gone),
      .fn_reset(fn_reset),
      .life_fn_gen(life_fn_gen),
      .regs_fn_cc(regs_fn_cc)
  );

  bnv_fifo #(
      .DEPTH(GRANT_FIFO_DEPTH),
      .WIDTH($bits(grant_t))
  ) u_grant_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(sq_grant_valid),
      .push_ready(gfifo_push_ready),
      .push_data(sq_grant),
      .pop_valid(arb_fetch_grant_valid),
      .pop_ready(arb_fetch_grant_ready),
      .pop_data(arb_fetch_grant),
      .count(gfifo_count)
  );

endmodule
