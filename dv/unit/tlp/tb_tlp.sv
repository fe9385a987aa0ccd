// Unit testbench for the TLP receive split and the TLP transmit arbiter
module tb_tlp;
  import bnv_pkg::*;

  localparam int unsigned NUM_FUNC = 4;
  localparam int unsigned NUM_CLIENT = 6;
  localparam int unsigned WATCHDOG_CYCLES = 1000000;

  logic clk;
  logic rst_n;

  // Receive side
  logic pcie_rx_valid;
  logic pcie_rx_ready;
  logic [TLP_W-1:0] pcie_rx_data;
  logic pcie_rx_sop;
  logic pcie_rx_eop;
  logic [TLP_DW-1:0] pcie_rx_dw_en;
  logic [FUNC_W-1:0] pcie_rx_func;
  logic [2:0] pcie_rx_bar;
  logic rx_regs_mmio_valid;
  mmio_req_t rx_regs_mmio;
  logic rx_fetch_cpl_valid;
  logic rx_prp_cpl_valid;
  logic rx_dma_cpl_valid;
  rx_cpl_t rx_cpl_beat;
  logic rx_fw_drop_valid;

  // Transmit side
  logic [NUM_CLIENT-1:0] cl_valid;
  logic [NUM_CLIENT-1:0] cl_ready;
  tx_hdr_t cl_hdr[NUM_CLIENT];
  logic [TLP_W-1:0] cl_data[NUM_CLIENT];
  logic [NUM_CLIENT-1:0] cl_last;
  logic pcie_tx_valid;
  logic pcie_tx_ready;
  logic [TLP_W-1:0] pcie_tx_data;
  logic pcie_tx_sop;
  logic pcie_tx_eop;
  logic [TLP_DW-1:0] pcie_tx_dw_en;
  logic tx_atc_rel_valid;
  epoch_rel_t tx_atc_rel;
  logic cl_null;
  logic tx_rd_drop_valid;
  logic [7:0] tx_rd_drop_tag;
  logic tx_prp_hdr_valid;
  logic [NUM_FUNC-1:0] fn_bme;
  logic [NUM_FUNC-1:0][15:0] fn_rid;

  bnv_pcie_rx #(
      .NUM_FUNC(NUM_FUNC)
  ) u_rx (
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
      .fn_bme(fn_bme),
      .rx_regs_mmio_valid(rx_regs_mmio_valid),
      .rx_regs_mmio(rx_regs_mmio),
      .rx_fetch_cpl_valid(rx_fetch_cpl_valid),
      .rx_prp_cpl_valid(rx_prp_cpl_valid),
      .rx_dma_cpl_valid(rx_dma_cpl_valid),
      .rx_cpl_beat(rx_cpl_beat),
      .rx_fw_drop_valid(rx_fw_drop_valid)
  );

  bnv_pcie_tx #(
      .NUM_FUNC(NUM_FUNC)
  ) u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .regs_tx_valid(cl_valid[0]),
      .regs_tx_ready(cl_ready[0]),
      .regs_tx_hdr(cl_hdr[0]),
      .regs_tx_data(cl_data[0]),
      .regs_tx_last(cl_last[0]),
      .cpl_tx_valid(cl_valid[1]),
      .cpl_tx_ready(cl_ready[1]),
      .cpl_tx_hdr(cl_hdr[1]),
      .cpl_tx_data(cl_data[1]),
      .cpl_tx_last(cl_last[1]),
      .cpl_tx_null(cl_null),
      .fetch_tx_valid(cl_valid[2]),
      .fetch_tx_ready(cl_ready[2]),
      .fetch_tx_hdr(cl_hdr[2]),
      .fetch_tx_data(cl_data[2]),
      .fetch_tx_last(cl_last[2]),
      .prp_tx_valid(cl_valid[3]),
      .prp_tx_ready(cl_ready[3]),
      .prp_tx_hdr(cl_hdr[3]),
      .prp_tx_data(cl_data[3]),
      .prp_tx_last(cl_last[3]),
      .dma_tx_rd_valid(cl_valid[4]),
      .dma_tx_rd_ready(cl_ready[4]),
      .dma_tx_rd_hdr(cl_hdr[4]),
      .dma_tx_rd_data(cl_data[4]),
      .dma_tx_rd_last(cl_last[4]),
      .dma_tx_wr_valid(cl_valid[5]),
      .dma_tx_wr_ready(cl_ready[5]),
      .dma_tx_wr_hdr(cl_hdr[5]),
      .dma_tx_wr_data(cl_data[5]),
      .dma_tx_wr_last(cl_last[5]),
      .pcie_tx_valid(pcie_tx_valid),
      .pcie_tx_ready(pcie_tx_ready),
      .pcie_tx_data(pcie_tx_data),
      .pcie_tx_sop(pcie_tx_sop),
      .pcie_tx_eop(pcie_tx_eop),
      .pcie_tx_dw_en(pcie_tx_dw_en),
      .tx_atc_rel_valid(tx_atc_rel_valid),
      .tx_atc_rel(tx_atc_rel),
      .tx_rd_drop_valid(tx_rd_drop_valid),
      .tx_rd_drop_tag(tx_rd_drop_tag),
      .tx_prp_hdr_valid(tx_prp_hdr_valid),
      .fn_bme(fn_bme),
      .fn_rid(fn_rid)
  );

  longint cycle;
  int pick;
  string seed_text;

  // Seeds are named in the test list, a number is taken as is
  function automatic int seed_from_text(string text);
    int hash;
    if (text.len() != 0 && text[0] >= "0" && text[0] <= "9") return text.atoi();
    hash = 5381;
    for (int i = 0; i < text.len(); i++) hash = hash * 33 + int'(text[i]);
    return hash;
  endfunction
  string test_name;
  int seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string reason);
    $display("TEST FAILED: %s: %s (cycle %0d)", test_name, reason, cycle);
    $fatal(1);
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail("watchdog expired");
  end

  // ---------------------------------------------------------------------------------------------
  // Transmit: client models
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    tx_hdr_t hdr;
    logic [31:0] payload[$];
    int client;
    bit is_null;
  } tx_tlp_t;

  tx_tlp_t cl_queue[NUM_CLIENT][$];
  int cl_beat[NUM_CLIENT];
  logic [NUM_CLIENT-1:0] cl_fire;
  int cl_go_pct;
  int port_ready_pct;
  tx_tlp_t tx_expect[$];
  logic tx_locked;
  int tx_rr_next;
  int tx_tlps_checked;
  int tx_rel_checked;
  int tx_arb_checked;
  logic tx_nobubble;
  logic tx_started;
  int tx_cut_checked;
  bit tx_null_on;
  // Bus master cutoff of one function
  int cut_func;
  longint unsigned cut_cycle;
  longint unsigned sop_offer_cycle;
  logic port_hold_q;

  // PRP client reads taken and not yet reported, with the cycle each was taken
  logic [7:0] prp_inside_tag[$];
  longint prp_inside_cycle[$];
  bit prp_cut_q;
  logic [7:0] prp_cut_tag_q;
  int tx_prp_checked;
  int tx_prp_cuts;
  longint tx_prp_longest;

  // Port reassembly
  logic [TLP_W-1:0] port_beats[$];
  logic [TLP_DW-1:0] port_dw_en[$];

  function automatic int payload_beats(tx_tlp_t t);
    return (t.payload.size() + TLP_DW - 1) / TLP_DW;
  endfunction

  function automatic int transfers(tx_tlp_t t);
    int n;
    n = payload_beats(t);
    return (n == 0) ? 1 : n;
  endfunction

  function automatic logic [TLP_W-1:0] transfer_data(tx_tlp_t t, int index);
    logic [TLP_W-1:0] d;
    d = {16{$urandom}};
    if (t.payload.size() != 0) begin
      d = '0;
      for (int i = 0; i < TLP_DW; i++) begin
        if (index * TLP_DW + i < t.payload.size()) d[32*i+:32] = t.payload[index*TLP_DW+i];
      end
    end
    return d;
  endfunction

  function automatic tx_tlp_t make_tlp(int client, int max_len);
    tx_tlp_t t;
    int len;
    t.client = client;
    t.is_null = 1'b0;
    t.hdr = '0;
    t.hdr.func = FUNC_W'($urandom % NUM_FUNC);
    t.hdr.tag = 8'($urandom);
    t.hdr.first_be = 4'hf;
    t.hdr.last_be = 4'hf;
    t.hdr.addr = ($urandom % 2) ? {32'd0, $urandom} : {$urandom, $urandom};
    t.hdr.addr[1:0] = 2'b00;
    t.hdr.at = 1'($urandom);
    t.payload.delete();
    case (client)
      0: begin
        t.hdr.kind = ($urandom % 4 == 0) ? TX_CPL : TX_CPLD;
        t.hdr.req_id = 16'($urandom);
        t.hdr.byte_count = 12'($urandom);
        t.hdr.lower_addr = 7'($urandom);
        t.hdr.cpl_status = (t.hdr.kind == TX_CPL) ? CPL_UR : CPL_SC;
        t.hdr.at = 1'b0;
        len = 1 + $urandom % 2;
      end
      1: begin
        t.hdr.kind = TX_MWR;
        len = ($urandom % 2) ? 4 : 1;
        t.hdr.epoch_release = 1'($urandom);
        t.hdr.epoch = EPOCH_W'($urandom);
        // An empty TLP only carries a release and never reaches the port
        if (tx_null_on && $urandom % 8 == 0) begin
          t.is_null = 1'b1;
          t.hdr.epoch_release = 1'b1;
          len = 1;
        end
      end
      5: begin
        t.hdr.kind = TX_MWR;
        len = 1 + $urandom % max_len;
        t.hdr.epoch_release = 1'($urandom);
        t.hdr.epoch = EPOCH_W'($urandom);
      end
      default: begin
        t.hdr.kind = TX_MRD;
        len = 1 + $urandom % 1024;
        t.hdr.first_be = 4'($urandom);
        t.hdr.last_be = (len == 1) ? 4'd0 : 4'($urandom);
      end
    endcase
    t.hdr.len_dw = 10'(len);
    if (t.hdr.kind == TX_MWR || t.hdr.kind == TX_CPLD) begin
      for (int i = 0; i < len; i++) t.payload.push_back($urandom);
    end
    if (t.hdr.kind == TX_CPL) t.hdr.len_dw = '0;
    return t;
  endfunction

  // Handshakes are sampled between clock edges
  always @(negedge clk) begin
    cl_fire = cl_valid & cl_ready;
    if (rst_n) begin
      if (!$onehot0(cl_fire)) fail("two clients moved in one cycle");
      for (int c = 0; c < NUM_CLIENT; c++) begin
        if (cl_fire[c] && cl_beat[c] == 0) begin
          check_arbitration(c);
          tx_expect.push_back(cl_queue[c][0]);
          if (c == 3) begin
            prp_inside_tag.push_back(cl_queue[c][0].hdr.tag);
            prp_inside_cycle.push_back(cycle);
          end
        end
        if (cl_fire[c]) tx_locked = !cl_last[c];
      end
      if (pcie_tx_valid && !port_hold_q) sop_offer_cycle = cycle;
      prp_report_check();
      if (pcie_tx_valid && pcie_tx_ready) port_beat();
      else if (tx_atc_rel_valid) cut_event(1'b1);
      if (tx_rd_drop_valid) cut_event(1'b0);
      port_hold_q = pcie_tx_valid && !pcie_tx_ready;
      if (tx_nobubble && tx_started && !pcie_tx_valid && tx_pending() != 0)
        fail("bubble on the port with clients and core ready");
      if (pcie_tx_valid) tx_started = 1'b1;
    end
  end

  // A PRP read is reported in the cycle its header leaves on the port, or in the cycle after it
  // is cut, and in no other cycle
  task automatic prp_report_check();
    bit sent;
    bit expected;
    logic [7:0] tag;
    sent = pcie_tx_valid && pcie_tx_ready && pcie_tx_sop && tx_expect.size() != 0 &&
        tx_expect[0].client == 3;
    expected = sent || prp_cut_q;
    tag = sent ? tx_expect[0].hdr.tag : prp_cut_tag_q;
    if (sent && prp_cut_q) fail("PRP read sent in the cycle after a PRP read was cut");
    if (tx_prp_hdr_valid != expected)
      fail($sformatf("PRP report %0d, expected %0d", tx_prp_hdr_valid, expected));
    if (expected) begin
      if (prp_inside_tag.size() == 0) fail("PRP report with no PRP read inside");
      if (prp_inside_tag[0] != tag)
        fail($sformatf("PRP report of tag %0d, oldest read inside is %0d", tag, prp_inside_tag[0]));
      if (cycle - prp_inside_cycle[0] > tx_prp_longest) tx_prp_longest = cycle - prp_inside_cycle[0];
      void'(prp_inside_tag.pop_front());
      void'(prp_inside_cycle.pop_front());
      tx_prp_checked++;
    end
    prp_cut_q = 1'b0;
    if (prp_inside_tag.size() > 2)
      fail($sformatf("%0d PRP reads inside the transmit unit", prp_inside_tag.size()));
  endtask

  function automatic int tx_pending();
    int n;
    n = tx_expect.size();
    for (int c = 0; c < NUM_CLIENT; c++) n += cl_queue[c].size();
    return n;
  endfunction

  // Regs first, then cpl, then the other four in turn
  task automatic check_arbitration(int c);
    int expected;
    if (tx_locked) fail($sformatf("client %0d started a TLP inside another", c));
    expected = -1;
    if (cl_valid[0]) expected = 0;
    else if (cl_valid[1]) expected = 1;
    else begin
      for (int step = 0; step < 4; step++) begin
        int k;
        k = 2 + (tx_rr_next + step) % 4;
        if (expected < 0 && cl_valid[k]) expected = k;
      end
    end
    if (expected != c) fail($sformatf("client %0d granted, expected %0d", c, expected));
    if (c >= 2) tx_rr_next = (c - 2 + 1) % 4;
    tx_arb_checked++;
  endtask

  // Client drivers
  always @(posedge clk) begin
    #2;
    for (int c = 0; c < NUM_CLIENT; c++) begin
      if (cl_fire[c]) begin
        cl_beat[c]++;
        if (cl_beat[c] == transfers(cl_queue[c][0])) begin
          void'(cl_queue[c].pop_front());
          cl_beat[c] = 0;
        end
        cl_valid[c] = 1'b0;
      end
      if (!cl_valid[c] && rst_n && cl_queue[c].size() != 0 && ($urandom % 100) < cl_go_pct) begin
        cl_valid[c] = 1'b1;
        cl_hdr[c] = (cl_beat[c] == 0) ? cl_queue[c][0].hdr :
            tx_hdr_t'($bits(tx_hdr_t)'({$urandom, $urandom, $urandom, $urandom}));
        cl_data[c] = transfer_data(cl_queue[c][0], cl_beat[c]);
        cl_last[c] = (cl_beat[c] == transfers(cl_queue[c][0]) - 1);
        if (c == 1) cl_null = cl_queue[c][0].is_null;
      end
    end
    cl_fire = '0;
    pcie_tx_ready = rst_n && (($urandom % 100) < port_ready_pct);
  end

  // A TLP that never reached the port, seen by its release or by its read drop report, in the
  // order the clients started them
  function automatic bit cut_allowed(tx_tlp_t t);
    return t.is_null || ((t.hdr.kind == TX_MRD || t.hdr.kind == TX_MWR) && cut_cycle != 0 &&
                         int'(t.hdr.func) == cut_func);
  endfunction

  task automatic cut_event(input bit by_release);
    tx_tlp_t t;
    if (port_beats.size() != 0) fail("cut TLP inside a TLP on the port");
    if (tx_expect.size() == 0) fail("cut TLP that no client started");
    t = tx_expect.pop_front();
    if (!cut_allowed(t)) fail($sformatf("client %0d TLP of function %0d cut", t.client, t.hdr.func));
    if (by_release) begin
      if (!t.hdr.epoch_release || tx_atc_rel.func != t.hdr.func || tx_atc_rel.epoch != t.hdr.epoch)
        fail("release of a cut TLP does not match it");
      tx_rel_checked++;
    end else begin
      if (t.hdr.kind != TX_MRD || tx_rd_drop_tag != t.hdr.tag) fail("read drop report does not match");
      prp_cut_q = (t.client == 3);
      prp_cut_tag_q = t.hdr.tag;
      if (t.client == 3) tx_prp_cuts++;
    end
    tx_cut_checked++;
  endtask

  // Port monitor, checks every TLP against the order in which clients started them
  task automatic port_beat();
    if (pcie_tx_sop != (port_beats.size() == 0)) fail("sop framing");
    port_beats.push_back(pcie_tx_data);
    port_dw_en.push_back(pcie_tx_dw_en);
    if (pcie_tx_eop) begin
      check_tlp();
      port_beats.delete();
      port_dw_en.delete();
    end else if (tx_atc_rel_valid) begin
      fail("epoch release before the last beat");
    end
  endtask

  task automatic check_tlp();
    tx_tlp_t t;
    logic [31:0] dw0;
    logic [31:0] dw1;
    logic [31:0] dw2;
    logic [31:0] dw3;
    logic four_dw;
    logic has_data;
    logic [7:0] exp_fmt_type;
    logic [15:0] exp_dw_en;
    int len;
    int beats;
    if (tx_expect.size() == 0) fail("TLP on the port that no client started");
    t = tx_expect.pop_front();
    if (t.is_null) fail("empty TLP reached the port");
    if (cut_cycle != 0 && int'(t.hdr.func) == cut_func && sop_offer_cycle > cut_cycle + 2 &&
        (t.hdr.kind == TX_MRD || t.hdr.kind == TX_MWR))
      fail($sformatf("request offered %0d cycles after bus mastering fell",
                     sop_offer_cycle - cut_cycle));
    dw0 = port_beats[0][31:0];
    dw1 = port_beats[0][63:32];
    dw2 = port_beats[0][95:64];
    dw3 = port_beats[0][127:96];
    four_dw = (t.hdr.kind == TX_MRD || t.hdr.kind == TX_MWR) && (t.hdr.addr[63:32] != 0);
    has_data = (t.hdr.kind == TX_MWR || t.hdr.kind == TX_CPLD);
    case (t.hdr.kind)
      TX_MRD:  exp_fmt_type = four_dw ? 8'h20 : 8'h00;
      TX_MWR:  exp_fmt_type = four_dw ? 8'h60 : 8'h40;
      TX_CPLD: exp_fmt_type = 8'h4a;
      default: exp_fmt_type = 8'h0a;
    endcase
    if (dw0[31:24] != exp_fmt_type)
      fail($sformatf("client %0d fmt/type %h, expected %h", t.client, dw0[31:24], exp_fmt_type));
    if (dw0[23:12] != 0) fail("TC, TD, EP or attributes not zero");
    if (dw0[11:10] != ((t.hdr.at && (t.hdr.kind == TX_MRD || t.hdr.kind == TX_MWR)) ? 2'b10 : 2'b00))
      fail("AT field");
    if (dw0[9:0] != t.hdr.len_dw) fail("length field");
    exp_dw_en = four_dw ? 16'h000f : 16'h0007;
    if (port_dw_en[0] != exp_dw_en) fail($sformatf("header dw_en %h", port_dw_en[0]));
    if (|port_beats[0][TLP_W-1:128]) fail("header beat carries data past dword 3");
    if (t.hdr.kind == TX_MRD || t.hdr.kind == TX_MWR) begin
      if (dw1 != {fn_rid[t.hdr.func], t.hdr.tag, t.hdr.last_be, t.hdr.first_be})
        fail("request DW1");
      if (four_dw && (dw2 != t.hdr.addr[63:32] || dw3 != {t.hdr.addr[31:2], 2'b00}))
        fail("64-bit address");
      if (!four_dw && (dw2 != {t.hdr.addr[31:2], 2'b00} || dw3 != 0)) fail("32-bit address");
    end else begin
      if (dw1 != {fn_rid[t.hdr.func], t.hdr.cpl_status, 1'b0, t.hdr.byte_count})
        fail("completion DW1");
      if (dw2 != {t.hdr.req_id, t.hdr.tag, 1'b0, t.hdr.lower_addr}) fail("completion DW2");
    end
    // Payload beats
    len   = t.payload.size();
    beats = has_data ? (len + TLP_DW - 1) / TLP_DW : 0;
    if (port_beats.size() != beats + 1)
      fail($sformatf(
           "client %0d TLP of %0d beats, expected %0d", t.client, port_beats.size(), beats + 1));
    for (int b = 0; b < beats; b++) begin
      int n;
      n = (len - b * TLP_DW > TLP_DW) ? TLP_DW : len - b * TLP_DW;
      if (port_dw_en[b+1] != 16'((17'd1 << n) - 1))
        fail($sformatf("payload dw_en %h", port_dw_en[b+1]));
      for (int i = 0; i < n; i++) begin
        if (port_beats[b+1][32*i+:32] != t.payload[b*TLP_DW+i])
          fail($sformatf("payload dword %0d", b * TLP_DW + i));
      end
    end
    // Epoch release with the closing beat only
    if (t.hdr.epoch_release) begin
      if (!tx_atc_rel_valid || tx_atc_rel.func != t.hdr.func || tx_atc_rel.epoch != t.hdr.epoch)
        fail("epoch release missing at the closing beat");
      tx_rel_checked++;
    end else if (tx_atc_rel_valid) begin
      fail("epoch release for a TLP without it");
    end
    tx_tlps_checked++;
  endtask

  task automatic tx_fill(input int per_client, input int max_len, input logic only_bulk);
    tx_started = 1'b0;
    for (int c = 0; c < NUM_CLIENT; c++) begin
      if (only_bulk && c < 2) continue;
      for (int i = 0; i < per_client; i++) cl_queue[c].push_back(make_tlp(c, max_len));
    end
  endtask

  task automatic tx_wait_done();
    int n;
    n = 0;
    while (tx_pending() != 0 && n < 200000) begin
      @(posedge clk);
      n++;
    end
    // Leave off the clock edge, the next driver call may put a beat out at once
    repeat (5) @(posedge clk);
    #1;
    if (tx_pending() != 0) fail($sformatf("%0d TLPs not sent", tx_pending()));
    if (port_beats.size() != 0) fail("TLP left open on the port");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Receive: TLP generator and reference split
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    logic [TLP_W-1:0] data;
    logic sop;
    logic eop;
    logic [TLP_DW-1:0] dw_en;
    logic [FUNC_W-1:0] func;
    logic [2:0] bar;
  } rx_beat_t;

  rx_beat_t rx_beats[$];
  mmio_req_t rx_exp_mmio[$];
  rx_cpl_t rx_exp_cpl[3][$];
  int rx_exp_drops;
  int rx_seen_drops;
  // Poisoned completions passed on and dropped
  int rx_poisoned[2];
  int rx_checked;
  int rx_mmio_checked;
  int rx_gap_pct;
  logic rx_abort;

  function automatic logic [TLP_W-1:0] header(logic [7:0] fmt_type, logic ep, int len,
                                              logic [31:0] dw1, logic [63:0] addr);
    logic [TLP_W-1:0] h;
    h = '0;
    h[31:0] = {fmt_type, 1'b0, 3'($urandom), 4'd0, 1'b0, ep, 2'($urandom), 2'b00, 10'(len)};
    h[63:32] = dw1;
    if (fmt_type[5]) begin
      h[95:64]  = addr[63:32];
      h[127:96] = {addr[31:2], 2'b00};
    end else begin
      h[95:64] = {addr[31:2], 2'b00};
    end
    return h;
  endfunction

  task automatic rx_push(logic [TLP_W-1:0] data, logic sop, logic eop, logic [TLP_DW-1:0] dw_en,
                         int func, int bar);
    rx_beat_t b;
    b.data  = data;
    b.sop   = sop;
    b.eop   = eop;
    b.dw_en = dw_en;
    b.func  = FUNC_W'(func);
    b.bar   = 3'(bar);
    rx_beats.push_back(b);
  endtask

  // Host memory request to BAR0, legal or not, with the split the specification asks for
  task automatic rx_gen_mem(logic write);
    int len;
    int func;
    int bar;
    logic ep;
    logic [63:0] addr;
    logic [3:0] fbe;
    logic [3:0] lbe;
    logic [15:0] rid;
    logic [7:0] tag;
    logic [7:0] fmt_type;
    logic ok;
    logic [TLP_W-1:0] h;
    logic [TLP_W-1:0] payload;
    mmio_req_t m;
    len = ($urandom % 10 == 0) ? 3 + $urandom % 6 : 1 + $urandom % 2;
    func = ($urandom % 20 == 0) ? NUM_FUNC + $urandom % 4 : $urandom % NUM_FUNC;
    bar = ($urandom % 15 == 0) ? 1 + $urandom % 5 : 0;
    ep = ($urandom % 25 == 0);
    addr = ($urandom % 2) ? {32'd0, $urandom} : {$urandom, $urandom};
    addr[1:0] = 2'b00;
    fbe = 4'($urandom);
    lbe = (len == 1 && $urandom % 10 != 0) ? 4'd0 : 4'($urandom);
    rid = 16'($urandom);
    tag = 8'($urandom);
    if (write) fmt_type = addr[63:32] != 0 ? TLP_MWR64 : TLP_MWR32;
    else fmt_type = addr[63:32] != 0 ? TLP_MRD64 : TLP_MRD32;
    h = header(fmt_type, ep, len, {rid, tag, lbe, fbe}, addr);
    ok = (len == 1 && lbe == 0) || (len == 2 && !addr[2] && fbe != 0 && lbe != 0);
    m = '0;
    m.func = FUNC_W'(func);
    m.write = write;
    m.addr = {addr[14:2], 2'b00};
    m.req_id = rid;
    m.tag = tag;
    m.tc = h[22:20];
    m.attr = h[13:12];
    // Bus mastering stays on in the RX tests
    m.bme = 1'b1;
    if (ok) begin
      if (len == 2) m.byte_en = {lbe, fbe};
      else m.byte_en = addr[2] ? {fbe, 4'd0} : {4'd0, fbe};
    end
    if (!write) begin
      rx_push(h, 1'b1, 1'b1, addr[63:32] != 0 ? 16'h000f : 16'h0007, func, bar);
      if (ep || bar != 0 || func >= NUM_FUNC) rx_exp_drops++;
      else begin
        m.bad = !ok;
        if (!ok) m.byte_en = '0;
        rx_exp_mmio.push_back(m);
      end
    end else begin
      rx_push(h, 1'b1, 1'b0, addr[63:32] != 0 ? 16'h000f : 16'h0007, func, bar);
      payload = {16{$urandom}};
      rx_push(payload, 1'b0, 1'b1, 16'((17'd1 << len) - 1), func, bar);
      if (ep || bar != 0 || func >= NUM_FUNC || !ok) rx_exp_drops++;
      else begin
        if (len == 2) m.data = payload[63:0];
        else if (addr[2]) m.data = {payload[31:0], 32'd0};
        else m.data = {32'd0, payload[31:0]};
        rx_exp_mmio.push_back(m);
      end
    end
  endtask

  // Completion for one of the block's reads, by tag range
  task automatic rx_gen_cpl();
    logic with_data;
    logic ep;
    logic drop;
    int len;
    int owner;
    int beats;
    logic [15:0] cid;
    logic [2:0] status;
    logic [11:0] bc;
    logic [15:0] rid;
    logic [7:0] tag;
    logic [6:0] la;
    logic [TLP_W-1:0] h;
    rx_cpl_t c;
    with_data = ($urandom % 5 != 0);
    ep = ($urandom % 8 == 0);
    len = with_data ? 1 + $urandom % 128 : 0;
    tag = 8'($urandom);
    cid = 16'($urandom);
    status = with_data ? CPL_SC : 3'($urandom);
    bc = 12'($urandom);
    rid = 16'($urandom);
    la = 7'($urandom);
    h = header(with_data ? TLP_CPLD : TLP_CPL, ep, len, {cid, status, 1'b0, bc}, '0);
    h[95:64] = {rid, tag, 1'b0, la};
    owner = (tag < PRP_TAG_BASE) ? 0 : (tag < DATA_TAG_BASE) ? 1 : 2;
    c = '0;
    c.tag = tag;
    c.req_id = rid;
    c.status = status;
    c.byte_count = bc;
    c.lower_addr = la;
    c.len_dw = 10'(len);
    // A poisoned completion with the last bytes of its read reaches the owner as Completer Abort
    drop = ep && with_data && ((bc == 0 ? 4096 : int'(bc)) > 4 * len);
    if (ep) c.status = 3'b100;
    if (ep) rx_poisoned[drop]++;
    if (!with_data) begin
      rx_push(h, 1'b1, 1'b1, 16'h0007, $urandom % NUM_FUNC, 7);
      if (drop) rx_exp_drops++;
      else begin
        c.first = 1'b1;
        c.last  = 1'b1;
        rx_exp_cpl[owner].push_back(c);
      end
    end else begin
      beats = (len + TLP_DW - 1) / TLP_DW;
      rx_push(h, 1'b1, 1'b0, 16'h0007, $urandom % NUM_FUNC, 7);
      if (drop) rx_exp_drops++;
      for (int b = 0; b < beats; b++) begin
        int n;
        logic [TLP_W-1:0] d;
        n = (len - b * TLP_DW > TLP_DW) ? TLP_DW : len - b * TLP_DW;
        d = '0;
        for (int i = 0; i < n; i++) d[32*i+:32] = $urandom;
        rx_push(d, 1'b0, b == beats - 1, 16'((17'd1 << n) - 1), 0, 0);
        if (!drop) begin
          c.has_data = 1'b1;
          c.first = (b == 0);
          c.last = (b == beats - 1);
          c.data = d;
          rx_exp_cpl[owner].push_back(c);
        end
      end
    end
  endtask

  // A TLP cut short by the next sop: a write header alone, or a completion missing its last beat
  task automatic rx_gen_truncated();
    logic [TLP_W-1:0] h;
    rx_cpl_t c;
    int beats;
    if ($urandom % 2) begin
      h = header(TLP_MWR32, 1'b0, 1, {16'($urandom), 8'($urandom), 4'd0, 4'hf}, {32'd0, $urandom});
      rx_push(h, 1'b1, 1'b0, 16'h0007, 0, 0);
    end else begin
      c = '0;
      c.tag = 8'($urandom);
      c.req_id = 16'($urandom);
      c.byte_count = 12'($urandom);
      c.lower_addr = 7'($urandom);
      c.len_dw = 10'd64;
      h = header(TLP_CPLD, 1'b0, 64, {16'($urandom), CPL_SC, 1'b0, c.byte_count}, '0);
      h[95:64] = {c.req_id, c.tag, 1'b0, c.lower_addr};
      rx_push(h, 1'b1, 1'b0, 16'h0007, 0, 0);
      beats = 1 + $urandom % 3;
      for (int b = 0; b < beats; b++) begin
        c.data = {16{$urandom}};
        c.has_data = 1'b1;
        c.first = (b == 0);
        rx_push(c.data, 1'b0, 1'b0, 16'hffff, 0, 0);
        rx_exp_cpl[(c.tag<PRP_TAG_BASE)?0 : (c.tag<DATA_TAG_BASE)?1 : 2].push_back(c);
      end
    end
    rx_exp_drops++;
    // Beats without sop here would continue the cut TLP, so a new TLP follows at once
    if ($urandom % 2) rx_gen_cpl();
    else rx_gen_mem(1'($urandom));
  endtask

  // Messages, I/O, config and orphan payload beats are dropped
  task automatic rx_gen_other();
    logic [7:0] types[] = '{8'h30, 8'h70, 8'h02, 8'h42, 8'h04, 8'h44, 8'h01, 8'h21, 8'h4c};
    logic [TLP_W-1:0] h;
    int kind;
    kind = $urandom % 3;
    if (kind == 0) begin
      // Orphan beats with no sop
      int n;
      n = 1 + $urandom % 3;
      for (int i = 0; i < n; i++) rx_push({16{$urandom}}, 1'b0, i == n - 1, 16'hffff, 0, 0);
    end else begin
      h = header(types[$urandom%types.size()], 1'b0, 1 + $urandom % 4, $urandom,
                 {$urandom, $urandom});
      if (h[30]) begin
        rx_push(h, 1'b1, 1'b0, 16'h000f, $urandom % NUM_FUNC, 0);
        rx_push({16{$urandom}}, 1'b0, 1'b1, 16'h000f, 0, 0);
      end else begin
        rx_push(h, 1'b1, 1'b1, 16'h000f, $urandom % NUM_FUNC, 0);
      end
    end
    rx_exp_drops++;
  endtask

  // Beat driver with random valid gaps. A beat is held until ready, and the first beat goes out at
  // once, so a call right after reset offers a beat in the first cycle.
  task automatic rx_drive();
    logic first;
    first = 1'b1;
    while (rx_beats.size() != 0 && !rx_abort) begin
      if (!first && ($urandom % 100) < rx_gap_pct) begin
        pcie_rx_valid = 1'b0;
      end else begin
        rx_beat_t b;
        b = rx_beats.pop_front();
        pcie_rx_valid = 1'b1;
        pcie_rx_data = b.data;
        pcie_rx_sop = b.sop;
        pcie_rx_eop = b.eop;
        pcie_rx_dw_en = b.dw_en;
        pcie_rx_func = b.func;
        pcie_rx_bar = b.bar;
        // Ready is a flop, so its value now holds until the next edge
        while (!pcie_rx_ready && !rx_abort) begin
          @(posedge clk);
          #1;
        end
      end
      first = 1'b0;
      @(posedge clk);
      #1;
    end
    pcie_rx_valid = 1'b0;
    if (!rx_abort) begin
      repeat (10) @(posedge clk);
      #1;
    end
  endtask

  // Ready may be low only in the first cycle after reset
  logic rst_prev_n = 1'b0;
  always @(negedge clk) begin
    if (rst_n && rst_prev_n && !pcie_rx_ready) fail("RX ready low after the first cycle out of reset");
    rst_prev_n = rst_n;
    if (rst_n) begin
      if (rx_regs_mmio_valid) begin
        if (rx_exp_mmio.size() == 0) fail($sformatf("unexpected MMIO request %h", rx_regs_mmio));
        else if (rx_regs_mmio !== rx_exp_mmio[0])
          fail($sformatf("MMIO request %h, expected %h", rx_regs_mmio, rx_exp_mmio[0]));
        else begin
          void'(rx_exp_mmio.pop_front());
          rx_checked++;
          rx_mmio_checked++;
        end
      end
      if (rx_fetch_cpl_valid) rx_check_cpl(0);
      if (rx_prp_cpl_valid) rx_check_cpl(1);
      if (rx_dma_cpl_valid) rx_check_cpl(2);
      if (rx_fw_drop_valid) rx_seen_drops++;
    end
  end

  task automatic rx_check_cpl(int owner);
    if (rx_exp_cpl[owner].size() == 0)
      fail($sformatf("unexpected completion beat to owner %0d", owner));
    else if (rx_cpl_beat !== rx_exp_cpl[owner][0])
      fail($sformatf(
           "owner %0d beat tag %h first %b last %b, expected tag %h first %b last %b",
           owner,
           rx_cpl_beat.tag,
           rx_cpl_beat.first,
           rx_cpl_beat.last,
           rx_exp_cpl[owner][0].tag,
           rx_exp_cpl[owner][0].first,
           rx_exp_cpl[owner][0].last
           ));
    else begin
      void'(rx_exp_cpl[owner].pop_front());
      rx_checked++;
    end
  endtask

  task automatic rx_check_done();
    if (rx_exp_mmio.size() != 0) fail($sformatf("%0d MMIO requests missing", rx_exp_mmio.size()));
    for (int o = 0; o < 3; o++)
      if (rx_exp_cpl[o].size() != 0) fail($sformatf("owner %0d misses beats", o));
    if (rx_seen_drops != rx_exp_drops)
      fail($sformatf("%0d drops counted, expected %0d", rx_seen_drops, rx_exp_drops));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------

  // Readies and valids stay low through reset, release is at posedge + 1
  task automatic hold_reset(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      if (pcie_rx_ready || pcie_tx_valid || cl_ready != 0 || rx_regs_mmio_valid ||
          rx_fetch_cpl_valid || rx_prp_cpl_valid || rx_dma_cpl_valid || rx_fw_drop_valid ||
          tx_atc_rel_valid)
        fail("ready or valid high in reset");
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    pcie_rx_valid = 1'b0;
    hold_reset(4);
    rst_n = 1'b1;
  endtask

  // Reset in mid-traffic, every model queue restarts empty
  task automatic mid_reset();
    rst_n = 1'b0;
    rx_abort = 1'b1;
    rx_beats.delete();
    rx_exp_mmio.delete();
    for (int o = 0; o < 3; o++) rx_exp_cpl[o].delete();
    rx_exp_drops  = 0;
    rx_seen_drops = 0;
    for (int c = 0; c < NUM_CLIENT; c++) begin
      cl_queue[c].delete();
      cl_beat[c] = 0;
    end
    cl_valid = '0;
    tx_expect.delete();
    port_beats.delete();
    port_dw_en.delete();
    prp_inside_tag.delete();
    prp_inside_cycle.delete();
    prp_cut_q = 1'b0;
    tx_locked = 1'b0;
    tx_rr_next = 0;
    pcie_rx_valid = 1'b0;
    hold_reset(3);
  endtask

  task automatic rx_gen_mix(input int count);
    for (int i = 0; i < count; i++) begin
      // Draw once, a case expression may be evaluated per item
      pick = $urandom % 40;
      case (pick)
        0: rx_gen_truncated();
        1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13: rx_gen_mem(1'b1);
        14, 15, 16, 17, 18, 19: rx_gen_mem(1'b0);
        20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32: rx_gen_cpl();
        default: rx_gen_other();
      endcase
    end
  endtask

  task automatic test_reset_mid();
    for (int round = 0; round < 3; round++) begin
      tx_fill(60, 64, 1'b0);
      rx_gen_mix(1500);
      fork
        rx_drive();
        begin
          repeat (300 + $urandom % 400) @(posedge clk);
          #3;
          mid_reset();
        end
      join
      // New traffic waits in the models, and both sides start in the first cycle after release
      tx_fill(60, 64, 1'b0);
      rx_gen_mix(1500);
      rx_abort = 1'b0;
      rst_n = 1'b1;
      rx_drive();
      tx_wait_done();
      rx_check_done();
    end
  endtask

  task automatic test_rx_split();
    // First cycle after reset carries a beat
    rx_gen_mem(1'b0);
    rx_gen_mix(16000);
    rx_drive();
    rx_check_done();
    $display("rx_split: %0d poisoned completions passed on, %0d dropped", rx_poisoned[0],
             rx_poisoned[1]);
    if (rx_poisoned[0] == 0 || rx_poisoned[1] == 0)
      fail("both poisoned completion cases not reached");
  endtask

  task automatic test_tx_arb();
    tx_fill(600, 64, 1'b0);
    tx_wait_done();
  endtask

  task automatic test_tx_backpressure();
    cl_go_pct = 60;
    port_ready_pct = 40;
    tx_fill(400, 300, 1'b0);
    tx_wait_done();
  endtask

  // Bus mastering of function 1 falls during traffic with a stalled port. Its requests whose
  // header has not yet been offered are cut, reads are reported by tag and releases still come.
  task automatic test_tx_cutoff();
    cl_go_pct = 70;
    port_ready_pct = 30;
    for (int round = 0; round < 4; round++) begin
      tx_fill(80, 64, 1'b0);
      for (int c = 1; c < NUM_CLIENT; c++) begin
        foreach (cl_queue[c][i]) begin
          if (cl_queue[c][i].hdr.kind == TX_MWR) cl_queue[c][i].hdr.epoch_release = 1'b1;
        end
      end
      repeat (200 + $urandom % 300) @(posedge clk);
      #3;
      cut_func = 1;
      cut_cycle = cycle;
      fn_bme[1] = 1'b0;
      tx_wait_done();
      cut_cycle = 0;
      fn_bme = '1;
    end
    if (tx_cut_checked == 0) fail("no TLP was cut");
  endtask

  // PRP reads wait through long port stalls, some of them cut when function 1 loses bus
  // mastering. Each one is reported exactly once, as it leaves or after its cut.
  task automatic test_tx_prp_report();
    cl_go_pct = 90;
    for (int round = 0; round < 6; round++) begin
      tx_fill(40, 16, 1'b0);
      for (int i = 0; i < 40; i++) cl_queue[3].push_back(make_tlp(3, 16));
      // Writes stay off function 1, because the offer check reads the cycle of a TLP's last beat
      for (int c = 1; c < NUM_CLIENT; c += 4) begin
        foreach (cl_queue[c][i]) if (cl_queue[c][i].hdr.func == 1) cl_queue[c][i].hdr.func = 0;
      end
      for (int burst = 0; burst < 100; burst++) begin
        port_ready_pct = ($urandom % 8 == 0) ? 100 : 0;
        repeat (20 + $urandom % 300) @(posedge clk);
        if (round % 2 == 1 && burst == 10) begin
          #3;
          cut_func = 1;
          cut_cycle = cycle;
          fn_bme[1] = 1'b0;
        end
      end
      port_ready_pct = 30;
      tx_wait_done();
      cut_cycle = 0;
      fn_bme = '1;
    end
    $display("tx: %0d PRP reads reported, %0d of them cut, the longest %0d cycles after it was taken",
             tx_prp_checked, tx_prp_cuts, tx_prp_longest);
    if (tx_prp_longest < 200) fail("no PRP read waited long inside");
    if (tx_prp_cuts == 0) fail("no PRP read was cut");
  endtask

  task automatic test_tx_nobubble();
    cl_go_pct = 100;
    port_ready_pct = 100;
    tx_nobubble = 1'b1;
    // An empty TLP passes the output register as a bubble by design
    tx_null_on = 1'b0;
    tx_fill(100, 256, 1'b1);
    tx_wait_done();
    tx_fill(60, 40, 1'b0);
    tx_wait_done();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "rx_split";
    if ($value$plusargs("seed=%s", seed_text)) seed = seed_from_text(seed_text);
    else seed = 1;
    void'($urandom(seed));
    cycle = 0;
    cl_valid = '0;
    cl_last = '0;
    cl_fire = '0;
    for (int c = 0; c < NUM_CLIENT; c++) begin
      cl_hdr[c]  = '0;
      cl_data[c] = '0;
      cl_beat[c] = 0;
    end
    cl_go_pct = 80;
    port_ready_pct = 100;
    tx_locked = 1'b0;
    tx_rr_next = 0;
    tx_nobubble = 1'b0;
    tx_started = 1'b0;
    pcie_tx_ready = 1'b0;
    rx_gap_pct = 20;
    rx_abort = 1'b0;
    rx_exp_drops = 0;
    rx_seen_drops = 0;
    pcie_rx_data = '0;
    pcie_rx_sop = 1'b0;
    pcie_rx_eop = 1'b0;
    pcie_rx_dw_en = '0;
    pcie_rx_func = '0;
    pcie_rx_bar = '0;
    for (int f = 0; f < NUM_FUNC; f++) fn_rid[f] = 16'h0200 + 16'(f * 3);
    fn_bme = '1;
    cl_null = 1'b0;
    cut_func = 0;
    cut_cycle = 0;
    sop_offer_cycle = 0;
    port_hold_q = 1'b0;
    tx_cut_checked = 0;
    tx_null_on = 1'b1;
    prp_cut_q = 1'b0;
    prp_cut_tag_q = '0;
    tx_prp_checked = 0;
    tx_prp_cuts = 0;
    tx_prp_longest = 0;
    do_reset();
    case (test_name)
      "rx_split": test_rx_split();
      "tx_arb": test_tx_arb();
      "tx_backpressure": test_tx_backpressure();
      "tx_nobubble": test_tx_nobubble();
      "tx_cutoff": test_tx_cutoff();
      "tx_prp_report": test_tx_prp_report();
      "reset_mid": test_reset_mid();
      default: fail("unknown test");
    endcase
    if (rx_checked + tx_tlps_checked == 0) fail("nothing was checked");
    if (test_name == "tx_prp_report" && (tx_prp_checked == 0 || prp_inside_tag.size() != 0))
      fail($sformatf("%0d PRP reads reported, %0d never", tx_prp_checked, prp_inside_tag.size()));
    $display(
        "checked: rx %0d outputs (%0d MMIO), %0d drops; tx %0d TLPs, %0d grants, %0d epoch releases, %0d cut",
        rx_checked, rx_mmio_checked, rx_seen_drops, tx_tlps_checked, tx_arb_checked,
        tx_rel_checked, tx_cut_checked);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
