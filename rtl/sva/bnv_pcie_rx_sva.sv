// Checker for the TLP receive split
module bnv_pcie_rx_sva
  import bnv_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic pcie_rx_ready,
    input logic rx_regs_mmio_valid,
    // The checker reads only a few fields of these structs
    /* verilator lint_off UNUSEDSIGNAL */
    input mmio_req_t rx_regs_mmio,
    input logic rx_fetch_cpl_valid,
    input logic rx_prp_cpl_valid,
    input logic rx_dma_cpl_valid,
    input rx_cpl_t rx_cpl_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic rx_fw_drop_valid
);

  logic reset_seen;

  bnv_sva_reset u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .reset_seen(reset_seen)
  );

  logic cpl_open_q;
  logic [RD_TAG_W-1:0] cpl_open_tag_q;
  logic cpl_any;

  assign cpl_any = rx_fetch_cpl_valid || rx_prp_cpl_valid || rx_dma_cpl_valid;

  // Completion beats of one TLP stay together unless a sop cut it short
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_open_q <= 1'b0;
      cpl_open_tag_q <= '0;
    end else if (cpl_any) begin
      cpl_open_q <= !rx_cpl_beat.last;
      cpl_open_tag_q <= rx_cpl_beat.tag;
    end else if (rx_fw_drop_valid) begin
      cpl_open_q <= 1'b0;
    end
  end

  // Ready is low in reset and high from the second cycle after it
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pcie_rx_ready);
  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> pcie_rx_ready);

  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rx_fetch_cpl_valid, rx_prp_cpl_valid, rx_dma_cpl_valid}
  ));

  a_fetch_by_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rx_fetch_cpl_valid |-> rx_cpl_beat.tag < RD_TAG_W'(PRP_TAG_BASE));

  a_prp_by_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rx_prp_cpl_valid |-> (rx_cpl_beat.tag >= RD_TAG_W'(PRP_TAG_BASE)) &&
                   (rx_cpl_beat.tag < RD_TAG_W'(DATA_TAG_BASE)));

  a_dma_by_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rx_dma_cpl_valid |-> rx_cpl_beat.tag >= RD_TAG_W'(DATA_TAG_BASE));

  a_cpl_without_data_single :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_any && !rx_cpl_beat.has_data |-> rx_cpl_beat.first && rx_cpl_beat.last);

  a_cpl_first_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_any && !cpl_open_q |-> rx_cpl_beat.first);

  a_cpl_continues :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cpl_any && cpl_open_q && !rx_fw_drop_valid |->
                   !rx_cpl_beat.first && (rx_cpl_beat.tag == cpl_open_tag_q));

  // A bad request is always a read
  a_bad_is_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rx_regs_mmio_valid && rx_regs_mmio.bad |-> !rx_regs_mmio.write);

  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |->
                   !rx_regs_mmio_valid && !cpl_any && !rx_fw_drop_valid);

endmodule

bind bnv_pcie_rx bnv_pcie_rx_sva u_bnv_pcie_rx_sva (
    .clk(clk),
    .rst_n(rst_n),
    .pcie_rx_ready(pcie_rx_ready),
    .rx_regs_mmio_valid(rx_regs_mmio_valid),
    .rx_regs_mmio(rx_regs_mmio),
    .rx_fetch_cpl_valid(rx_fetch_cpl_valid),
    .rx_prp_cpl_valid(rx_prp_cpl_valid),
    .rx_dma_cpl_valid(rx_dma_cpl_valid),
    .rx_cpl_beat(rx_cpl_beat),
    .rx_fw_drop_valid(rx_fw_drop_valid)
);
