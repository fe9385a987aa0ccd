// Checker for the firmware register file
module bnv_fw_regs_sva
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC  = bnv_pkg::FULL_NUM_FUNC,
    parameter int unsigned EVQ_DEPTH = 128,
    parameter int unsigned EVQ_CNT_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic track_fw_event_valid,
    input logic track_fw_event_ready,
    input logic life_fw_event_valid,
    input logic life_fw_event_ready,
    input logic fw_life_shn_ack_valid,
    input logic [EVQ_CNT_W-1:0] evq_count_q,
    input logic [EVQ_CNT_W-1:0] evq_shared_used_q,
    input logic [NUM_FUNC-1:0][EVQ_CNT_W-1:0] evq_fn_count_q
);

  logic reset_seen;

  bnv_sva_reset u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen)
  );

  localparam int unsigned EVQ_SHARED = EVQ_DEPTH - NUM_FUNC;

  logic [31:0] fn_count_sum;
  logic [31:0] fn_excess_sum;

  always_comb begin
    fn_count_sum  = '0;
    fn_excess_sum = '0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      fn_count_sum = fn_count_sum + 32'(evq_fn_count_q[f]);
      if (evq_fn_count_q[f] != '0) begin
        fn_excess_sum = fn_excess_sum + 32'(evq_fn_count_q[f]) - 1;
      end
    end
  end

  // APB
  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |->
                   !apb_pready);

  a_pslverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_pslverr |-> apb_psel && apb_penable && apb_pready);

  // Event sources are taken only when they offer
  a_track_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   track_fw_event_ready |-> track_fw_event_valid);

  a_life_ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) life_fw_event_ready |-> life_fw_event_valid);

  a_one_source_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(track_fw_event_ready && life_fw_event_ready));

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |->
                   !track_fw_event_ready && !life_fw_event_ready);

  // Event queue accounting
  a_evq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(evq_count_q) <= EVQ_DEPTH);

  a_evq_shared_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(evq_shared_used_q) <= EVQ_SHARED);

  a_evq_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(evq_count_q) == fn_count_sum);

  a_evq_shared_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(evq_shared_used_q) == fn_excess_sum);

  a_shn_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fw_life_shn_ack_valid |=> !fw_life_shn_ack_valid);

endmodule

bind bnv_fw_regs bnv_fw_regs_sva #(
    .NUM_FUNC (NUM_FUNC),
    .EVQ_DEPTH(EVQ_DEPTH),
    .EVQ_CNT_W(EVQ_CNT_W)
) u_bnv_fw_regs_sva (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .track_fw_event_valid(track_fw_event_valid),
    .track_fw_event_ready(track_fw_event_ready),
    .life_fw_event_valid(life_fw_event_valid),
    .life_fw_event_ready(life_fw_event_ready),
    .fw_life_shn_ack_valid(fw_life_shn_ack_valid),
    .evq_count_q(evq_count_q),
    .evq_shared_used_q(evq_shared_used_q),
    .evq_fn_count_q(evq_fn_count_q)
);
