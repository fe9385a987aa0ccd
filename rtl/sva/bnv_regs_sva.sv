// Checker for the register target
module bnv_regs_sva
  import bnv_pkg::*;
#(
    parameter int unsigned NUM_FUNC = bnv_pkg::FULL_NUM_FUNC
) (
    input logic clk,
    input logic rst_n,
    input logic regs_tx_valid,
    input logic regs_tx_ready,
    input tx_hdr_t regs_tx_hdr,
    input logic [TLP_W-1:0] regs_tx_data,
    input logic regs_tx_last,
    input logic regs_life_cc_valid,
    // The checker reads only the CC words of the event
    /* verilator lint_off UNUSEDSIGNAL */
    input cc_event_t regs_life_cc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_FUNC-1:0][31:0] regs_fn_cc,
    input logic [NUM_FUNC-1:0] cc_wr_s1,
    input logic [NUM_FUNC-1:0] aqa_wr_s1,
    input logic [NUM_FUNC-1:0] asq_wr_s1,
    input logic [NUM_FUNC-1:0] acq_wr_s1,
    input logic [NUM_FUNC-1:0] clear_s1,
    input logic read_push_s1,
    input logic rq_push_ready,
    input logic rq_pop_valid,
    input logic cpl_regs_msix_rdata_valid,
    input logic md_push_ready,
    input logic md_pop_valid
);

  logic reset_seen;

  bnv_sva_reset u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen)
  );

  localparam logic [31:0] CC_RW_MASK = 32'h00ff_fff1;
  localparam logic [31:0] CC_LIVE_MASK = 32'h0000_c001;

  // Completion handshake
  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_tx_valid && !regs_tx_ready |=>
                   regs_tx_valid && $stable(
      regs_tx_hdr
  ) && $stable(
      regs_tx_data
  ) && $stable(
      regs_tx_last
  ));

  a_tx_single_transfer :
  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_tx_valid |-> regs_tx_last &&
                   ((regs_tx_hdr.kind == TX_CPLD) || (regs_tx_hdr.kind == TX_CPL)));

  // Neither read queue overflows, the host keeps at most 16 reads outstanding
  a_read_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_push_s1 |-> rq_push_ready);

  a_msix_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_regs_msix_rdata_valid |-> md_push_ready);

  a_msix_data_has_read :
  assert property (@(posedge clk) disable iff (!rst_n) md_pop_valid |-> rq_pop_valid);

  // CC holds only defined fields, and only EN and SHN move while enabled
  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_cc
    a_cc_fields :
    assert property (@(posedge clk) disable iff (!rst_n) (regs_fn_cc[f] & ~CC_RW_MASK) == '0);
  end

  // One register qword of one function is written per cycle, and never the function being cleared
  a_write_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      cc_wr_s1 | aqa_wr_s1 | asq_wr_s1 | acq_wr_s1
  ));

  a_clear_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(clear_s1));

  a_clear_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (clear_s1 & (cc_wr_s1 | aqa_wr_s1 | asq_wr_s1 | acq_wr_s1)) == '0);

  a_cc_event_live_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
                   regs_life_cc_valid && regs_life_cc.cc_old[0] |->
                   ((regs_life_cc.cc_old ^ regs_life_cc.cc_new) & ~CC_LIVE_MASK) == '0);

  // Nothing leaves while in reset
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !regs_tx_valid && !regs_life_cc_valid);

endmodule

bind bnv_regs bnv_regs_sva #(
    .NUM_FUNC(NUM_FUNC)
) u_bnv_regs_sva (
    .clk(clk),
    .rst_n(rst_n),
    .regs_tx_valid(regs_tx_valid),
    .regs_tx_ready(regs_tx_ready),
    .regs_tx_hdr(regs_tx_hdr),
    .regs_tx_data(regs_tx_data),
    .regs_tx_last(regs_tx_last),
    .regs_life_cc_valid(regs_life_cc_valid),
    .regs_life_cc(regs_life_cc),
    .regs_fn_cc(regs_fn_cc),
    .cc_wr_s1(cc_wr_s1),
    .aqa_wr_s1(aqa_wr_s1),
    .asq_wr_s1(asq_wr_s1),
    .acq_wr_s1(acq_wr_s1),
    .clear_s1(clear_s1),
    .read_push_s1(read_push_s1),
    .rq_push_ready(rq_push_ready),
    .rq_pop_valid(rq_pop_valid),
    .cpl_regs_msix_rdata_valid(cpl_regs_msix_rdata_valid),
    .md_push_ready(md_push_ready),
    .md_pop_valid(md_pop_valid)
);
