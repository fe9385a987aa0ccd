// PCIe core model: RX injection, TX consumption, host completions and sideband

typedef class host_drv;
typedef class ats_agent;
typedef class host_cmd;

// Completion faults the PCIe model can put on one host read
localparam int CPL_FAULT_UR = 1;
localparam int CPL_FAULT_CA = 2;
localparam int CPL_FAULT_POISON = 3;
localparam int CPL_FAULT_RID = 4;
localparam int CPL_FAULT_COUNT = 5;
localparam int CPL_FAULT_LATE = 6;
localparam int CPL_FAULT_DROP = 7;
localparam int CPL_FAULT_COUNT_LOW = 8;
localparam int CPL_FAULT_LOSE_LAST = 9;
localparam logic [2:0] CPL_CA = 3'b100;

// Sideband levels and pulses of every function, and rst_n
localparam int SIDEBAND_SNAPSHOT_W = 1 + TB_NUM_FUNC * (7 + 2 * 3);

class tlp_t;
  bit [31:0] hdr[4];
  int hdr_dw;
  bit [31:0] data[$];
  int func;
  int bar;
  // Filled when the first beat is accepted on RX
  longint accept_cycle = -1;
  longint last_cycle = -1;
  // Doorbell bookkeeping for the host
  int db_kind;  // 0 none, 1 SQ tail, 2 CQ head
  int db_func;
  int db_qid;
  int db_value;
  int db_prev;
  int cpl_read_id = -1;
  bit cpl_last;
  // Register write as the reference model wants it
  bit is_mmio_write;
  int mmio_off;
  bit [63:0] mmio_value;
  int mmio_ndw;
endclass

// One read the block issued to host memory
class host_read_t;
  int id;
  int func;
  bit [15:0] rid;
  bit [7:0] tag;
  longint unsigned pa;
  longint unsigned iova;
  int bytes;
  int sent;
  longint unsigned due;
  longint mrd_cycle;
  longint last_cpl_cycle = -1;
  bit [2:0] status;
  int fault;
endclass

typedef struct {
  int func;
  longint sop_cycle;
  longint offer_cycle;
  bit write;
  bit at;
  longint unsigned addr;
  int tag;
  int bytes;
} tx_req_t;

class pcie_bfm;
  virtual tb_if vif;
  tb_knobs knobs;
  tb_rng rng;
  byte_mem mem;
  iommu mmu;
  dma_guard guard;
  host_drv host;
  ats_agent ats;

  // RX
  tlp_t rx_q[$];
  tlp_t rx_cur;
  int rx_beat;
  longint rx_tokens;
  host_read_t pending[$];
  host_read_t reads_by_id[int];
  int next_read_id;
  bit [7:0] tag_busy[int];
  // With drop_tag_hold set, the tag of a dropped read may be used again that many cycles after
  // its MRd, the time the block may keep it in quarantine. At 0 it stays busy to the end.
  int drop_tag_hold;
  longint drop_tag_free_at[int];

  // TX
  longint tx_tokens;
  bit tx_in_tlp;
  bit [31:0] tx_words[$];
  int tx_hdr_dw;
  int tx_expect_dw;
  bit tx_has_data;
  longint tx_sop_cycle;
  longint tx_offer_cycle;
  longint unsigned tx_tlps;
  longint unsigned tx_payload_bytes;

  // Host MMIO reads toward the block
  bit mmio_busy[16];
  bit mmio_done[16];
  bit [63:0] mmio_data[16];
  bit [2:0] mmio_status[16];
  int mmio_func[16];
  int mmio_off[16];
  int mmio_ndw[16];

  // Sideband state mirrors
  bit [15:0] rid_of[int];
  int func_of_rid[int];
  int flr_done_count[int];
  longint flr_done_at[int];

  // Function-level statistics
  longint unsigned mrd_count;
  longint unsigned data_mrd_count;
  longint unsigned mwr_count;
  longint unsigned cpl_bytes_sent;

  bit mmio_64bit;
  bit mmio_trace = $test$plusargs("mmio_trace");

  // Register reads that go ahead of completions on RX, for accesses timed to one cycle
  tlp_t rx_first[$];

  // Requests seen on TX by function, and their sop cycles while logging is on
  longint unsigned req_count_by_func[int];
  longint last_req_sop[int];
  bit log_requests;
  tx_req_t req_log[$];

  // TX held low by a test from tx_hold_from until tx_hold_until, on top of the random stalls
  longint unsigned tx_hold_from;
  longint unsigned tx_hold_until;
  // Functions whose read completions are held back until the test clears them
  bit cpl_hold[int];
  // A request of tx_trigger_func that covers tx_trigger_iova starts a hold of tx_trigger_len
  // cycles in the cycle after it was taken. The trigger fires once.
  bit tx_trigger_armed;
  int tx_trigger_func;
  longint unsigned tx_trigger_iova;
  int tx_trigger_len;
  longint tx_trigger_cycle = -1;
  // The trigger's hold starts this many cycles later
  int tx_trigger_delay;
  // A list MRd of tx_list_hold_func offered at an IOVA from tx_list_hold_lo up to tx_list_hold_hi
  // starts a hold of tx_list_hold_len cycles at once, and the read waits on the port. It fires
  // once.
  int tx_list_hold_func = -1;
  longint unsigned tx_list_hold_lo;
  longint unsigned tx_list_hold_hi;
  int tx_list_hold_len;
  longint tx_list_hold_cycle = -1;
  // Read completions held back by (function, IOVA page) until the test clears the entry
  bit cpl_hold_page[longint unsigned];
  // Translated TLPs that used the old physical page of a moved page
  longint unsigned old_translation_tlps;

  function new(virtual tb_if vif, tb_knobs knobs, tb_rng rng, byte_mem mem, iommu mmu,
               dma_guard guard);
    this.vif   = vif;
    this.knobs = knobs;
    this.rng   = rng;
    this.mem   = mem;
    this.mmu   = mmu;
    this.guard = guard;
  endfunction

  // Sideband
  function void set_rid(int func, bit [15:0] rid);
    if (rid_of.exists(func)) func_of_rid.delete(int'(rid_of[func]));
    rid_of[func] = rid;
    func_of_rid[int'(rid)] = func;
    vif.fn_rid[func] = rid;
  endfunction

  function void sideband_defaults();
    for (int f = 0; f < TB_NUM_FUNC; f++) begin
      vif.fn_bme[f] = 1'b1;
      vif.fn_vf_en[f] = 1'b1;
      vif.fn_msix_en[f] = 1'b1;
      vif.fn_msix_mask[f] = 1'b0;
      vif.fn_ats_en[f] = 1'b0;
      vif.fn_mps[f] = 3'd1;
      vif.fn_mrrs[f] = 3'd2;
      vif.fn_flr_req[f] = 1'b0;
      set_rid(f, 16'h0100 + 16'(f));
    end
  endfunction

  function longint last_flr_done_cycle(int func);
    return flr_done_at.exists(func) ? flr_done_at[func] : -1;
  endfunction

  task flr_pulse(int func);
    @(negedge vif.clk);
    vif.fn_flr_req[func] = 1'b1;
    @(negedge vif.clk);
    vif.fn_flr_req[func] = 1'b0;
  endtask

  function longint unsigned bar_base(int func);
    if (mmio_64bit) return 64'h0000_0040_0000_0000 + longint'(func) * 64'h8000;
    return 64'hf000_0000 + longint'(func) * 64'h8000;
  endfunction

  // Header builders
  static function bit [31:0] dw0(bit [7:0] fmt_type, bit [1:0] at, int len_dw);
    return {fmt_type, 1'b0, 3'b000, 4'b0000, 1'b0, 1'b0, 2'b00, at, 10'(len_dw)};
  endfunction

  function tlp_t mk_mem(bit write, int func, longint unsigned addr, int len_dw, bit [3:0] fbe,
                        bit [3:0] lbe, bit [7:0] tag);
    tlp_t t = new();
    bit   four = (addr[63:32] != 0);
    t.hdr_dw = four ? 4 : 3;
    t.hdr[0] = dw0({1'b0, write, four, 5'b00000}, 2'b00, len_dw);
    t.hdr[1] = {16'h0000, tag, lbe, fbe};
    if (four) begin
      t.hdr[2] = addr[63:32];
      t.hdr[3] = {addr[31:2], 2'b00};
    end else begin
      t.hdr[2] = {addr[31:2], 2'b00};
      t.hdr[3] = 0;
    end
    t.func = func;
    t.bar  = 0;
    return t;
  endfunction

  // Host MMIO write of one or two dwords at a qword-aligned pair
  function tlp_t mmio_write(int func, int off, bit [63:0] value, int ndw);
    tlp_t t = mk_mem(1, func, bar_base(func) + off, ndw, 4'hf, (ndw == 2) ? 4'hf : 4'h0, 8'h00);
    t.data.push_back(value[31:0]);
    if (ndw == 2) t.data.push_back(value[63:32]);
    t.is_mmio_write = 1;
    t.mmio_off = off;
    t.mmio_value = value;
    t.mmio_ndw = ndw;
    rx_q.push_back(t);
    return t;
  endfunction

  task mmio_read(int func, int off, int ndw, output bit [63:0] value, output bit [2:0] status);
    int tag = -1;
    tlp_t t;
    longint unsigned start = cyc;
    while (tag < 0) begin
      for (int i = 0; i < 16; i++) if (!mmio_busy[i] && tag < 0) tag = i;
      if (tag < 0) @(posedge vif.clk);
    end
    mmio_busy[tag] = 1;
    mmio_done[tag] = 0;
    mmio_func[tag] = func;
    mmio_off[tag] = off;
    mmio_ndw[tag] = ndw;
    t = mk_mem(0, func, bar_base(func) + off, ndw, 4'hf, (ndw == 2) ? 4'hf : 4'h0, 8'(tag));
    rx_q.push_back(t);
    while (!mmio_done[tag]) begin
      @(posedge vif.clk);
      if (cyc - start > 20000)
        tb_fail($sformatf("MMIO read f%0d off 0x%0h got no completion in 20000 cycles", func, off));
    end
    value = mmio_data[tag];
    status = mmio_status[tag];
    mmio_busy[tag] = 0;
  endtask

  function void reset_state();
    rx_q.delete();
    rx_first.delete();
    rx_cur = null;
    pending.delete();
    reads_by_id.delete();
    tag_busy.delete();
    drop_tag_free_at.delete();
    tx_in_tlp = 0;
    tx_words.delete();
    for (int i = 0; i < 16; i++) begin
      if (mmio_busy[i]) begin
        mmio_done[i]   = 1;
        mmio_status[i] = 3'b111;
        mmio_data[i]   = 0;
      end
    end
  endfunction

  function int reads_waiting(int func);
    int n = 0;
    foreach (pending[i]) if (pending[i].func == func) n++;
    return n;
  endfunction

  function bit bme_late(int func);
    return bme_check && bme_low_since.exists(func) && longint'(cyc) - bme_low_since[func] > 8;
  endfunction

  // The faulty completion of a read is its last one, so no good completion follows it
  function void put_fault(host_read_t r, tlp_t t, ref int chunk);
    bit last = (r.sent + chunk == r.bytes);
    case (r.fault)
      CPL_FAULT_UR, CPL_FAULT_CA: begin
        t.hdr[0] = dw0(TLP_CPL, 2'b00, 0);
        t.hdr[1] = {16'h0000, (r.fault == CPL_FAULT_UR) ? CPL_UR : CPL_CA, 1'b0, 12'(r.bytes - r.sent)};
        t.data.delete();
        chunk = r.bytes - r.sent;
      end
      CPL_FAULT_POISON: if (last) t.hdr[0][14] = 1'b1;
      CPL_FAULT_RID: if (last) t.hdr[2][31:16] = rid_of[(r.func+1)%TB_NUM_FUNC];
      CPL_FAULT_COUNT: if (last) t.hdr[1][11:0] = t.hdr[1][11:0] + 12'd4;
      CPL_FAULT_COUNT_LOW: if (last) t.hdr[1][11:0] = t.hdr[1][11:0] - 12'd4;
      default: ;
    endcase
  endfunction

  // Next completion TLP for a read whose round trip has elapsed; tags are picked at random so
  // completions of different reads interleave, while one read stays in address order
  function tlp_t next_completion();
    int ready_idx[$];
    host_read_t r;
    tlp_t t;
    int idx;
    int chunk;
    longint unsigned addr;
    foreach (pending[i])
    if (pending[i].due <= cyc && !cpl_hold.exists(pending[i].func) &&
        !(cpl_hold_page.size() > 0 &&
          cpl_hold_page.exists(dma_guard::key(pending[i].func, pending[i].iova >> 12))))
      ready_idx.push_back(i);
    if (ready_idx.size() == 0) return null;
    idx = ready_idx[rng.range(0, ready_idx.size()-1)];
    r = pending[idx];
    addr = r.pa + r.sent;
    chunk = knobs.cpl_max_bytes - int'(addr % knobs.cpl_max_bytes);
    if (chunk > r.bytes - r.sent) chunk = r.bytes - r.sent;
    t = new();
    t.hdr_dw = 3;
    t.hdr[0] = dw0(TLP_CPLD, 2'b00, chunk / 4);
    t.hdr[1] = {16'h0000, 3'b000, 1'b0, 12'(r.bytes - r.sent)};
    t.hdr[2] = {r.rid, r.tag, 1'b0, 7'(addr)};
    t.hdr[3] = 0;
    for (int i = 0; i < chunk / 4; i++) t.data.push_back(mem.rd32(addr + 4 * i));
    if (r.fault != 0) put_fault(r, t, chunk);
    t.func = r.func;
    t.bar = 0;
    t.cpl_read_id = r.id;
    r.sent += chunk;
    t.cpl_last = (r.sent == r.bytes);
    if (t.cpl_last) pending.delete(idx);

    // A lost last completion leaves the read open, so its tag stays busy
    if (t.cpl_last && r.fault == CPL_FAULT_LOSE_LAST) return null;
    cpl_bytes_sent += chunk;
    return t;
  endfunction

  static function void qword_view(int off, int ndw, bit [63:0] value, output int qoff,
                                  output bit [7:0] be, output bit [63:0] data);
    qoff = off & ~7;
    if (ndw == 2) begin
      be   = 8'hff;
      data = value;
    end else if (off % 8 == 4) begin
      be   = 8'hf0;
      data = {value[31:0], 32'h0};
    end else begin
      be   = 8'h0f;
      data = {32'h0, value[31:0]};
    end
  endfunction

  function void rx_accepted(tlp_t t, bit first, bit last);
    if (first) t.accept_cycle = longint'(cyc);
    if (first && t.is_mmio_write) begin
      int qoff;
      bit [7:0] be;
      bit [63:0] data;
      qword_view(t.mmio_off, t.mmio_ndw, t.mmio_value, qoff, be, data);
      if (mmio_trace)
        tb_info($sformatf("MMIO write f%0d 0x%0h = 0x%0h", t.func, t.mmio_off, t.mmio_value));
      rm.mmio_write(t.func, qoff, data, be);
      cov.mmio_write(t.func, qoff, data, be);
    end
    if (last) begin
      t.last_cycle = longint'(cyc);
      if (t.db_kind != 0 && host != null) host.on_doorbell_accepted(t);
      if (t.cpl_read_id >= 0 && t.cpl_last && reads_by_id.exists(t.cpl_read_id)) begin
        host_read_t r = reads_by_id[t.cpl_read_id];
        r.last_cpl_cycle = longint'(cyc);
        tag_busy.delete(int'(r.tag));
        if (host != null) host.on_read_done(r);
        reads_by_id.delete(t.cpl_read_id);
      end
    end
  endfunction

  task rx_loop();
    int nbeats;
    bit held;
    forever begin
      @(posedge vif.clk);
      held = vif.pcie_rx_valid && !vif.pcie_rx_ready;
      if (!vif.rst_n) begin
        @(negedge vif.clk);
        vif.pcie_rx_valid = 1'b0;
        continue;
      end
      if (vif.pcie_rx_valid && vif.pcie_rx_ready && rx_cur != null) begin
        nbeats = 1 + (rx_cur.data.size() + 15) / 16;
        if (rx_beat > 0) rx_tokens -= 4 * $countones(vif.pcie_rx_dw_en);
        rx_accepted(rx_cur, rx_beat == 0, rx_beat == nbeats - 1);
        rx_beat++;
        if (rx_beat == nbeats) rx_cur = null;
      end
      rx_tokens += knobs.link_rate_x8 / 8;
      if (rx_tokens > 512) rx_tokens = 512;
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        vif.pcie_rx_valid = 1'b0;
        continue;
      end
      if (held && rx_cur != null) continue;
      if (rx_cur == null) begin
        tlp_t cpl = null;
        bit   take_cpl = rng.chance(50) || rx_q.size() == 0;
        if (take_cpl && rx_first.size() == 0) cpl = next_completion();
        if (rx_first.size() > 0) rx_cur = rx_first.pop_front();
        else if (cpl != null) rx_cur = cpl;
        else if (rx_q.size() > 0) rx_cur = rx_q.pop_front();
        else rx_cur = next_completion();
        rx_beat = 0;
      end
      if (rx_cur == null || (knobs.rx_gap_pct > 0 && rng.chance(
              knobs.rx_gap_pct
          )) || (rx_beat > 0 && knobs.link_limit && rx_tokens < 0)) begin
        vif.pcie_rx_valid = 1'b0;
        vif.pcie_rx_data  = {TLP_W{1'bx}};
        continue;
      end
      drive_rx_beat();
    end
  endtask

  function void drive_rx_beat();
    bit [TLP_W-1:0] data = '0;
    bit [15:0] en = '0;
    int nbeats = 1 + (rx_cur.data.size() + 15) / 16;
    if (rx_beat == 0) begin
      for (int i = 0; i < rx_cur.hdr_dw; i++) data[i*32+:32] = rx_cur.hdr[i];
      en = (rx_cur.hdr_dw == 4) ? 16'h000f : 16'h0007;
    end else begin
      for (int i = 0; i < 16; i++) begin
        int k = (rx_beat - 1) * 16 + i;
        if (k < rx_cur.data.size()) begin
          data[i*32+:32] = rx_cur.data[k];
          en[i] = 1'b1;
        end
      end
    end
    vif.pcie_rx_valid = 1'b1;
    vif.pcie_rx_data  = data;
    vif.pcie_rx_sop   = (rx_beat == 0);
    vif.pcie_rx_eop   = (rx_beat == nbeats - 1);
    vif.pcie_rx_dw_en = en;
    vif.pcie_rx_func  = FUNC_W'(rx_cur.func);
    vif.pcie_rx_bar   = 3'(rx_cur.bar);
  endfunction

  // TX
  task tx_loop();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        tx_in_tlp = 0;
        tx_words.delete();
      end else begin
        // A request starts in the first cycle its sop beat is offered
        if (vif.pcie_tx_valid && vif.pcie_tx_sop && !tx_sop_waiting) tx_start(vif.pcie_tx_data);
        tx_sop_waiting = vif.pcie_tx_valid && vif.pcie_tx_sop && !vif.pcie_tx_ready;
        if (vif.pcie_tx_valid && vif.pcie_tx_ready)
          tx_beat(vif.pcie_tx_data, vif.pcie_tx_sop, vif.pcie_tx_eop, vif.pcie_tx_dw_en);
      end
      tx_tokens += knobs.link_rate_x8;
      if (tx_tokens > 8 * 512) tx_tokens = 8 * 512;
      @(negedge vif.clk);
      if (tx_list_hold_func >= 0 && vif.rst_n && vif.pcie_tx_valid && vif.pcie_tx_sop &&
          offered_list_read(tx_list_hold_func, tx_list_hold_lo, tx_list_hold_hi)) begin
        tx_list_hold_func = -1;
        tx_list_hold_cycle = longint'(cyc);
        tx_hold_from = cyc;
        tx_hold_until = cyc + longint'(tx_list_hold_len);
      end
      vif.pcie_tx_ready = vif.rst_n && !(knobs.tx_stall_pct > 0 && rng.chance(knobs.tx_stall_pct))
          && (!knobs.link_limit || tx_tokens > 0) && !(cyc >= tx_hold_from && cyc < tx_hold_until);
    end
  endtask

  // The TLP offered on TX is a list MRd of func with its IOVA in [lo, hi)
  function bit offered_list_read(int func, longint unsigned lo, longint unsigned hi);
    bit [TLP_W-1:0] data = vif.pcie_tx_data;
    bit [7:0] fmt_type = data[31:24];
    int tag = int'(data[47:40]);
    int rid = int'(data[63:48]);
    longint unsigned addr;
    longint unsigned iova;
    if (fmt_type != TLP_MRD32 && fmt_type != TLP_MRD64) return 0;
    if (tag < PRP_TAG_BASE || tag >= DATA_TAG_BASE) return 0;
    if (!func_of_rid.exists(rid) || func_of_rid[rid] != func) return 0;
    addr = fmt_type[5] ? {data[95:64], data[127:98], 2'b00} : {32'h0, data[95:66], 2'b00};
    iova = (data[11:10] == 2'b10) ? mmu.to_iova(func, addr) : addr;
    return iova >= lo && iova < hi;
  endfunction

  function void tx_start(bit [TLP_W-1:0] data);
    int rid = int'(data[63:48]);
    tx_offer_cycle = longint'(cyc);
    if (data[28:24] == 5'b00000 && func_of_rid.exists(rid) && bme_late(func_of_rid[rid]))
      tb_fail($sformatf("TX: f%0d request starts more than 8 cycles after fn_bme fell",
                        func_of_rid[rid]));
  endfunction

  // A list read is taken on TX only while its command has an XFER open. The command is found by
  // the list page, and an XFER counts as open from the cycle it is taken until its XFER_DONE is
  // taken. A read taken in the same cycle as the XFER_DONE is let through, because the two ports
  // are sampled in either order within a cycle.
  function void list_read_live(int func, longint unsigned iova, int tag);
    host_cmd c;
    if (host == null || !host.list_cmd.exists(dma_guard::key(func, iova >> 12))) return;
    c = host.list_cmd[dma_guard::key(func, iova>>12)];
    if (c.xfer_done_cycle >= 0 && c.xfer_done_cycle >= c.xfer_cycle &&
        longint'(cyc) > c.xfer_done_cycle)
      tb_fail($sformatf(
              "TX: f%0d list MRd at 0x%0h (tag %0d) offered at cycle %0d and taken at %0d, after the XFER_DONE (status 0x%04h) of sq%0d cid %0d taken at cycle %0d with no XFER of it open",
              func,
              iova,
              tag,
              tx_offer_cycle,
              cyc,
              c.xfer_done_status,
              c.sqid,
              c.cid,
              c.xfer_done_cycle
              ));
  endfunction

  function void tx_beat(bit [TLP_W-1:0] data, bit sop, bit eop, bit [15:0] en);
    if (sop) begin
      bit [2:0] fmt;
      if (tx_in_tlp) tb_fail("TX: sop inside a TLP");
      fmt = data[31:29];
      tx_hdr_dw = fmt[0] ? 4 : 3;
      tx_has_data = fmt[1];
      if (en != (fmt[0] ? 16'h000f : 16'h0007))
        tb_fail($sformatf("TX: header beat dw_en 0x%04h for fmt %0d", en, fmt));
      tx_words.delete();
      for (int i = 0; i < tx_hdr_dw; i++) tx_words.push_back(data[i*32+:32]);
      tx_expect_dw = tx_has_data ? ((data[9:0] == 0) ? 1024 : int'(data[9:0])) : 0;
      tx_in_tlp = 1;
      tx_sop_cycle = longint'(cyc);
    end else begin
      int got = tx_words.size() - tx_hdr_dw;
      int want = tx_expect_dw - got;
      bit [15:0] prefix = (want >= 16) ? 16'hffff : 16'((1 << want) - 1);
      if (!tx_in_tlp) tb_fail("TX: payload beat without sop");
      if (en != prefix) tb_fail($sformatf("TX: payload dw_en 0x%04h, expected 0x%04h", en, prefix));
      for (int i = 0; i < 16; i++) if (en[i]) tx_words.push_back(data[i*32+:32]);
      tx_payload_bytes += 4 * $countones(en);
      tx_tokens -= 8 * 4 * $countones(en);
    end
    if (eop) begin
      if (tx_words.size() != tx_hdr_dw + tx_expect_dw)
        tb_fail(
            $sformatf(
            "TX: eop after %0d dwords, header says %0d", tx_words.size() - tx_hdr_dw, tx_expect_dw
            ));
      tx_in_tlp = 0;
      tx_tlps++;
      tx_tlp();
    end else if (tx_in_tlp && tx_words.size() >= tx_hdr_dw + tx_expect_dw && !sop) begin
      tb_fail("TX: TLP payload complete without eop");
    end else if (sop && !tx_has_data) begin
      tb_fail("TX: TLP without payload must be one beat with eop");
    end
  endfunction

  function int func_of(bit [15:0] rid, string what);
    if (!func_of_rid.exists(int'(rid))) begin
      tb_fail($sformatf("TX %s: requester ID 0x%04h belongs to no function", what, rid));
      return 0;
    end
    return func_of_rid[int'(rid)];
  endfunction

  static function int be_bytes(int len_dw, bit [3:0] fbe, bit [3:0] lbe, output int lead);
    int bytes = len_dw * 4;
    lead = 0;
    for (int i = 0; i < 4 && !fbe[i]; i++) lead++;
    if (len_dw == 1) begin
      int n = 0;
      for (int i = 0; i < 4; i++) if (fbe[i]) n = i + 1;
      return n - lead;
    end
    for (int i = 3; i >= 0 && !lbe[i]; i--) bytes--;
    return bytes - lead;
  endfunction

  function void tx_tlp();
    bit [31:0] h0 = tx_words[0];
    bit [7:0] fmt_type = h0[31:24];
    int len_dw = (h0[9:0] == 0) ? 1024 : int'(h0[9:0]);
    bit [1:0] at = h0[11:10];
    if (h0[22:20] != 0 || h0[13:12] != 0 || h0[15] || h0[14])
      tb_fail($sformatf("TX: TC/Attr/TD/EP not zero in DW0 0x%08h", h0));
    case (fmt_type)
      TLP_MRD32, TLP_MRD64, TLP_MWR32, TLP_MWR64: tx_mem(fmt_type, len_dw, at);
      TLP_CPLD, TLP_CPL: tx_cpl(fmt_type, len_dw);
      default: tb_fail($sformatf("TX: unexpected fmt/type 0x%02h", fmt_type));
    endcase
  endfunction

  function void tx_mem(bit [7:0] fmt_type, int len_dw, bit [1:0] at);
    bit [31:0] h1 = tx_words[1];
    bit [15:0] rid = h1[31:16];
    bit [7:0] tag = h1[15:8];
    bit [3:0] lbe = h1[7:4];
    bit [3:0] fbe = h1[3:0];
    bit four = fmt_type[5];
    longint unsigned addr = four ? {tx_words[2], tx_words[3][31:2], 2'b00} :
        {32'h0, tx_words[2][31:2], 2'b00};
    bit write = fmt_type[6];
    int func = func_of(rid, write ? "MWr" : "MRd");
    int lead;
    int bytes = be_bytes(len_dw, fbe, lbe, lead);
    longint unsigned start = addr + lead;
    longint unsigned iova;
    longint unsigned pa;
    if (four && addr[63:32] == 0) tb_fail("TX: 4DW header for a 32-bit address");
    if (len_dw == 1 && lbe != 0) tb_fail("TX: one-dword request with last BE set");
    if (len_dw > 1 && (fbe == 0 || lbe == 0)) tb_fail("TX: multi-dword request with empty BE");
    if (((addr & 12'hfff) + len_dw * 4) > 4096)
      tb_fail($sformatf("TX: request at 0x%0h of %0d dwords crosses 4 KiB", addr, len_dw));

    cov.tx_request(func, addr, at == 2'b10);
    if (write) rm.tx_mwr(func, addr, at == 2'b10, len_dw, tx_words, tx_hdr_dw);
    else rm.tx_mrd(func, addr, at == 2'b10, len_dw * 4, int'(tag));

    if (!req_count_by_func.exists(func)) req_count_by_func[func] = 0;
    req_count_by_func[func]++;
    last_req_sop[func] = tx_sop_cycle;
    if (log_requests) begin
      tx_req_t r;
      r.func = func;
      r.sop_cycle = tx_sop_cycle;
      r.offer_cycle = tx_offer_cycle;
      r.write = write;
      r.at = (at == 2'b10);
      r.addr = addr;
      r.tag = int'(tag);
      r.bytes = bytes;
      req_log.push_back(r);
    end

    // MSI-X messages use untranslated addresses in the interrupt window
    if (write && at == 2'b00 && addr[63:20] == 44'h0_0000_0fee) begin
      if (len_dw != 1 || fbe != 4'hf) tb_fail("TX: MSI-X write is not one full dword");
      if (host != null) host.on_msix(func, addr, tx_words[tx_hdr_dw]);
      return;
    end

    if (at == 2'b10) begin
      if (!vif.fn_ats_en[func])
        tb_fail($sformatf("TX: f%0d used a translated address with ATS off", func));
      if (ats == null || !ats.translation_valid(func, addr >> 12))
        tb_fail($sformatf(
                "TX: f%0d translated address 0x%0h not given by the ATS agent (or invalidated)",
                func,
                addr
                ));
      pa   = start;
      iova = mmu.to_iova(func, start);
      if (mmu.forward.size() > 0 && mmu.forward.exists(pa >> 12)) old_translation_tlps++;
    end else if (at == 2'b00) begin
      iova = start;
      pa   = mmu.to_pa(func, start);
    end else begin
      tb_fail($sformatf("TX: AT = %0b", at));
    end

    if (tx_trigger_armed && func == tx_trigger_func && tx_trigger_iova >= iova &&
        tx_trigger_iova < iova + longint'(bytes)) begin
      tx_trigger_armed = 0;
      tx_trigger_cycle = longint'(cyc);
      tx_hold_from = cyc + 1 + longint'(tx_trigger_delay);
      tx_hold_until = tx_hold_from + longint'(tx_trigger_len);
    end

    if (!write && int'(tag) >= PRP_TAG_BASE && int'(tag) < DATA_TAG_BASE)
      list_read_live(func, iova, int'(tag));

    if (!guard.covered(func, iova, bytes, write))
      tb_fail($sformatf(
              "TX %s: f%0d touches 0x%0h+%0d (tag %0d), not derived from its PRPs, queues or lists%s",
              write ? "MWr" : "MRd",
              func,
              iova,
              bytes,
              tag,
              guard.explain(iova)
              ));

    if (write) begin
      int max_payload = 128 << vif.fn_mps[func];
      mwr_count++;
      if (len_dw * 4 > max_payload)
        tb_fail($sformatf(
                "TX: MWr of %0d bytes exceeds MPS %0d of f%0d", len_dw * 4, max_payload, func));
      for (int i = 0; i < len_dw; i++) begin
        bit [ 3:0] be = (i == 0) ? fbe : ((i == len_dw - 1) ? lbe : 4'hf);
        bit [31:0] w = tx_words[tx_hdr_dw+i];
        mem.wr32_be(pa - lead + 4 * i, w, be);
        // A write through a translation whose page is being moved reaches the new page too
        if (mmu.forward.size() > 0 && mmu.forward.exists((pa - lead + 4 * i) >> 12))
          mem.wr32_be((mmu.forward[(pa-lead+4*i)>>12] << 12) | ((pa - lead + 4 * i) & 12'hfff), w,
                      be);
      end
      if (host != null)
        host.on_host_write(func, iova, bytes, (len_dw >= 4) ? tx_words[tx_hdr_dw+3] : 32'h0);
    end else begin
      host_read_t r = new();
      int max_read = 128 << vif.fn_mrrs[func];
      mrd_count++;
      if (tag >= DATA_TAG_BASE) data_mrd_count++;
      if (len_dw * 4 > max_read)
        tb_fail($sformatf(
                "TX: MRd of %0d bytes exceeds MRRS %0d of f%0d", len_dw * 4, max_read, func));
      if (tag_busy.exists(int'(tag)) && drop_tag_free_at.exists(int'(tag))) begin
        if (longint'(cyc) < drop_tag_free_at[int'(tag)])
          tb_fail($sformatf(
                  "TX: MRd reuses tag %0d of a read that was never answered, %0d cycles before the end of the %0d that its quarantine may last",
                  tag, drop_tag_free_at[int'(tag)] - longint'(cyc), drop_tag_hold));
        tag_busy.delete(int'(tag));
        drop_tag_free_at.delete(int'(tag));
      end
      if (tag_busy.exists(int'(tag)))
        tb_fail($sformatf("TX: MRd reuses tag %0d still outstanding", tag));
      tag_busy[int'(tag)] = 1;
      r.id = next_read_id++;
      r.func = func;
      r.rid = rid;
      r.tag = tag;
      r.pa = addr;
      if (at == 2'b00) r.pa = mmu.to_pa(func, addr);
      r.iova = iova - lead;
      r.bytes = len_dw * 4;
      r.due = cyc + knobs.host_rt + rng.range(0, knobs.host_rt_jitter);
      r.mrd_cycle = tx_sop_cycle;
      if (fault_page.exists(dma_guard::key(func, r.iova >> 12))) begin
        r.fault = fault_page[dma_guard::key(func, r.iova>>12)];
        fault_page.delete(dma_guard::key(func, r.iova >> 12));
        if (r.fault == CPL_FAULT_LATE) r.due = cyc + late_delay;
        fault_reads++;
        fault_log.push_back(r);
      end
      // A dropped read keeps its tag busy, so a reuse of the tag is caught above
      if (r.fault != CPL_FAULT_DROP) pending.push_back(r);
      else if (drop_tag_hold > 0) drop_tag_free_at[int'(tag)] = longint'(cyc) + drop_tag_hold;
      reads_by_id[r.id] = r;
      if (host != null) host.on_host_read(func, iova, bytes, r);
    end
  endfunction

  // Completion for a host MMIO read
  function void tx_cpl(bit [7:0] fmt_type, int len_dw);
    bit [31:0] h1 = tx_words[1];
    bit [31:0] h2 = tx_words[2];
    int tag = int'(h2[15:8]);
    int func;
    int bytes;
    if (tag >= 16 || !mmio_busy[tag] || mmio_done[tag]) begin
      tb_fail($sformatf("TX: completion for host tag %0d with no read outstanding", tag));
      return;
    end
    func  = mmio_func[tag];
    bytes = mmio_ndw[tag] * 4;
    if (h2[31:16] != 16'h0000) tb_fail("TX: completion requester ID is not the host's");
    if (h1[31:16] != rid_of[func])
      tb_fail($sformatf("TX: completer ID 0x%04h, f%0d has 0x%04h", h1[31:16], func, rid_of[func]));
    mmio_status[tag] = h1[15:13];
    mmio_data[tag]   = 0;
    if (fmt_type == TLP_CPLD) begin
      if (h1[15:13] != CPL_SC) tb_fail("TX: CplD with a non-SC status");
      if (int'(h1[11:0]) != bytes || len_dw != mmio_ndw[tag])
        tb_fail($sformatf(
                "TX: MMIO CplD byte count %0d length %0d for a %0d-dword read",
                h1[11:0],
                len_dw,
                mmio_ndw[tag]
                ));
      if (h2[6:0] != 7'(mmio_off[tag])) tb_fail("TX: MMIO CplD lower address mismatch");
      mmio_data[tag][31:0] = tx_words[3];
      if (len_dw > 1) mmio_data[tag][63:32] = tx_words[4];
      begin
        int qoff;
        bit [7:0] be;
        bit [63:0] data;
        qword_view(mmio_off[tag], mmio_ndw[tag], mmio_data[tag], qoff, be, data);
        if (mmio_trace)
          tb_info($sformatf("MMIO read f%0d 0x%0h = 0x%0h", func, mmio_off[tag], mmio_data[tag]));
        rm.mmio_read(func, qoff, be, data);
        cov.mmio_read(func, qoff, be, data);
      end
    end
    mmio_done[tag] = 1;
  endfunction

  // Completion faults by (function, IOVA page), each taken by the next read of that page
  int fault_page[longint unsigned];
  int late_delay = 4000;
  int fault_reads;
  host_read_t fault_log[$];

  // Bus master cutoff: first cycle each function's fn_bme was seen low
  bit bme_check;
  longint bme_low_since[int];
  bit tx_sop_waiting;

  // Sideband mirror for the reference model, sent on every change
  bit [31:0] sideband_sent[int];
  bit resend_sideband = 1;

  function bit [31:0] sideband_word(int f);
    return {
      vif.fn_ats_en[f],
      vif.fn_mrrs[f],
      vif.fn_mps[f],
      vif.fn_msix_mask[f],
      vif.fn_msix_en[f],
      vif.fn_vf_en[f],
      vif.fn_bme[f]
    };
  endfunction

  // All sideband levels and pulses in one word, to skip the per-function pass when none changed
  function bit [SIDEBAND_SNAPSHOT_W-1:0] sideband_snapshot();
    return {
      vif.rst_n,
      vif.fn_bme,
      vif.fn_vf_en,
      vif.fn_msix_en,
      vif.fn_msix_mask,
      vif.fn_ats_en,
      vif.fn_mps,
      vif.fn_mrrs,
      vif.fn_flr_req,
      vif.fn_flr_done
    };
  endfunction

  // With every level as it was in the previous pass and no pulse, the pass changes nothing
  task sideband_loop();
    bit [SIDEBAND_SNAPSHOT_W-1:0] last;
    bit [SIDEBAND_SNAPSHOT_W-1:0] now;
    bit first = 1;
    forever begin
      @(posedge vif.clk);
      now = sideband_snapshot();
      if (!first && !resend_sideband && now == last && vif.fn_flr_req == '0 &&
          vif.fn_flr_done == '0)
        continue;
      first = 0;
      last  = now;
      for (int f = 0; f < TB_NUM_FUNC; f++) begin
        bit [31:0] w = sideband_word(f);
        if (resend_sideband || !sideband_sent.exists(f) || sideband_sent[f] != w) begin
          sideband_sent[f] = w;
          rm.sideband(f, vif.fn_bme[f], vif.fn_vf_en[f], vif.fn_msix_en[f], vif.fn_msix_mask[f],
                      int'(vif.fn_mps[f]), int'(vif.fn_mrrs[f]), vif.fn_ats_en[f]);
        end
        if (vif.rst_n)
          cov.sideband(f, vif.fn_bme[f], vif.fn_vf_en[f], vif.fn_flr_req[f], vif.fn_flr_done[f]);
        if (vif.fn_flr_req[f]) rm.flr(f);
        if (vif.fn_bme[f]) bme_low_since.delete(f);
        else if (!bme_low_since.exists(f)) bme_low_since[f] = longint'(cyc);
        if (vif.rst_n && vif.fn_flr_done[f]) begin
          if (!flr_done_count.exists(f)) flr_done_count[f] = 0;
          flr_done_count[f]++;
          flr_done_at[f] = longint'(cyc);
          rm.flr_done(f);
        end
      end
      resend_sideband = 0;
    end
  endtask

  task run();
    fork
      rx_loop();
      tx_loop();
      sideband_loop();
    join_none
  endtask
endclass
