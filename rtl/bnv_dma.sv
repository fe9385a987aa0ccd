// DMA engine: transfer contexts between the back-end XFERs and the two data movers.
// A popped XFER takes one of 16 contexts, which asks the PRP engine for its segments in chunks of
// up to 4 KiB, translates one segment at a time and offers it to bnv_dma_c2h (MWr) or bnv_dma_h2c
// (MRd). Every XFER ends with exactly one XFER_DONE, sent once nothing of it is in flight. Aborts,
// stale generations and fatal functions stop a context before its next TLP, and an XFER that is
// already dead when it leaves the queue is answered without a context. A context whose translation
// is slow while another function waits for a context is parked in bnv_dma_park.
module bnv_dma
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_TAG  = bnv_pkg::FULL_NUM_TAG
) (
    input logic clk,
    input logic rst_n,
    input logic track_dma_xfer_valid,
    output logic track_dma_xfer_ready,
    input xfer_req_t track_dma_xfer,
    input logic track_dma_abort_valid,
    input logic [TAG_W-1:0] track_dma_abort_tag,
    output logic dma_track_done_valid,
    input logic dma_track_done_ready,
    output xfer_done_t dma_track_done,
    output logic dma_prp_req_valid,
    input logic dma_prp_req_ready,
    output prp_req_t dma_prp_req,
    input logic prp_dma_seg_valid,
    output logic prp_dma_seg_ready,
    input prp_seg_t prp_dma_seg,
    output logic [NUM_XCTX-1:0] dma_prp_ctx_live,
    output logic dma_atc_req_valid,
    input logic dma_atc_req_ready,
    output atc_req_t dma_atc_req,
    input logic atc_dma_rsp_valid,
    input atc_rsp_t atc_dma_rsp,
    output logic dma_atc_rel_valid,
    output epoch_rel_t dma_atc_rel,
    output logic dma_tx_rd_valid,
    input logic dma_tx_rd_ready,
    output tx_hdr_t dma_tx_rd_hdr,
    output logic [TLP_W-1:0] dma_tx_rd_data,
    output logic dma_tx_rd_last,
    output logic dma_tx_wr_valid,
    input logic dma_tx_wr_ready,
    output tx_hdr_t dma_tx_wr_hdr,
    output logic [TLP_W-1:0] dma_tx_wr_data,
    output logic dma_tx_wr_last,
    input logic rx_dma_cpl_valid,
    input rx_cpl_t rx_cpl_beat,
    input logic tx_rd_drop_valid,
    input logic [RD_TAG_W-1:0] tx_rd_drop_tag,
    input logic tx_dma_wr_hdr_valid,
    input logic tx_dma_wr_hdr_cut,
    output logic [AXI_ID_W-1:0] axi_awid,
    output logic [AXI_ADDR_W-1:0] axi_awaddr,
    output logic [7:0] axi_awlen,
    output logic [2:0] axi_awsize,
    output logic [1:0] axi_awburst,
    output logic axi_awvalid,
    input logic axi_awready,
    output logic [AXI_DATA_W-1:0] axi_wdata,
    output logic [AXI_DATA_W/8-1:0] axi_wstrb,
    output logic axi_wlast,
    output logic axi_wvalid,
    input logic axi_wready,
    input logic [AXI_ID_W-1:0] axi_bid,
    input logic [1:0] axi_bresp,
    input logic axi_bvalid,
    output logic axi_bready,
    output logic [AXI_ID_W-1:0] axi_arid,
    output logic [AXI_ADDR_W-1:0] axi_araddr,
    output logic [7:0] axi_arlen,
    output logic [2:0] axi_arsize,
    output logic [1:0] axi_arburst,
    output logic axi_arvalid,
    input logic axi_arready,
    input logic [AXI_ID_W-1:0] axi_rid,
    input logic [AXI_DATA_W-1:0] axi_rdata,
    input logic [1:0] axi_rresp,
    input logic axi_rlast,
    input logic axi_rvalid,
    output logic axi_rready,
    output logic dma_arb_bytes_valid,
    output logic [FUNC_W-1:0] dma_arb_bytes_func,
    output logic [12:0] dma_arb_bytes_count,
    output logic [NUM_FUNC-1:0] dma_fn_busy,
    input logic [NUM_FUNC-1:0] track_dma_fn_light,
    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,
    input fn_state_e [NUM_FUNC-1:0] life_fn_state,
    input logic [NUM_FUNC-1:0] fn_bme,
    input logic [NUM_FUNC-1:0][2:0] fn_mps,
    input logic [NUM_FUNC-1:0][2:0] fn_mrrs,
    input logic [NUM_FUNC-1:0][15:0] fn_rid,
    input fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg,
    input glb_cfg_t fw_glb_cfg
);

  logic run_q;
  localparam int unsigned NUM_CTX = NUM_XCTX;
  localparam int unsigned CTX_W = XCTX_W;
  localparam int unsigned FUNC_IDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam int unsigned CHUNK_BYTES = 4096;
  localparam int unsigned OUTST_W = 8;
  localparam int unsigned SEGQ_DEPTH = 2;
  localparam int unsigned NUM_ID = 64;
  localparam int unsigned ID_W = $clog2(NUM_ID);
  localparam int unsigned WAIT_W = 7;
  localparam int unsigned PARK_WAIT = 64;
  localparam int unsigned RESERVE_CTX = 2;

  typedef enum logic [2:0] {
    SEG_NONE  = 3'd0,
    SEG_XLATE = 3'd1,
    SEG_XWAIT = 3'd2,
    SEG_RUN   = 3'd3,
    SEG_DRAIN = 3'd4
  } seg_state_e;

  // Context state
  logic [NUM_CTX-1:0] busy_q;
  xfer_req_t [NUM_CTX-1:0] xfer_q;
  logic [NUM_CTX-1:0][XFER_LEN_W-1:0] req_pos_q;
  logic [NUM_CTX-1:0] chunk_open_q;
  logic [NUM_CTX-1:0] prp_done_q;
  dma_seg_t [NUM_CTX-1:0][SEGQ_DEPTH-1:0] segq_q;
  logic [NUM_CTX-1:0][1:0] segq_count_q;
  logic [NUM_CTX-1:0] segq_rd_q;
  seg_state_e [NUM_CTX-1:0] seg_state_q;
  logic [NUM_CTX-1:0][ADDR_W-1:0] seg_addr_q;
  logic [NUM_CTX-1:0][12:0] seg_rem_q;
  logic [NUM_CTX-1:0][XFER_LEN_W-1:0] seg_pos_q;
  logic [NUM_CTX-1:0] seg_at_q;
  logic [NUM_CTX-1:0][EPOCH_W-1:0] seg_epoch_q;
  logic [NUM_CTX-1:0][OUTST_W-1:0] outst_q;
  logic [NUM_CTX-1:0] stop_q;
  logic [NUM_CTX-1:0] err_q;
  logic [NUM_CTX-1:0][STATUS_W-1:0] status_q;
  logic [NUM_CTX-1:0][ID_W-1:0] ctx_id_q;
  logic [NUM_CTX-1:0][WAIT_W-1:0] xwait_q;

  // Per-function counters
  logic [NUM_FUNC-1:0][CTX_W:0] fn_ctx_q;
  logic [NUM_FUNC-1:0] fn_can_start;
  logic [NUM_FUNC-1:0] fn_can_express;
  logic [NUM_FUNC-1:0] fn_queued;
  logic [NUM_FUNC-1:0] fn_single;
  logic [NUM_FUNC-1:0] fn_open;
  logic [NUM_FUNC-1:0] fn_express;
  logic [NUM_FUNC-1:0] fn_light_q;
  logic [NUM_FUNC-1:0] h2c_fn_busy;

  // Queue and allocation
  logic pop_valid;
  xfer_req_t pop_xfer;
  logic pop_aborted;
  logic pop_flush;
  logic pop_stale;
  logic pop_fatal;
  logic pop_dead;
  logic pop_live;
  logic [NUM_FUNC-1:0] fn_flush;
  logic dead_valid_q;
  xfer_done_t dead_done_q;
  logic [FUNC_W-1:0] dead_func_q;
  logic done_from_dead;
  logic [CTX_W-1:0] free_ctx;
  logic [CTX_W:0] free_count;
  logic bulk_room;

  // Per-context views for the movers
  logic [NUM_CTX-1:0] offer;
  logic [NUM_CTX-1:0][FUNC_W-1:0] ctx_func;
  logic [NUM_CTX-1:0][AXI_ADDR_W-1:0] ctx_buf;
  logic [NUM_CTX-1:0][XFER_LEN_W-1:0] ctx_pos;
  logic [NUM_CTX-1:0] ctx_to_ctrl;
  logic [NUM_FUNC-1:0] fn_one_xfer;
  logic [NUM_CTX-1:0] ctx_express_q;
  logic [NUM_CTX-1:0] ctx_light_q;
  logic [NUM_CTX-1:0] ctx_small;

  // Mover events
  logic c2h_take_valid;
  logic [CTX_W-1:0] c2h_take_ctx;
  logic [12:0] c2h_take_len;
  logic c2h_tlp_done_valid;
  logic [CTX_W-1:0] c2h_tlp_done_ctx;
  logic c2h_sop_valid;
  logic [CTX_W-1:0] c2h_sop_ctx;
  logic c2h_err_valid;
  logic [CTX_W-1:0] c2h_err_ctx;
  logic c2h_drop_valid;
  logic [CTX_W-1:0] c2h_drop_ctx;
  logic c2h_drop_rel_valid;
  epoch_rel_t c2h_drop_rel;
  logic c2h_bytes_valid;
  logic [FUNC_W-1:0] c2h_bytes_func;
  logic [12:0] c2h_bytes_count;
  logic h2c_take_valid;
  logic [CTX_W-1:0] h2c_take_ctx;
  logic [12:0] h2c_take_len;
  logic h2c_done_valid;
  logic [CTX_W-1:0] h2c_done_ctx;
  logic h2c_done_err;
  logic h2c_drop_valid;
  logic [CTX_W-1:0] h2c_drop_ctx;
  logic h2c_err_valid;
  logic [CTX_W-1:0] h2c_err_ctx;
  logic h2c_bytes_valid;
  logic h2c_bytes_ready;
  logic bytes_valid;
  logic [FUNC_W-1:0] h2c_bytes_func;
  logic [12:0] h2c_bytes_count;

  // Shared ports
  logic [NUM_CTX-1:0] want_prp;
  logic [NUM_CTX-1:0] want_atc;
  logic [NUM_CTX-1:0] want_rel;
  logic [NUM_CTX-1:0] want_done;
  logic [CTX_W-1:0] prp_ctx;
  logic [CTX_W-1:0] prp_pick_ctx;
  logic prp_pick_found;
  prp_req_t prp_pick_req;
  logic prp_req_valid_q;
  prp_req_t prp_req_q;
  logic [CTX_W-1:0] atc_ctx;
  logic atc_found;
  logic [CTX_W-1:0] rel_ctx;
  logic rel_found;
  logic rel_valid;
  epoch_rel_t rel;
  logic [CTX_W-1:0] done_ctx;
  logic done_found;
  logic [CTX_W-1:0] prp_rr_q;
  logic [CTX_W-1:0] atc_rr_q;
  logic atc_hold_q;
  logic [CTX_W-1:0] atc_hold_ctx_q;
  logic [ID_W-1:0] atc_hold_id_q;
  logic [ID_W-1:0] atc_id;
  logic atc_id_valid;
  logic atc_take;
  logic id_free_valid;
  logic [ID_W-1:0] id_free;
  logic done_push_ready;
  // Queue occupancy is not needed, push_ready is enough
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(NUM_CTX+1)-1:0] done_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_CTX-1:0] finished;
  logic wr_hdr_pend_q;
  logic [CTX_W-1:0] wr_hdr_ctx_q;
  logic [NUM_CTX-1:0][XFER_LEN_W-1:0] chunk_len;

  // Parking
  logic [NUM_FUNC-1:0] fn_ready;
  logic [NUM_FUNC-1:0] fn_wait;
  logic [NUM_FUNC-1:0] fn_reset;
  logic [NUM_FUNC-1:0] fn_fail;
  logic [FUNC_IDX_W-1:0] ready_first;
  logic ready_any;
  logic ready_many;
  logic [NUM_CTX-1:0] ctx_stopping;
  logic [NUM_CTX-1:0] park_quiet;
  logic [NUM_CTX-1:0] park_want;
  logic park_pick_found;
  logic [CTX_W-1:0] park_pick_ctx;
  logic park_sel_q;
  logic [CTX_W-1:0] park_ctx_q;
  logic park_go;
  dma_park_t park_data;
  logic park_room;
  logic ctx_room;
  logic resume_hold;
  logic resume_valid;
  dma_park_t resume_data;
  logic [PAGE_W-1:0] resume_page;
  logic resume_at;
  logic [EPOCH_W-1:0] resume_epoch;
  logic park_end_valid;
  logic park_end_ready;
  xfer_done_t park_end_done;
  logic [FUNC_W-1:0] park_end_func;
  logic park_rel_valid;
  logic park_rel_ready;
  epoch_rel_t park_rel;
  logic done_from_park;
  logic done_from_ctx;
  logic [FUNC_W-1:0] done_func;

  function automatic logic [CTX_W-1:0] rr_pick(input logic [NUM_CTX-1:0] req,
                                               input logic [CTX_W-1:0] start, output logic found);
    found   = 1'b0;
    rr_pick = '0;
    for (int unsigned i = 0; i < NUM_CTX; i++) begin
      logic [CTX_W-1:0] idx;
      idx = start + CTX_W'(i);
      if (!found && req[idx]) begin
        found   = 1'b1;
        rr_pick = idx;
      end
    end
  endfunction

  bnv_dma_queue #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_TAG (NUM_TAG)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .track_dma_xfer_valid(track_dma_xfer_valid),
      .track_dma_xfer_ready(track_dma_xfer_ready),
      .track_dma_xfer(track_dma_xfer),
      .track_dma_abort_valid(track_dma_abort_valid),
      .track_dma_abort_tag(track_dma_abort_tag),
      .done_valid(dma_track_done_valid && dma_track_done_ready),
      .done_tag(dma_track_done.tag),
      .fn_can_start(fn_can_start),
      .fn_can_express(fn_can_express),
      .fn_open(fn_open),
      .fn_light(fn_light_q),
      .fn_flush(fn_flush),
      .pop_room(!dead_valid_q),
      .moved_valid(dma_arb_bytes_valid),
      .moved_lines(dma_arb_bytes_count),
      .link_idle((offer == '0) && !dma_tx_wr_valid && !rx_dma_cpl_valid),
      .fw_fn_cfg(fw_fn_cfg),
      .pop_valid(pop_valid),
      .pop_xfer(pop_xfer),
      .pop_aborted(pop_aborted),
      .pop_flush(pop_flush),
      .fn_queued(fn_queued),
      .fn_single(fn_single)
  );

  // The light flags come from the tracker and are registered here to keep the path local. A
  // cycle of lag only delays the switch between the two share rules and the express ring's cap.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_light_q <= '1;
    end else begin
      fn_light_q <= track_dma_fn_light;
    end
  end

  // Every queued XFER of a function in reset is of an old generation
  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      fn_flush[f] = (life_fn_state[f] == FN_RESET);
      fn_open[f]  = (fn_ctx_q[f] != '0);
    end
  end

  // A popped XFER that would stop at once takes no context. Its XFER_DONE waits in one register
  // for the done queue, and the queue pops nothing while the register is full.
  assign pop_stale = pop_xfer.gen != life_fn_gen[pop_xfer.func];
  assign pop_fatal = (life_fn_state[pop_xfer.func] == FN_FATAL);
  assign pop_dead = pop_valid && (pop_flush || pop_aborted || pop_stale || pop_fatal);
  assign pop_live = pop_valid && !pop_dead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dead_valid_q <= 1'b0;
      dead_done_q  <= '0;
      dead_func_q  <= '0;
    end else begin
      if (done_from_dead && done_push_ready) begin
        dead_valid_q <= 1'b0;
      end
      if (pop_dead) begin
        dead_valid_q <= 1'b1;
        dead_done_q.tag <= pop_xfer.tag;
        dead_done_q.status <= (pop_fatal && !pop_flush && !pop_aborted && !pop_stale) ?
            ST_DATA_XFER_ERROR : ST_ABORT_REQUESTED;
        dead_func_q <= pop_xfer.func;
      end
    end
  end

  // Context allocation, counting the pop that is being placed this cycle. The room with and
  // without that pop is worked out from flops, and the popped function only selects between the
  // two, because pop_xfer comes late from the queue RAM and fans out widely.
  // The last RESERVE_CTX free contexts are kept for express XFERs, those of a function with no
  // transfer in a context or parked and nothing else queued, which the queue may start outside the
  // turns. While a resume waits, an express XFER may still start when only the reserve is free,
  // because the resume then cannot go.
  always_comb begin
    logic free_one;
    logic free_two;
    free_ctx   = '0;
    free_count = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      if (!busy_q[c]) begin
        if (free_count == '0) begin
          free_ctx = CTX_W'(c);
        end
        free_count = free_count + 1'b1;
      end
    end
    free_one = (free_count != '0);
    free_two = (free_count > (CTX_W + 1)'(1));
    ctx_room = pop_valid ? free_two : free_one;
    bulk_room = pop_valid ? (free_count > (CTX_W + 1)'(RESERVE_CTX + 1)) :
        (free_count > (CTX_W + 1)'(RESERVE_CTX));
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      logic [CTX_W:0] limit;
      logic room_now;
      logic room_after_pop;
      logic pop_here;
      logic start_now;
      logic start_after_pop;
      logic express_now;
      limit = (fw_fn_cfg[f].xctx_limit == '0) ? (CTX_W + 1)'(1) : fw_fn_cfg[f].xctx_limit;
      room_now = (fn_ctx_q[f] < limit);
      room_after_pop = ((fn_ctx_q[f] + 1'b1) < limit);
      pop_here = pop_valid && (pop_xfer.func == FUNC_W'(f));
      fn_express[f] = (fn_ctx_q[f] == '0) && fn_single[f];
      start_now = room_now && bulk_room && !resume_hold;
      start_after_pop = room_after_pop && bulk_room && !resume_hold;
      express_now = fn_express[f] && ctx_room && (!resume_hold || !bulk_room);
      fn_can_start[f] = (pop_here ? start_after_pop : start_now) && !fn_wait[f];
      fn_can_express[f] = !pop_here && express_now;
      fn_ready[f] = fn_queued[f] && room_now && !fn_wait[f] && !fn_flush[f] &&
          !(fn_express[f] && (free_count != '0));
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      ctx_func[c] = xfer_q[c].func;
      ctx_buf[c] = xfer_q[c].buf_addr;
      ctx_pos[c] = seg_pos_q[c];
      ctx_to_ctrl[c] = xfer_q[c].to_ctrl;
      ctx_small[c] = (xfer_q[c].length <= XFER_LEN_W'(CHUNK_BYTES));
      offer[c] = busy_q[c] && !stop_q[c] && !err_q[c] && (seg_state_q[c] == SEG_RUN) &&
          (seg_rem_q[c] != '0);
      chunk_len[c] = ((xfer_q[c].length - req_pos_q[c]) > XFER_LEN_W'(CHUNK_BYTES)) ?
          XFER_LEN_W'(CHUNK_BYTES) : (xfer_q[c].length - req_pos_q[c]);
      want_prp[c] = busy_q[c] && !stop_q[c] && !err_q[c] && !chunk_open_q[c] && !prp_done_q[c] &&
          (segq_count_q[c] == '0);
      want_atc[c] = busy_q[c] && (seg_state_q[c] == SEG_XLATE) && !stop_q[c] && !err_q[c];
      want_rel[c] = busy_q[c] && (seg_state_q[c] == SEG_DRAIN) && (outst_q[c] == '0);
      finished[c] = busy_q[c] && !chunk_open_q[c] && (outst_q[c] == '0) &&
          (seg_state_q[c] == SEG_NONE) && !(wr_hdr_pend_q && (wr_hdr_ctx_q == CTX_W'(c))) &&
          (stop_q[c] || err_q[c] || (prp_done_q[c] && (segq_count_q[c] == '0)));
      want_done[c] = finished[c];
    end
  end

  // Parking. A context that has waited PARK_WAIT cycles for its translation and has nothing else in
  // flight is parked when only the reserve is free and another function has a transfer ready, or a
  // parked transfer waits to resume. The choice is registered and checked again before the write.
  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      fn_reset[f] = (life_fn_state[f] == FN_RESET);
      fn_fail[f]  = (life_fn_state[f] == FN_FATAL) || !fn_bme[f];
    end
    ready_any   = (fn_ready != '0);
    ready_many  = ((fn_ready & (fn_ready - 1'b1)) != '0);
    ready_first = '0;
    for (int f = NUM_FUNC - 1; f >= 0; f--) begin
      if (fn_ready[f]) begin
        ready_first = FUNC_IDX_W'(f);
      end
    end
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      ctx_stopping[c] = (track_dma_abort_valid && (track_dma_abort_tag == xfer_q[c].tag)) ||
          (xfer_q[c].gen != life_fn_gen[xfer_q[c].func]) ||
          fn_reset[xfer_q[c].func[FUNC_IDX_W-1:0]] || fn_fail[xfer_q[c].func[FUNC_IDX_W-1:0]];
      park_quiet[c] = busy_q[c] && !stop_q[c] && !err_q[c] && !ctx_stopping[c] &&
          (seg_state_q[c] == SEG_XWAIT) && (xwait_q[c] == WAIT_W'(PARK_WAIT)) &&
          !chunk_open_q[c] && (outst_q[c] == '0) &&
          !(wr_hdr_pend_q && (wr_hdr_ctx_q == CTX_W'(c))) &&
          !(dma_prp_req_valid && (prp_ctx == CTX_W'(c))) &&
          !(atc_dma_rsp_valid && (atc_dma_rsp.id == ATC_REQ_ID_W'(ctx_id_q[c])));
      park_want[c] = park_quiet[c] && (resume_hold || ready_many ||
          (ready_any && (ready_first != xfer_q[c].func[FUNC_IDX_W-1:0])));
    end
    park_pick_ctx = rr_pick(park_want, '0, park_pick_found);
    park_go = park_sel_q && park_quiet[park_ctx_q];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_sel_q <= 1'b0;
      park_ctx_q <= '0;
    end else begin
      park_sel_q <= !park_sel_q && park_pick_found &&
          (free_count <= (CTX_W + 1)'(RESERVE_CTX)) && park_room;
      if (park_pick_found) begin
        park_ctx_q <= park_pick_ctx;
      end
    end
  end

  always_comb begin
    park_data.xfer = xfer_q[park_ctx_q];
    park_data.req_pos = req_pos_q[park_ctx_q];
    park_data.prp_done = prp_done_q[park_ctx_q];
    park_data.segq = segq_q[park_ctx_q];
    park_data.segq_count = segq_count_q[park_ctx_q];
    park_data.segq_rd = segq_rd_q[park_ctx_q];
    park_data.seg_addr = seg_addr_q[park_ctx_q];
    park_data.seg_rem = seg_rem_q[park_ctx_q];
    park_data.seg_pos = seg_pos_q[park_ctx_q];
  end

  bnv_dma_park #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_ID  (NUM_ID)
  ) u_park (
      .clk(clk),
      .rst_n(rst_n),
      .id_free_valid(id_free_valid),
      .id_free(id_free),
      .id_take(atc_take),
      .id_take_id(atc_id),
      .atc_dma_rsp_valid(atc_dma_rsp_valid),
      .atc_dma_rsp(atc_dma_rsp),
      .park_room(park_room),
      .park_valid(park_go),
      .park_id(ctx_id_q[park_ctx_q]),
      .park_data(park_data),
      .track_dma_abort_valid(track_dma_abort_valid),
      .track_dma_abort_tag(track_dma_abort_tag),
      .fn_reset(fn_reset),
      .fn_fail(fn_fail),
      .life_fn_gen(life_fn_gen),
      .ctx_room(bulk_room),
      .resume_hold(resume_hold),
      .resume_valid(resume_valid),
      .resume_data(resume_data),
      .resume_page(resume_page),
      .resume_at(resume_at),
      .resume_epoch(resume_epoch),
      .end_valid(park_end_valid),
      .end_ready(park_end_ready),
      .end_done(park_end_done),
      .end_func(park_end_func),
      .rel_valid(park_rel_valid),
      .rel_ready(park_rel_ready),
      .rel(park_rel),
      .fn_wait(fn_wait)
  );

  // PRP chunk requests
  always_comb begin
    prp_pick_ctx = rr_pick(want_prp, prp_rr_q, prp_pick_found);
    prp_pick_req.ctx = prp_pick_ctx;
    prp_pick_req.tag = xfer_q[prp_pick_ctx].tag;
    prp_pick_req.func = xfer_q[prp_pick_ctx].func;
    prp_pick_req.gen = xfer_q[prp_pick_ctx].gen;
    prp_pick_req.offset = xfer_q[prp_pick_ctx].offset + 32'(req_pos_q[prp_pick_ctx]);
    prp_pick_req.length = chunk_len[prp_pick_ctx];
    prp_pick_req.total = xfer_q[prp_pick_ctx].total;
    prp_pick_req.prp1 = xfer_q[prp_pick_ctx].prp1;
    prp_pick_req.prp2 = xfer_q[prp_pick_ctx].prp2;
  end

  // The pick is registered for timing and made again every cycle, so the port shows last cycle's
  // choice. It is withdrawn once its context no longer wants a chunk, which drops a stopped
  // context's request as before and leaves a bubble after every take.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prp_req_valid_q <= 1'b0;
      prp_req_q <= '0;
    end else begin
      prp_req_valid_q <= prp_pick_found;
      if (prp_pick_found) begin
        prp_req_q <= prp_pick_req;
      end
    end
  end

  assign prp_ctx = prp_req_q.ctx;
  assign dma_prp_req_valid = prp_req_valid_q && want_prp[prp_ctx];
  assign dma_prp_req = prp_req_q;

  // Ready only once out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Contexts whose transfer has neither ended nor stopped, so the PRP engine may read their lists
  assign dma_prp_ctx_live = busy_q & ~stop_q & ~err_q;

  // Each context asks for a chunk only with both queue slots free, so segments are always taken
  assign prp_dma_seg_ready = run_q;

  // Translation requests and releases
  always_comb begin
    atc_ctx = rr_pick(want_atc, atc_rr_q, atc_found);
    // A request waiting for ready keeps its context
    if (atc_hold_q) begin
      atc_ctx   = atc_hold_ctx_q;
      atc_found = 1'b1;
    end
    // Each request takes a free id, which the park store guarantees while a context asks
    atc_id = atc_hold_q ? atc_hold_id_q : id_free;
    atc_id_valid = atc_hold_q || id_free_valid;
    dma_atc_req_valid = atc_found && atc_id_valid;
    dma_atc_req.func = xfer_q[atc_ctx].func;
    dma_atc_req.gen = xfer_q[atc_ctx].gen;
    dma_atc_req.page = seg_addr_q[atc_ctx][ADDR_W-1:12];
    dma_atc_req.write = !xfer_q[atc_ctx].to_ctrl;
    dma_atc_req.id = ATC_REQ_ID_W'(atc_id);
    rel_found = 1'b0;
    rel_ctx = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      if (!rel_found && want_rel[c]) begin
        rel_found = 1'b1;
        rel_ctx   = CTX_W'(c);
      end
    end
    // A dropped MWr owes its segment's release and goes first, a context's release waits a cycle
    if (c2h_drop_rel_valid) begin
      rel_found = 1'b0;
    end
    // A parked transfer that ends here goes next
    park_rel_ready = !c2h_drop_rel_valid;
    if (park_rel_valid) begin
      rel_found = 1'b0;
    end
    rel_valid = rel_found || c2h_drop_rel_valid || park_rel_valid;
    if (c2h_drop_rel_valid) begin
      rel = c2h_drop_rel;
    end else if (park_rel_valid) begin
      rel = park_rel;
    end else begin
      rel.func  = xfer_q[rel_ctx].func;
      rel.epoch = seg_epoch_q[rel_ctx];
    end
    done_found = 1'b0;
    done_ctx = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      if (!done_found && want_done[c]) begin
        done_found = 1'b1;
        done_ctx   = CTX_W'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prp_rr_q <= '0;
      atc_rr_q <= '0;
      atc_hold_q <= 1'b0;
      atc_hold_ctx_q <= '0;
      atc_hold_id_q <= '0;
    end else begin
      atc_hold_q <= dma_atc_req_valid && !dma_atc_req_ready;
      atc_hold_ctx_q <= atc_ctx;
      atc_hold_id_q <= atc_id;
      if (dma_prp_req_valid && dma_prp_req_ready) begin
        prp_rr_q <= prp_ctx + 1'b1;
      end
      if (atc_take) begin
        atc_rr_q <= atc_ctx + 1'b1;
      end
    end
  end

  assign atc_take = dma_atc_req_valid && dma_atc_req_ready;

  // The transmit port holds one DMA MWr at most until it sends or cuts its header. Its context
  // stays open until then, so a write cut behind a TX stall never reports success.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_hdr_pend_q <= 1'b0;
      wr_hdr_ctx_q  <= '0;
    end else if (c2h_sop_valid) begin
      wr_hdr_pend_q <= 1'b1;
      wr_hdr_ctx_q  <= c2h_sop_ctx;
    end else if (tx_dma_wr_hdr_valid) begin
      wr_hdr_pend_q <= 1'b0;
    end
  end

  // XFER_DONE queue. A dead XFER goes first, then a parked transfer that ends without a context,
  // and a finished context waits a cycle.
  assign done_from_dead = dead_valid_q;
  assign done_from_park = !dead_valid_q && park_end_valid;
  assign done_from_ctx = !dead_valid_q && !park_end_valid && done_found;
  assign park_end_ready = !dead_valid_q && done_push_ready;
  assign done_func = done_from_park ? park_end_func : xfer_q[done_ctx].func;

  bnv_fifo #(
      .DEPTH(NUM_CTX),
      .WIDTH($bits(xfer_done_t))
  ) u_done_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(done_from_dead || done_from_park || done_from_ctx),
      .push_ready(done_push_ready),
      .push_data(done_from_dead ? dead_done_q :
                 (done_from_park ? park_end_done : {xfer_q[done_ctx].tag, status_q[done_ctx]})),
      .pop_valid(dma_track_done_valid),
      .pop_ready(dma_track_done_ready),
      .pop_data(dma_track_done),
      .count(done_count)
  );

  // Context state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        busy_q[c] <= 1'b0;
        xfer_q[c] <= '0;
        req_pos_q[c] <= '0;
        chunk_open_q[c] <= 1'b0;
        prp_done_q[c] <= 1'b0;
        segq_q[c] <= '0;
        segq_count_q[c] <= '0;
        segq_rd_q[c] <= 1'b0;
        seg_state_q[c] <= SEG_NONE;
        seg_addr_q[c] <= '0;
        seg_rem_q[c] <= '0;
        seg_pos_q[c] <= '0;
        seg_at_q[c] <= 1'b0;
        seg_epoch_q[c] <= '0;
        outst_q[c] <= '0;
        stop_q[c] <= 1'b0;
        err_q[c] <= 1'b0;
        status_q[c] <= ST_SUCCESS;
        ctx_id_q[c] <= '0;
        xwait_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        logic seg_push;
        logic seg_pop;
        logic stop_now;
        logic status_open;
        logic [OUTST_W-1:0] outst_inc;
        logic [OUTST_W-1:0] outst_dec;
        seg_push = prp_dma_seg_valid && (prp_dma_seg.ctx == CTX_W'(c));
        seg_pop  = 1'b0;

        // A transfer keeps the status of the first stop or error that ended it. A stop wins a tie
        // with an error, because a failure that follows a reset or an abort is an answer the
        // transfer's owner has already given up on.
        stop_now = busy_q[c] && !stop_q[c] &&
            ((track_dma_abort_valid && (track_dma_abort_tag == xfer_q[c].tag)) ||
             (xfer_q[c].gen != life_fn_gen[xfer_q[c].func]) ||
             (life_fn_state[xfer_q[c].func] == FN_FATAL) ||
             !fn_bme[xfer_q[c].func[FUNC_IDX_W-1:0]]);
        status_open = !stop_q[c] && !err_q[c] && !stop_now;

        // Stop conditions, which also bring bus mastering to the offer a cycle late
        if (busy_q[c] && !stop_q[c]) begin
          if (track_dma_abort_valid && (track_dma_abort_tag == xfer_q[c].tag)) begin
            stop_q[c]   <= 1'b1;
            status_q[c] <= err_q[c] ? status_q[c] : ST_ABORT_REQUESTED;
          end else if (xfer_q[c].gen != life_fn_gen[xfer_q[c].func]) begin
            stop_q[c]   <= 1'b1;
            status_q[c] <= err_q[c] ? status_q[c] : ST_ABORT_REQUESTED;
          end else if ((life_fn_state[xfer_q[c].func] == FN_FATAL) ||
                       !fn_bme[xfer_q[c].func[FUNC_IDX_W-1:0]]) begin
            stop_q[c]   <= 1'b1;
            status_q[c] <= err_q[c] ? status_q[c] : ST_DATA_XFER_ERROR;
          end
        end

        // PRP chunk issue and segments
        if (dma_prp_req_valid && dma_prp_req_ready && (prp_ctx == CTX_W'(c))) begin
          chunk_open_q[c] <= 1'b1;
          req_pos_q[c] <= req_pos_q[c] + chunk_len[c];
        end
        if (seg_push) begin
          if (prp_dma_seg.last) begin
            chunk_open_q[c] <= 1'b0;
            if (req_pos_q[c] == xfer_q[c].length) begin
              prp_done_q[c] <= 1'b1;
            end
          end
          if (prp_dma_seg.err) begin
            prp_done_q[c] <= 1'b1;
          end
        end

        // Head segment moves to the active slot
        if ((seg_state_q[c] == SEG_NONE) && (segq_count_q[c] != '0)) begin
          seg_pop = 1'b1;
          if (segq_q[c][segq_rd_q[c]].err || stop_q[c] || err_q[c]) begin
            if (segq_q[c][segq_rd_q[c]].err && !err_q[c]) begin
              err_q[c] <= 1'b1;
              if (status_open) begin
                status_q[c] <= segq_q[c][segq_rd_q[c]].status;
              end
            end
          end else begin
            seg_state_q[c] <= SEG_XLATE;
            seg_addr_q[c]  <= segq_q[c][segq_rd_q[c]].addr;
            seg_rem_q[c]   <= segq_q[c][segq_rd_q[c]].len;
          end
        end
        if (seg_push) begin
          segq_q[c][segq_rd_q[c]^segq_count_q[c][0]] <= {
            prp_dma_seg.addr, prp_dma_seg.len, prp_dma_seg.err, prp_dma_seg.status
          };
        end
        if (seg_pop) begin
          segq_rd_q[c] <= !segq_rd_q[c];
        end
        if (seg_push != seg_pop) begin
          segq_count_q[c] <= seg_push ? segq_count_q[c] + 1'b1 : segq_count_q[c] - 1'b1;
        end

        // Translation. A stopped context drops a segment it has not asked for yet, so a function
        // without bus mastering sends no more translation requests.
        if ((seg_state_q[c] == SEG_XLATE) && (stop_q[c] || err_q[c]) &&
            !(atc_hold_q && (atc_hold_ctx_q == CTX_W'(c)))) begin
          seg_state_q[c] <= SEG_NONE;
        end
        if (atc_take && (atc_ctx == CTX_W'(c))) begin
          seg_state_q[c] <= SEG_XWAIT;
          ctx_id_q[c] <= atc_id;
        end
        if ((seg_state_q[c] == SEG_XWAIT) && (xwait_q[c] != WAIT_W'(PARK_WAIT))) begin
          xwait_q[c] <= xwait_q[c] + 1'b1;
        end else if (seg_state_q[c] != SEG_XWAIT) begin
          xwait_q[c] <= '0;
        end
        if (atc_dma_rsp_valid && busy_q[c] && (atc_dma_rsp.id == ATC_REQ_ID_W'(ctx_id_q[c])) &&
            (seg_state_q[c] == SEG_XWAIT)) begin
          if (atc_dma_rsp.ok) begin
            seg_state_q[c] <= SEG_RUN;
            seg_addr_q[c] <= {atc_dma_rsp.page, seg_addr_q[c][11:0]};
            seg_at_q[c] <= atc_dma_rsp.at;
            seg_epoch_q[c] <= atc_dma_rsp.epoch;
          end else begin
            seg_state_q[c] <= SEG_NONE;
            if (!err_q[c]) begin
              err_q[c] <= 1'b1;
              if (status_open) begin
                status_q[c] <= ST_DATA_XFER_ERROR;
              end
            end
          end
        end

        // Movers take bytes; the MWr that ends a segment carries its release
        if (c2h_take_valid && (c2h_take_ctx == CTX_W'(c))) begin
          seg_addr_q[c] <= seg_addr_q[c] + ADDR_W'(c2h_take_len);
          seg_rem_q[c]  <= seg_rem_q[c] - c2h_take_len;
          seg_pos_q[c]  <= seg_pos_q[c] + XFER_LEN_W'(c2h_take_len);
          if (c2h_take_len == seg_rem_q[c]) begin
            seg_state_q[c] <= SEG_NONE;
          end
        end
        if (h2c_take_valid && (h2c_take_ctx == CTX_W'(c))) begin
          seg_addr_q[c] <= seg_addr_q[c] + ADDR_W'(h2c_take_len);
          seg_rem_q[c]  <= seg_rem_q[c] - h2c_take_len;
          seg_pos_q[c]  <= seg_pos_q[c] + XFER_LEN_W'(h2c_take_len);
          if (h2c_take_len == seg_rem_q[c]) begin
            seg_state_q[c] <= SEG_DRAIN;
          end
        end

        // A segment left early by a stop still owes its release
        if ((seg_state_q[c] == SEG_RUN) && (stop_q[c] || err_q[c]) &&
            !(c2h_take_valid && (c2h_take_ctx == CTX_W'(c))) &&
            !(h2c_take_valid && (h2c_take_ctx == CTX_W'(c)))) begin
          seg_state_q[c] <= SEG_DRAIN;
        end
        if (rel_found && (rel_ctx == CTX_W'(c))) begin
          seg_state_q[c] <= SEG_NONE;
        end

        // Outstanding TLPs and reads
        outst_inc = ((c2h_take_valid && (c2h_take_ctx == CTX_W'(c))) ? OUTST_W'(1) : '0) +
            ((h2c_take_valid && (h2c_take_ctx == CTX_W'(c))) ? OUTST_W'(1) : '0);
        outst_dec = ((c2h_tlp_done_valid && (c2h_tlp_done_ctx == CTX_W'(c))) ? OUTST_W'(1) : '0) +
            ((h2c_done_valid && (h2c_done_ctx == CTX_W'(c))) ? OUTST_W'(1) : '0) +
            ((h2c_drop_valid && (h2c_drop_ctx == CTX_W'(c))) ? OUTST_W'(1) : '0);
        outst_q[c] <= outst_q[c] + outst_inc - outst_dec;
        if ((c2h_err_valid && (c2h_err_ctx == CTX_W'(c))) ||
            (c2h_drop_valid && (c2h_drop_ctx == CTX_W'(c))) ||
            (h2c_err_valid && (h2c_err_ctx == CTX_W'(c))) ||
            (h2c_done_valid && h2c_done_err && (h2c_done_ctx == CTX_W'(c))) ||
            (tx_dma_wr_hdr_valid && tx_dma_wr_hdr_cut && (wr_hdr_ctx_q == CTX_W'(c)))) begin
          if (!err_q[c]) begin
            err_q[c] <= 1'b1;
            if (status_open) begin
              status_q[c] <= ST_DATA_XFER_ERROR;
            end
          end
        end

        // Completion and a new transfer
        if (done_from_ctx && done_push_ready && (done_ctx == CTX_W'(c))) begin
          busy_q[c] <= 1'b0;
        end
        // Parking frees the context, and a resume refills a free one with the answer applied
        if (park_go && (park_ctx_q == CTX_W'(c))) begin
          busy_q[c] <= 1'b0;
          seg_state_q[c] <= SEG_NONE;
        end
        if (resume_valid && (free_ctx == CTX_W'(c))) begin
          busy_q[c] <= 1'b1;
          xfer_q[c] <= resume_data.xfer;
          req_pos_q[c] <= resume_data.req_pos;
          chunk_open_q[c] <= 1'b0;
          prp_done_q[c] <= resume_data.prp_done;
          segq_q[c] <= resume_data.segq;
          segq_count_q[c] <= resume_data.segq_count;
          segq_rd_q[c] <= resume_data.segq_rd;
          seg_state_q[c] <= SEG_RUN;
          seg_addr_q[c] <= {resume_page, resume_data.seg_addr[11:0]};
          seg_rem_q[c] <= resume_data.seg_rem;
          seg_pos_q[c] <= resume_data.seg_pos;
          seg_at_q[c] <= resume_at;
          seg_epoch_q[c] <= resume_epoch;
          outst_q[c] <= '0;
          err_q[c] <= 1'b0;
          stop_q[c] <= 1'b0;
          status_q[c] <= ST_SUCCESS;
        end
        if (pop_live && (free_ctx == CTX_W'(c))) begin
          busy_q[c] <= 1'b1;
          xfer_q[c] <= pop_xfer;
          req_pos_q[c] <= '0;
          chunk_open_q[c] <= 1'b0;
          prp_done_q[c] <= 1'b0;
          segq_count_q[c] <= '0;
          segq_rd_q[c] <= 1'b0;
          seg_state_q[c] <= SEG_NONE;
          seg_pos_q[c] <= '0;
          outst_q[c] <= '0;
          err_q[c] <= 1'b0;
          stop_q[c] <= 1'b0;
          status_q[c] <= ST_SUCCESS;
        end
      end
    end
  end

  // Contexts per function
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_ctx_q <= '0;
    end else begin
      for (int unsigned f = 0; f < NUM_FUNC; f++) begin
        logic inc;
        logic dec;
        inc = pop_live && (pop_xfer.func == FUNC_W'(f));
        dec = (done_from_park || done_from_ctx) && done_push_ready && (done_func == FUNC_W'(f));
        if (inc != dec) begin
          fn_ctx_q[f] <= inc ? fn_ctx_q[f] + 1'b1 : fn_ctx_q[f] - 1'b1;
        end
      end
    end
  end

  // Transfers of a function with no other transfer open or queued take either mover's express path
  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      fn_one_xfer[f] = (fn_ctx_q[f] == (CTX_W + 1)'(1)) && !fn_queued[f];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_express_q <= '0;
      ctx_light_q   <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        ctx_express_q[c] <= fn_one_xfer[xfer_q[c].func[FUNC_IDX_W-1:0]];
        ctx_light_q[c]   <= fn_light_q[xfer_q[c].func[FUNC_IDX_W-1:0]];
      end
    end
  end

  bnv_dma_c2h #(
      .NUM_FUNC(NUM_FUNC)
  ) u_c2h (
      .clk(clk),
      .rst_n(rst_n),
      .offer(offer & ~ctx_to_ctrl),
      .ctx_express(ctx_express_q),
      .ctx_light(ctx_light_q),
      .ctx_func(ctx_func),
      .ctx_buf(ctx_buf),
      .ctx_pos(ctx_pos),
      .ctx_addr(seg_addr_q),
      .ctx_rem(seg_rem_q),
      .ctx_at(seg_at_q),
      .ctx_epoch(seg_epoch_q),
      .take_valid(c2h_take_valid),
      .take_ctx(c2h_take_ctx),
      .take_len(c2h_take_len),
      .tlp_done_valid(c2h_tlp_done_valid),
      .tlp_done_ctx(c2h_tlp_done_ctx),
      .sop_valid(c2h_sop_valid),
      .sop_ctx(c2h_sop_ctx),
      .err_valid(c2h_err_valid),
      .err_ctx(c2h_err_ctx),
      .drop_valid(c2h_drop_valid),
      .drop_ctx(c2h_drop_ctx),
      .drop_rel_valid(c2h_drop_rel_valid),
      .drop_rel(c2h_drop_rel),
      .bytes_valid(c2h_bytes_valid),
      .bytes_func(c2h_bytes_func),
      .bytes_count(c2h_bytes_count),
      .dma_tx_wr_valid(dma_tx_wr_valid),
      .dma_tx_wr_ready(dma_tx_wr_ready),
      .dma_tx_wr_hdr(dma_tx_wr_hdr),
      .dma_tx_wr_data(dma_tx_wr_data),
      .dma_tx_wr_last(dma_tx_wr_last),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .fn_bme(fn_bme),
      .fn_mps(fn_mps)
  );

  bnv_dma_h2c #(
      .NUM_FUNC(NUM_FUNC)
  ) u_h2c (
      .clk(clk),
      .rst_n(rst_n),
      .offer(offer & ctx_to_ctrl),
      .ctx_express(ctx_express_q),
      .ctx_small(ctx_small),
      .ctx_func(ctx_func),
      .ctx_buf(ctx_buf),
      .ctx_pos(ctx_pos),
      .ctx_addr(seg_addr_q),
      .ctx_rem(seg_rem_q),
      .ctx_at(seg_at_q),
      .take_valid(h2c_take_valid),
      .take_ctx(h2c_take_ctx),
      .take_len(h2c_take_len),
      .done_valid(h2c_done_valid),
      .done_ctx(h2c_done_ctx),
      .done_err(h2c_done_err),
      .drop_valid(h2c_drop_valid),
      .drop_ctx(h2c_drop_ctx),
      .err_valid(h2c_err_valid),
      .err_ctx(h2c_err_ctx),
      .bytes_valid(h2c_bytes_valid),
      .bytes_ready(h2c_bytes_ready),
      .bytes_func(h2c_bytes_func),
      .bytes_count(h2c_bytes_count),
      .dma_tx_rd_valid(dma_tx_rd_valid),
      .dma_tx_rd_ready(dma_tx_rd_ready),
      .dma_tx_rd_hdr(dma_tx_rd_hdr),
      .dma_tx_rd_data(dma_tx_rd_data),
      .dma_tx_rd_last(dma_tx_rd_last),
      .rx_dma_cpl_valid(rx_dma_cpl_valid),
      .rx_cpl_beat(rx_cpl_beat),
      .tx_rd_drop_valid(tx_rd_drop_valid),
      .tx_rd_drop_tag(tx_rd_drop_tag),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .h2c_fn_busy(h2c_fn_busy),
      .fn_bme(fn_bme),
      .fn_mrrs(fn_mrrs),
      .fn_rid(fn_rid),
      .fw_glb_cfg(fw_glb_cfg)
  );

  // Bytes moved, writes first
  assign bytes_valid = c2h_bytes_valid || h2c_bytes_valid;
  assign h2c_bytes_ready = !c2h_bytes_valid;

  // Releases and byte counts leave a cycle late from flops, because the write path behind them
  // sees the TX ready and the receivers are the translation cache and the arbiter.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_atc_rel_valid <= 1'b0;
      dma_atc_rel <= '0;
      dma_arb_bytes_valid <= 1'b0;
      dma_arb_bytes_func <= '0;
      dma_arb_bytes_count <= '0;
    end else begin
      dma_atc_rel_valid <= rel_valid;
      if (rel_valid) begin
        dma_atc_rel <= rel;
      end
      dma_arb_bytes_valid <= bytes_valid;
      if (bytes_valid) begin
        dma_arb_bytes_func  <= c2h_bytes_valid ? c2h_bytes_func : h2c_bytes_func;
        dma_arb_bytes_count <= c2h_bytes_valid ? c2h_bytes_count : h2c_bytes_count;
      end
    end
  end

  always_comb begin
    for (int unsigned f = 0; f < NUM_FUNC; f++) begin
      dma_fn_busy[f] = fn_queued[f] || (fn_ctx_q[f] != '0) || h2c_fn_busy[f] ||
          (dead_valid_q && (dead_func_q == FUNC_W'(f)));
    end
  end

endmodule
