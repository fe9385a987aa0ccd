// Unit testbench for the register and doorbell target
module tb_regs;
  import bnv_pkg::*;

  localparam int unsigned NUM_FUNC = 4;
  localparam int unsigned NUM_POOL = 16;
  localparam int unsigned NUM_QUEUE = NUM_FUNC + NUM_POOL;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned DB_LATENCY = 4;

  logic clk;
  logic rst_n;

  logic rx_regs_mmio_valid;
  mmio_req_t rx_regs_mmio;
  logic regs_arb_db_valid;
  logic regs_arb_db_ready;
  db_event_t regs_arb_db;
  logic regs_fw_baddb_valid;
  baddb_t regs_fw_baddb;
  logic regs_tx_valid;
  logic regs_tx_ready;
  tx_hdr_t regs_tx_hdr;
  logic [TLP_W-1:0] regs_tx_data;
  logic regs_tx_last;
  logic regs_cpl_msix_valid;
  mmio_req_t regs_cpl_msix;
  logic cpl_regs_msix_rdata_valid;
  logic [63:0] cpl_regs_msix_rdata;
  logic regs_life_cc_valid;
  cc_event_t regs_life_cc;
  logic [NUM_FUNC-1:0][31:0] regs_fn_cc;
  csts_t [NUM_FUNC-1:0] life_fn_csts;
  fn_state_e [NUM_FUNC-1:0] life_fn_state;
  logic [NUM_FUNC-1:0] life_fn_flr;
  logic life_regs_clear_valid;
  logic [FUNC_W-1:0] life_regs_clear_func;
  logic qctx_init_valid;
  q_init_t qctx_init;
  logic regs_qctx_init_done;
  logic [NUM_FUNC-1:0][15:0] fn_rid;
  glb_cfg_t fw_glb_cfg;
  fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg;

  bnv_regs #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_POOL(NUM_POOL)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx_regs_mmio_valid(rx_regs_mmio_valid),
      .rx_regs_mmio(rx_regs_mmio),
      .regs_arb_db_valid(regs_arb_db_valid),
      .regs_arb_db_ready(regs_arb_db_ready),
      .regs_arb_db(regs_arb_db),
      .regs_fw_baddb_valid(regs_fw_baddb_valid),
      .regs_fw_baddb(regs_fw_baddb),
      .regs_tx_valid(regs_tx_valid),
      .regs_tx_ready(regs_tx_ready),
      .regs_tx_hdr(regs_tx_hdr),
      .regs_tx_data(regs_tx_data),
      .regs_tx_last(regs_tx_last),
      .regs_cpl_msix_valid(regs_cpl_msix_valid),
      .regs_cpl_msix(regs_cpl_msix),
      .cpl_regs_msix_rdata_valid(cpl_regs_msix_rdata_valid),
      .cpl_regs_msix_rdata(cpl_regs_msix_rdata),
      .regs_life_cc_valid(regs_life_cc_valid),
      .regs_life_cc(regs_life_cc),
      .regs_fn_cc(regs_fn_cc),
      .life_fn_csts(life_fn_csts),
      .life_fn_state(life_fn_state),
      .life_fn_flr(life_fn_flr),
      .life_regs_clear_valid(life_regs_clear_valid),
      .life_regs_clear_func(life_regs_clear_func),
      .qctx_init_valid(qctx_init_valid),
      .qctx_init(qctx_init),
      .regs_qctx_init_done(regs_qctx_init_done),
      .fn_rid(fn_rid),
      .fw_glb_cfg(fw_glb_cfg),
      .fw_fn_cfg(fw_fn_cfg)
  );

  // Expected transactions
  typedef struct {
    db_event_t ev;
    longint issue_cycle;
  } exp_db_t;

  typedef struct {
    logic ur;
    logic [FUNC_W-1:0] func;
    logic [15:0] req_id;
    logic [7:0] tag;
    int len_dw;
    logic [11:0] byte_count;
    logic [6:0] lower_addr;
    logic [63:0] data;
    logic msix;
    int msix_index;
    logic upper_dw;
  } exp_cpl_t;

  exp_db_t exp_db_q[$];
  baddb_t exp_bad_q[$];
  exp_cpl_t exp_cpl_q[$];
  cc_event_t exp_cc_q[$];
  mmio_req_t exp_msix_q[$];
  logic [63:0] msix_rsp_data[int];
  int msix_rd_issued;
  int msix_rd_answered;
  logic [63:0] msix_rsp_pending[$];
  int msix_rsp_delay;

  // Reference register model
  logic [31:0] m_cc[NUM_FUNC];
  logic [31:0] m_aqa[NUM_FUNC];
  logic [63:0] m_asq[NUM_FUNC];
  logic [63:0] m_acq[NUM_FUNC];
  logic m_sq_valid[NUM_QUEUE];
  logic [15:0] m_sq_size[NUM_QUEUE];
  logic m_cq_valid[NUM_QUEUE];
  logic [15:0] m_cq_size[NUM_QUEUE];

  longint cycle;
  int pick;

  // FLR flags of the last two cycles. A request handed over here had its last beat on RX two
  // cycles earlier, and a register write is judged by the flag of that cycle.
  logic [NUM_FUNC-1:0] flr_past_q[2];

  always @(posedge clk) begin
    flr_past_q[1] <= flr_past_q[0];
    flr_past_q[0] <= life_fn_flr;
  end
  string seed_text;

  // Seeds are named in the test list, a number is taken as is
  function automatic int seed_from_text(string text);
    int hash;
    if (text.len() != 0 && text[0] >= "0" && text[0] <= "9") return text.atoi();
    hash = 5381;
    for (int i = 0; i < text.len(); i++) hash = hash * 33 + int'(text[i]);
    return hash;
  endfunction
  int errors;
  string test_name;
  int seed;
  int arb_ready_pct;
  int tx_ready_pct;
  int init_done_count;
  int init_sent_count;
  int checked_db;
  int checked_bad;
  int checked_cpl;
  int checked_cc;
  int checked_msix;
  int max_db_latency;
  logic check_latency;
  logic in_reset;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string reason);
    errors++;
    $display("TEST FAILED: %s: %s (cycle %0d)", test_name, reason, cycle);
    $fatal(1);
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail("watchdog expired");
  end

  // Random ready generation
  always @(posedge clk) begin
    regs_arb_db_ready <= in_reset ? 1'b0 : (($urandom % 100) < arb_ready_pct);
    regs_tx_ready <= in_reset ? 1'b0 : (($urandom % 100) < tx_ready_pct);
  end

  // Model helpers
  function automatic logic [31:0] merge32(logic [31:0] old_value, logic [31:0] new_value,
                                          logic [3:0] be);
    logic [31:0] r;
    for (int i = 0; i < 4; i++) r[8*i+:8] = be[i] ? new_value[8*i+:8] : old_value[8*i+:8];
    return r;
  endfunction

  function automatic logic [63:0] cap_value();
    logic [63:0] c;
    c = '0;
    c[15:0] = fw_glb_cfg.cap_mqes;
    c[16] = 1'b1;
    c[18:17] = 2'b01;
    c[31:24] = fw_glb_cfg.cap_to;
    c[44:37] = 8'h01;
    c[55:52] = fw_glb_cfg.cap_mpsmax;
    return c;
  endfunction

  // Dword read value at a byte offset, from the controller property layout
  function automatic logic [31:0] reg_dword(int f, int offset);
    logic [63:0] cap;
    cap = cap_value();
    case (offset)
      'h00: return cap[31:0];
      'h04: return cap[63:32];
      'h08: return 32'h0002_0400;
      'h14: return m_cc[f];
      'h1c:
      return {
        28'd0,
        life_fn_csts[f].shst_done,
        life_fn_csts[f].shst_busy,
        life_fn_csts[f].cfs,
        life_fn_csts[f].rdy
      };
      'h24: return m_aqa[f];
      'h28: return m_asq[f][31:0];
      'h2c: return m_asq[f][63:32];
      'h30: return m_acq[f][31:0];
      'h34: return m_acq[f][63:32];
      default: return 32'd0;
    endcase
  endfunction

  function automatic void reg_write_dword(int f, int offset, logic [31:0] wdata, logic [3:0] be);
    logic [31:0] merged;
    cc_event_t ev;
    if (be == 4'd0) return;
    case (offset)
      'h14: begin
        ev.func = FUNC_W'(f);
        ev.cc_old = m_cc[f];
        ev.aqa = m_aqa[f];
        ev.asq = m_asq[f];
        ev.acq = m_acq[f];
        merged = merge32(m_cc[f], wdata, be) & 32'h00ff_fff1;
        if (m_cc[f][0]) begin
          m_cc[f] = (m_cc[f] & ~32'h0000_c001) | (merged & 32'h0000_c001);
        end else begin
          m_cc[f] = merged;
        end
        ev.cc_new = m_cc[f];
        exp_cc_q.push_back(ev);
      end
      'h24: if (!m_cc[f][0]) m_aqa[f] = merge32(m_aqa[f], wdata, be) & 32'h0fff_0fff;
      'h28: if (!m_cc[f][0]) m_asq[f][31:0] = merge32(m_asq[f][31:0], wdata, be) & 32'hffff_f000;
      'h2c: if (!m_cc[f][0]) m_asq[f][63:32] = merge32(m_asq[f][63:32], wdata, be);
      'h30: if (!m_cc[f][0]) m_acq[f][31:0] = merge32(m_acq[f][31:0], wdata, be) & 32'hffff_f000;
      'h34: if (!m_cc[f][0]) m_acq[f][63:32] = merge32(m_acq[f][63:32], wdata, be);
      default: ;
    endcase
  endfunction

  // Doorbell dword check against the model, global queue from the pool range
  function automatic void doorbell_dword(int f, int q, logic is_cq, logic [31:0] value);
    int global_q;
    logic exists;
    logic [15:0] size;
    baddb_t bad;
    exp_db_t e;
    global_q = -1;
    if (q == 0) global_q = f;
    else if (q <= fw_fn_cfg[f].pool_count && (fw_fn_cfg[f].pool_base + q - 1) < NUM_POOL)
      global_q = NUM_FUNC + fw_fn_cfg[f].pool_base + q - 1;
    exists = 1'b0;
    size   = '0;
    if (global_q >= 0) begin
      exists = is_cq ? m_cq_valid[global_q] : m_sq_valid[global_q];
      size   = is_cq ? m_cq_size[global_q] : m_sq_size[global_q];
    end
    if (!exists || value[15:0] > size) begin
      bad.func = FUNC_W'(f);
      bad.reason = !exists ? BADDB_NO_QUEUE : BADDB_RANGE;
      bad.is_cq = is_cq;
      bad.host_qid = HQID_W'(q);
      bad.value = value[15:0];
      exp_bad_q.push_back(bad);
    end else begin
      e.ev.func = FUNC_W'(f);
      e.ev.is_cq = is_cq;
      e.ev.qid = QID_W'(global_q);
      e.ev.value = value[15:0];
      e.issue_cycle = cycle;
      exp_db_q.push_back(e);
    end
  endfunction

  // Byte count and lower address of a read completion, PCIe memory read rules
  function automatic void read_geometry(logic [14:0] addr, logic [7:0] be, output logic [11:0] bc,
                                        output logic [6:0] la);
    int first;
    int last;
    first = -1;
    last  = -1;
    for (int i = 0; i < 8; i++) begin
      if (be[i]) begin
        if (first < 0) first = i;
        last = i;
      end
    end
    if (first < 0) begin
      bc = 12'd1;
      la = {addr[6:2], 2'b00};
    end else begin
      bc = 12'(last - first + 1);
      la = 7'({addr[6:3], 3'(first)});
    end
  endfunction

  // Issue one MMIO request and record what must come out
  task automatic mmio(input int f, input logic write, input int addr, input logic [7:0] be,
                      input logic [63:0] data, input logic bad = 1'b0);
    mmio_req_t r;
    exp_cpl_t c;
    logic [31:0] lo;
    logic [31:0] hi;
    int qw;
    fn_state_e st;
    logic hidden;
    logic hidden_at_rx;
    r = '0;
    r.func = FUNC_W'(f);
    r.write = write;
    r.addr = BAR_ADDR_W'(addr);
    r.byte_en = be;
    r.data = data;
    r.req_id = 16'($urandom);
    r.tag = 8'($urandom);
    r.bad = bad;
    rx_regs_mmio_valid = 1'b1;
    rx_regs_mmio = r;
    st = life_fn_state[f];
    hidden = life_fn_flr[f];
    hidden_at_rx = flr_past_q[1][f];
    qw = addr & 'h7ff8;

    if (!write) begin
      c = '{default: '0};
      c.func = FUNC_W'(f);
      c.req_id = r.req_id;
      c.tag = r.tag;
      c.upper_dw = r.addr[2];
      if (bad) begin
        c.ur = 1'b1;
        c.byte_count = 12'd4;
        c.lower_addr = '0;
        c.len_dw = 0;
      end else begin
        read_geometry(r.addr, be, c.byte_count, c.lower_addr);
        c.len_dw = (be[7:4] != 0 && be[3:0] != 0) ? 2 : 1;
        if (hidden) begin
          c.data = '0;
        end else if ((qw >= 'h4000 && qw < 'h4200) || qw == 'h5000) begin
          c.msix = 1'b1;
          c.msix_index = msix_rd_issued++;
          exp_msix_q.push_back(r);
        end else if (qw < 'h1000) begin
          lo = reg_dword(f, qw);
          hi = reg_dword(f, qw + 4);
          c.data = {hi, lo};
        end else begin
          c.data = '0;
        end
      end
      exp_cpl_q.push_back(c);
    end else if (!bad && qw < 'h1000) begin
      if (!hidden_at_rx) begin
        reg_write_dword(f, qw, data[31:0], be[3:0]);
        reg_write_dword(f, qw + 4, data[63:32], be[7:4]);
      end
    end else if (!bad && !hidden) begin
      if (qw < 'h4000) begin
        if (st == FN_RUN || st == FN_DRAIN) begin
          if (be[3:0] == 4'hf) doorbell_dword(f, (qw - 'h1000) / 8, 1'b0, data[31:0]);
          if (be[7:4] == 4'hf) doorbell_dword(f, (qw - 'h1000) / 8, 1'b1, data[63:32]);
        end
      end else if ((qw >= 'h4000 && qw < 'h4200) || qw == 'h5000) begin
        exp_msix_q.push_back(r);
      end
    end
    @(posedge clk);
    #1;
    rx_regs_mmio_valid = 1'b0;
  endtask

  task automatic idle(input int n);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  // Queue create or delete through an init event, answered by one done pulse
  task automatic init_event(input logic del, input logic is_cq, input int global_q, input int size);
    int start_done;
    qctx_init = '0;
    qctx_init.del = del;
    qctx_init.is_cq = is_cq;
    qctx_init.qid = QID_W'(global_q);
    qctx_init.size = QPTR_W'(size);
    qctx_init_valid = 1'b1;
    start_done = init_done_count;
    init_sent_count++;
    @(posedge clk);
    #1;
    qctx_init_valid = 1'b0;
    while (init_done_count == start_done) begin
      @(posedge clk);
      #1;
    end
    if (is_cq) begin
      m_cq_valid[global_q] = !del;
      m_cq_size[global_q]  = 16'(size);
    end else begin
      m_sq_valid[global_q] = !del;
      m_sq_size[global_q]  = 16'(size);
    end
  endtask

  function automatic int pool_q(int f, int q);
    return NUM_FUNC + fw_fn_cfg[f].pool_base + q - 1;
  endfunction

  // An FLR or VF disable is a reset with the registers hidden
  task automatic set_state(input int f, input fn_state_e st, input logic flr = 1'b0);
    idle(8);
    life_fn_state[f] = st;
    life_fn_flr[f]   = flr && (st == FN_RESET);
    idle(1);
  endtask

  task automatic wait_drain();
    int n;
    n = 0;
    while ((exp_db_q.size() != 0 || exp_bad_q.size() != 0 || exp_cpl_q.size() != 0 ||
            exp_cc_q.size() != 0 || exp_msix_q.size() != 0) && n < 5000) begin
      @(posedge clk);
      #1;
      n++;
    end
    idle(10);
    if (exp_db_q.size() != 0) fail($sformatf("%0d doorbell events missing", exp_db_q.size()));
    if (exp_bad_q.size() != 0)
      fail($sformatf("%0d bad doorbell reports missing", exp_bad_q.size()));
    if (exp_cpl_q.size() != 0) fail($sformatf("%0d completions missing", exp_cpl_q.size()));
    if (exp_cc_q.size() != 0) fail($sformatf("%0d CC events missing", exp_cc_q.size()));
    if (exp_msix_q.size() != 0) fail($sformatf("%0d MSI-X forwards missing", exp_msix_q.size()));
  endtask

  // Monitors sample at the falling edge, between handshakes
  always @(negedge clk) begin
    if (!in_reset && rst_n) begin
      if (regs_arb_db_valid && regs_arb_db_ready) begin
        if (exp_db_q.size() == 0) fail($sformatf("unexpected doorbell event %h", regs_arb_db));
        else begin
          if (regs_arb_db !== exp_db_q[0].ev)
            fail($sformatf("doorbell event %h, expected %h", regs_arb_db, exp_db_q[0].ev));
          if (cycle - exp_db_q[0].issue_cycle > max_db_latency)
            max_db_latency = int'(cycle - exp_db_q[0].issue_cycle);
          if (check_latency && !regs_arb_db.is_cq &&
              (cycle - exp_db_q[0].issue_cycle) != DB_LATENCY)
            fail($sformatf(
                 "doorbell latency %0d, expected %0d", cycle - exp_db_q[0].issue_cycle, DB_LATENCY
                 ));
          void'(exp_db_q.pop_front());
          checked_db++;
        end
      end
      if (regs_fw_baddb_valid) begin
        if (exp_bad_q.size() == 0) fail($sformatf("unexpected bad doorbell %h", regs_fw_baddb));
        else begin
          if (regs_fw_baddb !== exp_bad_q[0])
            fail($sformatf("bad doorbell %h, expected %h", regs_fw_baddb, exp_bad_q[0]));
          void'(exp_bad_q.pop_front());
          checked_bad++;
        end
      end
      if (regs_life_cc_valid) begin
        if (exp_cc_q.size() == 0) fail($sformatf("unexpected CC event %h", regs_life_cc));
        else begin
          if (regs_life_cc !== exp_cc_q[0])
            fail($sformatf("CC event %h, expected %h", regs_life_cc, exp_cc_q[0]));
          void'(exp_cc_q.pop_front());
          checked_cc++;
        end
      end
      if (regs_cpl_msix_valid) begin
        if (exp_msix_q.size() == 0) fail($sformatf("unexpected MSI-X forward %h", regs_cpl_msix));
        else begin
          if (regs_cpl_msix.func !== exp_msix_q[0].func ||
              regs_cpl_msix.write !== exp_msix_q[0].write ||
              regs_cpl_msix.addr !== exp_msix_q[0].addr ||
              regs_cpl_msix.byte_en !== exp_msix_q[0].byte_en ||
              (regs_cpl_msix.write && regs_cpl_msix.data !== exp_msix_q[0].data))
            fail($sformatf("MSI-X forward %h, expected %h", regs_cpl_msix, exp_msix_q[0]));
          if (!regs_cpl_msix.write) msix_rsp_pending.push_back({$urandom, $urandom});
          void'(exp_msix_q.pop_front());
          checked_msix++;
        end
      end
      if (regs_tx_valid && regs_tx_ready) check_cpl();
      if (regs_qctx_init_done) init_done_count++;
    end
  end

  task automatic check_cpl();
    exp_cpl_t c;
    logic [63:0] qword;
    logic [TLP_W-1:0] exp_data;
    if (exp_cpl_q.size() == 0) begin
      fail($sformatf("unexpected completion %h", regs_tx_hdr));
      return;
    end
    c = exp_cpl_q.pop_front();
    qword = c.msix ? msix_rsp_data[c.msix_index] : c.data;
    exp_data = '0;
    if (!c.ur) begin
      if (c.len_dw == 2) exp_data[63:0] = qword;
      else exp_data[31:0] = c.upper_dw ? qword[63:32] : qword[31:0];
    end
    if (regs_tx_hdr.kind !== (c.ur ? TX_CPL : TX_CPLD) || regs_tx_hdr.func !== c.func ||
        regs_tx_hdr.req_id !== c.req_id || regs_tx_hdr.tag !== c.tag ||
        regs_tx_hdr.byte_count !== c.byte_count || regs_tx_hdr.lower_addr !== c.lower_addr ||
        regs_tx_hdr.cpl_status !== (c.ur ? CPL_UR : CPL_SC) ||
        regs_tx_hdr.len_dw !== 10'(c.len_dw) || regs_tx_last !== 1'b1 ||
        regs_tx_hdr.epoch_release !== 1'b0)
      fail($sformatf("completion header %h, expected %p", regs_tx_hdr, c));
    if (!c.ur && regs_tx_data !== exp_data)
      fail($sformatf("completion data %h, expected %h (%p)", regs_tx_data[63:0], exp_data[63:0], c
           ));
    checked_cpl++;
  endtask

  // Completion engine model, answers MSI-X reads in order after a random delay
  always @(posedge clk) begin
    cpl_regs_msix_rdata_valid <= 1'b0;
    if (msix_rsp_pending.size() != 0) begin
      if (msix_rsp_delay > 0) msix_rsp_delay <= msix_rsp_delay - 1;
      else begin
        cpl_regs_msix_rdata_valid <= 1'b1;
        cpl_regs_msix_rdata <= msix_rsp_pending[0];
        msix_rsp_data[msix_rd_answered] = msix_rsp_pending[0];
        msix_rd_answered <= msix_rd_answered + 1;
        void'(msix_rsp_pending.pop_front());
        msix_rsp_delay <= $urandom % 12;
      end
    end
  end

  // Reset and model state
  task automatic model_reset();
    for (int f = 0; f < NUM_FUNC; f++) begin
      m_cc[f]  = '0;
      m_aqa[f] = '0;
      m_asq[f] = '0;
      m_acq[f] = '0;
    end
    for (int q = 0; q < NUM_QUEUE; q++) begin
      m_sq_valid[q] = 1'b0;
      m_cq_valid[q] = 1'b0;
      m_sq_size[q]  = '0;
      m_cq_size[q]  = '0;
    end
    exp_db_q.delete();
    exp_bad_q.delete();
    exp_cpl_q.delete();
    exp_cc_q.delete();
    exp_msix_q.delete();
    msix_rsp_pending.delete();
    msix_rsp_data.delete();
    msix_rd_issued   = 0;
    msix_rd_answered = 0;
    init_done_count  = 0;
  endtask

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    in_reset = 1'b1;
    rx_regs_mmio_valid = 1'b0;
    qctx_init_valid = 1'b0;
    life_regs_clear_valid = 1'b0;
    model_reset();
    repeat (cycles) begin
      @(posedge clk);
      #1;
      if (regs_arb_db_valid || regs_tx_valid || regs_fw_baddb_valid || regs_cpl_msix_valid ||
          regs_life_cc_valid || regs_qctx_init_done)
        fail("a valid output is high during reset");
    end
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  // Random read-back of the controller properties
  task automatic rand_reg_access(input int f);
    int offsets[] = '{'h00, 'h08, 'h10, 'h18, 'h20, 'h28, 'h30, 'h38, 'h100};
    int qw;
    int kind;
    logic [7:0] be;
    logic [63:0] data;
    qw   = offsets[$urandom%offsets.size()];
    kind = $urandom % 3;
    data = {$urandom, $urandom};
    // Keep EN clear most of the time so the admin registers stay writable
    if (qw == 'h10 && ($urandom % 4) != 0) data[32] = 1'b0;
    case (kind)
      0: be = 8'hff;
      1: be = ($urandom % 2) ? 8'h0f : 8'hf0;
      default: be = 8'($urandom);
    endcase
    if ($urandom % 2) begin
      mmio(f, 1'b1, qw, be, data);
    end else begin
      // Reads use legal BE patterns: one dword or two in a qword
      // Draw once, a case expression may be evaluated per item
      pick = $urandom % 3;
      case (pick)
        0: mmio(f, 1'b0, qw, 8'hff, '0);
        1: mmio(f, 1'b0, qw, {4'd0, 4'($urandom)}, '0);
        default: mmio(f, 1'b0, qw + 4, {4'($urandom), 4'd0}, '0);
      endcase
    end
  endtask

  // Tests
  task automatic test_regs_rw();
    // First cycle after reset: a read of CAP
    mmio(0, 1'b0, 'h00, 8'hff, '0);
    mmio(1, 1'b0, 'h08, 8'h0f, '0);
    for (int f = 0; f < NUM_FUNC; f++) begin
      life_fn_csts[f]  = csts_t'(4'($urandom));
      life_fn_state[f] = FN_OFF;
    end
    // Directed: admin registers, CC with EN, byte enables
    mmio(2, 1'b1, 'h20, 8'hf0, 64'h0033_0044_dead_beef);
    mmio(2, 1'b1, 'h28, 8'hff, 64'h1234_5678_9abc_dfff);
    mmio(2, 1'b1, 'h30, 8'h0f, 64'hffff_ffff_0000_1fff);
    mmio(2, 1'b1, 'h34, 8'hf0, 64'h0000_0abc_0000_0000);
    mmio(2, 1'b0, 'h20, 8'hff, '0);
    mmio(2, 1'b0, 'h28, 8'hff, '0);
    mmio(2, 1'b0, 'h34, 8'hf0, '0);
    mmio(2, 1'b1, 'h10, 8'hf0, 64'h0046_0001_0000_0000);
    mmio(2, 1'b1, 'h20, 8'hf0, 64'h0011_0022_0000_0000);
    mmio(2, 1'b1, 'h10, 8'h30, 64'hffff_ffff_ffff_ffff);
    mmio(2, 1'b0, 'h14, 8'hf0, '0);
    mmio(2, 1'b0, 'h24, 8'hf0, '0);
    mmio(2, 1'b1, 'h14, 8'h10, 64'h0000_0000_0000_0000);
    mmio(2, 1'b1, 'h14, 8'h30, 64'h0000_0000_0000_0000);
    mmio(2, 1'b0, 'h1c, 8'hf0, '0);
    // Zero-length read and a read of an unused qword
    mmio(3, 1'b0, 'h1c, 8'h00, '0);
    mmio(3, 1'b0, 'h2000, 8'hff, '0);
    // Bad read answered with UR
    mmio(1, 1'b0, 'h00, 8'h00, '0, 1'b1);
    // Random mix, back to back, with the read path throttled
    tx_ready_pct = 60;
    for (int i = 0; i < 10000; i++) begin
      rand_reg_access($urandom % NUM_FUNC);
      if ($urandom % 8 == 0) idle($urandom % 3);
      // CSTS is sampled one cycle after the request, so change it between requests only
      if ($urandom % 50 == 0) begin
        idle(1);
        life_fn_csts[$urandom%NUM_FUNC] = csts_t'(4'($urandom));
      end
      if ($urandom % 200 == 0) begin
        int f;
        f = $urandom % NUM_FUNC;
        idle(1);
        clear_regs(f);
      end
      // The host keeps at most 16 reads outstanding
      while (exp_cpl_q.size() >= 14) idle(1);
    end
    wait_drain();
  endtask

  // The lifecycle unit clears a function's registers, and the model follows
  task automatic clear_regs(int f);
    life_regs_clear_valid = 1'b1;
    life_regs_clear_func  = FUNC_W'(f);
    @(posedge clk);
    #1;
    life_regs_clear_valid = 1'b0;
    m_cc[f] = '0;
    m_aqa[f] = '0;
    m_asq[f] = '0;
    m_acq[f] = '0;
  endtask

  task automatic create_queues(input int size_base);
    for (int f = 0; f < NUM_FUNC; f++) begin
      init_event(1'b0, 1'b0, f, size_base + f);
      init_event(1'b0, 1'b1, f, size_base + f + 1);
      for (int q = 1; q <= 3; q++) begin
        init_event(1'b0, 1'b0, pool_q(f, q), size_base + 2 * q);
        init_event(1'b0, 1'b1, pool_q(f, q), size_base + 2 * q + 1);
      end
    end
  endtask

  task automatic test_db_stream();
    int f;
    for (int i = 0; i < NUM_FUNC; i++) life_fn_state[i] = FN_RUN;
    // First init event right after reset waits for the array clear
    create_queues(7);
    // Back-to-back SQ tail writes to one queue at one per cycle, nothing stalls
    arb_ready_pct = 100;
    check_latency = 1'b1;
    for (int i = 0; i < 200; i++) mmio(1, 1'b1, 'h1000 + 8 * 2, 8'h0f, 64'(i % 11));
    wait_drain();
    // Double doorbells at the RX rate of one write every two cycles
    for (int i = 0; i < 200; i++) begin
      mmio(2, 1'b1, 'h1000 + 8 * (i % 4), 8'hff, {16'd0, 16'(i % 8), 16'd0, 16'(i % 8)});
      idle(1);
    end
    wait_drain();
    check_latency = 1'b0;
    // Random doorbells with arbiter stalls
    arb_ready_pct = 85;
    for (int i = 0; i < 10000; i++) begin
      logic [7:0] be;
      f  = $urandom % NUM_FUNC;
      be = ($urandom % 3 == 0) ? 8'hff : (($urandom % 2) ? 8'h0f : 8'hf0);
      if ($urandom % 20 == 0) be = 8'($urandom);
      mmio(f, 1'b1, 'h1000 + 8 * ($urandom % 6), be, {
           16'd0, 16'($urandom % 14), 16'd0, 16'($urandom % 14)});
      idle(1 + $urandom % 3);
    end
    wait_drain();
    // Delete and re-create with another size
    init_event(1'b1, 1'b0, pool_q(1, 2), 0);
    mmio(1, 1'b1, 'h1000 + 8 * 2, 8'hff, 64'h0000_0001_0000_0001);
    init_event(1'b0, 1'b0, pool_q(1, 2), 1);
    mmio(1, 1'b1, 'h1000 + 8 * 2, 8'hff, 64'h0000_0002_0000_0001);
    mmio(1, 1'b1, 'h1000 + 8 * 2, 8'h0f, 64'h0000_0000_0000_0002);
    // Host QID past the pool count and doorbell reads
    mmio(1, 1'b1, 'h1000 + 8 * 5, 8'hff, 64'h0);
    mmio(1, 1'b0, 'h1000 + 8 * 1, 8'hff, '0);
    wait_drain();
  endtask

  task automatic test_db_flood();
    int good;
    for (int i = 0; i < NUM_FUNC; i++) life_fn_state[i] = FN_RUN;
    create_queues(3);
    arb_ready_pct = 100;
    check_latency = 1'b1;
    good = 0;
    // Function 3 writes bad values every other cycle while function 1 rings valid doorbells
    for (int i = 0; i < 2000; i++) begin
      if (i % 2 == 0) begin
        // Draw once, a case expression may be evaluated per item
        pick = $urandom % 3;
        case (pick)
          0: mmio(3, 1'b1, 'h1000 + 8 * 1, 8'hff, 64'hffff_0000_ffff);
          1: mmio(3, 1'b1, 'h1000 + 8 * 5, 8'hff, 64'h0001_0000_0001);
          default: mmio(3, 1'b1, 'h1000 + 8 * 4, 8'hff, 64'h0000_0000_0000_0000);
        endcase
      end else begin
        mmio(1, 1'b1, 'h1000 + 8 * (1 + $urandom % 3), 8'h0f, 64'($urandom % 3));
        good++;
      end
    end
    wait_drain();
    if (checked_bad < 2000) fail($sformatf("only %0d bad reports seen", checked_bad));
    check_latency = 1'b0;
  endtask

  task automatic test_fn_reset();
    for (int i = 0; i < NUM_FUNC; i++) life_fn_state[i] = FN_RUN;
    create_queues(5);
    tx_ready_pct  = 70;
    arb_ready_pct = 90;
    // Registers of function 2 set up, then the function goes to reset
    mmio(2, 1'b1, 'h20, 8'hf0, 64'h0005_0006_0000_0000);
    mmio(2, 1'b1, 'h28, 8'hff, 64'h0000_0001_0000_2000);
    set_state(2, FN_RESET, 1'b1);
    mmio(2, 1'b1, 'h20, 8'hf0, 64'h0001_0001_0000_0000);
    mmio(2, 1'b1, 'h10, 8'hf0, 64'h0000_0001_0000_0000);
    mmio(2, 1'b0, 'h20, 8'hff, '0);
    mmio(2, 1'b0, 'h00, 8'hff, '0);
    mmio(2, 1'b1, 'h1000, 8'hff, 64'h0000_0001_0000_0001);
    mmio(2, 1'b1, 'h4000, 8'hff, 64'h1234);
    mmio(2, 1'b0, 'h4008, 8'hff, '0);
    mmio(1, 1'b1, 'h1000 + 8, 8'hff, 64'h0000_0001_0000_0001);
    wait_drain();
    // Off and fatal functions drop doorbells without a report
    set_state(2, FN_OFF);
    mmio(2, 1'b0, 'h20, 8'hff, '0);
    mmio(2, 1'b1, 'h1000, 8'hff, 64'h0000_0001_0000_0001);
    set_state(3, FN_FATAL);
    mmio(3, 1'b1, 'h1000 + 8, 8'hff, 64'hffff_ffff_ffff_ffff);
    set_state(3, FN_DRAIN);
    mmio(3, 1'b1, 'h1000 + 8, 8'hff, 64'h0000_0001_0000_0001);
    wait_drain();
    // MSI-X traffic mixed with register reads, completions in request order
    for (int i = 0; i < 8000; i++) begin
      int f;
      int kind;
      f = $urandom % NUM_FUNC;
      kind = $urandom % 6;
      if ($urandom % 100 == 0) set_state(f, fn_state_e'($urandom % 5), 1'($urandom));
      case (kind)
        0: mmio(f, 1'b1, 'h4000 + 8 * ($urandom % 64), 8'($urandom), {$urandom, $urandom});
        1: mmio(f, 1'b0, 'h4000 + 8 * ($urandom % 64), 8'hff, '0);
        2: mmio(f, 1'b0, 'h5000 + 4 * ($urandom % 2), ($urandom % 2) ? 8'h0f : 8'hf0, '0);
        3: mmio(f, 1'b1, 'h1000 + 8 * ($urandom % 5), 8'hff, {$urandom % 9, $urandom % 9});
        default: rand_reg_access(f);
      endcase
      if ($urandom % 4 == 0) idle(1);
      while (exp_cpl_q.size() >= 14) idle(1);
    end
    wait_drain();
  endtask

  // Controller reset: registers stay live, doorbells drop, then an FLR joins and hides them
  task automatic test_ctrl_reset();
    for (int i = 0; i < NUM_FUNC; i++) life_fn_state[i] = FN_RUN;
    create_queues(5);
    tx_ready_pct  = 70;
    arb_ready_pct = 90;
    mmio(1, 1'b1, 'h20, 8'hf0, 64'h0005_0006_0000_0000);
    mmio(1, 1'b1, 'h10, 8'hf0, 64'h0046_0001_0000_0000);
    idle(2);
    life_fn_csts[1] = '{shst_busy: 1'b0, shst_done: 1'b0, cfs: 1'b0, rdy: 1'b1};
    // CC.EN cleared, the reset runs with RDY still set
    mmio(1, 1'b1, 'h10, 8'hf0, 64'h0046_0000_0000_0000);
    set_state(1, FN_RESET);
    mmio(1, 1'b0, 'h1c, 8'hf0, '0);
    mmio(1, 1'b0, 'h10, 8'hff, '0);
    mmio(1, 1'b1, 'h1000 + 8, 8'hff, 64'h0000_0001_0000_0001);
    mmio(1, 1'b1, 'h20, 8'hf0, 64'h0007_0008_0000_0000);
    mmio(1, 1'b0, 'h20, 8'hf0, '0);
    mmio(1, 1'b1, 'h4000, 8'hff, 64'h5678);
    mmio(1, 1'b0, 'h4000, 8'hff, '0);
    // CC.EN set again before the reset ends reaches the lifecycle unit
    mmio(1, 1'b1, 'h10, 8'hf0, 64'h0046_0001_0000_0000);
    mmio(1, 1'b0, 'h14, 8'hf0, '0);
    mmio(2, 1'b1, 'h1000 + 8, 8'hff, 64'h0000_0001_0000_0001);
    wait_drain();
    if (checked_cc != 3) fail($sformatf("%0d CC events, expected 3", checked_cc));
    // An FLR joins the reset, everything is dropped and reads return zero
    set_state(1, FN_RESET, 1'b1);
    mmio(1, 1'b0, 'h1c, 8'hf0, '0);
    mmio(1, 1'b1, 'h10, 8'hf0, 64'h0000_0000_0000_0000);
    mmio(1, 1'b0, 'h10, 8'hff, '0);
    mmio(1, 1'b1, 'h4000, 8'hff, 64'h9abc);
    mmio(1, 1'b0, 'h4008, 8'hff, '0);
    wait_drain();
    if (checked_cc != 3) fail("CC event during an FLR");
    // Reset finished, registers cleared by the lifecycle unit
    life_fn_csts[1] = '0;
    set_state(1, FN_OFF);
    clear_regs(1);
    mmio(1, 1'b0, 'h10, 8'hff, '0);
    mmio(1, 1'b0, 'h20, 8'hff, '0);
    wait_drain();
  endtask

  // CC.EN = 0 and an FLR close together. The FLR pulse comes gap cycles after the last beat of
  // the CC write on RX, and the hide flag rises one cycle after the pulse. A write whose last beat
  // came no later than the pulse must reach the lifecycle unit, and a later one is dropped.
  task automatic test_flr_window();
    life_fn_state[1] = FN_RUN;
    life_fn_csts[1]  = '{shst_busy: 1'b0, shst_done: 1'b0, cfs: 1'b0, rdy: 1'b1};
    for (int gap = -3; gap <= 4; gap++) begin
      int unsigned cc_before;
      int rise;
      mmio(1, 1'b1, 'h20, 8'hf0, 64'h000f_001f_0000_0000);
      mmio(1, 1'b1, 'h10, 8'hf0, 64'h0046_0001_0000_0000);
      wait_drain();
      cc_before = checked_cc;

      // The write is handed over two cycles after its last beat, so the flag rises gap - 1
      // cycles after the hand-over
      rise = gap - 1;
      if (rise < 0) begin
        life_fn_state[1] = FN_RESET;
        life_fn_flr[1]   = 1'b1;
        idle(-rise);
        mmio(1, 1'b1, 'h10, 8'hf0, 64'h0046_0000_0000_0000);
      end else begin
        fork
          mmio(1, 1'b1, 'h10, 8'hf0, 64'h0046_0000_0000_0000);
          begin
            idle(rise);
            life_fn_state[1] = FN_RESET;
            life_fn_flr[1]   = 1'b1;
          end
        join
      end
      wait_drain();
      if (checked_cc != cc_before + ((gap >= 0) ? 1 : 0))
        fail($sformatf(
             "CC.EN = 0 with the FLR %0d cycles after its last beat: %0d CC events",
             gap,
             checked_cc - cc_before
             ));

      // The FLR ends and clears the registers
      life_fn_flr[1] = 1'b0;
      life_fn_state[1] = FN_RUN;
      clear_regs(1);
      idle(4);
      mmio(1, 1'b0, 'h10, 8'hff, '0);
      wait_drain();
    end
  endtask

  task automatic test_reset_mid();
    for (int i = 0; i < NUM_FUNC; i++) life_fn_state[i] = FN_RUN;
    create_queues(4);
    // One doorbell event every two cycles against a mostly ready arbiter
    arb_ready_pct = 80;
    tx_ready_pct  = 50;
    for (int i = 0; i < 300; i++) begin
      rand_reg_access($urandom % NUM_FUNC);
      mmio($urandom % NUM_FUNC, 1'b1, 'h1000 + 8 * ($urandom % 4), ($urandom % 2) ? 8'h0f : 8'hf0, {
           $urandom % 6, $urandom % 6});
      while (exp_cpl_q.size() >= 14) idle(1);
    end
    // Reset with work in flight, then an access in the first cycle after release
    apply_reset(3);
    mmio(1, 1'b0, 'h00, 8'hff, '0);
    mmio(1, 1'b1, 'h1000, 8'hff, 64'h0000_0001_0000_0001);
    mmio(1, 1'b0, 'h14, 8'hf0, '0);
    wait_drain();
    create_queues(2);
    for (int i = 0; i < 300; i++) begin
      rand_reg_access($urandom % NUM_FUNC);
      mmio($urandom % NUM_FUNC, 1'b1, 'h1000 + 8 * ($urandom % 4), ($urandom % 2) ? 8'h0f : 8'hf0, {
           $urandom % 6, $urandom % 6});
      while (exp_cpl_q.size() >= 14) idle(1);
    end
    wait_drain();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs_rw";
    if ($value$plusargs("seed=%s", seed_text)) seed = seed_from_text(seed_text);
    else seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    arb_ready_pct = 100;
    tx_ready_pct = 100;
    check_latency = 1'b0;
    max_db_latency = 0;
    init_sent_count = 0;
    life_regs_clear_valid = 1'b0;
    life_regs_clear_func = '0;
    qctx_init_valid = 1'b0;
    qctx_init = '0;
    rx_regs_mmio_valid = 1'b0;
    rx_regs_mmio = '0;
    cpl_regs_msix_rdata_valid = 1'b0;
    cpl_regs_msix_rdata = '0;
    msix_rsp_delay = 0;
    fw_glb_cfg = '0;
    fw_glb_cfg.cap_mqes = 16'hffff;
    fw_glb_cfg.cap_to = 8'h28;
    fw_glb_cfg.cap_mpsmax = 4'd4;
    for (int f = 0; f < NUM_FUNC; f++) begin
      fn_rid[f] = 16'h0100 + 16'(f);
      fw_fn_cfg[f] = '0;
      fw_fn_cfg[f].pool_base = 10'(f * (NUM_POOL / NUM_FUNC));
      fw_fn_cfg[f].pool_count = 11'(NUM_POOL / NUM_FUNC);
      life_fn_csts[f] = '0;
      life_fn_state[f] = FN_OFF;
      life_fn_flr[f] = 1'b0;
    end
    // Function 3 has a short pool so host QID 4 is out of its range
    fw_fn_cfg[3].pool_count = 11'd3;
    apply_reset(5);
    case (test_name)
      "regs_rw": test_regs_rw();
      "db_stream": test_db_stream();
      "db_flood": test_db_flood();
      "fn_reset": test_fn_reset();
      "reset_mid": test_reset_mid();
      "ctrl_reset": test_ctrl_reset();
      "flr_window": test_flr_window();
      default: fail("unknown test");
    endcase
    if (checked_cpl + checked_db + checked_bad == 0) fail("nothing was checked");
    if (init_done_count != 0 && init_sent_count == 0) fail("init done without event");
    $display(
        "checked: %0d doorbells (max latency %0d), %0d bad, %0d completions, %0d CC, %0d MSI-X",
        checked_db, max_db_latency, checked_bad, checked_cpl, checked_cc, checked_msix);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
