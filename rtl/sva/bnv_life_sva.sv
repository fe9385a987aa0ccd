// Checker for the controller lifecycle
module bnv_life_sva
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_FUNC-1:0] fn_flr_done,
    input csts_t [NUM_FUNC-1:0] life_fn_csts,
    input fn_state_e [NUM_FUNC-1:0] life_fn_state,
    input logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen,
    input logic life_regs_clear_valid,
    input logic [FUNC_W-1:0] life_regs_clear_func,
    input logic life_qctx_req_valid,
    input logic life_qctx_req_ready,
    input life_q_req_t life_qctx_req,
    input logic life_track_abort_valid,
    input logic [FUNC_W-1:0] life_track_abort_func,
    input logic life_atc_flush_valid,
    input logic [FUNC_W-1:0] life_atc_flush_func,
    input logic life_cpl_clear_valid,
    input logic [FUNC_W-1:0] life_cpl_clear_func,
    input logic life_cpl_clear_msix,
    input logic life_fw_event_valid,
    input logic life_fw_event_ready,
    input fw_event_t life_fw_event
);

  logic reset_seen;

  bnv_sva_reset u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen)
  );

  localparam int unsigned FIDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;

  // Handshakes
  a_qctx_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   life_qctx_req_valid && !life_qctx_req_ready |=>
                   life_qctx_req_valid && $stable(
      life_qctx_req
  ));

  a_event_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   life_fw_event_valid && !life_fw_event_ready |=>
                   life_fw_event_valid && $stable(
      life_fw_event
  ));

  a_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |->
                   !life_qctx_req_valid && !life_fw_event_valid &&
                   !life_track_abort_valid && !life_cpl_clear_valid && !life_regs_clear_valid &&
                   (fn_flr_done == '0));

  // Reset steps go to functions in reset
  a_abort_with_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
                   life_track_abort_valid == life_atc_flush_valid &&
                   (!life_track_abort_valid || life_track_abort_func == life_atc_flush_func));

  a_abort_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
                   life_track_abort_valid |->
                   life_fn_state[FIDX_W'(life_track_abort_func)] == FN_RESET);

  a_clear_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
                   life_qctx_req_valid && life_qctx_req.clear |->
                   life_fn_state[FIDX_W'(life_qctx_req.func)] == FN_RESET);

  a_setup_when_off :
  assert property (@(posedge clk) disable iff (!rst_n)
                   life_qctx_req_valid && !life_qctx_req.clear |->
                   life_fn_state[FIDX_W'(life_qctx_req.func)] == FN_OFF);

  a_regs_clear_with_msix :
  assert property (@(posedge clk) disable iff (!rst_n)
                   life_regs_clear_valid |-> life_cpl_clear_valid && life_cpl_clear_msix &&
                   (life_cpl_clear_func == life_regs_clear_func));

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_fn
    a_gen_moves_at_reset_start :
    assert property (@(posedge clk) disable iff (!rst_n) (life_fn_gen[f] != $past(
        life_fn_gen[f]
    )) |-> (life_fn_gen[f] == $past(
        life_fn_gen[f]
    ) + 1'b1) && (life_fn_state[f] == FN_RESET) && ($past(
        life_fn_state[f]
    ) != FN_RESET));

    a_reset_start_moves_gen :
    assert property (@(posedge clk) disable iff (!rst_n) (life_fn_state[f] == FN_RESET) && ($past(
        life_fn_state[f]
    ) != FN_RESET) |-> (life_fn_gen[f] != $past(
        life_fn_gen[f]
    )));

    a_flr_done_off :
    assert property (@(posedge clk) disable iff (!rst_n)
                     fn_flr_done[f] |-> (life_fn_state[f] == FN_OFF) && (life_fn_csts[f] == '0));

    a_flr_done_after_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
                     fn_flr_done[f] |-> life_cpl_clear_valid &&
                     (life_cpl_clear_func == FUNC_W'(f)) && life_regs_clear_valid);

    a_rdy_not_off :
    assert property (@(posedge clk) disable iff (!rst_n)
                     life_fn_csts[f].rdy |-> (life_fn_state[f] != FN_OFF));

    a_run_is_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (life_fn_state[f] == FN_RUN) |-> life_fn_csts[f].rdy && !life_fn_csts[f].cfs);

    a_fatal_has_cfs :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (life_fn_state[f] == FN_FATAL) |-> life_fn_csts[f].cfs);

    a_shst_encoding :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(life_fn_csts[f].shst_busy && life_fn_csts[f].shst_done));

    a_state_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (life_fn_state[f] == FN_OFF) || (life_fn_state[f] == FN_RUN) ||
                     (life_fn_state[f] == FN_DRAIN) || (life_fn_state[f] == FN_RESET) ||
                     (life_fn_state[f] == FN_FATAL));
  end

endmodule

bind bnv_life bnv_life_sva #(
    .NUM_FUNC(NUM_FUNC)
) u_bnv_life_sva (
    .clk(clk),
    .rst_n(rst_n),
    .fn_flr_done(fn_flr_done),
    .life_fn_csts(life_fn_csts),
    .life_fn_state(life_fn_state),
    .life_fn_gen(life_fn_gen),
    .life_regs_clear_valid(life_regs_clear_valid),
    .life_regs_clear_func(life_regs_clear_func),
    .life_qctx_req_valid(life_qctx_req_valid),
    .life_qctx_req_ready(life_qctx_req_ready),
    .life_qctx_req(life_qctx_req),
    .life_track_abort_valid(life_track_abort_valid),
    .life_track_abort_func(life_track_abort_func),
    .life_atc_flush_valid(life_atc_flush_valid),
    .life_atc_flush_func(life_atc_flush_func),
    .life_cpl_clear_valid(life_cpl_clear_valid),
    .life_cpl_clear_func(life_cpl_clear_func),
    .life_cpl_clear_msix(life_cpl_clear_msix),
    .life_fw_event_valid(life_fw_event_valid),
    .life_fw_event_ready(life_fw_event_ready),
    .life_fw_event(life_fw_event)
);
