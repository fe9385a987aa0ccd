// Completion and interrupt engine.
// A completion reads its CQ context and the CQ tail and phase, takes SQHD from the fetch engine
// and is built into a CQE two stages later, with the new tail written back and forwarded to the
// next completion of the same CQ. The CQE then waits on a ring of its own function, and a pop
// stage sends ring heads in turn. Each function has one CQ page translation in flight at a time,
// which later CQEs on the same page share, so a function that waits on a translation, or has bus
// mastering off, holds nothing but its own ring.
module bnv_cpl
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_POOL = bnv_pkg::FULL_NUM_POOL,
    parameter int unsigned NUM_TAG  = bnv_pkg::FULL_NUM_TAG
) (
    input logic clk,
    input logic rst_n,
    input logic track_cpl_cqe_valid,
    output logic track_cpl_cqe_ready,
    input cqe_req_t track_cpl_cqe,
    output logic cpl_track_free_valid,
    output logic [TAG_W-1:0] cpl_track_free_tag,
    output logic [NUM_FUNC-1:0][CPL_ROOM_W-1:0] cpl_track_room,
    input logic qctx_init_valid,
    input q_init_t qctx_init,
    output logic cpl_qctx_init_done,
    output logic cpl_fetch_sqhd_valid,
    output logic [QID_W-1:0] cpl_fetch_sqhd_qid,
    input logic [QPTR_W-1:0] fetch_cpl_sqhd,
    output logic cpl_atc_req_valid,
    input logic cpl_atc_req_ready,
    output atc_req_t cpl_atc_req,
    input logic atc_cpl_rsp_valid,
    input atc_rsp_t atc_cpl_rsp,
    output logic cpl_atc_rel_valid,
    output epoch_rel_t cpl_atc_rel,
    output logic cpl_tx_valid,
    input logic cpl_tx_ready,
    output tx_hdr_t cpl_tx_hdr,
    output logic [TLP_W-1:0] cpl_tx_data,
    output logic cpl_tx_last,
    output logic cpl_tx_null,
    input logic regs_cpl_msix_valid,
    input mmio_req_t regs_cpl_msix,
    output logic cpl_regs_msix_rdata_valid,
    output logic [63:0] cpl_regs_msix_rdata,
    input logic life_cpl_clear_valid,
    input logic [FUNC_W-1:0] life_cpl_clear_func,
    input logic life_cpl_clear_msix,
    output logic cpl_life_fatal_valid,
    output logic [FUNC_W-1:0] cpl_life_fatal_func,
    output logic [NUM_FUNC-1:0] cpl_fn_busy,
    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,
    input fn_state_e [NUM_FUNC-1:0] life_fn_state,
    input logic [NUM_FUNC-1:0] fn_bme,
    input logic [NUM_FUNC-1:0] fn_ats_en,
    input logic [NUM_FUNC-1:0] fn_msix_en,
    input logic [NUM_FUNC-1:0] fn_msix_mask,
    // Only the coalescing settings are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NUM_QUEUE = NUM_FUNC + NUM_POOL;
  localparam int unsigned QIDX_W = $clog2(NUM_QUEUE);
  localparam int unsigned FIDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned RING_DEPTH = 8;
  localparam int unsigned RING_W = $clog2(RING_DEPTH);
  localparam int unsigned NUM_ENTRY = NUM_FUNC * RING_DEPTH;
  localparam int unsigned ENTRY_IDX_W = $clog2(NUM_ENTRY);
  localparam int unsigned FN_CNT_W = RING_W + 1;
  localparam int unsigned ROOM_MAX = (1 << CPL_ROOM_W) - 1;
  localparam int unsigned CQE_W = 128;
  localparam int unsigned BASE_W = ADDR_W - 12;
  localparam int unsigned ROW_W = 8;
  // A shared translation is given up after this many CQEs, which bounds how long an
  // invalidation of the CQ page waits for us
  localparam int unsigned WIN_USES = 32;
  localparam int unsigned USES_W = $clog2(WIN_USES + 1);
  localparam int unsigned IDLE_W = 4;

  typedef struct packed {
    logic valid;
    logic [BASE_W-1:0] base_page;
    logic [QPTR_W-1:0] size;
    logic [VEC_W-1:0] vector;
    logic ien;
    logic [FUNC_W-1:0] func;
  } cq_ctx_t;

  typedef struct packed {
    logic [QPTR_W-1:0] tail;
    logic phase;
  } cq_ptr_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [GEN_W-1:0] gen;
    logic [VEC_W-1:0] vector;
    logic ien;
    logic admin;
    logic direct;
    logic [BASE_W-1:0] page;
    logic [ROW_W-1:0] row;
    logic [CQE_W-1:0] cqe;
  } entry_t;

  typedef struct packed {
    logic is_cqe;
    logic is_null;
    tx_hdr_t hdr;
    logic [CQE_W-1:0] data;
    logic [TAG_W-1:0] tag;
    logic ien;
    logic admin;
    logic [GEN_W-1:0] gen;
    logic [VEC_W-1:0] vector;
  } tx_out_t;

  function automatic logic [ENTRY_IDX_W-1:0] entry_index(input logic [FIDX_W-1:0] func,
                                                         input logic [RING_W-1:0] ptr);
    return ENTRY_IDX_W'(32'(func) * RING_DEPTH + 32'(ptr));
  endfunction

  logic run_q;
  logic [NUM_FUNC-1:0] bme_q;

  // Init capture
  logic init_pend_q;
  q_init_t init_q;

  // Stage s0
  logic s0_take_cqe;
  logic s0_take_init;
  logic [QIDX_W-1:0] s0_rd_qid;
  logic [NUM_FUNC-1:0][FN_CNT_W-1:0] fn_used_q;

  // Stage s1
  logic s1_cqe_valid_q;
  logic s1_init_valid_q;
  cqe_req_t s1_cqe_q;
  // Init events carry SQ fields this unit does not keep
  /* verilator lint_off UNUSEDSIGNAL */
  q_init_t s1_init_q;
  /* verilator lint_on UNUSEDSIGNAL */
  cq_ctx_t ctx_rd_data;
  cq_ptr_t ptr_rd_data;
  cq_ctx_t s1_ctx;
  cq_ptr_t s1_ptr;
  cq_ptr_t s1_ptr_next;
  logic [ROW_W:0] s1_row_sum;
  logic s1_live;
  logic ctx_wr_en;
  cq_ctx_t ctx_wr_data;
  logic ptr_wr_en;
  logic [QIDX_W-1:0] ptr_wr_qid;
  cq_ptr_t ptr_wr_data;
  logic fwd_ctx_valid_q;
  logic [QIDX_W-1:0] fwd_ctx_qid_q;
  cq_ctx_t fwd_ctx_q;
  logic fwd_ptr_valid_q;
  logic [QIDX_W-1:0] fwd_ptr_qid_q;
  cq_ptr_t fwd_ptr_q;

  // Stage s2
  logic s2_valid_q;
  // The queue numbers and the context's own function and valid bit are not needed past s1
  /* verilator lint_off UNUSEDSIGNAL */
  cqe_req_t s2_cqe_q;
  cq_ctx_t s2_ctx_q;
  /* verilator lint_on UNUSEDSIGNAL */
  cq_ptr_t s2_ptr_q;
  logic [ROW_W:0] s2_row_sum_q;
  logic [QPTR_W-1:0] s2_sqhd_q;
  logic s2_admin_q;
  logic init_done_q;
  logic [FIDX_W-1:0] push_func;
  entry_t push_entry;

  // Function rings
  logic [NUM_FUNC-1:0][RING_W:0] ring_head_q;
  logic [NUM_FUNC-1:0][RING_W:0] ring_tail_q;
  logic [NUM_FUNC-1:0] ring_empty;
  logic [NUM_FUNC-1:0] fn_block;

  // Shared translation per function
  logic [NUM_FUNC-1:0] win_open_q;
  logic [NUM_FUNC-1:0] win_fail_q;
  logic [NUM_FUNC-1:0] win_at_q;
  logic [NUM_FUNC-1:0][EPOCH_W-1:0] win_epoch_q;
  logic [NUM_FUNC-1:0][GEN_W-1:0] win_gen_q;
  logic [NUM_FUNC-1:0][USES_W-1:0] win_uses_q;
  logic [NUM_FUNC-1:0] req_busy_q;
  logic [BASE_W-1:0] win_page_rd;
  logic [BASE_W-1:0] win_xpage_rd;
  logic [FIDX_W-1:0] rsp_func;

  // Closing a translation
  logic [NUM_FUNC-1:0] close_pend_q;
  logic [NUM_FUNC-1:0] close_used_q;
  logic [NUM_FUNC-1:0][EPOCH_W-1:0] close_epoch_q;
  logic [NUM_FUNC-1:0] idle_mark_q;
  logic [NUM_FUNC-1:0] fn_quiet;
  logic [NUM_FUNC-1:0] idle_close;
  logic [IDLE_W-1:0] idle_count_q;
  logic idle_tick;
  logic close_pick_valid;
  logic [FIDX_W-1:0] close_pick_func;
  logic close_direct;
  logic close_fire;

  // Pop stage p0
  logic [NUM_FUNC-1:0] pop_req;
  logic pop_pick_valid;
  logic [FIDX_W-1:0] pop_pick_func;
  logic p0_fire;
  logic [ENTRY_IDX_W-1:0] p0_index;

  // Pop stage p1
  logic p1_valid_q;
  logic [FIDX_W-1:0] p1_func_q;
  logic [RING_W:0] p1_ptr_q;
  entry_t p1_entry;
  logic p1_live;
  logic p1_block;
  logic p1_win_hit;
  logic p1_discard;
  logic p1_hold;
  logic p1_send;
  logic p1_ask;
  logic p1_send_ok;
  logic p1_done;
  logic p1_free;
  logic p1_rewind;
  logic p1_consume;
  logic p1_carrier;
  logic p1_win_use;

  // Translation request
  logic areq_valid_q;
  atc_req_t areq_q;
  logic areq_free;

  // Retire paths
  logic tx_free_now;
  logic discard_fire;
  logic [NUM_FUNC-1:0] hold_fn_accept;
  logic hold_free_valid;
  logic [TAG_W-1:0] hold_free_tag;
  logic [FUNC_W-1:0] hold_free_func;
  logic free_valid;
  logic [TAG_W-1:0] free_tag;
  logic [FUNC_W-1:0] free_func;
  logic [FUNC_W-1:0] free_func_q;
  logic [NUM_FUNC-1:0] hold_fn_busy;

  // Transmit
  logic out_valid_q;
  tx_out_t out_q;
  logic out_next_valid_q;
  tx_out_t out_next_q;
  tx_out_t out_word;
  logic out_push;
  logic out_load_en;
  logic out_fire;
  logic msix_tx_valid;
  logic msix_tx_ready;
  logic [FUNC_W-1:0] msix_tx_func;
  logic [ADDR_W-1:0] msix_tx_addr;
  logic [31:0] msix_tx_data;
  logic msix_drop;
  logic msix_load;
  logic null_load;
  logic cqe_load;
  logic cqe_msix_req_room;
  logic [NUM_FUNC-1:0] msix_fn_busy;
  logic [NUM_FUNC-1:0][7:0] coal_count;
  logic [NUM_FUNC-1:0][15:0] coal_time;
  logic [NUM_FUNC-1:0][NUM_VEC-1:0] coal_disable;

  // Run flag and sampled bus master enables
  bnv_run_bme #(
      .NUM_FUNC(NUM_FUNC)
  ) u_run_bme (
      .clk(clk),
      .rst_n(rst_n),
      .fn_bme(fn_bme),
      .run_q(run_q),
      .bme_q(bme_q)
  );

  // Queue state RAMs
  bnv_ram_1r1w #(
      .DEPTH(NUM_QUEUE),
      .WIDTH($bits(cq_ctx_t))
  ) u_ctx_ram (
      .clk(clk),
      .rd_en(s0_take_cqe),
      .rd_addr(s0_rd_qid),
      .rd_data(ctx_rd_data),
      .wr_en(ctx_wr_en),
      .wr_addr(ptr_wr_qid),
      .wr_data(ctx_wr_data)
  );

  bnv_ram_1r1w #(
      .DEPTH(NUM_QUEUE),
      .WIDTH($bits(cq_ptr_t))
  ) u_ptr_ram (
      .clk(clk),
      .rd_en(s0_take_cqe),
      .rd_addr(s0_rd_qid),
      .rd_data(ptr_rd_data),
      .wr_en(ptr_wr_en),
      .wr_addr(ptr_wr_qid),
      .wr_data(ptr_wr_data)
  );

  // Init events wait one cycle for a gap in the completion stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_pend_q <= 1'b0;
    end else if (qctx_init_valid || s0_take_init) begin
      init_pend_q <= qctx_init_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (qctx_init_valid) begin
      init_q <= qctx_init;
    end
  end

  // Stage s0: accept and read
  assign track_cpl_cqe_ready = run_q && !init_pend_q &&
      (32'(fn_used_q[track_cpl_cqe.func]) < RING_DEPTH);
  assign s0_take_cqe = track_cpl_cqe_valid && track_cpl_cqe_ready;
  assign s0_take_init = init_pend_q;
  assign s0_rd_qid = QIDX_W'(track_cpl_cqe.cqid);
  assign cpl_fetch_sqhd_valid = s0_take_cqe;
  assign cpl_fetch_sqhd_qid = track_cpl_cqe.sqid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_cqe_valid_q  <= 1'b0;
      s1_init_valid_q <= 1'b0;
    end else begin
      s1_cqe_valid_q  <= s0_take_cqe;
      s1_init_valid_q <= s0_take_init;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_take_cqe) begin
      s1_cqe_q <= track_cpl_cqe;
    end
    if (s0_take_init) begin
      s1_init_q <= init_q;
    end
  end

  // Stage s1: tail and phase with forwarding
  always_comb begin
    s1_ctx = ctx_rd_data;
    if (fwd_ctx_valid_q && (fwd_ctx_qid_q == QIDX_W'(s1_cqe_q.cqid))) begin
      s1_ctx = fwd_ctx_q;
    end
    s1_ptr = ptr_rd_data;
    if (fwd_ptr_valid_q && (fwd_ptr_qid_q == QIDX_W'(s1_cqe_q.cqid))) begin
      s1_ptr = fwd_ptr_q;
    end
  end

  always_comb begin
    s1_ptr_next = s1_ptr;
    if (s1_ptr.tail == s1_ctx.size) begin
      s1_ptr_next.tail  = '0;
      s1_ptr_next.phase = !s1_ptr.phase;
    end else begin
      s1_ptr_next.tail = s1_ptr.tail + 1'b1;
    end
  end

  // Low byte of the CQE page; the carry into the upper bits is added in s2, so neither stage
  // carries a full 52-bit add
  assign s1_row_sum = {1'b0, s1_ctx.base_page[ROW_W-1:0]} + {1'b0, s1_ptr.tail[QPTR_W-1:ROW_W]};

  assign ctx_wr_en = s1_init_valid_q && s1_init_q.is_cq;
  assign ctx_wr_data = '{
          valid: !s1_init_q.del,
          base_page: s1_init_q.base[ADDR_W-1:12],
          size: s1_init_q.size,
          vector: s1_init_q.vector,
          ien: s1_init_q.ien,
          func: s1_init_q.func
      };
  // A stale completion leaves the tail alone
  assign s1_live = (s1_cqe_q.gen == life_fn_gen[s1_cqe_q.func]);
  assign ptr_wr_en = ctx_wr_en || (s1_cqe_valid_q && s1_live);
  assign ptr_wr_qid = s1_init_valid_q ? QIDX_W'(s1_init_q.qid) : QIDX_W'(s1_cqe_q.cqid);
  assign ptr_wr_data = s1_init_valid_q ? '{tail: '0, phase: 1'b1} : s1_ptr_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_ctx_valid_q <= 1'b0;
      fwd_ptr_valid_q <= 1'b0;
    end else begin
      fwd_ctx_valid_q <= ctx_wr_en;
      fwd_ptr_valid_q <= ptr_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_wr_en) begin
      fwd_ctx_qid_q <= ptr_wr_qid;
      fwd_ctx_q <= ctx_wr_data;
    end
    if (ptr_wr_en) begin
      fwd_ptr_qid_q <= ptr_wr_qid;
      fwd_ptr_q <= ptr_wr_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q  <= 1'b0;
      init_done_q <= 1'b0;
    end else begin
      s2_valid_q  <= s1_cqe_valid_q;
      init_done_q <= s1_init_valid_q;
    end
  end

  assign cpl_qctx_init_done = init_done_q;

  always_ff @(posedge clk) begin
    if (s1_cqe_valid_q) begin
      s2_cqe_q <= s1_cqe_q;
      s2_ctx_q <= s1_ctx;
      s2_ptr_q <= s1_ptr;
      s2_row_sum_q <= s1_row_sum;
      s2_sqhd_q <= fetch_cpl_sqhd;
      s2_admin_q <= (32'(s1_cqe_q.cqid) < NUM_FUNC);
    end
  end

  // Stage s2: entry onto the function ring
  assign push_func = FIDX_W'(s2_cqe_q.func);
  assign push_entry = '{
          tag: s2_cqe_q.tag,
          gen: s2_cqe_q.gen,
          vector: s2_ctx_q.vector,
          ien: s2_ctx_q.ien,
          admin: s2_admin_q,
          direct: !fn_ats_en[push_func],
          page: {
            s2_ctx_q.base_page[BASE_W-1:ROW_W] + (BASE_W - ROW_W)'(s2_row_sum_q[ROW_W]),
            s2_row_sum_q[ROW_W-1:0]
          },
          row: s2_ptr_q.tail[ROW_W-1:0],
          cqe: {
            s2_cqe_q.status,
            s2_ptr_q.phase,
            s2_cqe_q.cid,
            s2_cqe_q.host_sqid,
            s2_sqhd_q,
            s2_cqe_q.dw1,
            s2_cqe_q.dw0
          }
      };

  bnv_ram_1r1w #(
      .DEPTH(NUM_ENTRY),
      .WIDTH($bits(entry_t))
  ) u_entry_ram (
      .clk(clk),
      .rd_en(p0_fire),
      .rd_addr(p0_index),
      .rd_data(p1_entry),
      .wr_en(s2_valid_q),
      .wr_addr(entry_index(push_func, ring_tail_q[push_func][RING_W-1:0])),
      .wr_data(push_entry)
  );

  // Ring heads that may move
  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      ring_empty[f] = (ring_head_q[f] == ring_tail_q[f]);
      fn_block[f] = !bme_q[f] || (life_fn_state[f] == FN_FATAL);
      pop_req[f] = !ring_empty[f] && !req_busy_q[f] && !close_pend_q[f] &&
          (!fn_block[f] || hold_fn_accept[f]);
    end
  end

  bnv_rr_pick #(
      .N(NUM_FUNC)
  ) u_pop_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(pop_req),
      .take(p0_fire),
      .pick_valid(pop_pick_valid),
      .pick_index(pop_pick_func)
  );

  assign p0_fire  = pop_pick_valid && p1_free;
  assign p0_index = entry_index(pop_pick_func, ring_head_q[pop_pick_func][RING_W-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else if (p1_free) begin
      p1_valid_q <= p0_fire && !(p1_rewind && (pop_pick_func == p1_func_q));
    end
  end

  always_ff @(posedge clk) begin
    if (p0_fire) begin
      p1_func_q <= pop_pick_func;
      p1_ptr_q  <= ring_head_q[pop_pick_func];
    end
  end

  // Page translations, one row per function
  bnv_ram_1r1w #(
      .DEPTH(NUM_FUNC),
      .WIDTH(BASE_W)
  ) u_win_page_ram (
      .clk(clk),
      .rd_en(p0_fire),
      .rd_addr(pop_pick_func),
      .rd_data(win_page_rd),
      .wr_en(p1_rewind),
      .wr_addr(p1_func_q),
      .wr_data(p1_entry.page)
  );

  bnv_ram_1r1w #(
      .DEPTH(NUM_FUNC),
      .WIDTH(BASE_W)
  ) u_win_xpage_ram (
      .clk(clk),
      .rd_en(p0_fire),
      .rd_addr(pop_pick_func),
      .rd_data(win_xpage_rd),
      .wr_en(atc_cpl_rsp_valid && atc_cpl_rsp.ok),
      .wr_addr(rsp_func),
      .wr_data(atc_cpl_rsp.page)
  );

  // Stage p1: send, hold, discard, or go back and ask for the page
  assign p1_live = (p1_entry.gen == life_fn_gen[p1_func_q]);
  assign p1_block = fn_block[p1_func_q] ||
      (win_fail_q[p1_func_q] && (win_gen_q[p1_func_q] == p1_entry.gen));
  assign p1_win_hit = win_open_q[p1_func_q] && (win_gen_q[p1_func_q] == p1_entry.gen) &&
      (win_page_rd == p1_entry.page) && (32'(win_uses_q[p1_func_q]) < WIN_USES);
  assign p1_discard = p1_valid_q && !p1_live;
  assign p1_hold = p1_valid_q && p1_live && p1_block;
  assign p1_send = p1_valid_q && p1_live && !p1_block && (p1_entry.direct || p1_win_hit);
  assign p1_ask = p1_valid_q && p1_live && !p1_block && !p1_entry.direct && !p1_win_hit;
  assign p1_send_ok = out_load_en && !msix_tx_valid && !null_load &&
      (!p1_entry.ien || cqe_msix_req_room);

  always_comb begin
    p1_done = 1'b0;
    // A discard waits while a CQE heads the transmit queue, whose tag may take the free port in
    // this cycle. Testing the queue head rather than the TX ready keeps the port's ready out of
    // the pop stage.
    if (p1_discard) p1_done = !(out_valid_q && out_q.is_cqe);
    else if (p1_hold) p1_done = 1'b1;
    else if (p1_send) p1_done = p1_send_ok;
    else if (p1_ask) p1_done = areq_free;
  end

  assign p1_free = !p1_valid_q || p1_done;
  assign p1_rewind = p1_ask && areq_free;
  assign p1_consume = p1_valid_q && p1_done && !p1_ask;
  assign p1_win_use = p1_send && p1_send_ok && !p1_entry.direct;
  assign p1_carrier = (32'(win_uses_q[p1_func_q]) == WIN_USES - 1);
  assign discard_fire = p1_discard && p1_done;

  // Translation request, tagged with the function
  assign areq_free = !areq_valid_q || cpl_atc_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      areq_valid_q <= 1'b0;
    end else if (areq_free) begin
      areq_valid_q <= p1_rewind;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_rewind) begin
      areq_q <= '{
          func: FUNC_W'(p1_func_q),
          gen: p1_entry.gen,
          page: p1_entry.page,
          write: 1'b1,
          id: ATC_REQ_ID_W'(p1_func_q)
      };
    end
  end

  assign cpl_atc_req_valid = areq_valid_q;
  assign cpl_atc_req = areq_q;
  assign rsp_func = FIDX_W'(atc_cpl_rsp.id);
  assign cpl_life_fatal_valid = atc_cpl_rsp_valid && !atc_cpl_rsp.ok &&
      (win_gen_q[rsp_func] == life_fn_gen[rsp_func]);
  assign cpl_life_fatal_func = FUNC_W'(rsp_func);

  // A translation left unused for one to two idle ticks is closed
  assign idle_tick = (idle_count_q == '1);

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      fn_quiet[f] = ring_empty[f] && !(p1_valid_q && (p1_func_q == FIDX_W'(f)));
      idle_close[f] = idle_tick && idle_mark_q[f] && win_open_q[f] && fn_quiet[f];
    end
  end

  bnv_rr_pick #(
      .N(NUM_FUNC)
  ) u_close_pick (
      .clk(clk),
      .rst_n(rst_n),
      .req(close_pend_q),
      .take(close_fire),
      .pick_valid(close_pick_valid),
      .pick_index(close_pick_func)
  );

  // A translation that no TLP used is released here. Otherwise an empty TLP carries the release
  // through the transmit port, so it follows every CQE that used the page.
  assign close_direct = close_pick_valid && !close_used_q[close_pick_func];
  assign null_load = close_pick_valid && close_used_q[close_pick_func] && out_load_en &&
      !msix_tx_valid;
  assign close_fire = close_direct || null_load;
  assign cpl_atc_rel_valid = close_direct;
  assign cpl_atc_rel = '{func: FUNC_W'(close_pick_func), epoch: close_epoch_q[close_pick_func]};

  // Rings and translation state per function
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_head_q <= '0;
      ring_tail_q <= '0;
      fn_used_q <= '0;
      win_open_q <= '0;
      win_fail_q <= '0;
      win_at_q <= '0;
      win_epoch_q <= '0;
      win_gen_q <= '0;
      win_uses_q <= '0;
      req_busy_q <= '0;
      close_pend_q <= '0;
      close_used_q <= '0;
      close_epoch_q <= '0;
      idle_mark_q <= '0;
      idle_count_q <= '0;
    end else begin
      idle_count_q <= idle_count_q + 1'b1;

      for (int f = 0; f < NUM_FUNC; f++) begin
        fn_used_q[f] <= fn_used_q[f] +
            FN_CNT_W'(s0_take_cqe && (track_cpl_cqe.func == FUNC_W'(f))) -
            FN_CNT_W'(p1_consume && (p1_func_q == FIDX_W'(f)));
        idle_mark_q[f] <= win_open_q[f] && fn_quiet[f] && (idle_tick || idle_mark_q[f]);
        if (idle_close[f]) begin
          win_open_q[f] <= 1'b0;
          close_pend_q[f] <= 1'b1;
          close_used_q[f] <= (win_uses_q[f] != '0);
          close_epoch_q[f] <= win_epoch_q[f];
        end
      end

      if (s2_valid_q) begin
        ring_tail_q[push_func] <= ring_tail_q[push_func] + 1'b1;
      end
      if (p0_fire) begin
        ring_head_q[pop_pick_func] <= ring_head_q[pop_pick_func] + 1'b1;
      end

      if (p1_win_use) begin
        win_uses_q[p1_func_q] <= win_uses_q[p1_func_q] + 1'b1;
        if (p1_carrier) begin
          win_open_q[p1_func_q] <= 1'b0;
        end
      end

      // Going back to ask puts the entry back at the head and closes a page that differs
      if (p1_rewind) begin
        ring_head_q[p1_func_q] <= p1_ptr_q;
        req_busy_q[p1_func_q] <= 1'b1;
        win_fail_q[p1_func_q] <= 1'b0;
        win_gen_q[p1_func_q] <= p1_entry.gen;
        if (win_open_q[p1_func_q]) begin
          win_open_q[p1_func_q] <= 1'b0;
          close_pend_q[p1_func_q] <= 1'b1;
          close_used_q[p1_func_q] <= (win_uses_q[p1_func_q] != '0);
          close_epoch_q[p1_func_q] <= win_epoch_q[p1_func_q];
        end
      end

      if (atc_cpl_rsp_valid) begin
        req_busy_q[rsp_func] <= 1'b0;
        win_open_q[rsp_func] <= atc_cpl_rsp.ok;
        win_fail_q[rsp_func] <= !atc_cpl_rsp.ok;
        win_at_q[rsp_func] <= atc_cpl_rsp.at;
        win_epoch_q[rsp_func] <= atc_cpl_rsp.epoch;
        win_uses_q[rsp_func] <= '0;
      end

      if (close_fire) begin
        close_pend_q[close_pick_func] <= 1'b0;
      end
    end
  end

  // Retire: transmit takes the tag port first, then discards, then the held lists
  assign out_fire = out_valid_q && cpl_tx_ready;
  assign tx_free_now = out_fire && out_q.is_cqe;

  bnv_cpl_hold #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAG (NUM_TAG)
  ) u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .hold_push_valid(p1_hold),
      .hold_push_func(FUNC_W'(p1_func_q)),
      .hold_push_gen(p1_entry.gen),
      .hold_push_tag(p1_entry.tag),
      .hold_fn_accept(hold_fn_accept),
      .hold_free_grant(!tx_free_now && !discard_fire),
      .hold_free_valid(hold_free_valid),
      .hold_free_tag(hold_free_tag),
      .hold_free_func(hold_free_func),
      .hold_fn_busy(hold_fn_busy),
      .life_fn_gen(life_fn_gen)
  );

  always_comb begin
    free_valid = 1'b0;
    free_tag   = '0;
    free_func  = '0;
    if (tx_free_now) begin
      free_valid = 1'b1;
      free_tag   = out_q.tag;
      free_func  = out_q.hdr.func;
    end else if (discard_fire) begin
      free_valid = 1'b1;
      free_tag   = p1_entry.tag;
      free_func  = FUNC_W'(p1_func_q);
    end else if (hold_free_valid) begin
      free_valid = 1'b1;
      free_tag   = hold_free_tag;
      free_func  = hold_free_func;
    end
  end

  // The free leaves a cycle late from a flop, because its pick sees the TX and translation
  // readies and the function generations, and the tracker's own pick follows it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_track_free_valid <= 1'b0;
      cpl_track_free_tag <= '0;
      free_func_q <= '0;
    end else begin
      cpl_track_free_valid <= free_valid;
      if (free_valid) begin
        cpl_track_free_tag <= free_tag;
        free_func_q <= free_func;
      end
    end
  end

  // Room left on each function's ring, saturated, which the tracker compares with its own queue
  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      if ((RING_DEPTH - 32'(fn_used_q[f])) >= ROOM_MAX) begin
        cpl_track_room[f] = CPL_ROOM_W'(ROOM_MAX);
      end else begin
        cpl_track_room[f] = CPL_ROOM_W'(RING_DEPTH - 32'(fn_used_q[f]));
      end
    end
  end

  // Transmit queue: messages first, then translation releases, then CQEs. It is two entries deep
  // so that its room is a flop, and no path runs from the TX port's ready into the pop stage.
  assign out_load_en = !out_next_valid_q;
  assign msix_drop = msix_tx_valid &&
      (!bme_q[msix_tx_func] || (life_fn_state[msix_tx_func] == FN_FATAL));
  assign msix_load = out_load_en && msix_tx_valid && !msix_drop;
  assign msix_tx_ready = msix_load || msix_drop;
  assign cqe_load = p1_send && p1_send_ok;

  always_comb begin
    out_word = '0;
    out_word.hdr.kind = TX_MWR;
    out_word.hdr.first_be = 4'hf;
    out_word.hdr.len_dw = 10'd1;
    if (msix_load) begin
      out_word.hdr.func = msix_tx_func;
      out_word.hdr.addr = msix_tx_addr;
      out_word.data = CQE_W'(msix_tx_data);
    end else if (null_load) begin
      // An empty TLP goes as a read header, one beat with no payload, which the port cuts
      out_word.is_null = 1'b1;
      out_word.hdr.kind = TX_MRD;
      out_word.hdr.func = FUNC_W'(close_pick_func);
      out_word.hdr.epoch_release = 1'b1;
      out_word.hdr.epoch = close_epoch_q[close_pick_func];
    end else begin
      out_word.is_cqe = 1'b1;
      out_word.hdr.func = FUNC_W'(p1_func_q);
      out_word.hdr.addr = {p1_entry.direct ? p1_entry.page : win_xpage_rd, p1_entry.row, 4'b0};
      out_word.hdr.at = !p1_entry.direct && win_at_q[p1_func_q];
      out_word.hdr.len_dw = 10'd4;
      out_word.hdr.last_be = 4'hf;
      out_word.hdr.epoch_release = !p1_entry.direct && p1_carrier;
      out_word.hdr.epoch = win_epoch_q[p1_func_q];
      out_word.data = p1_entry.cqe;
      out_word.tag = p1_entry.tag;
      out_word.ien = p1_entry.ien;
      out_word.admin = p1_entry.admin;
      out_word.gen = p1_entry.gen;
      out_word.vector = p1_entry.vector;
    end
  end

  assign out_push = msix_load || null_load || cqe_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_next_valid_q <= 1'b0;
    end else begin
      if (out_fire) begin
        out_valid_q <= out_next_valid_q || out_push;
        out_next_valid_q <= out_next_valid_q && out_push;
      end else if (out_push) begin
        out_valid_q <= 1'b1;
        out_next_valid_q <= out_valid_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_fire && out_next_valid_q) begin
      out_q <= out_next_q;
    end else if (out_push && (out_fire || !out_valid_q)) begin
      out_q <= out_word;
    end
    if (out_push && (out_fire ? out_next_valid_q : out_valid_q)) begin
      out_next_q <= out_word;
    end
  end

  assign cpl_tx_valid = out_valid_q;
  assign cpl_tx_hdr   = out_q.hdr;
  assign cpl_tx_data  = TLP_W'(out_q.data);
  assign cpl_tx_last  = 1'b1;
  assign cpl_tx_null  = out_q.is_null;

  // Interrupts
  bnv_cpl_msix #(
      .NUM_FUNC(NUM_FUNC)
  ) u_msix (
      .clk(clk),
      .rst_n(rst_n),
      .regs_cpl_msix_valid(regs_cpl_msix_valid),
      .regs_cpl_msix(regs_cpl_msix),
      .cpl_regs_msix_rdata_valid(cpl_regs_msix_rdata_valid),
      .cpl_regs_msix_rdata(cpl_regs_msix_rdata),
      .cqe_msix_req_valid(tx_free_now && out_q.ien),
      .cqe_msix_req_room(cqe_msix_req_room),
      .cqe_msix_req_func(out_q.hdr.func),
      .cqe_msix_req_gen(out_q.gen),
      .cqe_msix_req_vector(out_q.vector),
      .cqe_msix_req_admin(out_q.admin),
      .msix_tx_valid(msix_tx_valid),
      .msix_tx_ready(msix_tx_ready),
      .msix_tx_func(msix_tx_func),
      .msix_tx_addr(msix_tx_addr),
      .msix_tx_data(msix_tx_data),
      .life_cpl_clear_valid(life_cpl_clear_valid),
      .life_cpl_clear_func(life_cpl_clear_func),
      .life_cpl_clear_msix(life_cpl_clear_msix),
      .msix_fn_busy(msix_fn_busy),
      .life_fn_gen(life_fn_gen),
      .life_fn_state(life_fn_state),
      .fn_bme(bme_q),
      .fn_msix_en(fn_msix_en),
      .fn_msix_mask(fn_msix_mask),
      .coal_count(coal_count),
      .coal_time(coal_time),
      .coal_disable(coal_disable)
  );

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      coal_count[f] = fw_fn_cfg[f].coal_count;
      coal_time[f] = fw_fn_cfg[f].coal_time;
      coal_disable[f] = fw_fn_cfg[f].coal_disable;
    end
  end

  // Busy per function
  always_comb begin
    cpl_fn_busy = hold_fn_busy | msix_fn_busy | win_open_q | req_busy_q | close_pend_q;
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (fn_used_q[f] != '0) begin
        cpl_fn_busy[f] = 1'b1;
      end
    end
    if (out_valid_q && (out_q.is_cqe || out_q.is_null)) begin
      cpl_fn_busy[out_q.hdr.func] = 1'b1;
    end
    if (out_next_valid_q && (out_next_q.is_cqe || out_next_q.is_null)) begin
      cpl_fn_busy[out_next_q.hdr.func] = 1'b1;
    end
    if (cpl_track_free_valid) begin
      cpl_fn_busy[free_func_q] = 1'b1;
    end
  end

endmodule
