// Bound checker for the completion and interrupt engine
module bnv_cpl_sva
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC    = 64,
    parameter int unsigned NUM_QUEUE   = 1088,
    parameter int unsigned NUM_SLOT    = 16,
    parameter int unsigned FN_SLOT_CAP = 8
) (
    input logic clk,
    input logic rst_n,
    input logic track_cpl_cqe_valid,
    input logic track_cpl_cqe_ready,
    input cqe_req_t track_cpl_cqe,
    input logic cpl_tx_valid,
    input logic cpl_tx_ready,
    input tx_hdr_t cpl_tx_hdr,
    input logic [TLP_W-1:0] cpl_tx_data,
    input logic cpl_atc_req_valid,
    input logic cpl_atc_req_ready,
    input atc_req_t cpl_atc_req,
    input logic atc_cpl_rsp_valid,
    input logic [NUM_SLOT-1:0][2:0] slot_state_q,
    input logic [$clog2(NUM_SLOT):0] slot_free_count_q,
    input logic [$clog2(NUM_SLOT)-1:0] rsp_slot,
    input logic qctx_init_valid,
    input logic cpl_qctx_init_done,
    input logic s1_cqe_valid_q,
    input logic s2_valid_q,
    input logic [NUM_FUNC-1:0][$clog2(NUM_SLOT):0] fn_used_q,
    input logic s1_live,
    input logic [QID_W-1:0] s1_cqid,
    input logic [QPTR_W-1:0] s1_size,
    input logic [QPTR_W-1:0] s1_tail,
    input logic s1_phase,
    input logic ptr_wr_en,
    input logic [$clog2(NUM_QUEUE)-1:0] ptr_wr_qid,
    input logic [QPTR_W-1:0] ptr_wr_tail,
    input logic ptr_wr_phase,
    input logic cpl_track_free_valid,
    input logic [TAG_W-1:0] cpl_track_free_tag,
    input logic [NUM_FUNC-1:0] cpl_fn_busy
);

  logic reset_seen;

  bnv_sva_reset u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen)
  );

  // A function is busy from the cycle one of its CQEs is taken until the tag is freed
  int held_count[NUM_FUNC];
  logic [FUNC_W-1:0] held_func[int];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (held_count[f]) held_count[f] <= 0;
      held_func.delete();
    end else begin
      int unsigned taken_func;
      int unsigned freed_func;
      taken_func = NUM_FUNC;
      freed_func = NUM_FUNC;
      if (track_cpl_cqe_valid && track_cpl_cqe_ready) begin
        taken_func = int'(track_cpl_cqe.func);
        held_func[int'(track_cpl_cqe.tag)] = track_cpl_cqe.func;
      end
      if (cpl_track_free_valid && held_func.exists(int'(cpl_track_free_tag))) begin
        freed_func = int'(held_func[int'(cpl_track_free_tag)]);
        held_func.delete(int'(cpl_track_free_tag));
      end
      for (int unsigned f = 0; f < NUM_FUNC; f++) begin
        held_count[f] <= held_count[f] + ((taken_func == f) ? 1 : 0) - ((freed_func == f) ? 1 : 0);
      end
    end
  end

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_busy
    a_busy_while_held :
    assert property (@(posedge clk) disable iff (!rst_n) (held_count[f] > 0) |-> cpl_fn_busy[f])
    else $error("function %0d holds a CQE in the completion engine but is not busy", f);
  end

  localparam int unsigned QIDX_W = $clog2(NUM_QUEUE);

  // Handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
    track_cpl_cqe_valid && !track_cpl_cqe_ready |=> track_cpl_cqe_valid && $stable(
      track_cpl_cqe
  ))
  else $error("completion request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_tx_valid && !cpl_tx_ready |=> cpl_tx_valid && $stable(
      cpl_tx_hdr
  ) && $stable(
      cpl_tx_data
  ))
  else $error("transmit request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_atc_req_valid && !cpl_atc_req_ready |=> cpl_atc_req_valid && $stable(
      cpl_atc_req
  ))
  else $error("translation request changed before it was taken");

  // Every init event answered exactly three cycles later
  assert property (@(posedge clk) disable iff (!rst_n) qctx_init_valid |-> ##3 cpl_qctx_init_done)
  else $error("init event not answered");

  assert property (@(posedge clk) disable iff (!rst_n) cpl_qctx_init_done |-> $past(
      qctx_init_valid, 3
  ))
  else $error("init done without an event");

  // Translation responses land only on waiting slots
  assert property (@(posedge clk) disable iff (!rst_n)
    atc_cpl_rsp_valid |-> slot_state_q[rsp_slot] == 3'd2)
  else $error("translation response for a slot that is not waiting");

  // Free slot count matches the slot states
  always_comb begin
    int free_slots;
    free_slots = 0;
    for (int i = 0; i < NUM_SLOT; i++) begin
      if (slot_state_q[i] == 3'd0) free_slots++;
    end
    if (rst_n && reset_seen) begin
      assert (free_slots == int'(slot_free_count_q))
      else $error("free slot count out of step");
    end
  end

  // Per-function slot counts add up to the slots and stages in use, each within its cap
  always_comb begin
    int used;
    used = 0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      used += int'(fn_used_q[f]);
      if (rst_n && reset_seen) begin
        assert (int'(fn_used_q[f]) <= FN_SLOT_CAP)
        else $error("function %0d holds more slots than its cap", f);
      end
    end
    if (rst_n && reset_seen) begin
      assert (used == NUM_SLOT - int'(slot_free_count_q) + int'(s1_cqe_valid_q) + int'(s2_valid_q))
      else $error("per-function slot counts out of step");
    end
  end

  // Ring rule: a CQE lands at or below the size, the tail steps by one and wraps at the size,
  // and the phase flips exactly at the wrap
  assert property (@(posedge clk) disable iff (!rst_n) s1_cqe_valid_q |-> s1_tail <= s1_size)
  else $error("CQE beyond the end of its queue");

  assert property (@(posedge clk) disable iff (!rst_n)
    s1_cqe_valid_q && s1_live |->
      ptr_wr_en && (ptr_wr_tail == ((s1_tail == s1_size) ? '0 : s1_tail + 1'b1)) &&
      (ptr_wr_phase == (s1_phase ^ (s1_tail == s1_size))))
  else $error("tail or phase update breaks the ring rule");

  // Shadow of every written tail and phase, so the forwarding is checked too
  logic [NUM_QUEUE-1:0] shadow_valid_q;
  logic [QPTR_W:0] shadow_q[NUM_QUEUE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= '0;
    end else if (ptr_wr_en) begin
      shadow_valid_q[ptr_wr_qid] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ptr_wr_en) begin
      shadow_q[ptr_wr_qid] <= {ptr_wr_tail, ptr_wr_phase};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    s1_cqe_valid_q && shadow_valid_q[QIDX_W'(s1_cqid)] |->
      shadow_q[QIDX_W'(s1_cqid)] == {s1_tail, s1_phase})
  else $error("CQE used a stale tail or phase");

endmodule

bind bnv_cpl bnv_cpl_sva #(
    .NUM_FUNC(NUM_FUNC),
    .NUM_QUEUE(NUM_QUEUE),
    .NUM_SLOT(NUM_SLOT),
    .FN_SLOT_CAP(FN_SLOT_CAP)
) u_bnv_cpl_sva (
    .clk(clk),
    .rst_n(rst_n),
    .track_cpl_cqe_valid(track_cpl_cqe_valid),
    .track_cpl_cqe_ready(track_cpl_cqe_ready),
    .track_cpl_cqe(track_cpl_cqe),
    .cpl_tx_valid(cpl_tx_valid),
    .cpl_tx_ready(cpl_tx_ready),
    .cpl_tx_hdr(cpl_tx_hdr),
    .cpl_tx_data(cpl_tx_data),
    .cpl_atc_req_valid(cpl_atc_req_valid),
    .cpl_atc_req_ready(cpl_atc_req_ready),
    .cpl_atc_req(cpl_atc_req),
    .atc_cpl_rsp_valid(atc_cpl_rsp_valid),
    .slot_state_q(slot_state_q),
    .slot_free_count_q(slot_free_count_q),
    .rsp_slot(rsp_slot),
    .qctx_init_valid(qctx_init_valid),
    .cpl_qctx_init_done(cpl_qctx_init_done),
    .s1_cqe_valid_q(s1_cqe_valid_q),
    .s2_valid_q(s2_valid_q),
    .fn_used_q(fn_used_q),
    .s1_live(s1_live),
    .s1_cqid(s1_cqe_q.cqid),
    .s1_size(s1_ctx.size),
    .s1_tail(s1_ptr.tail),
    .s1_phase(s1_ptr.phase),
    .ptr_wr_en(ptr_wr_en),
    .ptr_wr_qid(ptr_wr_qid),
    .ptr_wr_tail(ptr_wr_data.tail),
    .ptr_wr_phase(ptr_wr_data.phase),
    .cpl_track_free_valid(cpl_track_free_valid),
    .cpl_track_free_tag(cpl_track_free_tag),
    .cpl_fn_busy(cpl_fn_busy)
);
