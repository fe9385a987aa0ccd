// Command tracker. Every message that touches a tag passes one two-stage
// pipeline that reads the entry in the first stage and writes it back in the
// second, forwarding the write to a read of the same tag in that cycle. A
// source enters only when every output FIFO it could push to has room, so
// the second stage never stalls. COMMAND, XFER_DONE and ABORT share one FIFO
// in pipeline order, so a reused tag's COMMAND never passes the old XFER_DONE
// and an ABORT never passes a COMMAND of its scope. Only the COMMAND of an
// express grant goes ahead of that FIFO, in a lane of its own, and its SQE
// arrives on a fetch stream of its own, so it never waits behind queued SQEs.
module bnv_track
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_TAG  = bnv_pkg::FULL_NUM_TAG
) (
    input logic clk,
    input logic rst_n,
    input logic fetch_track_sqe_valid,
    output logic fetch_track_sqe_ready,
    input sqe_msg_t fetch_track_sqe,
    input logic fetch_track_express_valid,
    output logic fetch_track_express_ready,
    input sqe_msg_t fetch_track_express,
    output logic be_cmd_valid,
    input logic be_cmd_ready,
    output be_cmd_t be_cmd,
    input logic be_rsp_valid,
    output logic be_rsp_ready,
    input be_rsp_t be_rsp,
    output logic track_qctx_cmd_valid,
    input logic track_qctx_cmd_ready,
    output qcmd_t track_qctx_cmd,
    input logic qctx_track_rsp_valid,
    output logic qctx_track_rsp_ready,
    input qcmd_rsp_t qctx_track_rsp,
    output logic track_dma_xfer_valid,
    input logic track_dma_xfer_ready,
    output xfer_req_t track_dma_xfer,
    output logic track_dma_abort_valid,
    output logic [TAG_W-1:0] track_dma_abort_tag,
    input logic dma_track_done_valid,
    output logic dma_track_done_ready,
    input xfer_done_t dma_track_done,
    output logic track_cpl_cqe_valid,
    input logic track_cpl_cqe_ready,
    output cqe_req_t track_cpl_cqe,
    input logic cpl_track_free_valid,
    input logic [TAG_W-1:0] cpl_track_free_tag,
    input logic [NUM_FUNC-1:0][CPL_ROOM_W-1:0] cpl_track_room,
    output logic track_arb_credit_valid,
    output credit_rel_t track_arb_credit,
    output logic track_arb_slot_valid,
    input logic track_arb_slot_ready,
    output slot_req_t track_arb_slot,
    input logic arb_track_slot_grant_valid,
    input logic [TAG_W-1:0] arb_track_slot_grant_tag,
    input logic life_track_abort_valid,
    input logic [FUNC_W-1:0] life_track_abort_func,
    output logic track_life_abort_done_valid,
    output logic [FUNC_W-1:0] track_life_abort_done_func,
    input logic qctx_track_sqabort_valid,
    input logic [QID_W-1:0] qctx_track_sqabort_sqid,
    output logic track_qctx_sqabort_done_valid,
    output logic track_fw_event_valid,
    input logic track_fw_event_ready,
    output fw_event_t track_fw_event,
    output logic [NUM_FUNC-1:0] track_fn_busy,
    output logic [NUM_FUNC-1:0] track_dma_fn_light,
    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,
    // Run state is not needed, since every reset also moves the generation
    /* verilator lint_off UNUSEDSIGNAL */
    input fn_state_e [NUM_FUNC-1:0] life_fn_state,
    input fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg,
    input glb_cfg_t fw_glb_cfg
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned TADDR_W = $clog2(NUM_TAG);
  localparam int unsigned STAMP_W = 17;
  localparam int unsigned COUNT_W = TADDR_W + 1;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned EXPRESS_DEPTH = 2;
  localparam int unsigned EXPRESS_CNT_W = $clog2(EXPRESS_DEPTH + 1);
  // A function has at most one event slot request outstanding, and its other event completions
  // wait on its own list, so the grant queue holds one grant per function.
  localparam int unsigned GRANT_DEPTH = NUM_FUNC;
  localparam int unsigned GRANT_CNT_W = $clog2(GRANT_DEPTH + 1);
  localparam int unsigned NUM_SRC = 8;

  typedef enum logic [2:0] {
    PH_ACTIVE = 3'd0,
    PH_QCTX   = 3'd1,
    PH_HELD   = 3'd2,
    PH_AER    = 3'd3,
    PH_AER_REQ = 3'd4,
    PH_CPL    = 3'd5,
    PH_CPL_WAIT = 3'd6
  } entry_phase_e;

  typedef enum logic [3:0] {
    SRC_GRANT = 4'd0,
    SRC_DONE  = 4'd1,
    SRC_RSP   = 4'd2,
    SRC_QRSP  = 4'd3,
    SRC_ALLOC = 4'd4,
    SRC_SWEEP = 4'd5,
    SRC_ABORT = 4'd6,
    SRC_LIST  = 4'd7,
    SRC_FREE  = 4'd8
  } src_e;

  // Per-tag state written by every event
  typedef struct packed {
    logic live;
    entry_phase_e phase;
    logic [1:0] xfer_out;
    logic aborted;
    logic abort_sent;
    logic timed_out;
    logic err_valid;
    logic [STATUS_W-1:0] err;
    logic [STATUS_W-1:0] held_status;
    logic [31:0] held_dw0;
    logic [31:0] held_dw1;
  } dyn_t;

  // Per-tag dispatch information written at allocation
  typedef struct packed {
    logic [FUNC_W-1:0] func;
    logic [GEN_W-1:0] gen;
    logic [QID_W-1:0] sqid;
    logic [HQID_W-1:0] host_sqid;
    logic [QID_W-1:0] cqid;
    logic [15:0] cid;
    logic is_aer;
    logic [STAMP_W-1:0] stamp;
    logic [ADDR_W-1:0] prp1;
    logic [ADDR_W-1:0] prp2;
  } info_t;



  // Free list
  logic init_done;
  logic free_head_valid;
  logic [TAG_W-1:0] free_head_tag;
  logic free_pop;
  logic free_push;
  logic [TADDR_W-1:0] fill_index_q;

  // Sources
  logic [NUM_SRC-1:0] src_req;
  logic [2:0] rr_last_q;
  src_e src_pick;
  logic src_any;
  logic free_now;
  logic e0_fire;
  src_e e0_src;
  logic [TAG_W-1:0] e0_tag;
  logic alloc_stale;
  logic grant_pop_valid;
  logic [TAG_W-1:0] grant_pop_tag;
  logic grant_pop;
  logic [GRANT_CNT_W-1:0] aer_pending_q;
  logic sweep_valid;
  logic sweep_urgent;
  logic [TAG_W-1:0] sweep_tag;
  logic sweep_lap_end;
  logic sweep_mark;
  logic list_valid;
  logic list_aer;
  logic [TAG_W-1:0] list_tag;
  logic [NUM_FUNC-1:0] list_cqe_room;
  logic [NUM_FUNC-1:0] list_aer_room;
  logic [NUM_FUNC-1:0] cqe_waiting;
  logic [NUM_FUNC-1:0] aer_waiting;
  logic [NUM_FUNC-1:0] aer_out_q;

  // Output queue room
  logic [QUEUE_CNT_W-1:0] beq_count;
  logic [EXPRESS_CNT_W-1:0] expq_count;
  logic [QUEUE_CNT_W-1:0] dmaq_count;
  logic [QUEUE_CNT_W-1:0] cqeq_count;
  logic [QUEUE_CNT_W-1:0] qcq_count;
  logic [QUEUE_CNT_W-1:0] slotq_count;
  logic be_ok;
  logic express_ok;
  logic alloc_from_express;
  logic alloc_valid;
  logic alloc_take;
  sqe_msg_t alloc_sqe;
  logic dma_ok;
  logic cqe_ok;
  logic qc_ok;
  logic slot_ok;
  logic aer_ok;
  logic rsp_ok;

  // Second stage
  logic e1_valid_q;
  src_e e1_src_q;
  logic [TAG_W-1:0] e1_tag_q;
  // The tag of each message travels in e1_tag_q
  /* verilator lint_off UNUSEDSIGNAL */
  be_rsp_t e1_rsp_q;
  xfer_done_t e1_done_q;
  qcmd_rsp_t e1_qrsp_q;
  /* verilator lint_on UNUSEDSIGNAL */
  sqe_msg_t e1_sqe_q;
  be_cmd_t e1_abort_q;
  logic e1_alloc_stale_q;
  logic e1_lap_end_q;
  logic e1_mark_q;
  logic e1_list_aer_q;
  logic e1_fwd_dyn_q;
  logic e1_fwd_info_q;
  dyn_t dyn_fwd_q;
  info_t info_fwd_q;
  dyn_t dyn_rd;
  info_t info_rd;
  dyn_t dyn_cur;
  info_t info_cur;
  dyn_t dyn_new;
  info_t info_new;
  // Only the completion fields are taken from this copy
  /* verilator lint_off UNUSEDSIGNAL */
  info_t info_use;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dyn_wr_en;
  logic info_wr_en;
  logic [$bits(info_t)+$bits(dyn_t)-1:0] entry_wr_mask;
  logic [$bits(info_t)+$bits(dyn_t)-1:0] entry_wr_data;
  logic [$bits(info_t)+$bits(dyn_t)-1:0] entry_rd_data;

  // Second stage decisions
  logic e1_stale;
  logic e1_fn_scope;
  logic e1_sq_scope;
  logic e1_in_scope;
  logic e1_scope_acked;
  logic e1_aborted;
  logic e1_orphan;
  logic e1_retire_ok;
  logic e1_timeout;
  logic [1:0] e1_xfer_left;
  logic alloc_admin;
  logic alloc_hw_admin;
  logic alloc_is_aer;
  logic alloc_sq_scope;
  logic [7:0] alloc_opcode;
  logic want_free;
  logic want_cqe;
  logic cqe_room;
  logic cqe_push;
  logic cqe_pop;
  logic [NUM_FUNC-1:0][QUEUE_CNT_W-1:0] cqe_queued_q;
  logic [STATUS_W-1:0] want_status;
  logic [31:0] want_dw0;
  logic [31:0] want_dw1;
  logic cmd_push;
  logic xd_push;
  logic [STATUS_W-1:0] xd_status;
  logic beq_push;
  logic beq_express;
  be_cmd_t beq_data;
  logic dmaq_push;
  logic qcq_push;
  logic slotq_push;
  logic slotq_reserve;
  logic evq_push;
  logic evq_push_ready;
  logic credit_en;
  logic [FUNC_W-1:0] credit_func;
  logic credit_admin;
  logic count_inc;
  logic count_dec;
  logic abort_pulse;
  logic ack_valid;
  logic lap_end;
  logic sq_mark;
  logic sq_mark_arm;
  logic fn_unclean;
  logic sq_unclean;
  logic aer_inc;
  logic aer_dec;
  logic aer_func_ok;
  logic cqe_go;
  logic list_append;
  logic list_append_aer;
  logic list_pop;
  logic list_stop;
  logic sweep_wr_en;

  xfer_req_t dmaq_data;
  cqe_req_t cqeq_data;
  qcmd_t qcq_data;
  slot_req_t slotq_data;
  fw_event_t evq_data;

  // Abort scopes
  logic abort_msg_valid;
  logic abort_msg_ready;
  be_cmd_t abort_msg;
  logic [NUM_FUNC-1:0] abort_fn_active;
  logic [NUM_FUNC-1:0] abort_fn_acked;
  logic abort_sq_active;
  logic abort_sq_acked;
  logic [QID_W-1:0] abort_sq_sqid;



  // Timeout clock
  logic [9:0] unit_div_q;
  logic [STAMP_W-1:0] unit_now_q;
  logic [NUM_FUNC-1:0][15:0] fn_cmd_timeout;

  // Per-function entry counts
  logic [NUM_FUNC-1:0][COUNT_W-1:0] fn_count_q;
  logic [NUM_FUNC-1:0][COUNT_W-1:0] fn_io_count_q;
  logic [NUM_FUNC-1:0] fn_light_q;
  logic io_inc;
  logic io_dec;

  // These FIFOs are pushed only against the room checked at entry
  /* verilator lint_off UNUSEDSIGNAL */
  logic beq_push_ready;
  logic dmaq_push_ready;
  logic cqeq_push_ready;
  logic qcq_push_ready;
  logic slotq_push_ready;
  logic grant_push_ready;
  logic [GRANT_CNT_W-1:0] grant_count;
  logic [1:0] evq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  bnv_track_free #(
      .NUM_TAG(NUM_TAG)
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .free_init_done(init_done),
      .free_head_valid(free_head_valid),
      .free_head_tag(free_head_tag),
      .free_pop(free_pop),
      .free_push(free_push),
      .free_push_tag(e1_tag_q)
  );

  // The entry arrays are cleared alongside the free list fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_index_q <= '0;
    end else if (!init_done) begin
      fill_index_q <= fill_index_q + 1'b1;
    end
  end

  // Timeout clock in units of timeout_unit cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_div_q <= '0;
      unit_now_q <= '0;
    end else if (unit_div_q + 1'b1 >= fw_glb_cfg.timeout_unit) begin
      unit_div_q <= '0;
      unit_now_q <= unit_now_q + 1'b1;
    end else begin
      unit_div_q <= unit_div_q + 1'b1;
    end
  end

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      fn_cmd_timeout[f] = fw_fn_cfg[f].cmd_timeout;
    end
  end

  // Room in the output FIFOs for one more push beyond the second stage
  assign be_ok = (32'(beq_count) + 2) <= QUEUE_DEPTH;
  assign express_ok = (32'(expq_count) + 2) <= EXPRESS_DEPTH;
  assign dma_ok = (32'(dmaq_count) + 2) <= QUEUE_DEPTH;
  assign cqe_ok = (32'(cqeq_count) + 2) <= QUEUE_DEPTH;
  assign qc_ok = (32'(qcq_count) + 2) <= QUEUE_DEPTH;
  assign slot_ok = (32'(slotq_count) + 2) <= QUEUE_DEPTH;
  // Exact, because only the second stage raises the count
  assign aer_ok = (32'(aer_pending_q) < GRANT_DEPTH);

  always_comb begin
    unique case (be_rsp.kind)
      BE_XFER: rsp_ok = dma_ok && be_ok;
      BE_COMPLETE: rsp_ok = cqe_ok && slot_ok;
      default: rsp_ok = 1'b1;
    endcase
  end

  // The express stream goes first whenever its lane has room
  assign alloc_from_express = fetch_track_express_valid && express_ok;
  assign alloc_sqe = alloc_from_express ? fetch_track_express : fetch_track_sqe;
  assign alloc_valid = alloc_from_express ||
      (fetch_track_sqe_valid && (fetch_track_sqe.express ? express_ok : be_ok));
  assign alloc_stale = alloc_sqe.gen != life_fn_gen[alloc_sqe.func];

  // Source requests
  always_comb begin
    src_req = '0;
    src_req[3'(SRC_GRANT)] = grant_pop_valid && cqe_ok;
    src_req[3'(SRC_DONE)] = dma_track_done_valid && be_ok && cqe_ok;
    src_req[3'(SRC_RSP)] = be_rsp_valid && rsp_ok;
    src_req[3'(SRC_QRSP)] = qctx_track_rsp_valid && cqe_ok;
    // A stale SQE also waits for a free tag, which its reserved credit guarantees. Leaving the
    // generation compare out of the request keeps it off the path to the ready outputs.
    src_req[3'(SRC_ALLOC)] = alloc_valid && free_head_valid && qc_ok && slot_ok && cqe_ok;
    src_req[3'(SRC_SWEEP)] = sweep_valid && cqe_ok && slot_ok;
    src_req[3'(SRC_ABORT)] = abort_msg_valid && be_ok;
    src_req[3'(SRC_LIST)] = list_valid && cqe_ok && slot_ok;
    if (!init_done) begin
      src_req = '0;
    end
  end

  // Frees arrive as pulses and always win, every other source takes turns
  always_comb begin
    logic [3:0] index;
    src_pick = SRC_GRANT;
    src_any  = 1'b0;
    for (int offset = NUM_SRC; offset >= 1; offset--) begin
      index = {1'b0, rr_last_q} + 4'(offset);
      if (index >= 4'(NUM_SRC)) begin
        index = index - 4'(NUM_SRC);
      end
      if (src_req[index[2:0]]) begin
        src_pick = src_e'({1'b0, index[2:0]});
        src_any  = 1'b1;
      end
    end
    // A sweep visit that lost a turn wins the next one, so a lap has a bound under any load
    if (sweep_urgent && src_req[3'(SRC_SWEEP)]) begin
      src_pick = SRC_SWEEP;
      src_any  = 1'b1;
    end
  end

  assign free_now = cpl_track_free_valid;
  assign e0_fire  = free_now || src_any;
  assign e0_src   = free_now ? SRC_FREE : src_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_last_q <= '0;
    end else if (!free_now && src_any) begin
      rr_last_q <= src_pick[2:0];
    end
  end

  // Handshakes of the chosen source
  assign grant_pop = !free_now && src_any && (src_pick == SRC_GRANT);
  assign dma_track_done_ready = !free_now && src_any && (src_pick == SRC_DONE);
  assign be_rsp_ready = !free_now && src_any && (src_pick == SRC_RSP);
  assign qctx_track_rsp_ready = !free_now && src_any && (src_pick == SRC_QRSP);
  assign alloc_take = !free_now && src_any && (src_pick == SRC_ALLOC);
  assign fetch_track_sqe_ready = alloc_take && !alloc_from_express;
  assign fetch_track_express_ready = alloc_take && alloc_from_express;
  assign free_pop = alloc_take && !alloc_stale;
  assign abort_msg_ready = !free_now && src_any && (src_pick == SRC_ABORT);

  always_comb begin
    unique case (e0_src)
      SRC_GRANT: e0_tag = grant_pop_tag;
      SRC_DONE:  e0_tag = dma_track_done.tag;
      SRC_RSP:   e0_tag = be_rsp.tag;
      SRC_QRSP:  e0_tag = qctx_track_rsp.tag;
      SRC_ALLOC: e0_tag = free_head_tag;
      SRC_SWEEP: e0_tag = sweep_tag;
      SRC_LIST:  e0_tag = list_tag;
      SRC_FREE:  e0_tag = cpl_track_free_tag;
      default:   e0_tag = '0;
    endcase
  end

  // Entry state and information share one word per tag. An allocation writes both, and every
  // other write only the state, so the mask is taken from the source alone and never waits for
  // the late state decision.
  assign entry_wr_mask = {{$bits(info_t) {info_wr_en}}, {$bits(dyn_t) {1'b1}}};
  assign entry_wr_data = {info_new, init_done ? dyn_new : dyn_t'('0)};
  assign {info_rd, dyn_rd} = entry_rd_data;

  bnv_ram_1r1w_mask #(
      .DEPTH(NUM_TAG),
      .WIDTH($bits(info_t) + $bits(dyn_t))
  ) u_entry_ram (
      .clk(clk),
      .rd_en(e0_fire),
      .rd_addr(e0_tag[TADDR_W-1:0]),
      .rd_data(entry_rd_data),
      .wr_en(dyn_wr_en || !init_done),
      .wr_addr(init_done ? e1_tag_q[TADDR_W-1:0] : fill_index_q),
      .wr_mask(entry_wr_mask),
      .wr_data(entry_wr_data)
  );

  // First to second stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid_q <= 1'b0;
      e1_src_q <= SRC_GRANT;
      e1_tag_q <= '0;
      e1_fwd_dyn_q <= 1'b0;
      e1_fwd_info_q <= 1'b0;
    end else begin
      e1_valid_q <= e0_fire;
      if (e0_fire) begin
        e1_src_q <= e0_src;
        e1_tag_q <= e0_tag;
        e1_fwd_dyn_q <= dyn_wr_en && (e1_tag_q == e0_tag);
        e1_fwd_info_q <= info_wr_en && (e1_tag_q == e0_tag);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (e0_fire) begin
      dyn_fwd_q <= dyn_new;
      info_fwd_q <= info_new;
      e1_rsp_q <= be_rsp;
      e1_done_q <= dma_track_done;
      e1_qrsp_q <= qctx_track_rsp;
      e1_sqe_q <= alloc_sqe;
      e1_abort_q <= abort_msg;
      e1_alloc_stale_q <= alloc_stale;
      e1_lap_end_q <= sweep_lap_end;
      e1_mark_q <= sweep_mark;
      e1_list_aer_q <= list_aer;
    end
  end

  assign dyn_cur = e1_fwd_dyn_q ? dyn_fwd_q : dyn_rd;
  assign info_cur = e1_fwd_info_q ? info_fwd_q : info_rd;

  // Entry scope and age
  assign e1_stale = info_cur.gen != life_fn_gen[info_cur.func];
  assign e1_fn_scope = abort_fn_active[info_cur.func];
  assign e1_sq_scope = abort_sq_active && (info_cur.sqid == abort_sq_sqid);
  assign e1_in_scope = e1_fn_scope || e1_sq_scope;
  assign e1_scope_acked = e1_fn_scope ? abort_fn_acked[info_cur.func] : abort_sq_acked;
  assign e1_aborted = dyn_cur.aborted || e1_in_scope || e1_stale;
  // A stale entry outside any pending scope is freed once no transfer is left
  assign e1_orphan = e1_stale && !e1_in_scope;
  assign e1_retire_ok = (e1_in_scope && e1_scope_acked) || e1_orphan;
  assign e1_timeout = !dyn_cur.timed_out && !info_cur.is_aer &&
      (fn_cmd_timeout[info_cur.func] != '0) &&
      ((unit_now_q - info_cur.stamp) > STAMP_W'(fn_cmd_timeout[info_cur.func]));
  assign e1_xfer_left = dyn_cur.xfer_out - 1'b1;

  // New entry
  assign alloc_opcode = e1_sqe_q.sqe[7:0];
  assign alloc_admin = (e1_sqe_q.sqid < QID_W'(NUM_FUNC));
  assign alloc_hw_admin = alloc_admin && ((alloc_opcode == OPC_DELETE_SQ) ||
      (alloc_opcode == OPC_CREATE_SQ) || (alloc_opcode == OPC_DELETE_CQ) ||
      (alloc_opcode == OPC_CREATE_CQ));
  assign alloc_is_aer = alloc_admin && (alloc_opcode == OPC_ASYNC_EVENT);
  assign alloc_sq_scope = abort_sq_active && (e1_sqe_q.sqid == abort_sq_sqid);

  always_comb begin
    info_new.func = e1_sqe_q.func;
    info_new.gen = e1_sqe_q.gen;
    info_new.sqid = e1_sqe_q.sqid;
    info_new.host_sqid = e1_sqe_q.host_sqid;
    info_new.cqid = e1_sqe_q.cqid;
    info_new.cid = e1_sqe_q.sqe[31:16];
    info_new.is_aer = alloc_is_aer;
    info_new.stamp = unit_now_q;
    info_new.prp1 = e1_sqe_q.sqe[24*8+:ADDR_W];
    info_new.prp2 = e1_sqe_q.sqe[32*8+:ADDR_W];
  end

  assign info_use = (e1_src_q == SRC_ALLOC) ? info_new : info_cur;

  // Second stage actions
  always_comb begin
    dyn_new = dyn_cur;
    dyn_wr_en = 1'b0;
    info_wr_en = 1'b0;
    want_free = 1'b0;
    want_cqe = 1'b0;
    want_status = ST_SUCCESS;
    want_dw0 = '0;
    want_dw1 = '0;
    cmd_push = 1'b0;
    xd_push = 1'b0;
    xd_status = ST_ABORT_REQUESTED;
    dmaq_push = 1'b0;
    qcq_push = 1'b0;
    slotq_push = 1'b0;
    slotq_reserve = 1'b0;
    evq_push = 1'b0;
    credit_en = 1'b0;
    credit_func = info_cur.func;
    credit_admin = (info_cur.sqid < QID_W'(NUM_FUNC));
    count_inc = 1'b0;
    abort_pulse = 1'b0;
    ack_valid = 1'b0;
    lap_end = 1'b0;
    sq_mark = 1'b0;
    fn_unclean = 1'b0;
    sq_unclean = 1'b0;
    aer_inc = 1'b0;
    aer_dec = 1'b0;
    list_append = 1'b0;
    list_append_aer = 1'b0;
    list_pop = 1'b0;
    list_stop = 1'b0;

    if (e1_valid_q) begin
      unique case (e1_src_q)
        SRC_ALLOC: begin
          if (e1_alloc_stale_q) begin
            credit_en = 1'b1;
            credit_func = e1_sqe_q.func;
            credit_admin = (e1_sqe_q.sqid < QID_W'(NUM_FUNC));
          end else begin
            info_wr_en = 1'b1;
            dyn_wr_en = 1'b1;
            dyn_new = '0;
            dyn_new.live = 1'b1;
            count_inc = 1'b1;
            if (alloc_sq_scope) begin
              // The SQ is being deleted, so the command is never dispatched
              want_cqe = 1'b1;
              want_status = ST_ABORT_SQ_DELETION;
            end else if (alloc_hw_admin) begin
              qcq_push = 1'b1;
              dyn_new.phase = PH_QCTX;
            end else begin
              cmd_push = 1'b1;
              dyn_new.phase = PH_ACTIVE;
              if (alloc_is_aer) begin
                slotq_push = 1'b1;
                slotq_reserve = 1'b0;
              end
            end
          end
        end

        SRC_RSP: begin
          unique case (e1_rsp_q.kind)
            BE_XFER: begin
              if (dyn_cur.live && (dyn_cur.phase == PH_ACTIVE) && !e1_aborted &&
                  (dyn_cur.xfer_out != 2'b11)) begin
                dyn_wr_en = 1'b1;
                dyn_new.xfer_out = dyn_cur.xfer_out + 1'b1;
                dmaq_push = 1'b1;
              end else begin
                xd_push = 1'b1;
              end
            end
            BE_COMPLETE: begin
              if (dyn_cur.live && (dyn_cur.phase == PH_ACTIVE)) begin
                dyn_wr_en = 1'b1;
                if (e1_aborted) begin
                  dyn_new.aborted = 1'b1;
                  want_free = e1_orphan && (dyn_cur.xfer_out == '0);
                end else if (info_cur.is_aer) begin
                  dyn_new.held_status = e1_rsp_q.status;
                  dyn_new.held_dw0 = e1_rsp_q.dw0;
                  dyn_new.held_dw1 = e1_rsp_q.dw1;
                  if (aer_func_ok && !aer_waiting[info_cur.func]) begin
                    dyn_new.phase = PH_AER;
                    slotq_push = 1'b1;
                    slotq_reserve = 1'b1;
                    aer_inc = 1'b1;
                  end else begin
                    dyn_new.phase = PH_AER_REQ;
                    list_append = 1'b1;
                    list_append_aer = 1'b1;
                  end
                end else if (dyn_cur.xfer_out == '0) begin
                  want_cqe = 1'b1;
                  want_status = dyn_cur.err_valid ? dyn_cur.err : e1_rsp_q.status;
                  want_dw0 = e1_rsp_q.dw0;
                  want_dw1 = e1_rsp_q.dw1;
                end else begin
                  dyn_new.phase = PH_HELD;
                  dyn_new.held_status = e1_rsp_q.status;
                  dyn_new.held_dw0 = e1_rsp_q.dw0;
                  dyn_new.held_dw1 = e1_rsp_q.dw1;
                end
              end
            end
            default: begin
              ack_valid = 1'b1;
            end
          endcase
        end

        SRC_DONE: begin
          xd_push   = 1'b1;
          xd_status = e1_done_q.status;
          if (dyn_cur.live && (dyn_cur.xfer_out != '0)) begin
            dyn_wr_en = 1'b1;
            dyn_new.xfer_out = e1_xfer_left;
            if ((e1_done_q.status != ST_SUCCESS) && !dyn_cur.err_valid) begin
              dyn_new.err_valid = 1'b1;
              dyn_new.err = e1_done_q.status;
            end
            if (e1_xfer_left == '0) begin
              if (e1_aborted) begin
                if (e1_retire_ok) begin
                  want_free = e1_fn_scope || e1_stale;
                  want_cqe = !(e1_fn_scope || e1_stale);
                  want_status = ST_ABORT_SQ_DELETION;
                end
              end else if (dyn_cur.phase == PH_HELD) begin
                want_cqe = 1'b1;
                want_status = dyn_new.err_valid ? dyn_new.err : dyn_cur.held_status;
                want_dw0 = dyn_cur.held_dw0;
                want_dw1 = dyn_cur.held_dw1;
              end
            end
          end
        end

        SRC_QRSP: begin
          if (dyn_cur.live && (dyn_cur.phase == PH_QCTX)) begin
            dyn_wr_en = 1'b1;
            want_free = e1_stale || e1_fn_scope;
            want_cqe = !(e1_stale || e1_fn_scope);
            want_status = e1_qrsp_q.status;
            want_dw0 = e1_qrsp_q.dw0;
          end
        end

        SRC_GRANT: begin
          aer_dec = 1'b1;
          if (dyn_cur.live && (dyn_cur.phase == PH_AER)) begin
            dyn_wr_en = 1'b1;
            want_free = e1_stale || e1_fn_scope;
            want_cqe = !(e1_stale || e1_fn_scope);
            want_status = dyn_cur.held_status;
            want_dw0 = dyn_cur.held_dw0;
            want_dw1 = dyn_cur.held_dw1;
          end
        end

        SRC_LIST: begin
          if (e1_stale || e1_fn_scope) begin
            dyn_wr_en = 1'b1;
            want_free = 1'b1;
            list_pop  = 1'b1;
          end else if (e1_list_aer_q) begin
            if (aer_func_ok) begin
              dyn_wr_en = 1'b1;
              dyn_new.phase = PH_AER;
              slotq_push = 1'b1;
              slotq_reserve = 1'b1;
              aer_inc = 1'b1;
              list_pop = 1'b1;
            end else begin
              list_stop = 1'b1;
            end
          end else if (cqe_room) begin
            dyn_wr_en = 1'b1;
            want_cqe = 1'b1;
            want_status = dyn_cur.held_status;
            want_dw0 = dyn_cur.held_dw0;
            want_dw1 = dyn_cur.held_dw1;
            list_pop = 1'b1;
          end else begin
            list_stop = 1'b1;
          end
        end

        SRC_SWEEP: begin
          lap_end = e1_lap_end_q;
          sq_mark = e1_mark_q;
          // The SQ deletion completes only after a waiting CQE of the SQ is posted
          if (dyn_cur.live && (dyn_cur.phase == PH_CPL_WAIT)) begin
            sq_unclean = e1_sq_scope && e1_scope_acked;
          end
          if (dyn_cur.live && ((dyn_cur.phase == PH_ACTIVE) || (dyn_cur.phase == PH_HELD))) begin
            dyn_wr_en = 1'b1;
            if (e1_in_scope) begin
              dyn_new.aborted = 1'b1;
              if (dyn_cur.xfer_out != '0) begin
                if (!dyn_cur.abort_sent) begin
                  abort_pulse = 1'b1;
                  dyn_new.abort_sent = 1'b1;
                end
                fn_unclean = e1_scope_acked && e1_fn_scope;
                sq_unclean = e1_scope_acked && !e1_fn_scope;
              end else if (e1_scope_acked) begin
                want_free = e1_fn_scope || e1_stale;
                want_cqe = !(e1_fn_scope || e1_stale);
                want_status = ST_ABORT_SQ_DELETION;
              end
            end else if (e1_orphan) begin
              want_free = (dyn_cur.xfer_out == '0);
            end else if (e1_timeout && evq_push_ready) begin
              // A full event queue leaves the mark for the next lap
              dyn_new.timed_out = 1'b1;
              evq_push = 1'b1;
            end
          end
        end

        SRC_ABORT: begin
        end

        default: begin
          if (dyn_cur.live && (dyn_cur.phase == PH_CPL)) begin
            dyn_wr_en = 1'b1;
            want_free = 1'b1;
          end
        end
      endcase
    end

    // A CQE that the completion engine has no room for waits on its function's list, so the
    // shared CQE FIFO never holds one function's CQE in front of another's. While the list is
    // not empty, new CQEs of the function join its tail to keep their order.
    if (want_cqe) begin
      if (cqe_go) begin
        dyn_new.phase = PH_CPL;
      end else begin
        dyn_new.phase = PH_CPL_WAIT;
        dyn_new.held_status = want_status;
        dyn_new.held_dw0 = want_dw0;
        dyn_new.held_dw1 = want_dw1;
        list_append = 1'b1;
        sq_unclean = sq_unclean || ((e1_src_q == SRC_ALLOC) ? alloc_sq_scope : e1_sq_scope);
      end
    end
    if (want_free) begin
      dyn_new.live = 1'b0;
      credit_en = 1'b1;
    end
  end

  assign free_push = want_free;

  // The completion engine counts a CQE once it takes it, so the CQEs of the function still in
  // the FIFO come off its room
  assign cqe_pop   = track_cpl_cqe_valid && track_cpl_cqe_ready;
  assign cqe_room  = 32'(cqe_queued_q[info_use.func]) < 32'(cpl_track_room[info_use.func]);
  assign cqe_go    = cqe_room && ((e1_src_q == SRC_LIST) || !cqe_waiting[info_use.func]);
  assign cqe_push  = want_cqe && cqe_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cqe_queued_q <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        cqe_queued_q[f] <= cqe_queued_q[f] +
            QUEUE_CNT_W'(cqe_push && (info_use.func == FUNC_W'(f))) -
            QUEUE_CNT_W'(cqe_pop && (track_cpl_cqe.func == FUNC_W'(f)));
      end
    end
  end

  assign count_dec = want_free;

  // Output payloads
  assign beq_push = cmd_push || xd_push || (e1_valid_q && (e1_src_q == SRC_ABORT));
  assign beq_express = cmd_push && e1_sqe_q.express;

  always_comb begin
    beq_data = '0;
    beq_data.tag = e1_tag_q;
    if (cmd_push) begin
      beq_data.kind = BE_COMMAND;
      beq_data.func = e1_sqe_q.func;
      beq_data.sqid = e1_sqe_q.host_sqid;
      beq_data.sqe  = e1_sqe_q.sqe;
    end else if (xd_push) begin
      beq_data.kind   = BE_XFER_DONE;
      beq_data.func   = info_cur.func;
      beq_data.status = xd_status;
    end else begin
      beq_data = e1_abort_q;
    end

    dmaq_data.tag = e1_tag_q;
    dmaq_data.func = info_cur.func;
    dmaq_data.gen = info_cur.gen;
    dmaq_data.to_ctrl = e1_rsp_q.to_ctrl;
    dmaq_data.offset = e1_rsp_q.offset;
    dmaq_data.length = e1_rsp_q.length;
    dmaq_data.total = e1_rsp_q.total;
    dmaq_data.buf_addr = e1_rsp_q.buf_addr;
    dmaq_data.prp1 = info_cur.prp1;
    dmaq_data.prp2 = info_cur.prp2;

    cqeq_data.tag = e1_tag_q;
    cqeq_data.func = info_use.func;
    cqeq_data.gen = info_use.gen;
    cqeq_data.cqid = info_use.cqid;
    cqeq_data.sqid = info_use.sqid;
    cqeq_data.host_sqid = info_use.host_sqid;
    cqeq_data.cid = info_use.cid;
    cqeq_data.status = want_status;
    cqeq_data.dw0 = want_dw0;
    cqeq_data.dw1 = want_dw1;

    qcq_data.tag = e1_tag_q;
    qcq_data.func = e1_sqe_q.func;
    qcq_data.gen = e1_sqe_q.gen;
    qcq_data.sqe = e1_sqe_q.sqe;

    slotq_data.reserve = slotq_reserve;
    slotq_data.cqid = info_use.cqid;
    slotq_data.tag = e1_tag_q;

    evq_data.code = EV_TIMEOUT;
    evq_data.func = info_cur.func;
    evq_data.info = 32'(e1_tag_q);
  end

  // Output FIFOs
  bnv_track_dispatch #(
      .DEPTH(QUEUE_DEPTH),
      .EXPRESS_DEPTH(EXPRESS_DEPTH)
  ) u_beq (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(beq_push),
      .push_express(beq_express),
      .push_ready(beq_push_ready),
      .push_data(beq_data),
      .queue_count(beq_count),
      .express_count(expq_count),
      .be_cmd_valid(be_cmd_valid),
      .be_cmd_ready(be_cmd_ready),
      .be_cmd(be_cmd)
  );

  bnv_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(xfer_req_t))
  ) u_dmaq (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(dmaq_push),
      .push_ready(dmaq_push_ready),
      .push_data(dmaq_data),
      .pop_valid(track_dma_xfer_valid),
      .pop_ready(track_dma_xfer_ready),
      .pop_data(track_dma_xfer),
      .count(dmaq_count)
  );

  bnv_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(cqe_req_t))
  ) u_cqeq (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(cqe_push),
      .push_ready(cqeq_push_ready),
      .push_data(cqeq_data),
      .pop_valid(track_cpl_cqe_valid),
      .pop_ready(track_cpl_cqe_ready),
      .pop_data(track_cpl_cqe),
      .count(cqeq_count)
  );

  bnv_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(qcmd_t))
  ) u_qcq (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(qcq_push),
      .push_ready(qcq_push_ready),
      .push_data(qcq_data),
      .pop_valid(track_qctx_cmd_valid),
      .pop_ready(track_qctx_cmd_ready),
      .pop_data(track_qctx_cmd),
      .count(qcq_count)
  );

  bnv_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(slot_req_t))
  ) u_slotq (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(slotq_push),
      .push_ready(slotq_push_ready),
      .push_data(slotq_data),
      .pop_valid(track_arb_slot_valid),
      .pop_ready(track_arb_slot_ready),
      .pop_data(track_arb_slot),
      .count(slotq_count)
  );

  bnv_fifo #(
      .DEPTH(2),
      .WIDTH($bits(fw_event_t))
  ) u_evq (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(evq_push),
      .push_ready(evq_push_ready),
      .push_data(evq_data),
      .pop_valid(track_fw_event_valid),
      .pop_ready(track_fw_event_ready),
      .pop_data(track_fw_event),
      .count(evq_count)
  );

  // Slot grants for held event requests, at most GRANT_DEPTH outstanding
  bnv_fifo #(
      .DEPTH(GRANT_DEPTH),
      .WIDTH(TAG_W)
  ) u_grantq (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(arb_track_slot_grant_valid),
      .push_ready(grant_push_ready),
      .push_data(arb_track_slot_grant_tag),
      .pop_valid(grant_pop_valid),
      .pop_ready(grant_pop),
      .pop_data(grant_pop_tag),
      .count(grant_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aer_pending_q <= '0;
    end else if (aer_inc != aer_dec) begin
      aer_pending_q <= aer_inc ? aer_pending_q + 1'b1 : aer_pending_q - 1'b1;
    end
  end

  // One slot request per function at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aer_out_q <= '0;
    end else if (aer_inc || aer_dec) begin
      aer_out_q[info_cur.func] <= aer_inc;
    end
  end

  assign aer_func_ok = aer_ok && !aer_out_q[info_cur.func];

  // Wait lists
  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      list_cqe_room[f] = 32'(cqe_queued_q[f]) < 32'(cpl_track_room[f]);
      list_aer_room[f] = aer_ok && !aer_out_q[f];
    end
  end

  bnv_track_list #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAG (NUM_TAG)
  ) u_list (
      .clk(clk),
      .rst_n(rst_n),
      .list_append(list_append),
      .list_append_aer(list_append_aer),
      .list_append_func(info_use.func),
      .list_append_tag(e1_tag_q),
      .list_pop(list_pop),
      .cqe_room(list_cqe_room),
      .aer_room(list_aer_room),
      .flush_valid(life_track_abort_valid),
      .flush_func(life_track_abort_func),
      .flush_stop(list_stop),
      .list_valid(list_valid),
      .list_ready(!free_now && src_any && (src_pick == SRC_LIST)),
      .list_aer(list_aer),
      .list_tag(list_tag),
      .cqe_waiting(cqe_waiting),
      .aer_waiting(aer_waiting)
  );

  bnv_track_abort #(
      .NUM_FUNC(NUM_FUNC)
  ) u_abort (
      .clk(clk),
      .rst_n(rst_n),
      .life_track_abort_valid(life_track_abort_valid),
      .life_track_abort_func(life_track_abort_func),
      .qctx_track_sqabort_valid(qctx_track_sqabort_valid),
      .qctx_track_sqabort_sqid(qctx_track_sqabort_sqid),
      .abort_msg_valid(abort_msg_valid),
      .abort_msg_ready(abort_msg_ready),
      .abort_msg(abort_msg),
      .abort_fn_active(abort_fn_active),
      .abort_fn_acked(abort_fn_acked),
      .abort_sq_active(abort_sq_active),
      .abort_sq_acked(abort_sq_acked),
      .abort_sq_sqid(abort_sq_sqid),
      .abort_ack_valid(ack_valid),
      .abort_ack_seq(e1_rsp_q.seq),
      .abort_lap_end(lap_end),
      .abort_sq_mark(sq_mark),
      .abort_sq_mark_arm(sq_mark_arm),
      .abort_fn_unclean_valid(fn_unclean),
      .abort_fn_unclean_func(info_cur.func),
      .abort_sq_unclean(sq_unclean),
      .track_life_abort_done_valid(track_life_abort_done_valid),
      .track_life_abort_done_func(track_life_abort_done_func),
      .track_qctx_sqabort_done_valid(track_qctx_sqabort_done_valid),
      .fw_fn_cfg(fw_fn_cfg)
  );

  // The sweep copy is written at allocation
  assign sweep_wr_en = !init_done || info_wr_en;

  bnv_track_sweep #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAG (NUM_TAG),
      .STAMP_W (STAMP_W)
  ) u_sweep (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_wr_en(sweep_wr_en),
      .sweep_wr_tag(init_done ? e1_tag_q : TAG_W'(fill_index_q)),
      .sweep_wr_func(init_done ? info_use.func : '0),
      .sweep_wr_sqid(init_done ? info_use.sqid : '0),
      .sweep_wr_stamp(init_done ? info_use.stamp : '0),
      .sweep_run(init_done),
      .abort_fn_active(abort_fn_active),
      .abort_sq_active(abort_sq_active),
      .abort_sq_sqid(abort_sq_sqid),
      .fn_cmd_timeout(fn_cmd_timeout),
      .unit_now(unit_now_q),
      .sweep_valid(sweep_valid),
      .sweep_urgent(sweep_urgent),
      .sweep_ready(!free_now && src_any && (src_pick == SRC_SWEEP)),
      .sweep_tag(sweep_tag),
      .sweep_lap_end(sweep_lap_end),
      .sweep_mark_arm(sq_mark_arm),
      .sweep_mark(sweep_mark)
  );

  // Pulses to the arbiter and the DMA engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_arb_credit_valid <= 1'b0;
      track_arb_credit <= '0;
      track_dma_abort_valid <= 1'b0;
      track_dma_abort_tag <= '0;
    end else begin
      track_arb_credit_valid <= credit_en;
      if (credit_en) begin
        track_arb_credit.func  <= credit_func;
        track_arb_credit.admin <= credit_admin;
        track_arb_credit.count <= GRANT_W'(1);
      end
      track_dma_abort_valid <= abort_pulse;
      if (abort_pulse) begin
        track_dma_abort_tag <= e1_tag_q;
      end
    end
  end

  // Entries held per function
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_count_q <= '0;
    end else if (count_inc) begin
      fn_count_q[e1_sqe_q.func] <= fn_count_q[e1_sqe_q.func] + 1'b1;
    end else if (count_dec) begin
      fn_count_q[info_cur.func] <= fn_count_q[info_cur.func] - 1'b1;
    end
  end

  // I/O entries per function and the light flags, at most one I/O entry. Admin commands are left
  // out because a guest keeps an Asynchronous Event Request outstanding for good.
  assign io_inc = count_inc && !alloc_admin;
  assign io_dec = count_dec && (info_cur.sqid >= QID_W'(NUM_FUNC));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_io_count_q <= '0;
      fn_light_q <= '1;
    end else if (io_inc) begin
      fn_io_count_q[e1_sqe_q.func] <= fn_io_count_q[e1_sqe_q.func] + 1'b1;
      fn_light_q[e1_sqe_q.func] <= (fn_io_count_q[e1_sqe_q.func] == '0);
    end else if (io_dec) begin
      fn_io_count_q[info_cur.func] <= fn_io_count_q[info_cur.func] - 1'b1;
      fn_light_q[info_cur.func] <= (fn_io_count_q[info_cur.func] <= COUNT_W'(2));
    end
  end

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      track_fn_busy[f] = (fn_count_q[f] != '0);
    end
  end

  assign track_dma_fn_light = fn_light_q;

endmodule
