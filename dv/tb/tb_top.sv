// Top-level testbench: the block at full size between the PCIe, ATS and back-end models
module tb_top;
  import bnv_pkg::*;
  import tb_cfg_pkg::*;
  import tb_pkg::*;

  // The clock starts after rst_n has fallen, so the asynchronous reset is seen from random state too
  logic clk = 1'b0;
  initial begin
    #4;
    forever #1 clk = ~clk;
  end

  // Cycles count on the falling edge so every model reads one value at the rising edge
  always @(negedge clk) tb_pkg::cyc <= tb_pkg::cyc + 1;

  tb_if tb (.clk(clk));

  bnv_top #(
      .NUM_FUNC(TB_NUM_FUNC),
      .NUM_POOL(TB_NUM_POOL),
      .NUM_TAG (TB_NUM_TAG)
  ) dut (
      .clk(clk),
      .rst_n(tb.rst_n),
      .pcie_rx_valid(tb.pcie_rx_valid),
      .pcie_rx_ready(tb.pcie_rx_ready),
      .pcie_rx_data(tb.pcie_rx_data),
      .pcie_rx_sop(tb.pcie_rx_sop),
      .pcie_rx_eop(tb.pcie_rx_eop),
      .pcie_rx_dw_en(tb.pcie_rx_dw_en),
      .pcie_rx_func(tb.pcie_rx_func),
      .pcie_rx_bar(tb.pcie_rx_bar),
      .pcie_tx_valid(tb.pcie_tx_valid),
      .pcie_tx_ready(tb.pcie_tx_ready),
      .pcie_tx_data(tb.pcie_tx_data),
      .pcie_tx_sop(tb.pcie_tx_sop),
      .pcie_tx_eop(tb.pcie_tx_eop),
      .pcie_tx_dw_en(tb.pcie_tx_dw_en),
      .fn_bme(tb.fn_bme),
      .fn_vf_en(tb.fn_vf_en),
      .fn_msix_en(tb.fn_msix_en),
      .fn_msix_mask(tb.fn_msix_mask),
      .fn_ats_en(tb.fn_ats_en),
      .fn_mps(tb.fn_mps),
      .fn_mrrs(tb.fn_mrrs),
      .fn_rid(tb.fn_rid),
      .fn_flr_req(tb.fn_flr_req),
      .fn_flr_done(tb.fn_flr_done),
      .ats_req_valid(tb.ats_req_valid),
      .ats_req_ready(tb.ats_req_ready),
      .ats_req(tb.ats_req),
      .ats_in_valid(tb.ats_in_valid),
      .ats_in_ready(tb.ats_in_ready),
      .ats_in(tb.ats_in),
      .ats_cpl_valid(tb.ats_cpl_valid),
      .ats_cpl_ready(tb.ats_cpl_ready),
      .ats_cpl(tb.ats_cpl),
      .be_cmd_valid(tb.be_cmd_valid),
      .be_cmd_ready(tb.be_cmd_ready),
      .be_cmd(tb.be_cmd),
      .be_rsp_valid(tb.be_rsp_valid),
      .be_rsp_ready(tb.be_rsp_ready),
      .be_rsp(tb.be_rsp),
      .axi_awid(tb.axi_awid),
      .axi_awaddr(tb.axi_awaddr),
      .axi_awlen(tb.axi_awlen),
      .axi_awsize(tb.axi_awsize),
      .axi_awburst(tb.axi_awburst),
      .axi_awvalid(tb.axi_awvalid),
      .axi_awready(tb.axi_awready),
      .axi_wdata(tb.axi_wdata),
      .axi_wstrb(tb.axi_wstrb),
      .axi_wlast(tb.axi_wlast),
      .axi_wvalid(tb.axi_wvalid),
      .axi_wready(tb.axi_wready),
      .axi_bid(tb.axi_bid),
      .axi_bresp(tb.axi_bresp),
      .axi_bvalid(tb.axi_bvalid),
      .axi_bready(tb.axi_bready),
      .axi_arid(tb.axi_arid),
      .axi_araddr(tb.axi_araddr),
      .axi_arlen(tb.axi_arlen),
      .axi_arsize(tb.axi_arsize),
      .axi_arburst(tb.axi_arburst),
      .axi_arvalid(tb.axi_arvalid),
      .axi_arready(tb.axi_arready),
      .axi_rid(tb.axi_rid),
      .axi_rdata(tb.axi_rdata),
      .axi_rresp(tb.axi_rresp),
      .axi_rlast(tb.axi_rlast),
      .axi_rvalid(tb.axi_rvalid),
      .axi_rready(tb.axi_rready),
      .apb_psel(tb.apb_psel),
      .apb_penable(tb.apb_penable),
      .apb_pwrite(tb.apb_pwrite),
      .apb_paddr(tb.apb_paddr),
      .apb_pwdata(tb.apb_pwdata),
      .apb_prdata(tb.apb_prdata),
      .apb_pready(tb.apb_pready),
      .apb_pslverr(tb.apb_pslverr),
      .fw_irq(tb.fw_irq)
  );

  tb_port_check port_check (.tb(tb));

  // Test selection, seed and the cycle watchdog
  initial begin
    string name;
    string seed_text;
    int limit;
    tb_env env;
    if (!$value$plusargs("test=%s", name)) name = "init";
    if (!$value$plusargs("seed=%s", seed_text)) seed_text = "seed_gentle_rain";
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 20_000_000;
    tb_pkg::test_name = name;
    $display("[0] test %s seed %s (0x%016h)", name, seed_text, seed_from_string(seed_text));
    env = new(tb, seed_from_string(seed_text) ^ seed_from_string(name));
    tb.rst_n = 1'b1;
    #1;
    env.start();
    repeat (8) @(negedge clk);
    tb.rst_n = 1'b1;
    // The block leaves reset on the second rising edge after release
    repeat (3) @(posedge clk);
    fork
      begin
        run_test(env, name);
      end
      begin
        while (tb_pkg::cyc < longint'(limit)) @(posedge clk);
        tb_fail($sformatf("watchdog: test did not finish in %0d cycles (+max_cycles)", limit));
      end
    join_any
    tb_info($sformatf("cycles used %0d of %0d", tb_pkg::cyc, limit));
    repeat (20) @(posedge clk);
    if (!tb_pkg::test_failed) rm.final_check();
    if (!tb_pkg::test_failed) begin
      env.report();
      $display("TEST PASSED: %s", name);
    end
    $finish;
  end
endmodule
