// Function reset budget, counted from the back end's ABORT_ACK
module bnv_top_reset_sva
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC
) (
    input logic clk,
    input logic rst_n,
    input logic be_cmd_valid,
    input logic be_cmd_ready,
    // Only the ABORT and ABORT_ACK fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input be_cmd_t be_cmd,
    input logic be_rsp_valid,
    input logic be_rsp_ready,
    input be_rsp_t be_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input fn_state_e [NUM_FUNC-1:0] life_fn_state
);

  localparam int unsigned RESET_BUDGET = 20000;
  localparam int unsigned FIDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;

  logic abort_fire;
  logic ack_fire;
  logic [NUM_FUNC-1:0] wait_ack_q;
  logic [NUM_FUNC-1:0][ABORT_SEQ_W-1:0] seq_q;
  logic [NUM_FUNC-1:0] timing_q;
  int unsigned elapsed_q[NUM_FUNC];

  assign abort_fire = be_cmd_valid && be_cmd_ready && (be_cmd.kind == BE_ABORT) &&
      !be_cmd.abort_sq;
  assign ack_fire = be_rsp_valid && be_rsp_ready && (be_rsp.kind == BE_ABORT_ACK);

  // Each function reset sends one function ABORT, and its clock starts at the matching ACK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_ack_q <= '0;
      seq_q <= '0;
      timing_q <= '0;
      for (int f = 0; f < NUM_FUNC; f++) begin
        elapsed_q[f] <= 0;
      end
    end else begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        if (timing_q[f]) begin
          elapsed_q[f] <= elapsed_q[f] + 1;
        end
        if (timing_q[f] && (life_fn_state[f] != FN_RESET)) begin
          timing_q[f] <= 1'b0;
        end
        if (ack_fire && wait_ack_q[f] && (seq_q[f] == be_rsp.seq)) begin
          wait_ack_q[f] <= 1'b0;
          timing_q[f] <= 1'b1;
          elapsed_q[f] <= 0;
        end
        if (abort_fire && (FIDX_W'(be_cmd.func) == FIDX_W'(f))) begin
          wait_ack_q[f] <= 1'b1;
          seq_q[f] <= be_cmd.seq;
        end
      end
    end
  end

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_fn
    a_reset_budget :
    assert property (@(posedge clk) disable iff (!rst_n)
                     timing_q[f] && (life_fn_state[f] == FN_RESET) |->
                     elapsed_q[f] <= RESET_BUDGET)
    else $error("function %0d still in reset %0d cycles after its ABORT_ACK", f, elapsed_q[f]);
  end

endmodule

bind bnv_top bnv_top_reset_sva #(
    .NUM_FUNC(NUM_FUNC)
) u_bnv_top_reset_sva (
    .clk(clk),
    .rst_n(rst_sync_n),
    .be_cmd_valid(be_cmd_valid),
    .be_cmd_ready(be_cmd_ready),
    .be_cmd(be_cmd),
    .be_rsp_valid(be_rsp_valid),
    .be_rsp_ready(be_rsp_ready),
    .be_rsp(be_rsp),
    .life_fn_state(life_fn_state)
);
