// Arbiter read-modify-write pipeline for SQ and CQ state
// Every event that touches an SQ or CQ (doorbell, grant, CQ head, slot service, queue init, list
// moves) passes stage A (RAM read), stage B (compute on forwarded state) and stage C (write back,
// list update, grant out) in order, one per cycle. Stage B forwards the writes of the op in C and of
// the op that left C a cycle earlier, so each op sees every older op and no wake-up is lost. Fetch
// done runs beside it in a short path of its own that counts fetched SQEs per SQ, and a done that
// takes an SQ below the fetch limit sends it back for a relist check.
module bnv_arb_sq
  import bnv_pkg::*;
  import bnv_arb_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_POOL = bnv_pkg::FULL_NUM_POOL,
    localparam int unsigned NUM_QUEUE = NUM_FUNC + NUM_POOL,
    localparam int unsigned NUM_LIST = NUM_FUNC * NUM_CLASS + 1,
    localparam int unsigned LIST_W = $clog2(NUM_LIST),
    localparam int unsigned QADDR_W = $clog2(NUM_QUEUE)
) (
    input logic clk,
    input logic rst_n,

    // Stage A
    input logic op_valid,
    input arb_op_t op,

    // Stage occupancy for the input arbiter
    output logic b_valid,
    output arb_op_t b_op,
    output logic c_valid,
    output arb_op_t c_op,

    // Grant out and budget refund
    output logic grant_valid,
    output grant_t grant,
    output logic res_valid,
    output logic [FUNC_W-1:0] res_func,
    output logic [BUDGET_W-1:0] res_refund,

    // List updates
    output logic app_valid,
    output logic [LIST_W-1:0] app_list,
    output list_node_t app_first,
    output logic [QID_W-1:0] app_last,
    output logic flush_valid,
    output logic [LIST_W-1:0] flush_list,
    output logic link_wr_valid,
    output logic [QID_W-1:0] link_wr_addr,
    output list_node_t link_wr_data,

    // Follow-up work after an SQ delete
    output logic flush_req_valid,
    output logic [LIST_W-1:0] flush_req_list,
    output logic splice_req_valid,
    output logic [QID_W-1:0] splice_req_cqid,

    // Reports
    output logic baddb_valid,
    output baddb_t baddb,
    output logic init_done,
    output logic slot_grant_valid,
    output logic [TAG_W-1:0] slot_grant_tag,

    // Asynchronous Event Request slots waiting per admin CQ
    output logic [NUM_FUNC-1:0] aer_retry,

    // Fetch done, and the SQ to check again when it was at the fetch limit
    input logic done_valid,
    input logic [QID_W-1:0] done_sqid,
    input logic [GRANT_W-1:0] done_count,
    output logic relist_valid,
    output logic [QID_W-1:0] relist_sqid,

    // SQ deletion taken, which returns the function's window places
    output logic del_start_valid,
    output logic [FUNC_W-1:0] del_start_func,

    // Functions being reset or off get event slots without a CQ slot
    input logic [NUM_FUNC-1:0] fn_gone,
    input logic [NUM_FUNC-1:0] fn_reset,
    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,
    input logic [NUM_FUNC-1:0][31:0] regs_fn_cc
);

  localparam logic [LIST_W-1:0] WAKE_LIST = LIST_W'(NUM_FUNC * NUM_CLASS);
  localparam int unsigned COUNT_LANES = 16;
  localparam int unsigned NUM_GRANT_LIMITS = 5;

  logic [NUM_QUEUE-1:0] sq_valid_q;

  // Slot request waiting for an admin CQ slot, at most one per function
  logic [NUM_FUNC-1:0] aer_wait_q;
  logic [NUM_FUNC-1:0][TAG_W-1:0] aer_tag_q;
  logic [NUM_FUNC-1:0] aer_retry_q;
  logic [NUM_FUNC-1:0] aer_stale_q;
  logic [NUM_FUNC-1:0] aer_gone;

  // Stage B
  logic b_valid_q;
  arb_op_t b_op_q;
  sq_ptr_t ptr_rd;
  sq_cfg_t cfg_rd;
  cq_rec_t cq_rd;

  // Stage C and write-back copies
  logic c_valid_q;
  arb_op_t c_op_q;
  logic c_ptr_we_q;
  sq_ptr_t c_ptr_q;
  logic c_cfg_we_q;
  sq_cfg_t c_cfg_q;
  logic c_cq_we_q;
  cq_rec_t c_cq_q;
  logic c_linked_set_q;
  logic [FCOUNT_W-1:0] c_fcount_q;
  logic c_valid_we_q;
  logic c_valid_bit_q;
  logic c_create_q;
  logic c_app_valid_q;
  logic [LIST_W-1:0] c_app_list_q;
  list_node_t c_app_first_q;
  logic [QID_W-1:0] c_app_last_q;
  logic c_flush_valid_q;
  logic c_link_wr_valid_q;
  logic [QID_W-1:0] c_link_wr_addr_q;
  list_node_t c_link_wr_data_q;
  logic c_grant_valid_q;
  grant_t c_grant_q;
  logic c_res_valid_q;
  logic [BUDGET_W-1:0] c_res_refund_q;
  logic c_baddb_valid_q;
  baddb_t c_baddb_q;
  logic c_init_done_q;
  logic c_slot_grant_valid_q;
  logic [TAG_W-1:0] c_slot_grant_tag_q;
  logic c_aer_push_q;
  logic c_aer_pop_q;
  logic c_aer_retry_set_q;
  logic c_aer_retry_clr_q;
  logic [FUNC_W-1:0] c_aer_func_q;
  logic c_flush_req_q;
  logic [LIST_W-1:0] c_flush_req_list_q;
  logic c_splice_req_q;
  logic [QID_W-1:0] c_splice_req_cqid_q;
  logic c_del_start_q;

  logic wb_ptr_we_q;
  logic [QID_W-1:0] wb_ptr_addr_q;
  sq_ptr_t wb_ptr_q;
  logic wb_cfg_we_q;
  logic [QID_W-1:0] wb_cfg_addr_q;
  sq_cfg_t wb_cfg_q;
  logic wb_cq_we_q;
  logic [QID_W-1:0] wb_cq_addr_q;
  cq_rec_t wb_cq_q;

  // SQ delete waiting for its lists and fetches to drain, with its own copy of that SQ's flag and
  // count
  logic del_wait_q;
  logic [QID_W-1:0] del_sqid_q;
  logic del_linked_q;
  logic [FCOUNT_W-1:0] del_fcount_q;
  logic del_done;

  // Stage B results
  sq_ptr_t ptr_eff;
  sq_cfg_t cfg_eff;
  cq_rec_t cq_eff;
  logic valid_eff;
  logic linked_eff;
  logic b_pop;
  logic [FCOUNT_W-1:0] fetched_op_rd;
  logic [FCOUNT_W-1:0] fetched_eff;
  logic [FCOUNT_W-1:0] fcount_eff;

  // Fetch done: registered and read in s1, counted in s2, relist check out of a flop
  logic done_valid_s1;
  logic [QID_W-1:0] done_sqid_s1;
  logic [GRANT_W-1:0] done_count_s1;
  logic done_valid_s2;
  logic [QID_W-1:0] done_sqid_s2;
  logic [GRANT_W-1:0] done_count_s2;
  logic [FCOUNT_W-1:0] granted_rd;
  logic [FCOUNT_W-1:0] fetched_done_rd;
  logic [FCOUNT_W-1:0] granted_s2;
  logic [FCOUNT_W-1:0] fetched_s2;
  logic [FCOUNT_W-1:0] fetched_new_s2;
  logic [FCOUNT_W-1:0] done_fcount_s2;
  logic relist_s2;
  logic fetched_we;
  logic [QID_W-1:0] fetched_wr_addr;
  logic [FCOUNT_W-1:0] fetched_wr_data;
  logic fetched_wb_we_q;
  logic [QID_W-1:0] fetched_wb_addr_q;
  logic [FCOUNT_W-1:0] fetched_wb_q;
  logic relist_valid_q;
  logic [QID_W-1:0] relist_sqid_q;

  logic d_ptr_we;
  sq_ptr_t d_ptr;
  logic d_cfg_we;
  sq_cfg_t d_cfg;
  logic d_cq_we;
  cq_rec_t d_cq;
  logic d_linked_set;
  logic d_valid_we;
  logic d_valid_bit;
  logic d_app_valid;
  logic [LIST_W-1:0] d_app_list;
  list_node_t d_app_first;
  logic [QID_W-1:0] d_app_last;
  logic d_flush_valid;
  logic d_link_wr_valid;
  logic [QID_W-1:0] d_link_wr_addr;
  list_node_t d_link_wr_data;
  logic d_grant_valid;
  grant_t d_grant;
  logic d_res_valid;
  logic [BUDGET_W-1:0] d_res_refund;
  logic d_baddb_valid;
  baddb_t d_baddb;
  logic d_init_done;
  logic d_slot_grant_valid;
  logic [TAG_W-1:0] d_slot_grant_tag;
  logic d_aer_push;
  logic d_aer_pop;
  logic d_aer_retry_set;
  logic d_aer_retry_clr;
  logic [FUNC_W-1:0] d_aer_func;
  logic d_flush_req;
  logic [LIST_W-1:0] d_flush_req_list;
  logic d_splice_req;
  logic [QID_W-1:0] d_splice_req_cqid;
  logic d_del_start;

  // RAMs, read in stage A and written in stage C
  bnv_ram_1r1w #(
      .DEPTH(NUM_QUEUE),
      .WIDTH($bits(sq_ptr_t))
  ) u_ptr_ram (
      .clk(clk),
      .rd_en(op_valid),
      .rd_addr(QADDR_W'(op.sqid)),
      .rd_data(ptr_rd),
      .wr_en(c_ptr_we_q),
      .wr_addr(QADDR_W'(c_op_q.sqid)),
      .wr_data(c_ptr_q)
  );

  bnv_ram_1r1w #(
      .DEPTH(NUM_QUEUE),
      .WIDTH($bits(sq_cfg_t))
  ) u_cfg_ram (
      .clk(clk),
      .rd_en(op_valid),
      .rd_addr(QADDR_W'(op.sqid)),
      .rd_data(cfg_rd),
      .wr_en(c_cfg_we_q),
      .wr_addr(QADDR_W'(c_op_q.sqid)),
      .wr_data(c_cfg_q)
  );

  bnv_ram_1r1w #(
      .DEPTH(NUM_QUEUE),
      .WIDTH($bits(cq_rec_t))
  ) u_cq_ram (
      .clk(clk),
      .rd_en(op_valid),
      .rd_addr(QADDR_W'(op.cqid)),
      .rd_data(cq_rd),
      .wr_en(c_cq_we_q),
      .wr_addr(QADDR_W'(c_op_q.cqid)),
      .wr_data(c_cq_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_s1 <= 1'b0;
    end else begin
      done_valid_s1 <= done_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (done_valid) begin
      done_sqid_s1  <= done_sqid;
      done_count_s1 <= done_count;
    end
  end

  // Fetched counts, one copy for stage A and one for the done path. Both are written by s2, and
  // zeroed by a create in stage C, which bnv_arb keeps apart from any done in s2 by holding fetch
  // done off while an SQ create waits.
  bnv_ram_1r1w_lane #(
      .DEPTH(NUM_QUEUE),
      .WIDTH(FCOUNT_W),
      .LANES(COUNT_LANES)
  ) u_fetched_op_ram (
      .clk(clk),
      .rd_en(op_valid),
      .rd_addr(QADDR_W'(op.sqid)),
      .rd_data(fetched_op_rd),
      .wr_en(fetched_we),
      .wr_addr(QADDR_W'(fetched_wr_addr)),
      .wr_data(fetched_wr_data)
  );

  bnv_ram_1r1w_lane #(
      .DEPTH(NUM_QUEUE),
      .WIDTH(FCOUNT_W),
      .LANES(COUNT_LANES)
  ) u_fetched_done_ram (
      .clk(clk),
      .rd_en(done_valid_s1),
      .rd_addr(QADDR_W'(done_sqid_s1)),
      .rd_data(fetched_done_rd),
      .wr_en(fetched_we),
      .wr_addr(QADDR_W'(fetched_wr_addr)),
      .wr_data(fetched_wr_data)
  );

  // Copy of the granted counts in the pointer RAM, for the done path
  bnv_ram_1r1w_lane #(
      .DEPTH(NUM_QUEUE),
      .WIDTH(FCOUNT_W),
      .LANES(COUNT_LANES)
  ) u_granted_ram (
      .clk(clk),
      .rd_en(done_valid_s1),
      .rd_addr(QADDR_W'(done_sqid_s1)),
      .rd_data(granted_rd),
      .wr_en(c_ptr_we_q),
      .wr_addr(QADDR_W'(c_op_q.sqid)),
      .wr_data(c_ptr_q.granted)
  );

  // Forwarding into stage B
  always_comb begin
    ptr_eff = ptr_rd;
    if (c_ptr_we_q && (c_op_q.sqid == b_op_q.sqid)) begin
      ptr_eff = c_ptr_q;
    end else if (wb_ptr_we_q && (wb_ptr_addr_q == b_op_q.sqid)) begin
      ptr_eff = wb_ptr_q;
    end
    cfg_eff = cfg_rd;
    if (c_cfg_we_q && (c_op_q.sqid == b_op_q.sqid)) begin
      cfg_eff = c_cfg_q;
    end else if (wb_cfg_we_q && (wb_cfg_addr_q == b_op_q.sqid)) begin
      cfg_eff = wb_cfg_q;
    end
    cq_eff = cq_rd;
    if (c_cq_we_q && (c_op_q.cqid == b_op_q.cqid)) begin
      cq_eff = c_cq_q;
    end else if (wb_cq_we_q && (wb_cq_addr_q == b_op_q.cqid)) begin
      cq_eff = wb_cq_q;
    end
    valid_eff = sq_valid_q[b_op_q.sqid];
    if (c_valid_we_q && (c_op_q.sqid == b_op_q.sqid)) begin
      valid_eff = c_valid_bit_q;
    end

    // A pop took the SQ off its list when it entered stage A, so its stored flag is stale
    b_pop = (b_op_q.kind == OP_GRANT) || (b_op_q.kind == OP_RELIST);
    linked_eff = b_pop ? (c_linked_set_q && (c_op_q.sqid == b_op_q.sqid)) : ptr_eff.linked;

    // The done counted in s2 this cycle is ordered after the op in C and before the op in B
    fetched_eff = fetched_op_rd;
    if (fetched_we && (fetched_wr_addr == b_op_q.sqid)) begin
      fetched_eff = fetched_wr_data;
    end else if (fetched_wb_we_q && (fetched_wb_addr_q == b_op_q.sqid)) begin
      fetched_eff = fetched_wb_q;
    end
    fcount_eff = ptr_eff.granted - fetched_eff;
  end

  // Done path. A done that brings the SQ down from the fetch limit sends it back for a relist
  // check, because the pipeline left it off every list while it was at the limit.
  always_comb begin
    granted_s2 = granted_rd;
    if (c_ptr_we_q && (c_op_q.sqid == done_sqid_s2)) begin
      granted_s2 = c_ptr_q.granted;
    end else if (wb_ptr_we_q && (wb_ptr_addr_q == done_sqid_s2)) begin
      granted_s2 = wb_ptr_q.granted;
    end
    fetched_s2 = fetched_done_rd;
    if (fetched_wb_we_q && (fetched_wb_addr_q == done_sqid_s2)) begin
      fetched_s2 = fetched_wb_q;
    end
    fetched_new_s2 = fetched_s2 + FCOUNT_W'(done_count_s2);
    done_fcount_s2 = granted_s2 - fetched_s2;
    relist_s2 = done_valid_s2 && (done_fcount_s2 >= FCOUNT_W'(SQ_FETCH_LIMIT)) &&
        ((done_fcount_s2 - FCOUNT_W'(done_count_s2)) < FCOUNT_W'(SQ_FETCH_LIMIT));
  end

  assign fetched_we = done_valid_s2 || c_create_q;
  assign fetched_wr_addr = done_valid_s2 ? done_sqid_s2 : c_op_q.sqid;
  assign fetched_wr_data = done_valid_s2 ? fetched_new_s2 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_s2   <= 1'b0;
      fetched_wb_we_q <= 1'b0;
      relist_valid_q  <= 1'b0;
    end else begin
      done_valid_s2   <= done_valid_s1;
      fetched_wb_we_q <= fetched_we;
      relist_valid_q  <= relist_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (done_valid_s1) begin
      done_sqid_s2  <= done_sqid_s1;
      done_count_s2 <= done_count_s1;
    end
    if (fetched_we) begin
      fetched_wb_addr_q <= fetched_wr_addr;
      fetched_wb_q <= fetched_wr_data;
    end
    if (relist_s2) begin
      relist_sqid_q <= done_sqid_s2;
    end
  end

  assign relist_valid = relist_valid_q;
  assign relist_sqid  = relist_sqid_q;

  // Stage B decisions
  always_comb begin
    logic [QPTR_W:0] entries;
    logic [QPTR_W:0] new_entries;
    logic [QPTR_W:0] cq_free;
    logic [QPTR_W:0] to_wrap;
    logic [QPTR_W:0] to_page;
    logic [QPTR_W:0] freed;
    logic [BUDGET_W-1:0] count;
    logic [NUM_GRANT_LIMITS-1:0][BUDGET_W-1:0] grant_limits;
    logic [FCOUNT_W-1:0] fetch_room;
    logic below_entries;
    logic below_room;
    logic [QPTR_W-1:0] freed_used;
    logic stale;
    logic [CLASS_W-1:0] sq_class;
    logic [LIST_W-1:0] sq_list;
    logic [LIST_W-1:0] pop_list;
    logic [FUNC_W-1:0] admin_func;
    logic post_free;
    logic force_splice;
    list_node_t node;
    cq_rec_t cq_new;
    logic aer_pending;
    logic gone;

    entries = ring_dist(ptr_eff.tail, ptr_eff.head, cfg_eff.size);
    new_entries = ring_dist(b_op_q.value, ptr_eff.head, cfg_eff.size);
    cq_free = {1'b0, cq_eff.size} - {1'b0, cq_eff.used};
    to_wrap = {1'b0, cfg_eff.size} + 1'b1 - {1'b0, ptr_eff.head};
    to_page = (QPTR_W + 1)'(64) - (QPTR_W + 1)'(ptr_eff.head[5:0]);
    freed = ring_dist(b_op_q.value, cq_eff.head, cq_eff.size);

    // The grant is the least of its limits, so it is below a bound exactly when one limit is.
    // Testing the limits keeps the relist decision beside the grant count instead of after it.
    grant_limits[0] = b_op_q.budget;
    grant_limits[1] = sat_grant(entries);
    grant_limits[2] = sat_grant(cq_free);
    grant_limits[3] = sat_grant(to_wrap);
    grant_limits[4] = sat_grant(to_page);
    fetch_room = (fcount_eff < FCOUNT_W'(SQ_FETCH_LIMIT)) ?
        FCOUNT_W'(SQ_FETCH_LIMIT) - fcount_eff : '0;
    below_entries = 1'b0;
    below_room = 1'b0;
    for (int i = 0; i < NUM_GRANT_LIMITS; i++) begin
      below_entries = below_entries || ((QPTR_W + 1)'(grant_limits[i]) < entries);
      below_room = below_room || (FCOUNT_W'(grant_limits[i]) < fetch_room);
    end

    // Slots in use after a CQ head doorbell or a slot return, kept apart from the grant's count
    freed_used = (b_op_q.kind == OP_DB_CQ) ? cq_eff.used - freed[QPTR_W-1:0] :
        ((cq_eff.used != '0) ? cq_eff.used - 1'b1 : '0);
    stale = (cfg_eff.gen != life_fn_gen[cfg_eff.func]);
    sq_class = (b_op_q.sqid < QID_W'(NUM_FUNC)) ? CLASS_ADMIN :
        (CLASS_URGENT + CLASS_W'(cfg_eff.prio));
    // Round robin keeps the admin SQ on a list of its own, so I/O SQs that are out of tracker
    // credit never stand in front of it
    if ((regs_fn_cc[cfg_eff.func][13:11] != AMS_WRR) && (b_op_q.sqid >= QID_W'(NUM_FUNC))) begin
      sq_class = CLASS_URGENT;
    end
    sq_list = LIST_W'(cfg_eff.func) * LIST_W'(NUM_CLASS) + LIST_W'(sq_class);
    pop_list = LIST_W'(b_op_q.func) * LIST_W'(NUM_CLASS) + LIST_W'(b_op_q.list_class);
    node.sqid = b_op_q.sqid;
    node.cqid = cfg_eff.cqid;
    admin_func = FUNC_W'(b_op_q.cqid);
    gone = aer_gone[admin_func];
    aer_pending = aer_wait_q[admin_func];
    if (c_aer_func_q == admin_func) begin
      aer_pending = (aer_pending || c_aer_push_q) && !c_aer_pop_q;
    end
    count = '0;
    cq_new = cq_eff;
    post_free = 1'b0;
    force_splice = 1'b0;

    d_ptr_we = 1'b0;
    d_ptr = ptr_eff;
    d_cfg_we = 1'b0;
    d_cfg = cfg_eff;
    d_cq_we = 1'b0;
    d_linked_set = 1'b0;
    d_valid_we = 1'b0;
    d_valid_bit = 1'b0;
    d_app_valid = 1'b0;
    d_app_list = sq_list;
    d_app_first = node;
    d_app_last = b_op_q.sqid;
    d_flush_valid = 1'b0;
    d_link_wr_valid = 1'b0;
    d_link_wr_addr = cq_eff.park_tail;
    d_link_wr_data = node;
    d_grant_valid = 1'b0;
    d_grant.func = b_op_q.func;
    d_grant.gen = life_fn_gen[b_op_q.func];
    d_grant.sqid = b_op_q.sqid;
    d_grant.host_sqid = cfg_eff.host_qid;
    d_grant.cqid = b_op_q.cqid;
    d_grant.head = ptr_eff.head;
    d_grant.size = cfg_eff.size;
    d_grant.count = '0;
    d_grant.express = b_op_q.express;
    d_res_valid = 1'b0;
    d_res_refund = b_op_q.budget;
    d_baddb_valid = 1'b0;
    d_baddb.func = b_op_q.func;
    d_baddb.reason = BADDB_PASSES_HEAD;
    d_baddb.is_cq = 1'b0;
    d_baddb.host_qid = cfg_eff.host_qid;
    d_baddb.value = b_op_q.value;
    d_init_done = 1'b0;
    d_slot_grant_valid = 1'b0;
    d_slot_grant_tag = b_op_q.tag;
    d_aer_push = 1'b0;
    d_aer_pop = 1'b0;
    d_aer_retry_set = 1'b0;
    d_aer_retry_clr = 1'b0;
    d_aer_func = admin_func;
    d_flush_req = 1'b0;
    d_flush_req_list = sq_list;
    d_splice_req = 1'b0;
    d_splice_req_cqid = cfg_eff.cqid;
    d_del_start = 1'b0;

    if (b_valid_q) begin
      case (b_op_q.kind)
        OP_GRANT: begin
          d_res_valid = 1'b1;
          d_app_list  = pop_list;
          if (valid_eff && !stale && (entries != '0)) begin
            if (cq_free == '0) begin
              // No CQ slot: park on the CQ
              d_linked_set = 1'b1;
              d_cq_we = 1'b1;
              d_link_wr_valid = cq_eff.park_nonempty;
              if (!cq_eff.park_nonempty) begin
                cq_new.park_head = b_op_q.sqid;
              end
              cq_new.park_tail = b_op_q.sqid;
              cq_new.park_nonempty = 1'b1;
            end else begin
              count = min_grant(grant_limits[0], grant_limits[1]);
              count = min_grant(count, grant_limits[2]);
              count = min_grant(count, grant_limits[3]);
              count = min_grant(count, grant_limits[4]);
              d_grant_valid = 1'b1;
              d_grant.count = count;
              d_res_refund = b_op_q.budget - count;
              d_ptr_we = 1'b1;
              d_ptr.head = ((QPTR_W + 1)'(count) == to_wrap) ? '0 : ptr_eff.head + QPTR_W'(count);
              d_ptr.granted = ptr_eff.granted + FCOUNT_W'(count);
              d_cq_we = 1'b1;
              cq_new.used = cq_eff.used + QPTR_W'(count);
              if (below_entries && below_room && !linked_eff) begin
                d_app_valid  = 1'b1;
                d_linked_set = 1'b1;
              end
            end
          end
        end

        OP_RELIST: begin
          if (valid_eff && !stale && (entries != '0) &&
              (fcount_eff < FCOUNT_W'(SQ_FETCH_LIMIT)) && !linked_eff) begin
            d_app_valid  = 1'b1;
            d_linked_set = 1'b1;
          end
        end

        OP_DONE: begin
          if (valid_eff && !stale && (entries != '0) && !linked_eff &&
              (fcount_eff < FCOUNT_W'(SQ_FETCH_LIMIT))) begin
            d_app_valid  = 1'b1;
            d_linked_set = 1'b1;
          end
        end

        OP_DB_SQ: begin
          if (valid_eff) begin
            if (b_op_q.value > cfg_eff.size) begin
              d_baddb_valid  = 1'b1;
              d_baddb.reason = BADDB_RANGE;
            end else if (new_entries < entries) begin
              d_baddb_valid = 1'b1;
            end else begin
              d_ptr_we   = 1'b1;
              d_ptr.tail = b_op_q.value;
              if ((new_entries != '0) && !stale && !linked_eff &&
                  (fcount_eff < FCOUNT_W'(SQ_FETCH_LIMIT))) begin
                d_app_valid  = 1'b1;
                d_linked_set = 1'b1;
              end
            end
          end
        end

        OP_DB_CQ: begin
          d_baddb.is_cq = 1'b1;
          d_baddb.host_qid = cq_eff.host_qid;
          if (b_op_q.value > cq_eff.size) begin
            d_baddb_valid  = 1'b1;
            d_baddb.reason = BADDB_RANGE;
          end else if (freed > {1'b0, cq_eff.used}) begin
            d_baddb_valid = 1'b1;
          end else begin
            d_cq_we = 1'b1;
            cq_new.used = cq_eff.used - freed[QPTR_W-1:0];
            cq_new.head = b_op_q.value;
            post_free = 1'b1;
          end
        end

        OP_SLOT_RET: begin
          d_cq_we = 1'b1;
          cq_new.used = (cq_eff.used != '0) ? cq_eff.used - 1'b1 : '0;
          post_free = 1'b1;
        end

        // The completion of a function being reset is discarded, so its slot is granted at once
        OP_SLOT_REQ: begin
          if (gone) begin
            d_slot_grant_valid = 1'b1;
          end else if ((cq_free != '0) && !aer_wait_q[admin_func]) begin
            d_cq_we = 1'b1;
            cq_new.used = cq_eff.used + 1'b1;
            d_slot_grant_valid = 1'b1;
          end else begin
            d_aer_push = 1'b1;
            d_aer_retry_set = (cq_free != '0);
          end
        end

        OP_AER_RETRY: begin
          d_slot_grant_tag = aer_tag_q[admin_func];
          d_aer_retry_clr  = 1'b1;
          if (aer_wait_q[admin_func] && (gone || (cq_free != '0))) begin
            d_cq_we = !gone;
            cq_new.used = cq_eff.used + 1'b1;
            d_slot_grant_valid = 1'b1;
            d_aer_pop = 1'b1;
          end
        end

        OP_SQ_CREATE: begin
          d_ptr_we = 1'b1;
          d_ptr = '0;
          d_cfg_we = 1'b1;
          d_cfg.host_qid = b_op_q.host_qid;
          d_cfg.cqid = b_op_q.cqid;
          d_cfg.size = b_op_q.value;
          d_cfg.prio = b_op_q.prio;
          d_cfg.func = b_op_q.func;
          d_cfg.gen = life_fn_gen[b_op_q.func];
          d_valid_we = 1'b1;
          d_valid_bit = 1'b1;
          d_init_done = 1'b1;
        end

        OP_SQ_DELETE: begin
          d_valid_we   = 1'b1;
          d_valid_bit  = 1'b0;
          d_del_start  = 1'b1;
          d_flush_req  = valid_eff;
          d_splice_req = valid_eff;
        end

        OP_CQ_CREATE: begin
          d_cq_we = 1'b1;
          cq_new = '0;
          cq_new.size = b_op_q.value;
          cq_new.host_qid = b_op_q.host_qid;
          d_init_done = 1'b1;
        end

        OP_CQ_DELETE: begin
          d_init_done  = 1'b1;
          force_splice = 1'b1;
        end

        OP_SPLICE: begin
          force_splice = 1'b1;
        end

        OP_FLUSH: begin
          d_flush_valid = 1'b1;
        end

        default: begin
        end
      endcase

      // Slots freed on this CQ: wake its parked SQs and waiting event requests. A deleted SQ or
      // CQ moves the parked list even when the CQ is full, so the deleted SQ can leave it.
      if ((post_free && (cq_eff.size > freed_used)) || force_splice) begin
        if (cq_eff.park_nonempty) begin
          d_app_valid = 1'b1;
          d_app_list = WAKE_LIST;
          d_app_first.sqid = cq_eff.park_head;
          d_app_first.cqid = b_op_q.cqid;
          d_app_last = cq_eff.park_tail;
          d_cq_we = 1'b1;
          cq_new.park_nonempty = 1'b0;
        end
        if (post_free && (b_op_q.cqid < QID_W'(NUM_FUNC)) && aer_pending) begin
          d_aer_retry_set = 1'b1;
        end
      end
    end
    d_cq = cq_new;

    // A pop or a new list entry always writes the flag back. A new SQ starts off every list.
    d_ptr.linked = linked_eff || d_linked_set;
    if ((b_op_q.kind == OP_SQ_CREATE) || ((b_op_q.kind == OP_SQ_DELETE) && !valid_eff)) begin
      d_ptr.linked = 1'b0;
    end
    if (b_valid_q && (b_pop || d_linked_set)) begin
      d_ptr_we = 1'b1;
    end
  end

  // Stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      c_ptr_we_q <= 1'b0;
      c_cfg_we_q <= 1'b0;
      c_cq_we_q <= 1'b0;
      c_linked_set_q <= 1'b0;
      c_valid_we_q <= 1'b0;
      c_create_q <= 1'b0;
      c_app_valid_q <= 1'b0;
      c_flush_valid_q <= 1'b0;
      c_link_wr_valid_q <= 1'b0;
      c_grant_valid_q <= 1'b0;
      c_res_valid_q <= 1'b0;
      c_baddb_valid_q <= 1'b0;
      c_init_done_q <= 1'b0;
      c_slot_grant_valid_q <= 1'b0;
      c_aer_push_q <= 1'b0;
      c_aer_pop_q <= 1'b0;
      c_aer_retry_set_q <= 1'b0;
      c_aer_retry_clr_q <= 1'b0;
      c_flush_req_q <= 1'b0;
      c_splice_req_q <= 1'b0;
      c_del_start_q <= 1'b0;
      wb_ptr_we_q <= 1'b0;
      wb_cfg_we_q <= 1'b0;
      wb_cq_we_q <= 1'b0;
    end else begin
      b_valid_q <= op_valid;
      c_valid_q <= b_valid_q;
      c_ptr_we_q <= d_ptr_we;
      c_cfg_we_q <= d_cfg_we;
      c_cq_we_q <= d_cq_we;
      c_linked_set_q <= d_linked_set;
      c_valid_we_q <= d_valid_we;
      c_create_q <= b_valid_q && (b_op_q.kind == OP_SQ_CREATE);
      c_app_valid_q <= d_app_valid;
      c_flush_valid_q <= d_flush_valid;
      c_link_wr_valid_q <= d_link_wr_valid;
      c_grant_valid_q <= d_grant_valid;
      c_res_valid_q <= d_res_valid;
      c_baddb_valid_q <= d_baddb_valid;
      c_init_done_q <= d_init_done;
      c_slot_grant_valid_q <= d_slot_grant_valid;
      c_aer_push_q <= d_aer_push;
      c_aer_pop_q <= d_aer_pop;
      c_aer_retry_set_q <= d_aer_retry_set;
      c_aer_retry_clr_q <= d_aer_retry_clr;
      c_flush_req_q <= d_flush_req;
      c_splice_req_q <= d_splice_req;
      c_del_start_q <= d_del_start;
      wb_ptr_we_q <= c_ptr_we_q;
      wb_cfg_we_q <= c_cfg_we_q;
      wb_cq_we_q <= c_cq_we_q;
    end
  end

  // Stage payloads, guarded by the valid and enable flops above
  always_ff @(posedge clk) begin
    if (op_valid) begin
      b_op_q <= op;
    end
    if (b_valid_q) begin
      c_op_q <= b_op_q;
      c_ptr_q <= d_ptr;
      c_cfg_q <= d_cfg;
      c_cq_q <= d_cq;
      c_valid_bit_q <= d_valid_bit;
      c_fcount_q <= (valid_eff && (b_op_q.kind == OP_SQ_DELETE)) ? fcount_eff : '0;
      c_app_list_q <= d_app_list;
      c_app_first_q <= d_app_first;
      c_app_last_q <= d_app_last;
      c_link_wr_addr_q <= d_link_wr_addr;
      c_link_wr_data_q <= d_link_wr_data;
      c_grant_q <= d_grant;
      c_res_refund_q <= d_res_refund;
      c_baddb_q <= d_baddb;
      c_slot_grant_tag_q <= d_slot_grant_tag;
      c_aer_func_q <= d_aer_func;
      c_flush_req_list_q <= d_flush_req_list;
      c_splice_req_cqid_q <= d_splice_req_cqid;
    end
    if (c_valid_q) begin
      wb_ptr_addr_q <= c_op_q.sqid;
      wb_ptr_q <= c_ptr_q;
      wb_cfg_addr_q <= c_op_q.sqid;
      wb_cfg_q <= c_cfg_q;
      wb_cq_addr_q <= c_op_q.cqid;
      wb_cq_q <= c_cq_q;
    end
  end

  // SQ valid flags stay in flops, because they are reset and a RAM would need a clear sweep
  // after reset that holds off queue creation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_valid_q <= '0;
    end else if (c_valid_we_q) begin
      sq_valid_q[c_op_q.sqid] <= c_valid_bit_q;
    end
  end

  // Delete completes once the SQ is on no list and has no fetch in flight. The waiting delete
  // follows its SQ's flag through stage C and its count through the done path.
  assign del_done = del_wait_q && !del_linked_q && (del_fcount_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      del_wait_q <= 1'b0;
      del_sqid_q <= '0;
      del_linked_q <= 1'b0;
      del_fcount_q <= '0;
    end else begin
      if (c_del_start_q) begin
        del_wait_q <= 1'b1;
        del_sqid_q <= c_op_q.sqid;
        del_linked_q <= c_ptr_q.linked;
        del_fcount_q <= c_fcount_q -
            ((done_valid_s2 && (done_sqid_s2 == c_op_q.sqid)) ? FCOUNT_W'(done_count_s2) : '0);
      end else if (del_wait_q) begin
        if (c_ptr_we_q && (c_op_q.sqid == del_sqid_q)) begin
          del_linked_q <= c_ptr_q.linked;
        end
        if (done_valid_s2 && (done_sqid_s2 == del_sqid_q)) begin
          del_fcount_q <= del_fcount_q - FCOUNT_W'(done_count_s2);
        end
        if (del_done) begin
          del_wait_q <= 1'b0;
        end
      end
    end
  end

  // Slot requests waiting for a free admin CQ slot. A request is never dropped: once its function
  // starts a reset it is granted without a slot, because the tracker waits for the grant.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aer_wait_q  <= '0;
      aer_retry_q <= '0;
      aer_stale_q <= '0;
    end else begin
      aer_stale_q <= fn_reset |
          (aer_stale_q & (aer_wait_q | (NUM_FUNC'(c_aer_push_q) << c_aer_func_q)));
      if (c_aer_push_q) begin
        aer_wait_q[c_aer_func_q] <= 1'b1;
      end else if (c_aer_pop_q) begin
        aer_wait_q[c_aer_func_q] <= 1'b0;
      end
      if (c_aer_retry_set_q) begin
        aer_retry_q[c_aer_func_q] <= 1'b1;
      end else if (c_aer_retry_clr_q) begin
        aer_retry_q[c_aer_func_q] <= 1'b0;
      end
    end
  end

  // Waiting tags, guarded by the wait flags
  always_ff @(posedge clk) begin
    if (c_aer_push_q) begin
      aer_tag_q[c_aer_func_q] <= c_op_q.tag;
    end
  end

  assign aer_gone = fn_gone | aer_stale_q;
  assign aer_retry = aer_wait_q & (aer_retry_q | aer_gone);

  // Outputs from stage C
  assign b_valid = b_valid_q;
  assign b_op = b_op_q;
  assign c_valid = c_valid_q;
  assign c_op = c_op_q;
  assign grant_valid = c_grant_valid_q;
  assign grant = c_grant_q;
  assign res_valid = c_res_valid_q;
  assign res_func = c_op_q.func;
  assign res_refund = c_res_refund_q;
  assign app_valid = c_app_valid_q;
  assign app_list = c_app_list_q;
  assign app_first = c_app_first_q;
  assign app_last = c_app_last_q;
  assign flush_valid = c_flush_valid_q;
  assign flush_list = LIST_W'(c_op_q.func) * LIST_W'(NUM_CLASS) + LIST_W'(c_op_q.list_class);
  assign link_wr_valid = c_link_wr_valid_q;
  assign link_wr_addr = c_link_wr_addr_q;
  assign link_wr_data = c_link_wr_data_q;
  assign flush_req_valid = c_flush_req_q;
  assign flush_req_list = c_flush_req_list_q;
  assign splice_req_valid = c_splice_req_q;
  assign splice_req_cqid = c_splice_req_cqid_q;
  assign baddb_valid = c_baddb_valid_q;
  assign baddb = c_baddb_q;
  assign init_done = c_init_done_q || del_done;
  assign del_start_valid = c_del_start_q;
  assign del_start_func = c_op_q.func;
  assign slot_grant_valid = c_slot_grant_valid_q;
  assign slot_grant_tag = c_slot_grant_tag_q;

endmodule
