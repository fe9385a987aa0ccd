// Assertions for the command tracker
module bnv_track_sva
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned NUM_TAG  = bnv_pkg::FULL_NUM_TAG
) (
    input logic clk,
    input logic rst_n,
    input logic fetch_track_sqe_valid,
    input logic fetch_track_sqe_ready,
    input sqe_msg_t fetch_track_sqe,
    input logic fetch_track_express_valid,
    input logic fetch_track_express_ready,
    input sqe_msg_t fetch_track_express,
    input logic be_cmd_valid,
    input logic be_cmd_ready,
    input be_cmd_t be_cmd,
    input logic be_rsp_valid,
    input logic be_rsp_ready,
    input be_rsp_t be_rsp,
    input logic track_qctx_cmd_valid,
    input logic track_qctx_cmd_ready,
    input qcmd_t track_qctx_cmd,
    input logic qctx_track_rsp_valid,
    input logic qctx_track_rsp_ready,
    input qcmd_rsp_t qctx_track_rsp,
    input logic track_dma_xfer_valid,
    input logic track_dma_xfer_ready,
    input xfer_req_t track_dma_xfer,
    input logic dma_track_done_valid,
    input logic dma_track_done_ready,
    input xfer_done_t dma_track_done,
    input logic track_cpl_cqe_valid,
    input logic track_cpl_cqe_ready,
    input cqe_req_t track_cpl_cqe,
    input logic track_arb_slot_valid,
    input logic track_arb_slot_ready,
    input slot_req_t track_arb_slot,
    input logic track_fw_event_valid,
    input logic track_fw_event_ready,
    input fw_event_t track_fw_event,
    input logic arb_track_slot_grant_valid,
    input logic init_done,
    input logic express_ok,
    input logic free_push,
    input logic info_wr_en,
    input logic dyn_wr_en,
    input logic [TAG_W-1:0] e1_tag_q,
    input logic [1:0] e1_xfer_out,
    input logic beq_push,
    input logic beq_push_ready,
    input logic dmaq_push,
    input logic dmaq_push_ready,
    input logic cqe_push,
    input logic cqeq_push_ready,
    input logic [2:0] cqeq_count,
    input logic [NUM_FUNC-1:0][2:0] cqe_queued_q,
    input logic [NUM_FUNC-1:0][CPL_ROOM_W-1:0] cpl_track_room,
    input logic qcq_push,
    input logic qcq_push_ready,
    input logic slotq_push,
    input logic slotq_push_ready,
    input logic grant_push_ready,
    input logic abort_sq_active,
    input logic qctx_track_sqabort_valid,
    input logic alloc_admin,
    input logic [FUNC_W-1:0] alloc_func,
    input logic credit_admin,
    input logic [FUNC_W-1:0] credit_func,
    input logic sweep_valid,
    input logic sweep_taken,
    input logic sweep_lap_end,
    input logic free_now,
    input logic cqe_ok,
    input logic slot_ok,
    input logic [NUM_FUNC-1:0] track_dma_fn_light
);

  logic reset_seen;

  bnv_sva_reset u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen)
  );

  localparam int unsigned TADDR_W = $clog2(NUM_TAG);

  // Handshakes out of the tracker hold until taken
  a_be_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_cmd_valid && !be_cmd_ready |=> be_cmd_valid && $stable(
      be_cmd
  ));
  a_qctx_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_qctx_cmd_valid && !track_qctx_cmd_ready |=> track_qctx_cmd_valid &&
      $stable(
      track_qctx_cmd
  ));
  a_dma_xfer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_dma_xfer_valid && !track_dma_xfer_ready |=> track_dma_xfer_valid &&
      $stable(
      track_dma_xfer
  ));
  a_cqe_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_cpl_cqe_valid && !track_cpl_cqe_ready |=> track_cpl_cqe_valid &&
      $stable(
      track_cpl_cqe
  ));
  a_slot_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_arb_slot_valid && !track_arb_slot_ready |=> track_arb_slot_valid &&
      $stable(
      track_arb_slot
  ));
  a_event_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_fw_event_valid && !track_fw_event_ready |=> track_fw_event_valid &&
      $stable(
      track_fw_event
  ));

  // Handshakes into the tracker, checked on the neighbours
  a_sqe_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_track_sqe_valid && !fetch_track_sqe_ready |=> fetch_track_sqe_valid &&
      $stable(
      fetch_track_sqe
  ));
  a_express_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_track_express_valid && !fetch_track_express_ready |=> fetch_track_express_valid &&
      $stable(
      fetch_track_express
  ));
  a_be_rsp_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_rsp_valid && !be_rsp_ready |=> be_rsp_valid && $stable(
      be_rsp
  ));
  a_done_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_track_done_valid && !dma_track_done_ready |=> dma_track_done_valid &&
      $stable(
      dma_track_done
  ));
  a_qrsp_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    qctx_track_rsp_valid && !qctx_track_rsp_ready |=> qctx_track_rsp_valid &&
      $stable(
      qctx_track_rsp
  ));

  // No SQE is taken before the free list is filled
  a_no_sqe_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    !init_done |-> !fetch_track_sqe_ready && !fetch_track_express_ready);

  // One SQE per cycle over both streams, and a waiting express SQE goes first while its lane has
  // room
  a_one_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(fetch_track_sqe_ready && fetch_track_express_ready));
  a_express_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_track_sqe_ready |-> !(fetch_track_express_valid && express_ok));

  // Output FIFOs are pushed only against the room checked at entry
  a_beq_room :
  assert property (@(posedge clk) disable iff (!rst_n) beq_push |-> beq_push_ready);
  a_dmaq_room :
  assert property (@(posedge clk) disable iff (!rst_n) dmaq_push |-> dmaq_push_ready);
  a_cqeq_room :
  assert property (@(posedge clk) disable iff (!rst_n) cqe_push |-> cqeq_push_ready);

  // The CQE FIFO holds only CQEs that fit the completion engine's room for their function
  always_comb begin
    int queued;
    queued = 0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      queued += int'(cqe_queued_q[f]);
    end
    if (rst_n && reset_seen) begin
      a_cqeq_count : assert (queued == int'(cqeq_count));
    end
  end

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_room
    a_cqe_within_room :
    assert property (@(posedge clk) disable iff (!rst_n) cqe_queued_q[f] <= 3'(cpl_track_room[f]));
  end
  a_qcq_room :
  assert property (@(posedge clk) disable iff (!rst_n) qcq_push |-> qcq_push_ready);
  a_slotq_room :
  assert property (@(posedge clk) disable iff (!rst_n) slotq_push |-> slotq_push_ready);
  a_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    arb_track_slot_grant_valid |-> grant_push_ready);

  // No tag is freed with a transfer outstanding
  a_free_no_xfer :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> (e1_xfer_out == '0));

  // Every allocated tag is freed exactly once
  logic [NUM_TAG-1:0] live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      if (info_wr_en) begin
        live_q[e1_tag_q[TADDR_W-1:0]] <= 1'b1;
      end
      if (free_push) begin
        live_q[e1_tag_q[TADDR_W-1:0]] <= 1'b0;
      end
    end
  end

  a_alloc_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    info_wr_en |-> !live_q[e1_tag_q[TADDR_W-1:0]]);
  a_free_live_tag :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> live_q[e1_tag_q[TADDR_W-1:0]]);

  // Admin commands of a function hold at most its own admin slots. The arbiter grants an admin
  // command only against a free admin slot, and a slot comes back with the tag's credit release.
  localparam int unsigned ADMIN_CNT_W = $clog2(NUM_TAG + 1);
  logic [NUM_FUNC-1:0][ADMIN_CNT_W-1:0] admin_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_held_q <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        admin_held_q[f] <= admin_held_q[f] +
            ADMIN_CNT_W'(info_wr_en && alloc_admin && (alloc_func == FUNC_W'(f))) -
            ADMIN_CNT_W'(free_push && credit_admin && (credit_func == FUNC_W'(f)));
      end
    end
  end

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_admin
    a_admin_slots :
    assert property (@(posedge clk) disable iff (!rst_n)
      admin_held_q[f] <= ADMIN_CNT_W'(TAG_ADMIN_PER_FUNC));
  end

  // The entry's command fields are written only together with its state, which the entry RAM's
  // write enable relies on
  a_info_with_state :
  assert property (@(posedge clk) disable iff (!rst_n) info_wr_en |-> dyn_wr_en);

  // Sweep lap bound. Every tag costs one cycle and a visit at most one more, besides the cycles
  // in which a free takes the pipeline or the CQE or slot queue has no room for the visit.
  localparam int unsigned LAP_W = 32;
  localparam int unsigned LAP_LIMIT = 2 * NUM_TAG + 8;
  logic lap_seen_q;
  logic [LAP_W-1:0] lap_cycles_q;
  logic [LAP_W-1:0] lap_held_q;
  logic lap_close;

  assign lap_close = sweep_valid && sweep_taken && sweep_lap_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lap_seen_q   <= 1'b0;
      lap_cycles_q <= '0;
      lap_held_q   <= '0;
    end else if (lap_close) begin
      lap_seen_q   <= 1'b1;
      lap_cycles_q <= '0;
      lap_held_q   <= '0;
    end else begin
      lap_cycles_q <= lap_cycles_q + 1'b1;
      lap_held_q   <= lap_held_q + LAP_W'(sweep_valid && (free_now || !(cqe_ok && slot_ok)));
    end
  end

  a_sweep_lap_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    lap_close && lap_seen_q |-> lap_cycles_q <= LAP_W'(LAP_LIMIT) + lap_held_q);

  // Light flags against our own count of I/O entries held
  localparam int unsigned HELD_W = $clog2(NUM_TAG + 1);
  logic [NUM_FUNC-1:0][HELD_W-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        held_q[f] <= held_q[f] + HELD_W'(info_wr_en && !alloc_admin && (alloc_func == FUNC_W'(f))) -
            HELD_W'(free_push && !credit_admin && (credit_func == FUNC_W'(f)));
      end
    end
  end

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_light
    a_light_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      track_dma_fn_light[f] == (held_q[f] <= HELD_W'(1)));
  end

  // One SQ deletion at a time
  a_one_sq_scope :
  assert property (@(posedge clk) disable iff (!rst_n)
    qctx_track_sqabort_valid |-> !abort_sq_active);

endmodule

bind bnv_track bnv_track_sva #(
    .NUM_FUNC(NUM_FUNC),
    .NUM_TAG (NUM_TAG)
) u_bnv_track_sva (
    .clk(clk),
    .rst_n(rst_n),
    .fetch_track_sqe_valid(fetch_track_sqe_valid),
    .fetch_track_sqe_ready(fetch_track_sqe_ready),
    .fetch_track_sqe(fetch_track_sqe),
    .fetch_track_express_valid(fetch_track_express_valid),
    .fetch_track_express_ready(fetch_track_express_ready),
    .fetch_track_express(fetch_track_express),
    .be_cmd_valid(be_cmd_valid),
    .be_cmd_ready(be_cmd_ready),
    .be_cmd(be_cmd),
    .be_rsp_valid(be_rsp_valid),
    .be_rsp_ready(be_rsp_ready),
    .be_rsp(be_rsp),
    .track_qctx_cmd_valid(track_qctx_cmd_valid),
    .track_qctx_cmd_ready(track_qctx_cmd_ready),
    .track_qctx_cmd(track_qctx_cmd),
    .qctx_track_rsp_valid(qctx_track_rsp_valid),
    .qctx_track_rsp_ready(qctx_track_rsp_ready),
    .qctx_track_rsp(qctx_track_rsp),
    .track_dma_xfer_valid(track_dma_xfer_valid),
    .track_dma_xfer_ready(track_dma_xfer_ready),
    .track_dma_xfer(track_dma_xfer),
    .dma_track_done_valid(dma_track_done_valid),
    .dma_track_done_ready(dma_track_done_ready),
    .dma_track_done(dma_track_done),
    .track_cpl_cqe_valid(track_cpl_cqe_valid),
    .track_cpl_cqe_ready(track_cpl_cqe_ready),
    .track_cpl_cqe(track_cpl_cqe),
    .track_arb_slot_valid(track_arb_slot_valid),
    .track_arb_slot_ready(track_arb_slot_ready),
    .track_arb_slot(track_arb_slot),
    .track_fw_event_valid(track_fw_event_valid),
    .track_fw_event_ready(track_fw_event_ready),
    .track_fw_event(track_fw_event),
    .arb_track_slot_grant_valid(arb_track_slot_grant_valid),
    .init_done(init_done),
    .express_ok(express_ok),
    .free_push(free_push),
    .info_wr_en(info_wr_en),
    .dyn_wr_en(dyn_wr_en),
    .e1_tag_q(e1_tag_q),
    .e1_xfer_out(dyn_new.xfer_out),
    .beq_push(beq_push),
    .beq_push_ready(beq_push_ready),
    .dmaq_push(dmaq_push),
    .dmaq_push_ready(dmaq_push_ready),
    .cqe_push(cqe_push),
    .cqeq_count(cqeq_count),
    .cqe_queued_q(cqe_queued_q),
    .cpl_track_room(cpl_track_room),
    .cqeq_push_ready(cqeq_push_ready),
    .qcq_push(qcq_push),
    .qcq_push_ready(qcq_push_ready),
    .slotq_push(slotq_push),
    .slotq_push_ready(slotq_push_ready),
    .grant_push_ready(grant_push_ready),
    .abort_sq_active(abort_sq_active),
    .qctx_track_sqabort_valid(qctx_track_sqabort_valid),
    .alloc_admin(alloc_admin),
    .alloc_func(e1_sqe_q.func),
    .credit_admin(credit_admin),
    .credit_func(credit_func),
    .sweep_valid(sweep_valid),
    .sweep_taken(!free_now && src_any && (src_pick == SRC_SWEEP)),
    .sweep_lap_end(sweep_lap_end),
    .free_now(free_now),
    .cqe_ok(cqe_ok),
    .slot_ok(slot_ok),
    .track_dma_fn_light(track_dma_fn_light)
);
