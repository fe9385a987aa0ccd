// Handshake and reset rules at the block's ports
module tb_port_check
  import bnv_pkg::*;
  import tb_pkg::*;
(
    tb_if tb
);
  // The logic leaves reset on the second rising edge after rst_n goes high, and ready outputs rise
  // on the third
  logic [2:0] rst_seen;
  logic in_reset;
  logic ready_due;
  always @(posedge tb.clk or negedge tb.rst_n)
    if (!tb.rst_n) rst_seen <= 3'b000;
    else rst_seen <= {rst_seen[1:0], 1'b1};
  assign in_reset = !tb.rst_n || !rst_seen[1];
  assign ready_due = tb.rst_n && rst_seen[2];

  // Held valid and stable payload on every output stream
  property held(logic valid, logic ready, logic [1023:0] payload);
    @(posedge tb.clk) disable iff (in_reset) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  assert property (held(
      tb.pcie_tx_valid,
      tb.pcie_tx_ready,
      1024'({
        tb.pcie_tx_data, tb.pcie_tx_sop, tb.pcie_tx_eop, tb.pcie_tx_dw_en
      })
  ))
  else tb_fail("pcie_tx: valid dropped or beat changed while stalled");

  assert property (held(tb.be_cmd_valid, tb.be_cmd_ready, 1024'(tb.be_cmd)))
  else tb_fail("be_cmd: valid dropped or message changed while stalled");

  assert property (held(tb.ats_req_valid, tb.ats_req_ready, 1024'(tb.ats_req)))
  else tb_fail("ats_req: valid dropped or request changed while stalled");

  assert property (held(tb.ats_cpl_valid, tb.ats_cpl_ready, 1024'(tb.ats_cpl)))
  else tb_fail("ats_cpl: valid dropped or completion changed while stalled");

  assert property (held(
      tb.axi_awvalid,
      tb.axi_awready,
      1024'({
        tb.axi_awid, tb.axi_awaddr, tb.axi_awlen, tb.axi_awsize, tb.axi_awburst
      })
  ))
  else tb_fail("AXI AW: valid dropped or address changed while stalled");

  assert property (held(
      tb.axi_arvalid,
      tb.axi_arready,
      1024'({
        tb.axi_arid, tb.axi_araddr, tb.axi_arlen, tb.axi_arsize, tb.axi_arburst
      })
  ))
  else tb_fail("AXI AR: valid dropped or address changed while stalled");

  assert property (held(
      tb.axi_wvalid, tb.axi_wready, 1024'({tb.axi_wdata, tb.axi_wstrb, tb.axi_wlast})
  ))
  else tb_fail("AXI W: valid dropped or data changed while stalled");

  // Nothing is accepted or offered while rst_n is asserted
  assert property (@(posedge tb.clk) in_reset |-> !tb.pcie_rx_ready && !tb.be_rsp_ready && !tb.ats_in_ready &&
                   !tb.apb_pready && !tb.axi_bready && !tb.axi_rready)
  else
    tb_fail($sformatf(
            "ready high in reset: rx %b be_rsp %b ats_in %b pready %b bready %b rready %b",
            tb.pcie_rx_ready,
            tb.be_rsp_ready,
            tb.ats_in_ready,
            tb.apb_pready,
            tb.axi_bready,
            tb.axi_rready
            ));

  assert property (@(posedge tb.clk) in_reset |-> !tb.pcie_tx_valid && !tb.be_cmd_valid && !tb.ats_req_valid &&
                   !tb.ats_cpl_valid && !tb.axi_awvalid && !tb.axi_wvalid && !tb.axi_arvalid)
  else
    tb_fail($sformatf(
            "valid high in reset: tx %b be_cmd %b ats_req %b ats_cpl %b aw %b w %b ar %b",
            tb.pcie_tx_valid,
            tb.be_cmd_valid,
            tb.ats_req_valid,
            tb.ats_cpl_valid,
            tb.axi_awvalid,
            tb.axi_wvalid,
            tb.axi_arvalid
            ));

  // RX and the ATS stream are never stalled once their ready has risen after reset
  assert property (@(posedge tb.clk) ready_due |-> tb.pcie_rx_ready === 1'b1 && tb.ats_in_ready === 1'b1)
  else
    tb_fail($sformatf(
            "outside reset: pcie_rx_ready %b ats_in_ready %b, both must be high",
            tb.pcie_rx_ready,
            tb.ats_in_ready
            ));

  // Bus master cutoff
  localparam int unsigned BME_CUTOFF = 8;
  localparam int unsigned NF = $bits(tb.fn_bme);
  localparam longint unsigned NEVER = '1;
  longint unsigned bme_off_since[NF] = '{default: NEVER};
  longint unsigned reset_since[NF] = '{default: NEVER};
  logic [NF-1:0] vf_en_prev;
  logic tx_sop_held;
  logic ats_req_held;

  // A request starts in the first cycle its sop beat (or ATS request) is valid. The first cycle
  // with fn_bme low records its own cycle number, so a start is late past that plus the cutoff.
  function automatic bit late(int f);
    return !tb.fn_bme[f] && bme_off_since[f] != NEVER && cyc > bme_off_since[f] + BME_CUTOFF;
  endfunction

  // FLR and VF disable are the resets seen at the ports; CC.EN and shutdown are not
  function automatic bit late_in_reset(int f);
    return reset_since[f] != NEVER && cyc > reset_since[f] + BME_CUTOFF;
  endfunction

  always @(posedge tb.clk) begin
    logic [7:0] fmt_type;
    logic [15:0] rid;
    if (!in_reset) begin
      fmt_type = tb.pcie_tx_data[31:24];
      rid = tb.pcie_tx_data[63:48];
      if (tb.pcie_tx_valid && tb.pcie_tx_sop && !tx_sop_held &&
          (fmt_type == TLP_MRD32 || fmt_type == TLP_MRD64 || fmt_type == TLP_MWR32 ||
           fmt_type == TLP_MWR64))
        for (int f = 0; f < NF; f++)
          a_tx_bme_cutoff :
          assert (!(tb.fn_rid[f] == rid && late(f)))
          else
            tb_fail($sformatf(
                    "TX request of f%0d starts %0d cycles after fn_bme fell, limit %0d",
                    f,
                    cyc - bme_off_since[f],
                    BME_CUTOFF
                    ));
      if (tb.ats_req_valid && !ats_req_held && int'(tb.ats_req.func) < NF)
        a_ats_bme_cutoff :
        assert (!late(int'(tb.ats_req.func)))
        else
          tb_fail($sformatf(
                  "ATS request of f%0d starts %0d cycles after fn_bme fell, limit %0d",
                  tb.ats_req.func,
                  cyc - bme_off_since[tb.ats_req.func],
                  BME_CUTOFF
                  ));
      if (tb.ats_req_valid && !ats_req_held && int'(tb.ats_req.func) < NF)
        a_ats_reset_cutoff :
        assert (!late_in_reset(int'(tb.ats_req.func)))
        else
          tb_fail($sformatf(
                  "ATS request of f%0d starts %0d cycles after its reset started, limit %0d",
                  tb.ats_req.func,
                  cyc - reset_since[tb.ats_req.func],
                  BME_CUTOFF
                  ));
    end
    for (int f = 0; f < NF; f++)
      if (tb.fn_bme[f]) bme_off_since[f] <= NEVER;
      else if (bme_off_since[f] == NEVER) bme_off_since[f] <= cyc;
    for (int f = 0; f < NF; f++)
      if (in_reset || tb.fn_flr_done[f]) reset_since[f] <= NEVER;
      else if (reset_since[f] == NEVER && (tb.fn_flr_req[f] || (f > 0 && vf_en_prev[f] && !tb.fn_vf_en[f])))
        reset_since[f] <= cyc;
    vf_en_prev   <= tb.fn_vf_en;
    tx_sop_held  <= tb.pcie_tx_valid && tb.pcie_tx_sop && !tb.pcie_tx_ready;
    ats_req_held <= tb.ats_req_valid && !tb.ats_req_ready;
  end

  // Every XFER is answered by exactly one XFER_DONE; the model counts, here only the framing
  assert property (@(posedge tb.clk) disable iff (in_reset)
                   tb.be_cmd_valid |-> tb.be_cmd.kind != 2'd3)
  else tb_fail("be_cmd kind 3 is not a message");
endmodule
