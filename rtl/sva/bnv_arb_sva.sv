// Assertions for the arbiter
module bnv_arb_sva
  import bnv_pkg::*;
  import bnv_arb_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_POOL = bnv_pkg::FULL_NUM_POOL,
    parameter int unsigned NUM_TAG = bnv_pkg::FULL_NUM_TAG,
    localparam int unsigned NUM_QUEUE = NUM_FUNC + NUM_POOL,
    localparam int unsigned RELIST_DEPTH = 8 + RELIST_AHEAD,
    localparam int unsigned RELIST_PTR_W = $clog2(RELIST_DEPTH),
    localparam int unsigned SHARED_TAGS = NUM_TAG - (TAG_RSV_PER_FUNC + TAG_ADMIN_PER_FUNC) * NUM_FUNC
) (
    input logic clk,
    input logic rst_n,
    input logic regs_arb_db_valid,
    input logic regs_arb_db_ready,
    input db_event_t regs_arb_db,
    input logic fetch_arb_done_valid,
    input logic fetch_arb_done_ready,
    input fetch_done_t fetch_arb_done,
    input logic track_arb_slot_valid,
    input logic track_arb_slot_ready,
    input slot_req_t track_arb_slot,
    input logic arb_fetch_grant_valid,
    input logic arb_fetch_grant_ready,
    input grant_t arb_fetch_grant,
    input logic qctx_init_valid,
    input logic init_pend,
    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,
    input fn_state_e [NUM_FUNC-1:0] life_fn_state,

    // Pipeline internals. The checker reads a few fields of each struct.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [NUM_QUEUE-1:0] sq_valid,
    input logic op_valid,
    input arb_op_t op,
    input logic done_valid_s1,
    input logic [QID_W-1:0] done_sqid_s1,
    input logic done_valid_s2,
    input logic [QID_W-1:0] done_sqid_s2,
    input logic relist_valid,
    input logic [QID_W-1:0] relist_sqid,
    input logic b_valid,
    input arb_op_t b_op,
    input logic c_valid,
    input arb_op_t c_op,
    input logic c_ptr_we,
    input sq_ptr_t c_ptr,
    input logic c_cfg_we,
    input sq_cfg_t c_cfg,
    input logic c_cq_we,
    input cq_rec_t c_cq,
    input logic c_linked_set,
    input logic c_grant_valid,
    input grant_t c_grant,
    input logic [NUM_FUNC-1:0] aer_wait,
    input logic c_aer_push,
    input logic [FUNC_W-1:0] c_aer_func,
    input logic [QID_W-1:0] relist_entry[RELIST_DEPTH],
    input logic [RELIST_PTR_W-1:0] relist_rd,
    input logic [$clog2(RELIST_DEPTH+1)-1:0] relist_count,
    input logic db_kill,
    input logic [1:0] db_enqueue,
    input logic [1:0][$clog2(NUM_QUEUE+1)-1:0] db_queued,
    input logic [2:0] db_skid_count,
    input logic relist_push,
    input logic relist_push_ready,
    input logic [NUM_FUNC*3-1:0] fn_busy_flat,
    /* verilator lint_on UNUSEDSIGNAL */

    // Scheduler internals
    input logic pop_take,
    input logic [FUNC_W-1:0] pop_func,
    input logic [BUDGET_W-1:0] pop_budget,
    input logic [NUM_FUNC*6-1:0] rsv_used_flat,
    input logic [NUM_FUNC*(TAG_W+2)-1:0] shr_used_flat,
    input logic [TAG_W+1:0] shr_total,
    input logic pop_req,
    input logic pop_express,
    input logic [CLASS_W-1:0] pop_class,
    input logic [NUM_FUNC*(TAG_W+2)-1:0] win_used_flat,
    input logic [NUM_FUNC*(TAG_W+2)-1:0] orphan_flat,
    input logic [NUM_FUNC*ADM_W-1:0] adm_used_flat,
    input logic [TAG_W+1:0] win_total,
    input logic [ADMIT_W-1:0] admit_window,
    input fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg
);

  localparam int unsigned ADM_W = $clog2(TAG_ADMIN_PER_FUNC + 1);

  // Shadow of SQ pointers and configuration, from the pipeline writes
  logic [QPTR_W-1:0] shadow_tail[NUM_QUEUE];
  logic [QPTR_W-1:0] shadow_head[NUM_QUEUE];
  logic [FUNC_W-1:0] shadow_func[NUM_QUEUE];
  logic [ GEN_W-1:0] shadow_gen [NUM_QUEUE];

  always_ff @(posedge clk) begin
    if (c_ptr_we) begin
      shadow_tail[c_op.sqid] <= c_ptr.tail;
      shadow_head[c_op.sqid] <= c_ptr.head;
    end
    if (c_cfg_we) begin
      shadow_func[c_op.sqid] <= c_cfg.func;
      shadow_gen[c_op.sqid]  <= c_cfg.gen;
    end
  end

  // Reference of the per-SQ list flags and SQEs in fetch, which the design keeps in RAM. A pop
  // clears the flag as it enters stage A, and a fetch done lowers the count when it is taken.
  logic [NUM_QUEUE-1:0] ref_linked;
  logic [NUM_QUEUE-1:0][FCOUNT_W-1:0] ref_fcount;
  logic done_fire;
  logic c_create;

  assign done_fire = fetch_arb_done_valid && fetch_arb_done_ready;
  assign c_create  = c_valid && (c_op.kind == OP_SQ_CREATE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_linked <= '0;
      ref_fcount <= '0;
    end else begin
      if (op_valid && ((op.kind == OP_GRANT) || (op.kind == OP_RELIST))) begin
        ref_linked[op.sqid] <= 1'b0;
      end
      if (c_linked_set) begin
        ref_linked[c_op.sqid] <= 1'b1;
      end else if (c_create) begin
        ref_linked[c_op.sqid] <= 1'b0;
      end

      if (c_grant_valid && done_fire && (c_grant.sqid == fetch_arb_done.sqid)) begin
        ref_fcount[c_grant.sqid] <= ref_fcount[c_grant.sqid] + FCOUNT_W'(c_grant.count) -
            FCOUNT_W'(fetch_arb_done.count);
      end else begin
        if (c_grant_valid) begin
          ref_fcount[c_grant.sqid] <= ref_fcount[c_grant.sqid] + FCOUNT_W'(c_grant.count);
        end
        if (done_fire) begin
          ref_fcount[fetch_arb_done.sqid] <= ref_fcount[fetch_arb_done.sqid] -
              FCOUNT_W'(fetch_arb_done.count);
        end
      end
      if (c_create) begin
        ref_fcount[c_op.sqid] <= '0;
      end
    end
  end

  // Handshakes
  a_grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_fetch_grant_valid && !arb_fetch_grant_ready |=>
      arb_fetch_grant_valid && $stable(
      arb_fetch_grant
  ));
  a_db_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_arb_db_valid && !regs_arb_db_ready |=> regs_arb_db_valid && $stable(
      regs_arb_db
  ));
  a_done_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_arb_done_valid && !fetch_arb_done_ready |=>
      fetch_arb_done_valid && $stable(
      fetch_arb_done
  ));
  a_slot_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_arb_slot_valid && !track_arb_slot_ready |=>
      track_arb_slot_valid && $stable(
      track_arb_slot
  ));
  // A grant pop of a function comes from a pick whose candidates saw it running
  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_run_grant
    a_grant_needs_run :
    assert property (@(posedge clk) disable iff (!rst_n)
      pop_take && (pop_func == FUNC_W'(unsigned'(f))) |->
        $past(life_fn_state[f], ARB_STOP_CYCLES) == FN_RUN)
    else $error("grant of function %0d popped after its run state stopped fetching", f);
  end

  a_init_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) qctx_init_valid |-> !init_pend);

  // Nothing is taken in reset, doorbells are taken from the second cycle after it except in the
  // cycle after a queue init, and the store holds each queue at most once
  a_ready_low_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !regs_arb_db_ready && !fetch_arb_done_ready && !track_arb_slot_ready);
  a_db_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !db_kill |=> regs_arb_db_ready);
  a_db_refused_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) db_kill |=> !regs_arb_db_ready);
  a_db_store_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (db_enqueue[0] |-> (32'(db_queued[0]) < NUM_QUEUE)) and
    (db_enqueue[1] |-> (32'(db_queued[1]) < NUM_QUEUE)));
  a_db_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n) db_skid_count <= 3'd4);

  // A fetch done is taken only with room for its relist check
  a_relist_room :
  assert property (@(posedge clk) disable iff (!rst_n) relist_push |-> relist_push_ready);

  // Stage C holds an operation only in the cycle after stage B held it, the first cycle after
  // reset included
  a_stage_c_follows_b :
  assert property (@(posedge clk) disable iff (!rst_n) c_valid == $past(b_valid));

  // Grants
  a_grant_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    c_grant_valid |-> (c_grant.count != '0) && (c_grant.count <= GRANT_W'(MAX_GRANT)));
  a_grant_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
    c_grant_valid |-> c_grant.count <= c_op.budget);
  a_pop_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_take |-> (pop_budget != '0) && (pop_budget <= BUDGET_W'(MAX_GRANT)));

  // A grant stays inside the ring and inside what the host posted
  a_grant_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    c_grant_valid |-> (32'(c_grant.head) + 32'(c_grant.count) <= 32'(c_grant.size) + 1));
  a_grant_posted :
  assert property (@(posedge clk) disable iff (!rst_n)
    c_grant_valid |->
      (QPTR_W + 1)'(c_grant.count) <= ring_dist(
      shadow_tail[c_grant.sqid], c_grant.head, c_grant.size
  ));

  // No CQ slot reserved beyond the queue size
  a_cq_slots :
  assert property (@(posedge clk) disable iff (!rst_n) c_cq_we |-> c_cq.used <= c_cq.size);

  // A create in stage C and a fetch done in s2 share the fetched-count write port
  a_create_apart_from_done :
  assert property (@(posedge clk) disable iff (!rst_n) c_create |-> !done_valid_s2);

  // An SQ joins a list only when it is on none
  a_single_list :
  assert property (@(posedge clk) disable iff (!rst_n) c_linked_set |-> !ref_linked[c_op.sqid]);

  // The tracker keeps at most one event slot request per function waiting
  a_aer_one_per_function :
  assert property (@(posedge clk) disable iff (!rst_n) c_aer_push |-> !aer_wait[c_aer_func]);

  // Per-function credit bounds, one bit per function
  logic [NUM_FUNC-1:0] busy_over;
  logic [NUM_FUNC-1:0] reserved_over;
  logic [NUM_FUNC-1:0] shared_over;
  logic [NUM_FUNC-1:0] places_differ;
  logic [NUM_FUNC-1:0] admin_over;

  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      busy_over[f] = fn_busy_flat[f*3+:3] > 3'd6;
      reserved_over[f] = rsv_used_flat[f*6+:6] > 6'(TAG_RSV_PER_FUNC);
      shared_over[f] = shr_used_flat[f*(TAG_W+2)+:(TAG_W+2)] >
          (TAG_W + 2)'(fw_fn_cfg[f].shared_cap);
      places_differ[f] =
          (TAG_W + 2)'(rsv_used_flat[f*6+:6]) + shr_used_flat[f*(TAG_W+2)+:(TAG_W+2)] !=
          win_used_flat[f*(TAG_W+2)+:(TAG_W+2)] + orphan_flat[f*(TAG_W+2)+:(TAG_W+2)];
      admin_over[f] = adm_used_flat[f*ADM_W+:ADM_W] > ADM_W'(TAG_ADMIN_PER_FUNC);
    end
  end

  a_busy_count :
  assert property (@(posedge clk) disable iff (!rst_n) busy_over == '0)
  else $error("fetch busy count over 6, functions %h", busy_over);
  a_reserved_credits :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_over == '0)
  else $error("reserved credits over the limit, functions %h", reserved_over);
  a_shared_credits :
  assert property (@(posedge clk) disable iff (!rst_n) shared_over == '0)
  else $error("shared credits over the cap, functions %h", shared_over);

  // Window: the count is the sum of every function's places, a grant other than an express or
  // admin grant starts only below W, and a function's places and early returns add up to its slots
  logic [TAG_W+5:0] win_sum;
  always_comb begin
    win_sum = '0;
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      win_sum = win_sum + (TAG_W + 6)'(win_used_flat[f*(TAG_W+2)+:(TAG_W+2)]);
    end
  end

  a_window_sum :
  assert property (@(posedge clk) disable iff (!rst_n) win_sum == (TAG_W + 6)'(win_total));

  a_window_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_req && pop_take && !pop_express && (pop_class != CLASS_ADMIN) && (admit_window != '0) |->
    win_total < (TAG_W + 2)'(admit_window));

  a_places_match :
  assert property (@(posedge clk) disable iff (!rst_n) places_differ == '0)
  else $error("window places and credits differ, functions %h", places_differ);
  a_admin_slots :
  assert property (@(posedge clk) disable iff (!rst_n) admin_over == '0)
  else $error("admin slots over the limit, functions %h", admin_over);

  a_shared_pool :
  assert property (@(posedge clk) disable iff (!rst_n) shr_total <= (TAG_W + 2)'(SHARED_TAGS));

  // SQs waiting in the relist FIFO
  logic [NUM_QUEUE-1:0] relist_member;

  always_comb begin
    relist_member = '0;
    for (int unsigned i = 0; i < RELIST_DEPTH; i++) begin
      int unsigned slot;
      slot = (32'(relist_rd) + i) % RELIST_DEPTH;
      if ((i < 32'(relist_count)) && (32'(relist_entry[slot]) < NUM_QUEUE)) begin
        relist_member[relist_entry[slot]] = 1'b1;
      end
    end
  end

  // Per-SQ rules, one bit per SQ. The vector test keeps the loop from reading the shadow arrays
  // of SQs that are absent, listed or in the pipeline, because only the rest can lose a wake-up.
  logic [NUM_QUEUE-1:0] sq_busy;
  logic [NUM_QUEUE-1:0] sq_idle;
  logic [NUM_QUEUE-1:0] fetch_over;
  logic [NUM_QUEUE-1:0] lost_wakeup;
  logic [QID_W-1:0] fetch_over_sqid;
  logic [QID_W-1:0] lost_wakeup_sqid;

  always_comb begin
    // SQs whose fetch done is still on its way to the relist check are busy too
    sq_busy = relist_member;
    if (done_valid_s1) sq_busy[done_sqid_s1] = 1'b1;
    if (done_valid_s2) sq_busy[done_sqid_s2] = 1'b1;
    if (relist_valid) sq_busy[relist_sqid] = 1'b1;
    if (b_valid && (32'(b_op.sqid) < NUM_QUEUE)) begin
      sq_busy[b_op.sqid] = 1'b1;
    end
    if (c_valid && (32'(c_op.sqid) < NUM_QUEUE)) begin
      sq_busy[c_op.sqid] = 1'b1;
    end
    sq_idle = sq_valid & ~ref_linked & ~sq_busy;

    fetch_over = '0;
    lost_wakeup = '0;
    fetch_over_sqid = '0;
    lost_wakeup_sqid = '0;
    for (int unsigned q = 0; q < NUM_QUEUE; q++) begin
      logic [FCOUNT_W-1:0] fcount;
      fcount = ref_fcount[q];
      if (fcount >= FCOUNT_W'(SQ_FETCH_LIMIT + MAX_GRANT)) begin
        fetch_over[q]   = 1'b1;
        fetch_over_sqid = QID_W'(q);
      end
      if (sq_idle[q] && (fcount == '0) && (shadow_tail[q] != shadow_head[q]) &&
          (shadow_gen[q] == life_fn_gen[shadow_func[q]])) begin
        lost_wakeup[q]   = 1'b1;
        lost_wakeup_sqid = QID_W'(q);
      end
    end
  end

  a_fetch_limit :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_over == '0)
  else $error("SQ %0d has too many SQEs in fetch", fetch_over_sqid);

  // Every live SQ with entries is listed, parked, fetching, in the pipeline or waiting for a
  // relist check
  a_no_lost_wakeup :
  assert property (@(posedge clk) disable iff (!rst_n) lost_wakeup == '0)
  else $error("SQ %0d has entries but no wake-up", lost_wakeup_sqid);

endmodule

bind bnv_arb bnv_arb_sva #(
    .NUM_FUNC(NUM_FUNC),
    .NUM_POOL(NUM_POOL),
    .NUM_TAG (NUM_TAG)
) u_arb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .regs_arb_db_valid(regs_arb_db_valid),
    .regs_arb_db_ready(regs_arb_db_ready),
    .regs_arb_db(regs_arb_db),
    .fetch_arb_done_valid(fetch_arb_done_valid),
    .fetch_arb_done_ready(fetch_arb_done_ready),
    .fetch_arb_done(fetch_arb_done),
    .track_arb_slot_valid(track_arb_slot_valid),
    .track_arb_slot_ready(track_arb_slot_ready),
    .track_arb_slot(track_arb_slot),
    .arb_fetch_grant_valid(arb_fetch_grant_valid),
    .arb_fetch_grant_ready(arb_fetch_grant_ready),
    .arb_fetch_grant(arb_fetch_grant),
    .qctx_init_valid(qctx_init_valid),
    .init_pend(init_pend_q),
    .life_fn_gen(life_fn_gen),
    .life_fn_state(life_fn_state),
    .sq_valid(u_sq.sq_valid_q),
    .op_valid(op_valid),
    .op(op),
    .done_valid_s1(u_sq.done_valid_s1),
    .done_sqid_s1(u_sq.done_sqid_s1),
    .done_valid_s2(u_sq.done_valid_s2),
    .done_sqid_s2(u_sq.done_sqid_s2),
    .relist_valid(relist_push),
    .relist_sqid(relist_push_sqid),
    .b_valid(b_valid),
    .b_op(b_op),
    .c_valid(c_valid),
    .c_op(c_op),
    .c_ptr_we(u_sq.c_ptr_we_q),
    .c_ptr(u_sq.c_ptr_q),
    .c_cfg_we(u_sq.c_cfg_we_q),
    .c_cfg(u_sq.c_cfg_q),
    .c_cq_we(u_sq.c_cq_we_q),
    .c_cq(u_sq.c_cq_q),
    .c_linked_set(u_sq.c_linked_set_q),
    .c_grant_valid(sq_grant_valid),
    .c_grant(sq_grant),
    .aer_wait(u_sq.aer_wait_q),
    .c_aer_push(u_sq.c_aer_push_q),
    .c_aer_func(u_sq.c_aer_func_q),
    .relist_entry(u_relist_fifo.entry_q),
    .relist_rd(u_relist_fifo.rd_ptr_q),
    .relist_count(u_relist_fifo.count_q),
    .db_kill(db_kill_valid),
    .db_enqueue(u_db.fifo_push),
    .db_queued(u_db.fifo_count_q),
    .db_skid_count(u_db.skid_count_q),
    .relist_push(relist_push),
    .relist_push_ready(relist_push_ready),
    .fn_busy_flat(fn_busy_q),
    .pop_take(fn_pop_take),
    .pop_func(fn_pop_func),
    .pop_budget(fn_pop_budget),
    .rsv_used_flat(u_fn.rsv_used),
    .shr_used_flat(u_fn.shr_used),
    .shr_total(u_fn.shr_total_q),
    .pop_req(fn_pop_req),
    .pop_express(fn_pop_express),
    .pop_class(fn_pop_class),
    .win_used_flat(u_fn.win_used),
    .orphan_flat(u_fn.orphan),
    .adm_used_flat(u_fn.adm_used),
    .win_total(u_fn.win_total_q),
    .admit_window(fw_arb_admit_window),
    .fw_fn_cfg(fw_fn_cfg)
);
