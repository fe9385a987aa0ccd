// Reset check of the synthesized reduced-size netlist in four-state simulation
`timescale 1ns / 10ps

module tb_gate_x
  import bnv_pkg::*;
;
  localparam int unsigned NUM_FUNC = 4;
  localparam int unsigned RESET_CYCLES = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle;
  int unsigned check_cycles;
  int unsigned x_ports;

  // Stimulus held at idle
  logic pcie_rx_valid = 1'b0;
  logic [TLP_W-1:0] pcie_rx_data = '0;
  logic pcie_rx_sop = 1'b0;
  logic pcie_rx_eop = 1'b0;
  logic [TLP_DW-1:0] pcie_rx_dw_en = '0;
  logic [FUNC_W-1:0] pcie_rx_func = '0;
  logic [2:0] pcie_rx_bar = '0;
  logic pcie_tx_ready = 1'b1;
  logic [NUM_FUNC-1:0] fn_bme = '1;
  logic [NUM_FUNC-1:0] fn_vf_en = '1;
  logic [NUM_FUNC-1:0] fn_msix_en = '0;
  logic [NUM_FUNC-1:0] fn_msix_mask = '0;
  logic [NUM_FUNC-1:0] fn_ats_en = '0;
  logic [NUM_FUNC-1:0][2:0] fn_mps = '0;
  logic [NUM_FUNC-1:0][2:0] fn_mrrs = '0;
  logic [NUM_FUNC-1:0][15:0] fn_rid;
  logic [NUM_FUNC-1:0] fn_flr_req = '0;
  logic ats_req_ready = 1'b1;
  logic ats_in_valid = 1'b0;
  logic [$bits(ats_in_t)-1:0] ats_in = '0;
  logic ats_cpl_ready = 1'b1;
  logic be_cmd_ready = 1'b1;
  logic be_rsp_valid = 1'b0;
  logic [$bits(be_rsp_t)-1:0] be_rsp = '0;
  logic axi_awready = 1'b1;
  logic axi_wready = 1'b1;
  logic [AXI_ID_W-1:0] axi_bid = '0;
  logic [1:0] axi_bresp = '0;
  logic axi_bvalid = 1'b0;
  logic axi_arready = 1'b1;
  logic [AXI_ID_W-1:0] axi_rid = '0;
  logic [AXI_DATA_W-1:0] axi_rdata = '0;
  logic [1:0] axi_rresp = '0;
  logic axi_rlast = 1'b0;
  logic axi_rvalid = 1'b0;
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;

  // Outputs
  wire pcie_rx_ready;
  wire pcie_tx_valid;
  wire [TLP_W-1:0] pcie_tx_data;
  wire pcie_tx_sop;
  wire pcie_tx_eop;
  wire [TLP_DW-1:0] pcie_tx_dw_en;
  wire [NUM_FUNC-1:0] fn_flr_done;
  wire ats_req_valid;
  wire [$bits(ats_req_t)-1:0] ats_req;
  wire ats_in_ready;
  wire ats_cpl_valid;
  wire [$bits(ats_cpl_t)-1:0] ats_cpl;
  wire be_cmd_valid;
  wire [$bits(be_cmd_t)-1:0] be_cmd;
  wire be_rsp_ready;
  wire [AXI_ID_W-1:0] axi_awid;
  wire [AXI_ADDR_W-1:0] axi_awaddr;
  wire [7:0] axi_awlen;
  wire [2:0] axi_awsize;
  wire [1:0] axi_awburst;
  wire axi_awvalid;
  wire [AXI_DATA_W-1:0] axi_wdata;
  wire [AXI_DATA_W/8-1:0] axi_wstrb;
  wire axi_wlast;
  wire axi_wvalid;
  wire axi_bready;
  wire [AXI_ID_W-1:0] axi_arid;
  wire [AXI_ADDR_W-1:0] axi_araddr;
  wire [7:0] axi_arlen;
  wire [2:0] axi_arsize;
  wire [1:0] axi_arburst;
  wire axi_arvalid;
  wire axi_rready;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire fw_irq;

  be_cmd_t be_cmd_fields;
  assign be_cmd_fields = be_cmd;

  bnv_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .pcie_rx_valid(pcie_rx_valid),
      .pcie_rx_ready(pcie_rx_ready),
      .pcie_rx_data(pcie_rx_data),
      .pcie_rx_sop(pcie_rx_sop),
      .pcie_rx_eop(pcie_rx_eop),
      .pcie_rx_dw_en(pcie_rx_dw_en),
      .pcie_rx_func(pcie_rx_func),
      .pcie_rx_bar(pcie_rx_bar),
      .pcie_tx_valid(pcie_tx_valid),
      .pcie_tx_ready(pcie_tx_ready),
      .pcie_tx_data(pcie_tx_data),
      .pcie_tx_sop(pcie_tx_sop),
      .pcie_tx_eop(pcie_tx_eop),
      .pcie_tx_dw_en(pcie_tx_dw_en),
      .fn_bme(fn_bme),
      .fn_vf_en(fn_vf_en),
      .fn_msix_en(fn_msix_en),
      .fn_msix_mask(fn_msix_mask),
      .fn_ats_en(fn_ats_en),
      .fn_mps(fn_mps),
      .fn_mrrs(fn_mrrs),
      .fn_rid(fn_rid),
      .fn_flr_req(fn_flr_req),
      .fn_flr_done(fn_flr_done),
      .ats_req_valid(ats_req_valid),
      .ats_req_ready(ats_req_ready),
      .ats_req(ats_req),
      .ats_in_valid(ats_in_valid),
      .ats_in_ready(ats_in_ready),
      .ats_in(ats_in),
      .ats_cpl_valid(ats_cpl_valid),
      .ats_cpl_ready(ats_cpl_ready),
      .ats_cpl(ats_cpl),
      .be_cmd_valid(be_cmd_valid),
      .be_cmd_ready(be_cmd_ready),
      .be_cmd(be_cmd),
      .be_rsp_valid(be_rsp_valid),
      .be_rsp_ready(be_rsp_ready),
      .be_rsp(be_rsp),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .fw_irq(fw_irq)
  );

  always #1 clk = !clk;

  // First X of each port
  localparam int unsigned NUM_PORTS = 20;
  bit x_seen[NUM_PORTS];

  task automatic check(input int unsigned index, input string port, input logic [63:0] value);
    if ($isunknown(value) && !x_seen[index]) begin
      x_seen[index] = 1'b1;
      x_ports++;
      $display("X on %s in cycle %0d after reset", port, cycle);
    end
  endtask

  initial begin
    for (int f = 0; f < NUM_FUNC; f++) fn_rid[f] = 16'(f);
    if (!$value$plusargs("cycles=%d", check_cycles)) check_cycles = 2000;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // Sampled mid-cycle, after the rising edge has settled
    for (cycle = 1; cycle <= check_cycles; cycle++) begin
      @(negedge clk);
      check(0, "pcie_rx_ready", 64'(pcie_rx_ready));
      check(1, "pcie_tx_valid", 64'(pcie_tx_valid));
      if (pcie_tx_valid === 1'b1) begin
        check(2, "pcie_tx_sop", 64'(pcie_tx_sop));
        check(3, "pcie_tx_eop", 64'(pcie_tx_eop));
        check(4, "pcie_tx_dw_en", 64'(pcie_tx_dw_en));
      end
      check(5, "fn_flr_done", 64'(fn_flr_done));
      check(6, "ats_req_valid", 64'(ats_req_valid));
      check(7, "ats_in_ready", 64'(ats_in_ready));
      check(8, "ats_cpl_valid", 64'(ats_cpl_valid));
      check(9, "be_cmd_valid", 64'(be_cmd_valid));
      if (be_cmd_valid === 1'b1) check(10, "be_cmd.kind", 64'(be_cmd_fields.kind));
      check(11, "be_rsp_ready", 64'(be_rsp_ready));
      check(12, "axi_awvalid", 64'(axi_awvalid));
      check(13, "axi_wvalid", 64'(axi_wvalid));
      check(14, "axi_bready", 64'(axi_bready));
      check(15, "axi_arvalid", 64'(axi_arvalid));
      check(16, "axi_rready", 64'(axi_rready));
      check(17, "apb_pready", 64'(apb_pready));
      check(18, "apb_pslverr", 64'(apb_pslverr));
      check(19, "fw_irq", 64'(fw_irq));
    end

    if (x_ports == 0)
      $display(
          "GATE X PASSED: every control output known for %0d cycles after reset", check_cycles
      );
    else $display("GATE X FAILED: %0d control outputs were X after reset", x_ports);
    $finish;
  end
endmodule
