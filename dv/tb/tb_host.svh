// NVMe host driver with the queue and completion scoreboards

class host_cmd;
  int func;
  int sqid;
  int cid;
  int cqid;
  bit [7:0] opc;
  bit [511:0] sqe;
  int total;
  bit has_data;
  bit to_host;
  int page_size;
  int off1;
  longint unsigned pages[$];
  bit [7:0] wdata[];
  longint unsigned media_addr;
  bit [STATUS_W-1:0] exp_status;
  bit [STATUS_W-1:0] alt_status;
  bit check_dw0;
  // Error injection: AXI response fault code and a back-end hold time in cycles
  int axi_fault;
  int be_hold;
  // Byte offset of the command's data from which the AXI fault applies
  int axi_fault_from;
  // Set when the test gives the status itself, so a failed transfer does not change it
  bit fixed_status;
  int owner;
  bit dispatched;
  bit done;
  bit discarded;
  bit held_by_be;
  int be_tag;
  bit [STATUS_W-1:0] status;
  bit [31:0] dw0;
  longint db_cycle = -1;
  longint dispatch_cycle = -1;
  longint done_cycle = -1;
  longint fetch_mrd_cycle = -1;
  longint fetch_cpl_cycle = -1;
  longint complete_cycle = -1;
  longint cqe_sop_cycle = -1;
  longint xfer_err_cycle = -1;
  // Last XFER taken by the block, and the last XFER_DONE taken from it with its status
  longint xfer_cycle = -1;
  longint xfer_done_cycle = -1;
  bit [STATUS_W-1:0] xfer_done_status;
endclass

class host_sq;
  int func;
  int qid;
  longint unsigned base;
  int entries;
  int tail;
  int head;
  int doorbelled;
  int rung;
  int fetch_ptr;
  int cqid;
  int prio;
  int owner;
  int next_cid;
  bit created;
  host_cmd by_slot[int];
  // Fetches that left nothing doorbelled behind them
  int empty_count;
  longint empty_cycle = -1;
  // Fetches that left ahead of the fetch head, by first slot
  int early_fetch[int];
endclass

class host_cq;
  int func;
  int qid;
  longint unsigned base;
  int entries;
  int head;
  bit phase;
  int ctrl_tail;
  bit ctrl_phase;
  int db_head_cur;
  longint db_cycle_cur = -1;
  int db_head_prev;
  int vector;
  bit ien;
  int owner;
  bit created;
  bit paused;
  int pending_head_db;
  longint unsigned cqes;
  // Slots written ahead of the tail (ATS only)
  bit early[int];
endclass

class host_fn;
  int func;
  host_sq sqs[int];
  host_cq cqs[int];
  longint unsigned next_page;
  longint unsigned next_page32;
  int mps;
  bit ready;
  bit [63:0] msix_addr[int];
  bit [31:0] msix_data[int];
  bit msix_masked[int];
  int msix_count[int];
endclass

typedef struct {
  int func;
  int vector;
  longint cycle;
} msix_event_t;

class host_drv;
  virtual tb_if vif;
  tb_knobs knobs;
  tb_rng rng;
  byte_mem mem;
  iommu mmu;
  dma_guard guard;
  pcie_bfm pcie;

  host_fn fns[int];
  host_cmd outstanding[longint unsigned];
  // Command of each PRP list page, by (function, 4 KiB page)
  host_cmd list_cmd[longint unsigned];
  host_cq dirty[$];
  msix_event_t msix_log[$];
  longint unsigned completed;
  longint unsigned submitted;
  longint unsigned last_cqe_cycle;
  bit strict_fetch = 1;
  int mqes = 16'hffff;
  bit fill_reads = 1;
  // SQE reads of I/O SQs as they leave TX: function and SQE count of each, and totals
  int fetch_func_log[$];
  int fetch_count_log[$];
  longint unsigned io_sqes_fetched[int];

  function new(virtual tb_if vif, tb_knobs knobs, tb_rng rng, byte_mem mem, iommu mmu,
               dma_guard guard, pcie_bfm pcie);
    this.vif   = vif;
    this.knobs = knobs;
    this.rng   = rng;
    this.mem   = mem;
    this.mmu   = mmu;
    this.guard = guard;
    this.pcie  = pcie;
    for (int f = 0; f < TB_NUM_FUNC; f++) begin
      fns[f] = new();
      fns[f].func = f;
      fns[f].next_page = 64'h0000_0010_0000_0000 + (longint'(f) << 32);
      fns[f].next_page32 = 64'h1000_0000 + (longint'(f) << 22);
    end
  endfunction

  static function longint unsigned cmd_key(int func, int sqid, int cid);
    return (longint'(func) << 32) | (longint'(sqid) << 16) | longint'(cid & 16'hffff);
  endfunction

  // Host memory through the function's IOMMU mapping
  function void wr32(int func, longint unsigned iova, bit [31:0] v);
    mem.wr32(mmu.to_pa(func, iova), v);
    rm.host_mem_write(func, iova, v);
  endfunction

  function bit [31:0] rd32(int func, longint unsigned iova);
    return mem.rd32(mmu.to_pa(func, iova));
  endfunction

  function void wr8(int func, longint unsigned iova, bit [7:0] v);
    mem.wr8(mmu.to_pa(func, iova), v);
  endfunction

  function bit [7:0] rd8(int func, longint unsigned iova);
    return mem.rd8(mmu.to_pa(func, iova));
  endfunction

  // Pages of size bytes (power of two, at least 4 KiB), with random holes between allocations
  function longint unsigned alloc(int func, longint unsigned bytes, longint unsigned align = 4096,
                                  bit low32 = 0);
    longint unsigned a;
    host_fn fn = fns[func];
    longint unsigned gap = rng.range(0, 3) * 4096;
    if (low32) begin
      a = ((fn.next_page32 + gap + align - 1) / align) * align;
      fn.next_page32 = a + bytes;
    end else begin
      a = ((fn.next_page + gap + align - 1) / align) * align;
      fn.next_page = a + bytes;
    end
    return a;
  endfunction

  // MMIO helpers
  function void reg_write32(int func, int off, bit [31:0] v);
    void'(pcie.mmio_write(func, off, {32'h0, v}, 1));
  endfunction

  function void reg_write64(int func, int off, bit [63:0] v);
    void'(pcie.mmio_write(func, off, v, 2));
  endfunction

  task reg_read32(int func, int off, output bit [31:0] v);
    bit [63:0] d;
    bit [ 2:0] st;
    pcie.mmio_read(func, off, 1, d, st);
    if (st != CPL_SC)
      tb_fail($sformatf("MMIO read f%0d 0x%0h completed with status %0d", func, off, st));
    v = d[31:0];
  endtask

  task reg_read64(int func, int off, output bit [63:0] v);
    bit [2:0] st;
    pcie.mmio_read(func, off, 2, v, st);
    if (st != CPL_SC)
      tb_fail($sformatf("MMIO read f%0d 0x%0h completed with status %0d", func, off, st));
  endtask

  function void ring_sq(int func, int qid);
    host_sq sq = fns[func].sqs[qid];
    tlp_t   t = pcie.mmio_write(func, 32'h1000 + 8 * qid, {32'h0, 32'(sq.tail)}, 1);
    t.db_kind = 1;
    t.db_func = func;
    t.db_qid = qid;
    t.db_value = sq.tail;
    t.db_prev = sq.rung;
    sq.rung = sq.tail;
  endfunction

  function tlp_t ring_cq(int func, int qid);
    host_cq cq = fns[func].cqs[qid];
    tlp_t   t = pcie.mmio_write(func, 32'h1004 + 8 * qid, {32'h0, 32'(cq.head)}, 1);
    t.db_kind  = 2;
    t.db_func  = func;
    t.db_qid   = qid;
    t.db_value = cq.head;
    return t;
  endfunction

  function void on_doorbell_accepted(tlp_t t);
    host_fn fn = fns[t.db_func];
    if (t.db_kind == 1 && fn.sqs.exists(t.db_qid)) begin
      host_sq sq = fn.sqs[t.db_qid];
      sq.doorbelled = t.db_value;
      for (int s = t.db_prev; s != t.db_value; s = (s + 1) % sq.entries)
      if (sq.by_slot.exists(s)) sq.by_slot[s].db_cycle = t.accept_cycle;
    end
    if (t.db_kind == 2 && fn.cqs.exists(t.db_qid)) begin
      host_cq cq = fn.cqs[t.db_qid];
      if (longint'(cyc) > cq.db_cycle_cur) cq.db_head_prev = cq.db_head_cur;
      cq.db_head_cur  = t.db_value;
      cq.db_cycle_cur = longint'(cyc);
    end
  endfunction

  // Queue registration
  function host_sq add_sq(int func, int qid, longint unsigned base, int entries, int cqid,
                          int prio);
    host_sq sq = new();
    sq.func = func;
    sq.qid = qid;
    sq.base = base;
    sq.entries = entries;
    sq.cqid = cqid;
    sq.prio = prio;
    sq.owner = guard.new_owner();
    sq.next_cid = int'(rng.range(0, 1000));
    guard.owner_what[sq.owner] = $sformatf("SQ %0d", qid);
    guard.allow(func, base, longint'(entries) * 64, sq.owner, 1, 0);
    fns[func].sqs[qid] = sq;
    return sq;
  endfunction

  function host_cq add_cq(int func, int qid, longint unsigned base, int entries, int vector,
                          bit ien);
    host_cq cq = new();
    cq.func = func;
    cq.qid = qid;
    cq.base = base;
    cq.entries = entries;
    cq.phase = 1;
    cq.ctrl_phase = 1;
    cq.vector = vector;
    cq.ien = ien;
    cq.owner = guard.new_owner();
    guard.owner_what[cq.owner] = $sformatf("CQ %0d", qid);
    guard.allow(func, base, longint'(entries) * 16, cq.owner, 0, 1);
    fns[func].cqs[qid] = cq;
    return cq;
  endfunction

  function void drop_sq(int func, int qid);
    if (!fns[func].sqs.exists(qid)) return;
    guard.release_owner(fns[func].sqs[qid].owner);
    fns[func].sqs.delete(qid);
  endfunction

  function void drop_cq(int func, int qid);
    if (!fns[func].cqs.exists(qid)) return;
    guard.release_owner(fns[func].cqs[qid].owner);
    fns[func].cqs.delete(qid);
  endfunction

  // CQEs that landed on the I/O CQs of a function
  function longint unsigned io_cqes(int func);
    longint unsigned n = 0;
    foreach (fns[func].cqs[q]) if (q != 0) n += fns[func].cqs[q].cqes;
    return n;
  endfunction

  // Forget a function after its reset: commands, queues and pages
  function void forget_fn(int func);
    longint unsigned keys[$];
    foreach (outstanding[k]) if (outstanding[k].func == func) keys.push_back(k);
    foreach (keys[i]) begin
      outstanding[keys[i]].discarded = 1;
      guard.release_owner(outstanding[keys[i]].owner);
      outstanding.delete(keys[i]);
    end
    foreach (fns[func].sqs[q]) guard.release_owner(fns[func].sqs[q].owner);
    foreach (fns[func].cqs[q]) guard.release_owner(fns[func].cqs[q].owner);
    fns[func].sqs.delete();
    fns[func].cqs.delete();
    fns[func].ready = 0;
  endfunction

  // Enable a function: CAP, AQA/ASQ/ACQ, CC.EN, wait for CSTS.RDY
  task enable(int func, int asq_entries = 32, int acq_entries = 32, int mps = 0, int ams = 0,
              bit check_cap = 1);
    bit [63:0] cap;
    bit [31:0] v;
    longint unsigned asq;
    longint unsigned acq;
    longint unsigned start;
    host_fn fn = fns[func];
    if (check_cap) begin
      reg_read64(func, 0, cap);
      tb_check(cap[15:0] == 16'(mqes), $sformatf(
               "f%0d CAP.MQES 0x%0h, expected 0x%0h", func, cap[15:0], mqes));
      tb_check(cap[16] == 1'b1, $sformatf("f%0d CAP.CQR not set", func));
      tb_check(cap[18:17] == 2'b01, $sformatf("f%0d CAP.AMS %0b, expected 01", func, cap[18:17]));
      tb_check(cap[31:24] == 8'h28, $sformatf("f%0d CAP.TO 0x%0h, expected 0x28", func, cap[31:24]
               ));
      tb_check(cap[35:32] == 0, $sformatf("f%0d CAP.DSTRD %0d", func, cap[35:32]));
      tb_check(cap[36] == 0, $sformatf("f%0d CAP.NSSRS set", func));
      tb_check(cap[44:37] == 8'h01, $sformatf("f%0d CAP.CSS 0x%0h, expected 0x01", func, cap[44:37]
               ));
      tb_check(cap[51:48] == 0, $sformatf("f%0d CAP.MPSMIN %0d", func, cap[51:48]));
      tb_check(cap[55:52] == 4, $sformatf("f%0d CAP.MPSMAX %0d, expected 4", func, cap[55:52]));
      tb_check(cap[63:56] == 0 && cap[47:45] == 0 && cap[23:19] == 0, $sformatf(
               "f%0d CAP reserved bits set: 0x%016h", func, cap));
      reg_read32(func, 32'h8, v);
      tb_check(v == NVME_VS, $sformatf("f%0d VS 0x%08h", func, v));
      reg_read32(func, 32'h1c, v);
      tb_check(v == 0, $sformatf("f%0d CSTS 0x%08h before enable, expected 0", func, v));
    end
    fn.mps = mps;
    asq = alloc(func, longint'(asq_entries) * 64 < 4096 ? 4096 : longint'(asq_entries) * 64);
    acq = alloc(func, longint'(acq_entries) * 16 < 4096 ? 4096 : longint'(acq_entries) * 16);
    void'(add_sq(func, 0, asq, asq_entries, 0, 0));
    void'(add_cq(func, 0, acq, acq_entries, 0, 1));
    reg_write32(func, 32'h24, {4'h0, 12'(acq_entries - 1), 4'h0, 12'(asq_entries - 1)});
    reg_write64(func, 32'h28, asq);
    reg_write64(func, 32'h30, acq);
    reg_write32(func, 32'h14, {8'h00, 4'd4, 4'd6, 2'b00, 3'(ams), 4'(mps), 3'b000, 3'b000, 1'b1});
    start = cyc;
    forever begin
      reg_read32(func, 32'h1c, v);
      if (v[1]) tb_fail($sformatf("f%0d CSTS.CFS set during enable (CSTS 0x%08h)", func, v));
      if (v[0]) break;
      if (cyc - start > 40000)
        tb_fail($sformatf("f%0d CSTS.RDY not set within 40000 cycles of CC.EN", func));
      repeat (20) @(posedge vif.clk);
    end
    fn.ready = 1;
  endtask

  // SQE build
  function bit [511:0] make_sqe(bit [7:0] opc, int cid, int nsid, bit [63:0] prp1, bit [63:0] prp2,
                                bit [31:0] cdw10, bit [31:0] cdw11, bit [31:0] cdw12);
    bit [511:0] s = '0;
    s[31:0] = {16'(cid), 8'h00, opc};
    s[63:32] = 32'(nsid);
    s[6*32+:64] = prp1;
    s[8*32+:64] = prp2;
    s[10*32+:32] = cdw10;
    s[11*32+:32] = cdw11;
    s[12*32+:32] = cdw12;
    return s;
  endfunction

  // Data pages and PRP entries; list_off is the byte offset of the first list in its page
  function void build_prp(host_cmd c, int off1, int list_off, output bit [63:0] prp1,
                          output bit [63:0] prp2, input bit low32 = 0);
    int page = 4096 << fns[c.func].mps;
    int npages = (off1 + c.total + page - 1) / page;
    longint unsigned list_page;
    int pos;
    int lists_owner = c.owner;
    c.page_size = page;
    c.off1 = off1;
    c.pages.delete();
    for (int k = 0; k < npages; k++) c.pages.push_back(alloc(c.func, page, page, low32));
    prp1 = c.pages[0] + off1;
    prp2 = 0;
    if (npages == 2) prp2 = c.pages[1];
    if (npages > 2) list_page = alloc(c.func, page, page, low32);
    guard.owner_what[c.owner] = $sformatf(
        "sq%0d cid %0d (%0d bytes, PRP1 0x%0h, list at 0x%0h)", c.sqid, c.cid, c.total, prp1,
        (npages > 2) ? list_page + list_off : 0);
    if (npages > 2) begin
      int i = 1;
      pos = list_off;
      prp2 = list_page + list_off;
      while (i < npages) begin
        int cap = (page - pos) / 8;
        int remaining = npages - i;
        guard.allow(c.func, list_page + pos, page - pos, lists_owner, 1, 0);
        for (longint unsigned a = list_page + pos; a < list_page + page; a += 4096)
          list_cmd[dma_guard::key(c.func, a >> 12)] = c;
        if (remaining <= cap) begin
          for (int j = 0; j < remaining; j++) begin
            wr32(c.func, list_page + pos + 8 * j, c.pages[i][31:0]);
            wr32(c.func, list_page + pos + 8 * j + 4, c.pages[i][63:32]);
            i++;
          end
        end else begin
          longint unsigned next_list = alloc(c.func, page, page, low32);
          for (int j = 0; j < cap - 1; j++) begin
            wr32(c.func, list_page + pos + 8 * j, c.pages[i][31:0]);
            wr32(c.func, list_page + pos + 8 * j + 4, c.pages[i][63:32]);
            i++;
          end
          wr32(c.func, list_page + page - 8, next_list[31:0]);
          wr32(c.func, list_page + page - 4, next_list[63:32]);
          list_page = next_list;
          pos = 0;
        end
      end
    end
    // Data bytes, direction by command
    for (int k = 0; k < npages; k++) begin
      longint unsigned lo = (k == 0) ? off1 : 0;
      longint unsigned hi = page;
      longint unsigned end_byte = off1 + c.total - longint'(k) * page;
      if (end_byte < hi) hi = end_byte;
      guard.allow(c.func, c.pages[k] + lo, hi - lo, c.owner, !c.to_host, c.to_host);
    end
  endfunction

  // Data buffer contents, a dword at a time: a marker pattern where the block will write, random
  // bytes (kept in wdata) where it will read. The address is translated once per 4 KiB page.
  function void fill_data(host_cmd c, bit marker);
    longint unsigned iova;
    longint unsigned pa;
    int left = 0;
    for (int i = 0; i < c.total; i += 4) begin
      bit [31:0] w = 32'heeee_eeee;
      bit fresh = (left <= 0);
      if (!marker) begin
        w = rng.next32();
        for (int b = 0; b < 4; b++) c.wdata[i+b] = w[b*8+:8];
      end
      if (fresh) begin
        iova = data_iova(c, i);
        left = c.page_size - (c.off1 + i) % c.page_size;
      end else begin
        iova += 4;
      end
      left -= 4;
      if (fresh || (iova >> 12) != ((iova - 4) >> 12)) pa = mmu.to_pa(c.func, iova);
      else pa += 4;
      mem.wr32(pa, w);
      rm.host_mem_write(c.func, iova, w);
    end
  endfunction

  function longint unsigned data_iova(host_cmd c, int i);
    int k = (c.off1 + i) / c.page_size;
    int o = (c.off1 + i) % c.page_size;
    return c.pages[k] + o;
  endfunction

  // Put a command in the SQ; the caller rings the doorbell
  task submit(host_cmd c, bit ring = 1);
    host_sq sq = fns[c.func].sqs[c.sqid];
    longint unsigned start = cyc;
    while ((sq.tail + 1) % sq.entries == sq.head) begin
      @(posedge vif.clk);
      if (cyc - start > 200000)
        tb_fail($sformatf("f%0d SQ %0d stayed full for 200000 cycles", c.func, c.sqid));
    end
    c.cqid = sq.cqid;
    c.sqe[31:16] = 16'(c.cid);
    for (int i = 0; i < 16; i++) wr32(c.func, sq.base + 64 * sq.tail + 4 * i, c.sqe[i*32+:32]);
    outstanding[cmd_key(c.func, c.sqid, c.cid)] = c;
    sq.by_slot[sq.tail] = c;
    sq.tail = (sq.tail + 1) % sq.entries;
    submitted++;
    if (ring) ring_sq(c.func, c.sqid);
  endtask

  function int take_cid(int func, int sqid);
    host_sq sq = fns[func].sqs[sqid];
    int cid;
    do begin
      cid = sq.next_cid;
      sq.next_cid = (sq.next_cid + 1) & 16'hffff;
    end while (outstanding.exists(
        cmd_key(func, sqid, cid)
    ));
    return cid;
  endfunction

  function host_cmd new_cmd(int func, int sqid, bit [7:0] opc);
    host_cmd c = new();
    c.func = func;
    c.sqid = sqid;
    c.opc = opc;
    c.cid = take_cid(func, sqid);
    c.owner = guard.new_owner();
    guard.owner_what[c.owner] = $sformatf("sq%0d cid %0d", sqid, c.cid);
    c.exp_status = ST_SUCCESS;
    c.alt_status = ST_SUCCESS;
    c.check_dw0 = 1;
    return c;
  endfunction

  // NVM Read (to_host = 1) or Write of nlb+1 blocks
  function host_cmd io_cmd(int func, int sqid, bit to_host, longint unsigned slba, int blocks,
                           int off1 = 0, int list_off = 0, bit low32 = 0);
    host_cmd c = new_cmd(func, sqid, to_host ? 8'h02 : 8'h01);
    bit [63:0] prp1;
    bit [63:0] prp2;
    c.has_data = 1;
    c.to_host = to_host;
    c.total = blocks * knobs.lba_size;
    c.media_addr = slba * knobs.lba_size;
    build_prp(c, off1, list_off, prp1, prp2, low32);
    if (to_host) begin
      if (fill_reads) fill_data(c, 1);
    end else begin
      c.wdata = new[c.total];
      fill_data(c, 0);
    end
    c.sqe = make_sqe(c.opc, c.cid, 1, prp1, prp2, slba[31:0], slba[63:32], 32'(blocks - 1));
    return c;
  endfunction

  function host_cmd flush_cmd(int func, int sqid);
    host_cmd c = new_cmd(func, sqid, 8'h00);
    c.sqe = make_sqe(8'h00, c.cid, 1, 0, 0, 0, 0, 0);
    return c;
  endfunction

  // Admin command and wait for its completion
  task admin(int func, bit [7:0] opc, bit [63:0] prp1, bit [31:0] cdw10, bit [31:0] cdw11,
             output bit [STATUS_W-1:0] status, output bit [31:0] dw0,
             input bit [STATUS_W-1:0] expect_status, input bit check = 1);
    host_cmd c = new_cmd(func, 0, opc);
    c.sqe = make_sqe(opc, c.cid, 0, prp1, 0, cdw10, cdw11, 0);
    c.exp_status = expect_status;
    c.alt_status = expect_status;
    c.check_dw0 = 0;
    submit(c);
    wait_done(c, 60000);
    status = c.status;
    dw0 = c.dw0;
    if (check && status != expect_status)
      tb_fail($sformatf(
              "f%0d admin %02h: status 0x%04h, expected 0x%04h", func, opc, status, expect_status));
  endtask

  task wait_done(host_cmd c, int limit);
    longint unsigned start = cyc;
    while (!c.done && !c.discarded) begin
      @(posedge vif.clk);
      if (cyc - start > limit)
        tb_fail($sformatf(
                "f%0d sq%0d cid %0d opcode %02h: no completion within %0d cycles",
                c.func,
                c.sqid,
                c.cid,
                c.opc,
                limit
                ));
    end
  endtask

  task create_cq(int func, int qid, int entries, int vector, bit ien,
                 input bit [STATUS_W-1:0] expect_status = ST_SUCCESS, input bit pc = 1,
                 input int prp_off = 0);
    bit [STATUS_W-1:0] st;
    bit [31:0] dw0;
    longint unsigned base = alloc(
        func, longint'(entries) * 16 < 4096 ? 4096 : longint'(entries) * 16
    );
    admin(func, OPC_CREATE_CQ, base + prp_off, {16'(entries - 1), 16'(qid)}, {
          16'(vector), 14'h0, ien, pc}, st, dw0, expect_status);
    if (st == ST_SUCCESS) begin
      host_cq cq = add_cq(func, qid, base, entries, vector, ien);
      cq.created = 1;
    end
  endtask

  task create_sq(int func, int qid, int entries, int cqid, int prio = 0,
                 input bit [STATUS_W-1:0] expect_status = ST_SUCCESS, input bit pc = 1);
    bit [STATUS_W-1:0] st;
    bit [31:0] dw0;
    longint unsigned base = alloc(
        func, longint'(entries) * 64 < 4096 ? 4096 : longint'(entries) * 64
    );
    admin(func, OPC_CREATE_SQ, base, {16'(entries - 1), 16'(qid)}, {16'(cqid), 13'h0, 2'(prio), pc},
          st, dw0, expect_status);
    if (st == ST_SUCCESS) begin
      host_sq sq = add_sq(func, qid, base, entries, cqid, prio);
      sq.created = 1;
    end
  endtask

  task delete_sq(int func, int qid, input bit [STATUS_W-1:0] expect_status = ST_SUCCESS);
    bit [STATUS_W-1:0] st;
    bit [31:0] dw0;
    admin(func, OPC_DELETE_SQ, 0, 32'(qid), 0, st, dw0, expect_status);
    // Fetched commands must have completed; the rest are completed implicitly by the deletion
    if (st == ST_SUCCESS && fns[func].sqs.exists(qid)) begin
      longint unsigned keys[$];
      foreach (outstanding[k])
      if (outstanding[k].func == func && outstanding[k].sqid == qid) begin
        if (outstanding[k].fetch_mrd_cycle >= 0 || outstanding[k].dispatched)
          tb_fail(
              $sformatf(
              "f%0d Delete SQ %0d completed before fetched cid %0d", func, qid, outstanding[k].cid
              ));
        keys.push_back(k);
      end
      foreach (keys[i]) begin
        outstanding[keys[i]].discarded = 1;
        guard.release_owner(outstanding[keys[i]].owner);
        outstanding.delete(keys[i]);
      end
      drop_sq(func, qid);
    end
  endtask

  task delete_cq(int func, int qid, input bit [STATUS_W-1:0] expect_status = ST_SUCCESS);
    bit [STATUS_W-1:0] st;
    bit [31:0] dw0;
    admin(func, OPC_DELETE_CQ, 0, 32'(qid), 0, st, dw0, expect_status);
    if (st == ST_SUCCESS) drop_cq(func, qid);
  endtask

  // MSI-X table entry through BAR0
  function void msix_program(int func, int vector, bit [63:0] addr, bit [31:0] data, bit masked);
    int off = 32'h4000 + 16 * vector;
    fns[func].msix_addr[vector]   = addr;
    fns[func].msix_data[vector]   = data;
    fns[func].msix_masked[vector] = masked;
    reg_write32(func, off, addr[31:0]);
    reg_write32(func, off + 4, addr[63:32]);
    reg_write32(func, off + 8, data);
    reg_write32(func, off + 12, {31'h0, masked});
  endfunction

  function void msix_mask(int func, int vector, bit masked);
    fns[func].msix_masked[vector] = masked;
    reg_write32(func, 32'h4000 + 16 * vector + 12, {31'h0, masked});
  endfunction

  // Observers called by the PCIe model
  function void on_msix(int func, longint unsigned addr, bit [31:0] data);
    host_fn fn = fns[func];
    int vec = -1;
    msix_event_t e;
    if (!vif.fn_msix_en[func]) tb_fail($sformatf("MSI-X from f%0d with MSI-X disabled", func));
    if (vif.fn_msix_mask[func])
      tb_fail($sformatf("MSI-X from f%0d with the function masked", func));
    foreach (fn.msix_addr[v]) if (fn.msix_addr[v] == addr && fn.msix_data[v] == data) vec = v;
    if (vec < 0) begin
      tb_fail($sformatf(
              "MSI-X from f%0d to 0x%0h data 0x%0h matches no table entry", func, addr, data));
      return;
    end
    if (fn.msix_masked[vec]) tb_fail($sformatf("MSI-X from f%0d on masked vector %0d", func, vec));
    if (!fn.msix_count.exists(vec)) fn.msix_count[vec] = 0;
    fn.msix_count[vec]++;
    e.func   = func;
    e.vector = vec;
    e.cycle  = longint'(cyc);
    msix_log.push_back(e);
  endfunction

  function void on_host_read(int func, longint unsigned iova, int bytes, host_read_t r);
    host_fn fn = fns[func];
    foreach (fn.sqs[q]) begin
      host_sq sq = fn.sqs[q];
      if (iova >= sq.base && iova < sq.base + longint'(sq.entries) * 64) begin
        int slot = int'((iova - sq.base) / 64);
        int count = bytes / 64;
        int avail = (sq.doorbelled - sq.fetch_ptr + sq.entries) % sq.entries;
        // Fetches of one SQ may leave in any order, so a read may start ahead of the fetch head
        int ahead = (slot - sq.fetch_ptr + sq.entries) % sq.entries;
        if (iova[5:0] != 0 || bytes % 64 != 0)
          tb_fail($sformatf(
                  "f%0d SQ %0d fetch at 0x%0h of %0d bytes is not whole SQEs", func, q, iova, bytes
                  ));
        if (strict_fetch && (ahead + count > avail || sq.early_fetch.exists(slot)))
          tb_fail($sformatf(
                  "f%0d SQ %0d fetch of %0d SQEs at slot %0d, %0d doorbelled from slot %0d",
                  func,
                  q,
                  count,
                  slot,
                  avail,
                  sq.fetch_ptr
                  ));
        for (int i = 0; i < count; i++) begin
          int s = (slot + i) % sq.entries;
          if (sq.by_slot.exists(s)) sq.by_slot[s].fetch_mrd_cycle = r.mrd_cycle;
        end
        if (q != 0) begin
          fetch_func_log.push_back(func);
          fetch_count_log.push_back(count);
          if (!io_sqes_fetched.exists(func)) io_sqes_fetched[func] = 0;
          io_sqes_fetched[func] += longint'(count);
        end
        if (ahead != 0) begin
          sq.early_fetch[slot] = count;
          continue;
        end
        sq.fetch_ptr = (slot + count) % sq.entries;
        while (sq.early_fetch.exists(sq.fetch_ptr)) begin
          int n = sq.early_fetch[sq.fetch_ptr];
          sq.early_fetch.delete(sq.fetch_ptr);
          sq.fetch_ptr = (sq.fetch_ptr + n) % sq.entries;
        end
        if (sq.fetch_ptr == sq.doorbelled) begin
          sq.empty_count++;
          sq.empty_cycle = longint'(cyc);
        end
      end
    end
  endfunction

  function void on_read_done(host_read_t r);
    host_fn fn = fns[r.func];
    foreach (fn.sqs[q]) begin
      host_sq sq = fn.sqs[q];
      if (r.iova >= sq.base && r.iova < sq.base + longint'(sq.entries) * 64) begin
        int slot = int'((r.iova - sq.base) / 64);
        for (int i = 0; i < r.bytes / 64; i++) begin
          int s = (slot + i) % sq.entries;
          if (sq.by_slot.exists(s) && sq.by_slot[s].fetch_mrd_cycle == r.mrd_cycle)
            sq.by_slot[s].fetch_cpl_cycle = r.last_cpl_cycle;
        end
      end
    end
  endfunction

  // CQE landing: slot, phase and the full rule
  function void on_host_write(int func, longint unsigned iova, int bytes, bit [31:0] dw3);
    host_fn fn = fns[func];
    foreach (fn.cqs[q]) begin
      host_cq cq = fn.cqs[q];
      if (iova >= cq.base && iova < cq.base + longint'(cq.entries) * 16) begin
        longint unsigned want = cq.base + longint'(cq.ctrl_tail) * 16;
        int head_seen = (cq.db_cycle_cur < longint'(cyc)) ? cq.db_head_cur : cq.db_head_prev;
        int slot = int'((iova - cq.base) / 16);
        int ahead = (slot - cq.ctrl_tail + cq.entries) % cq.entries;
        int room = (head_seen - cq.ctrl_tail - 1 + 2 * cq.entries) % cq.entries;
        // With ATS a CQE may overtake one whose CQ page translation took longer
        bit early = (iova != want) && vif.fn_ats_en[func];
        if (bytes != 16)
          tb_fail($sformatf("f%0d CQ %0d write of %0d bytes, a CQE is 16", func, q, bytes));
        if (iova != want && !early)
          tb_fail($sformatf(
                  "f%0d CQ %0d CQE at slot %0d, tail is %0d",
                  func,
                  q,
                  (iova - cq.base) / 16,
                  cq.ctrl_tail
                  ));
        if (early && (ahead >= room || cq.early.exists(slot)))
          tb_fail($sformatf(
                  "f%0d CQ %0d CQE at slot %0d, %0d ahead of tail %0d with %0d free",
                  func,
                  q,
                  slot,
                  ahead,
                  cq.ctrl_tail,
                  room
                  ));
        if (!early && (cq.ctrl_tail + 1) % cq.entries == head_seen)
          tb_fail($sformatf(
                  "f%0d CQ %0d CQE written into a full CQ (tail %0d, head %0d)",
                  func,
                  q,
                  cq.ctrl_tail,
                  head_seen
                  ));
        if (dw3[16] != (cq.ctrl_phase ^ (slot < cq.ctrl_tail)))
          tb_fail($sformatf(
                  "f%0d CQ %0d CQE at slot %0d has phase %0b, expected %0b",
                  func,
                  q,
                  slot,
                  dw3[16],
                  cq.ctrl_phase ^ (slot < cq.ctrl_tail)
                  ));
        begin
          bit [31:0] dw2 = rd32(func, iova + 8);
          longint unsigned k = cmd_key(func, int'(dw2[31:16]), int'(dw3[15:0]));
          if (outstanding.exists(k)) outstanding[k].cqe_sop_cycle = pcie.tx_sop_cycle;
        end
        cov.cqe_landed(cq.entries, !early && (cq.ctrl_tail + 2) % cq.entries == head_seen);
        if (early) begin
          cq.early[slot] = 1;
        end else begin
          do begin
            cq.early.delete(cq.ctrl_tail);
            cq.ctrl_tail = (cq.ctrl_tail + 1) % cq.entries;
            if (cq.ctrl_tail == 0) cq.ctrl_phase = !cq.ctrl_phase;
          end while (cq.early.exists(cq.ctrl_tail));
        end
        cq.cqes++;
        last_cqe_cycle = cyc;
        dirty.push_back(cq);
      end
    end
  endfunction

  function host_cmd on_be_command(int func, int sqid, int cid, bit [511:0] sqe, int tag);
    longint unsigned k = cmd_key(func, sqid, cid);
    host_cmd c;
    if (!outstanding.exists(k)) begin
      tb_fail($sformatf(
              "be_cmd COMMAND f%0d sq%0d cid %0d was never submitted (or already completed)",
              func,
              sqid,
              cid
              ));
      return null;
    end
    c = outstanding[k];
    if (c.dispatched)
      tb_fail($sformatf("be_cmd COMMAND f%0d sq%0d cid %0d dispatched twice", func, sqid, cid));
    if (sqe != c.sqe)
      tb_fail($sformatf(
              "be_cmd COMMAND f%0d sq%0d cid %0d carries an SQE that differs", func, sqid, cid));
    if (sqid == 0 && (c.opc == OPC_CREATE_CQ || c.opc == OPC_CREATE_SQ || c.opc == OPC_DELETE_CQ ||
                      c.opc == OPC_DELETE_SQ))
      tb_fail("queue create/delete sent to the back end");
    c.dispatched = 1;
    c.be_tag = tag;
    c.dispatch_cycle = longint'(cyc);
    return c;
  endfunction

  function void on_xfer_error(int func, int sqid, int cid, bit [STATUS_W-1:0] status);
    longint unsigned k = cmd_key(func, sqid, cid);
    if (outstanding.exists(k) && outstanding[k].exp_status == ST_SUCCESS &&
        !outstanding[k].fixed_status)
      outstanding[k].exp_status = status;
  endfunction

  function void on_be_abort(int func, bit sq, int sqid);
    foreach (outstanding[k]) begin
      host_cmd c = outstanding[k];
      if (c.func == func && (!sq || c.sqid == sqid)) begin
        if (sq) c.alt_status = ST_ABORT_SQ_DELETION;
      end
    end
  endfunction

  // Consume CQEs in phase order
  function bit consume(host_cq cq);
    longint unsigned a = cq.base + longint'(cq.head) * 16;
    bit [31:0] dw0 = rd32(cq.func, a);
    bit [31:0] dw1 = rd32(cq.func, a + 4);
    bit [31:0] dw2 = rd32(cq.func, a + 8);
    bit [31:0] dw3 = rd32(cq.func, a + 12);
    int sqid = int'(dw2[31:16]);
    int sqhd = int'(dw2[15:0]);
    int cid = int'(dw3[15:0]);
    bit [STATUS_W-1:0] st = dw3[31:17];
    longint unsigned k = cmd_key(cq.func, sqid, cid);
    host_cmd c;
    if (dw3[16] != cq.phase) return 0;
    if (!outstanding.exists(k)) begin
      tb_fail($sformatf(
              "f%0d CQ %0d CQE for sq%0d cid %0d that is not outstanding (duplicate or unknown)",
              cq.func,
              cq.qid,
              sqid,
              cid
              ));
      return 0;
    end
    c = outstanding[k];
    if (c.cqid != cq.qid)
      tb_fail($sformatf(
              "f%0d sq%0d cid %0d completed on CQ %0d, bound to CQ %0d",
              cq.func,
              sqid,
              cid,
              cq.qid,
              c.cqid
              ));
    if (st != c.exp_status && st != c.alt_status)
      tb_fail($sformatf(
              "f%0d sq%0d cid %0d opcode %02h: status 0x%04h, expected 0x%04h",
              cq.func,
              sqid,
              cid,
              c.opc,
              st,
              c.exp_status
              ));
    if (sqid == 0 && (c.opc == OPC_CREATE_CQ || c.opc == OPC_CREATE_SQ || c.opc == OPC_DELETE_CQ ||
                      c.opc == OPC_DELETE_SQ) && (dw0 != 0 || dw1 != 0))
      tb_fail($sformatf(
              "f%0d admin %02h executed in hardware: CQE DW0/DW1 0x%08h/0x%08h, expected 0",
              cq.func,
              c.opc,
              dw0,
              dw1
              ));
    if (c.dispatched && c.check_dw0 && st == ST_SUCCESS && c.exp_status == ST_SUCCESS &&
        (dw0 != (32'ha5a5_0000 ^ 32'(cid)) || dw1 != (32'h5a5a_0000 | 32'(cq.func))))
      tb_fail($sformatf(
              "f%0d sq%0d cid %0d: CQE DW0/DW1 0x%08h/0x%08h not the back end's",
              cq.func,
              sqid,
              cid,
              dw0,
              dw1
              ));
    // The SQ head of a queue being deleted means nothing, so aborted commands skip the check
    if (fns[cq.func].sqs.exists(sqid) && st != ST_ABORT_SQ_DELETION) begin
      host_sq sq = fns[cq.func].sqs[sqid];
      int moved = (sqhd - sq.head + sq.entries) % sq.entries;
      int fetched = (sq.fetch_ptr - sq.head + sq.entries) % sq.entries;
      if (sqhd >= sq.entries)
        tb_fail($sformatf("f%0d SQ %0d SQHD %0d beyond the ring", cq.func, sqid, sqhd));
      if (strict_fetch && moved > fetched)
        tb_fail($sformatf(
                "f%0d SQ %0d SQHD %0d ahead of what was fetched (head %0d, fetched to %0d)",
                cq.func,
                sqid,
                sqhd,
                sq.head,
                sq.fetch_ptr
                ));
      if (sqhd < sq.head) cov.sq_head_wrapped(sq.entries);
      sq.head = sqhd;
    end
    c.status = st;
    c.dw0 = dw0;
    c.done = 1;
    c.done_cycle = longint'(cyc);
    if (c.has_data && c.to_host && st == ST_SUCCESS) check_read_data(c);
    guard.release_owner(c.owner);
    outstanding.delete(k);
    completed++;
    cq.head = (cq.head + 1) % cq.entries;
    if (cq.head == 0) cq.phase = !cq.phase;
    cov.cqe_consumed(st, cq.entries, cq.head == 0, cq.head == cq.ctrl_tail);
    cq.pending_head_db = 1;
    return 1;
  endfunction

  // Host addresses advance by one within a host page, are translated once per 4 KiB page, and
  // memory is read a line at a time
  function void check_read_data(host_cmd c);
    longint unsigned iova;
    longint unsigned pa;
    bit [511:0] line;
    int left = 0;
    for (int i = 0; i < c.total; i++) begin
      bit [7:0] got;
      bit [7:0] want = media_byte(c.func, c.media_addr + i);
      bit fresh = (left == 0);
      if (fresh) begin
        iova = data_iova(c, i);
        left = c.page_size - (c.off1 + i) % c.page_size;
      end else begin
        iova++;
      end
      left--;
      if (fresh || iova[11:0] == 0) begin
        pa = mmu.to_pa(c.func, iova);
        line = mem.rd_line(pa);
      end else begin
        pa++;
        if (pa[5:0] == 0) line = mem.rd_line(pa);
      end
      got = line[pa[5:0]*8+:8];
      if (got != want) begin
        tb_fail($sformatf(
                "read data f%0d sq%0d cid %0d byte %0d at 0x%0h: 0x%02h, expected 0x%02h",
                c.func,
                c.sqid,
                c.cid,
                i,
                data_iova(
                    c, i
                ),
                got,
                want
                ));
        return;
      end
    end
  endfunction

  task cq_loop();
    forever begin
      @(posedge vif.clk);
      if (dirty.size() == 0) continue;
      if (knobs.host_cq_delay > 0) repeat (knobs.host_cq_delay) @(posedge vif.clk);
      while (dirty.size() > 0) begin
        host_cq cq = dirty.pop_front();
        if (cq.paused || !fns[cq.func].cqs.exists(cq.qid) || fns[cq.func].cqs[cq.qid] != cq)
          continue;
        while (consume(cq));
        if (cq.pending_head_db) begin
          cq.pending_head_db = 0;
          void'(ring_cq(cq.func, cq.qid));
        end
      end
    end
  endtask

  // Resume a paused CQ
  function void unpause(host_cq cq);
    cq.paused = 0;
    dirty.push_back(cq);
  endfunction

  task run();
    fork
      cq_loop();
    join_none
  endtask
endclass
