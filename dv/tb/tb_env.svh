// Testbench environment: builds the models and owns reset

class tb_env;
  virtual tb_if vif;
  tb_knobs knobs;
  tb_rng rng;
  byte_mem mem;
  iommu mmu;
  dma_guard guard;
  pcie_bfm pcie;
  ats_agent ats;
  back_end be;
  firmware fw;
  host_drv host;

  function new(virtual tb_if vif, bit [63:0] seed);
    int verbose;
    this.vif = vif;
    knobs = new();
    rng = new(seed);
    mem = new();
    mmu = new();
    guard = new();
    pcie = new(vif, knobs, rng, mem, mmu, guard);
    ats = new(vif, knobs, rng, mmu);
    be = new(vif, knobs, rng);
    fw = new(vif, be);
    host = new(vif, knobs, rng, mem, mmu, guard, pcie);
    rm = new();
    cov = new(mmu, be);
    rm.enabled = !$test$plusargs("no_model");
    if ($value$plusargs("model_verbose=%d", verbose)) bnv_model_set_verbose(verbose);
    pcie.host = host;
    pcie.ats = ats;
    ats.pcie = pcie;
    be.host = host;
  endfunction

  function void drive_idle();
    vif.pcie_rx_valid = 1'b0;
    vif.pcie_rx_sop = 1'b0;
    vif.pcie_rx_eop = 1'b0;
    vif.pcie_rx_dw_en = '0;
    vif.pcie_rx_data = '0;
    vif.pcie_rx_func = '0;
    vif.pcie_rx_bar = '0;
    vif.pcie_tx_ready = 1'b0;
    vif.ats_req_ready = 1'b0;
    vif.ats_in_valid = 1'b0;
    vif.ats_in = '0;
    vif.ats_cpl_ready = 1'b0;
    vif.be_cmd_ready = 1'b0;
    vif.be_rsp_valid = 1'b0;
    vif.be_rsp = '0;
    vif.axi_awready = 1'b0;
    vif.axi_wready = 1'b0;
    vif.axi_bvalid = 1'b0;
    vif.axi_bid = '0;
    vif.axi_bresp = '0;
    vif.axi_arready = 1'b0;
    vif.axi_rvalid = 1'b0;
    vif.axi_rid = '0;
    vif.axi_rdata = '0;
    vif.axi_rresp = '0;
    vif.axi_rlast = 1'b0;
    vif.apb_psel = 1'b0;
    vif.apb_penable = 1'b0;
    vif.apb_pwrite = 1'b0;
    vif.apb_paddr = '0;
    vif.apb_pwdata = '0;
  endfunction

  // Models start once; rst_n starts asserted
  task start();
    vif.rst_n = 1'b0;
    drive_idle();
    rm.reset(TB_NUM_FUNC, TB_NUM_POOL);
    pcie.sideband_defaults();
    pcie.run();
    ats.run();
    be.run();
    fw.run();
    host.run();
  endtask

  // Assert rst_n for some cycles from a negative edge, forget everything in flight, release
  task reset_dut(int cycles);
    @(negedge vif.clk);
    vif.rst_n = 1'b0;
    cov.controller_reset();
    pcie.reset_state();
    ats.reset_state();
    be.reset_state();
    rm.reset(TB_NUM_FUNC, TB_NUM_POOL);
    pcie.resend_sideband = 1;
    for (int f = 0; f < TB_NUM_FUNC; f++) host.forget_fn(f);
    host.dirty.delete();
    repeat (cycles) @(negedge vif.clk);
    vif.rst_n = 1'b1;
  endtask

  task fw_setup();
    be.apb_write(16'h002c, 32'h1);
    fw.enabled = 1;
  endtask

  // Wait until every submitted command has completed (held AERs aside)
  task drain(int limit, string what);
    longint unsigned start = cyc;
    forever begin
      int left = 0;
      if (host.outstanding.size() > 0)
        foreach (host.outstanding[k])
        if (!(host.outstanding[k].opc == OPC_ASYNC_EVENT && host.outstanding[k].sqid == 0)) left++;
      if (left == 0) break;
      if (cyc - start > limit) begin
        string s = "";
        int shown = 0;
        foreach (host.outstanding[k]) begin
          host_cmd c = host.outstanding[k];
          if (shown < 4)
            s = {
              s,
              $sformatf(
                  " [f%0d sq%0d cid %0d op %02h fetched=%0b dispatched=%0b]",
                  c.func,
                  c.sqid,
                  c.cid,
                  c.opc,
                  c.fetch_mrd_cycle >= 0,
                  c.dispatched
              )
            };
          shown++;
        end
        tb_fail($sformatf("%s: %0d commands not completed after %0d cycles:%s", what, left, limit, s
                ));
      end
      repeat (64) @(posedge vif.clk);
    end
  endtask

  // Link and port statistics
  function void report();
    tb_info($sformatf(
            "stats: submitted %0d completed %0d, TX TLPs %0d payload %0d B, MRd %0d MWr %0d, be COMMAND %0d",
            host.submitted,
            host.completed,
            pcie.tx_tlps,
            pcie.tx_payload_bytes,
            pcie.mrd_count,
            pcie.mwr_count,
            be.commands
            ));
  endfunction
endclass
