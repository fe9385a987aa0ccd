// ATS agent: translation responses and invalidations on one ordered stream

typedef struct {
  ats_in_t msg;
  longint unsigned due;
} ats_item_t;

typedef struct {
  int func;
  longint unsigned page;
  int range_log2;
  longint unsigned seq;
  longint sent_cycle;
} ats_inval_t;

typedef struct {
  int func;
  int id;
  longint unsigned page;
  bit write;
  longint cycle;
  bit covered;
} ats_open_t;

class ats_agent;
  virtual tb_if vif;
  tb_knobs knobs;
  tb_rng rng;
  iommu mmu;
  pcie_bfm pcie;
  bit req_waiting;

  ats_item_t out_q[$];
  longint unsigned last_due;
  longint unsigned stream_seq;
  // Valid translations by (function, IOVA page): stream position of the response
  longint unsigned given[longint unsigned];
  ats_inval_t inval_pending[int];
  ats_inval_t model_cpl_q[$];
  int inval_done;
  longint unsigned requests;
  longint inval_cycles[$];
  bit trace = $test$plusargs("ats_trace");
  // Responses of these functions wait this many cycles off the stream, so others overtake them
  int hold_of[int];
  ats_item_t held_q[$];
  // Pages by (function, IOVA page) that are answered at the usual latency even when their
  // function's responses are held
  bit quick_page[longint unsigned];

  // Requests per function, and their cycles while the PCIe model logs requests
  longint unsigned requests_by_func[int];
  longint last_req_cycle[int];
  // Valid translations by (function, physical page), kept once a page has been moved
  longint unsigned given_pa[longint unsigned];
  ats_inval_t moved_cpl_q[$];

  // Requests whose response has not been taken, and whether an invalidation covered them since
  ats_open_t open_reqs[$];
  // Responses taken on the stream
  longint unsigned responses;
  // Invalidation ids by function in stream order, until completed
  int inval_order[int][$];
  string last_inval[int];
  // Recently translated pages by (function, IOVA page), for invalidations of pages in use
  longint unsigned recent[$];

  function new(virtual tb_if vif, tb_knobs knobs, tb_rng rng, iommu mmu);
    this.vif   = vif;
    this.knobs = knobs;
    this.rng   = rng;
    this.mmu   = mmu;
  endfunction

  function bit translation_valid(int func, longint unsigned pa_page);
    longint unsigned iova_page = mmu.to_iova(func, pa_page << 12) >> 12;
    if (mmu.moved.size() > 0 && !given_pa.exists(dma_guard::key(func, pa_page))) return 0;
    return given.exists(dma_guard::key(func, iova_page));
  endfunction

  // With a latency range the stream is kept in due order, so a quick answer or an invalidation
  // overtakes a slow answer. The head that is on the port already is never displaced.
  function void push(ats_in_t msg, int latency);
    ats_item_t item;
    item.msg = msg;
    item.due = cyc + latency;
    if (knobs.ats_latency_max > 0) begin
      int at = vif.ats_in_valid ? 1 : 0;
      while (at < out_q.size() && out_q[at].due <= item.due) at++;
      if (at > out_q.size()) at = out_q.size();
      out_q.insert(at, item);
      return;
    end
    if (item.due < last_due) item.due = last_due;
    last_due = item.due;
    out_q.push_back(item);
  endfunction

  function int answer_delay();
    if (knobs.ats_latency_max > 0)
      return int'(rng.range(knobs.ats_latency, knobs.ats_latency_max));
    return knobs.ats_latency + int'(rng.range(0, knobs.ats_latency / 4));
  endfunction

  static function bit covers(int range_log2, longint unsigned first, longint unsigned page);
    return range_log2 >= 52 || (page >> range_log2) == (first >> range_log2);
  endfunction

  // A miss must join the outstanding request for its page, unless an invalidation of that page
  // arrived after the request went out
  function void check_one_request(ats_req_t req);
    foreach (open_reqs[i])
    if (open_reqs[i].func == int'(req.func) && open_reqs[i].page == longint'(req.page) &&
        !open_reqs[i].covered)
      tb_fail($sformatf(
              "ATS request id %0d f%0d page 0x%0h (write %0b) while request id %0d for that page (write %0b, cycle %0d) is unanswered and no invalidation covered it since; expected the miss to join it. Last invalidation of f%0d: %s",
              req.id,
              req.func,
              req.page,
              req.write,
              open_reqs[i].id,
              open_reqs[i].write,
              open_reqs[i].cycle,
              req.func,
              last_inval.exists(int'(req.func)) ? last_inval[int'(req.func)] : "none"
              ));
  endfunction

  function void on_request(ats_req_t req);
    ats_in_t rsp = '0;
    longint unsigned iova = longint'(req.page) << 12;
    longint unsigned k = dma_guard::key(int'(req.func), longint'(req.page));
    requests++;
    if (!requests_by_func.exists(int'(req.func))) requests_by_func[int'(req.func)] = 0;
    requests_by_func[int'(req.func)]++;
    last_req_cycle[int'(req.func)] = longint'(cyc);
    if (!vif.fn_ats_en[req.func])
      tb_fail($sformatf("ATS request from f%0d with ATS disabled", req.func));
    if (trace)
      tb_info($sformatf("ATS request %0d f%0d page 0x%0h write %0b", req.id, req.func, req.page,
                        req.write));
    if (knobs.ats_check_one_request) check_one_request(req);
    begin
      ats_open_t open;
      open.func = int'(req.func);
      open.id = int'(req.id);
      open.page = longint'(req.page);
      open.write = req.write;
      open.cycle = longint'(cyc);
      open.covered = 0;
      open_reqs.push_back(open);
    end
    rsp.inval = 1'b0;
    rsp.id = req.id;
    rsp.func = req.func;
    rsp.page = PAGE_W'(mmu.to_pa(int'(req.func), iova) >> 12);
    rsp.range_log2 = 0;
    if (mmu.denied.exists(k)) begin
      rsp.status = ATS_DENIED;
    end else if (mmu.failing.exists(k)) begin
      rsp.status = ATS_FAIL;
    end else begin
      rsp.status   = ATS_OK;
      rsp.read_ok  = 1'b1;
      rsp.write_ok = !mmu.read_only.exists(k);
    end
    if (hold_of.exists(int'(req.func)) && !quick_page.exists(k)) begin
      ats_item_t item;
      item.msg = rsp;
      item.due = cyc + hold_of[int'(req.func)];
      held_q.push_back(item);
      return;
    end
    push(rsp, answer_delay());
  endfunction

  // Invalidation of 2^range_log2 pages from page; 52 or more means every page of the function
  task invalidate(int func, longint unsigned page, int range_log2, output int id);
    id = send_inval(func, page, range_log2);
    while (id < 0) begin
      @(posedge vif.clk);
      id = send_inval(func, page, range_log2);
    end
  endtask

  // Invalidation on a free id, or -1 when all are in use
  function int send_inval(int func, longint unsigned page, int range_log2);
    ats_in_t msg = '0;
    int id = -1;
    for (int i = 0; i < NUM_INV; i++) if (!inval_pending.exists(i) && id < 0) id = i;
    if (id < 0) return id;
    msg.inval = 1'b1;
    msg.id = MSHR_W'(id);
    msg.func = FUNC_W'(func);
    msg.page = PAGE_W'(page);
    msg.range_log2 = 6'(range_log2);
    inval_pending[id].func = func;
    inval_pending[id].page = page;
    inval_pending[id].range_log2 = range_log2;
    inval_pending[id].seq = 0;
    inval_pending[id].sent_cycle = -1;
    push(msg, 1);
    return id;
  endfunction

  // One invalidation of a recently translated page: single, a range of 2 to 256 pages or the
  // whole function
  function void random_inval();
    longint unsigned k = recent[rng.range(0, recent.size() - 1)];
    longint unsigned page = k & 64'h000f_ffff_ffff_ffff;
    int pick = int'(rng.range(0, 99));
    int range_log2 = 0;
    if (pick < knobs.ats_inval_range_pct) range_log2 = int'(rng.range(1, 8));
    else if (pick < knobs.ats_inval_range_pct + knobs.ats_inval_all_pct)
      range_log2 = int'(rng.range(52, 63));
    if (range_log2 < 52) page = (page >> range_log2) << range_log2;
    void'(send_inval(int'(k >> 52), page, range_log2));
  endfunction

  function void on_stream_accept(ats_in_t msg);
    stream_seq++;
    if (msg.inval) begin
      if (trace)
        tb_info($sformatf(
                "ATS invalidation %0d f%0d page 0x%0h range %0d sent",
                msg.id,
                msg.func,
                msg.page,
                msg.range_log2
                ));
      inval_pending[int'(msg.id)].seq = stream_seq;
      inval_pending[int'(msg.id)].sent_cycle = longint'(cyc);
      inval_order[int'(msg.func)].push_back(int'(msg.id));
      last_inval[int'(msg.func)] = $sformatf(
          "id %0d page 0x%0h range_log2 %0d at cycle %0d", msg.id, msg.page, msg.range_log2, cyc);
      foreach (open_reqs[i])
      if (open_reqs[i].func == int'(msg.func) &&
          covers(int'(msg.range_log2), longint'(msg.page), open_reqs[i].page))
        open_reqs[i].covered = 1;
      rm.ats_inval(int'(msg.func), longint'(msg.page), int'(msg.range_log2));
      cov.inval_start(int'(msg.id), int'(msg.func), longint'(msg.page), int'(msg.range_log2));
    end else begin
      if (trace) tb_info($sformatf("ATS response %0d f%0d taken", msg.id, msg.func));
      responses++;
      foreach (open_reqs[i])
      if (open_reqs[i].func == int'(msg.func) && open_reqs[i].id == int'(msg.id)) begin
        open_reqs.delete(i);
        break;
      end
    end
    if (!msg.inval && msg.status == ATS_OK) begin
      longint unsigned iova_page = mmu.to_iova(int'(msg.func), longint'(msg.page) << 12) >> 12;
      recent.push_back(dma_guard::key(int'(msg.func), iova_page));
      if (recent.size() > 256) void'(recent.pop_front());
      given[dma_guard::key(int'(msg.func), iova_page)] = stream_seq;
      given_pa[dma_guard::key(int'(msg.func), longint'(msg.page))] = stream_seq;
      rm.ats_map(int'(msg.func), iova_page, longint'(msg.page), msg.read_ok, msg.write_ok);
    end
  endfunction

  function void on_cpl(ats_cpl_t c);
    ats_inval_t inv;
    longint unsigned drop[$];
    if (trace) tb_info($sformatf("ATS completion %0d f%0d", c.id, c.func));
    if (!inval_pending.exists(int'(c.id)) || inval_pending[int'(c.id)].sent_cycle < 0) begin
      tb_fail($sformatf("ATS completion for invalidation %0d that is not outstanding", c.id));
      return;
    end
    inv = inval_pending[int'(c.id)];
    if (int'(c.func) != inv.func)
      tb_fail($sformatf(
              "ATS completion %0d names f%0d, invalidation was for f%0d", c.id, c.func, inv.func));
    if (knobs.ats_check_order && inval_order[inv.func][0] != int'(c.id))
      tb_fail($sformatf(
              "ats_cpl of f%0d id %0d (arrived cycle %0d) while its older invalidation id %0d (arrived cycle %0d) is still open; expected id %0d first",
              inv.func,
              c.id,
              inv.sent_cycle,
              inval_order[inv.func][0],
              inval_pending[inval_order[inv.func][0]].sent_cycle,
              inval_order[inv.func][0]
              ));
    foreach (inval_order[inv.func][i])
    if (inval_order[inv.func][i] == int'(c.id)) begin
      inval_order[inv.func].delete(i);
      break;
    end
    foreach (given[k]) begin
      int f = int'(k >> 52);
      longint unsigned page = k & 64'h000f_ffff_ffff_ffff;
      bit in_range = (inv.range_log2 >= 52) ||
          ((page >> inv.range_log2) == (inv.page >> inv.range_log2));
      if (f == inv.func && in_range && given[k] < inv.seq) drop.push_back(k);
    end
    foreach (drop[i]) begin
      given.delete(drop[i]);
    end
    inval_cycles.push_back(longint'(cyc) - inv.sent_cycle);
    model_cpl_q.push_back(inv);
    inval_pending.delete(int'(c.id));
    inval_done++;
    cov.inval_done(int'(c.id));
    moved_cpl_q.push_back(inv);
  endfunction

  // Translations to physical pages and forwarding of moved pages end with their invalidation
  function void drop_moved(ats_inval_t inv);
    longint unsigned drop[$];
    foreach (given_pa[k]) begin
      longint unsigned iova_page = mmu.to_iova(
          int'(k >> 52), (k & 64'h000f_ffff_ffff_ffff) << 12
      ) >> 12;
      bit in_range = (inv.range_log2 >= 52) ||
          ((iova_page >> inv.range_log2) == (inv.page >> inv.range_log2));
      if (int'(k >> 52) == inv.func && in_range && given_pa[k] < inv.seq) drop.push_back(k);
    end
    foreach (drop[i]) given_pa.delete(drop[i]);
    drop.delete();
    foreach (mmu.forward[p]) begin
      longint unsigned iova_page = mmu.to_iova(mmu.forward_func[p], p << 12) >> 12;
      bit in_range = (inv.range_log2 >= 52) ||
          ((iova_page >> inv.range_log2) == (inv.page >> inv.range_log2));
      if (mmu.forward_func[p] == inv.func && in_range) drop.push_back(p);
    end
    foreach (drop[i]) begin
      mmu.forward.delete(drop[i]);
      mmu.forward_func.delete(drop[i]);
    end
  endfunction

  function void reset_state();
    out_q.delete();
    held_q.delete();
    quick_page.delete();
    given.delete();
    inval_pending.delete();
    open_reqs.delete();
    inval_order.delete();
    recent.delete();
    last_due = 0;
  endfunction

  task run();
    fork
      forever begin
        bit req_take;
        bit in_take;
        bit in_held;
        bit cpl_take;
        @(posedge vif.clk);
        req_take = vif.rst_n && vif.ats_req_valid && vif.ats_req_ready;
        in_take  = vif.rst_n && vif.ats_in_valid && vif.ats_in_ready;
        in_held  = vif.ats_in_valid && !vif.ats_in_ready;
        cpl_take = vif.rst_n && vif.ats_cpl_valid && vif.ats_cpl_ready;
        // A translation request starts when its valid rises
        if (vif.rst_n && vif.ats_req_valid && !req_waiting && pcie != null &&
            pcie.bme_late(int'(vif.ats_req.func)))
          tb_fail($sformatf("ATS request from f%0d more than 8 cycles after fn_bme fell",
                            vif.ats_req.func));
        req_waiting = vif.rst_n && vif.ats_req_valid && !vif.ats_req_ready;
        if (req_take) on_request(vif.ats_req);
        if (in_take) begin
          on_stream_accept(out_q[0].msg);
          void'(out_q.pop_front());
        end
        if (trace && vif.ats_cpl_valid)
          tb_info($sformatf("ats_cpl valid ready %b id %0d", vif.ats_cpl_ready, vif.ats_cpl.id));
        if (cpl_take) on_cpl(vif.ats_cpl);
        while (held_q.size() > 0 && held_q[0].due <= cyc) begin
          ats_item_t item = held_q.pop_front();
          push(item.msg, 1);
        end
        if (knobs.ats_inval_period > 0 && vif.rst_n && recent.size() > 0 &&
            inval_pending.size() < knobs.ats_inval_limit &&
            rng.range(1, knobs.ats_inval_period) == 1)
          random_inval();
        @(negedge vif.clk);
        // The model hears of a completed invalidation after that cycle's TX TLPs
        while (model_cpl_q.size() > 0) begin
          ats_inval_t inv = model_cpl_q.pop_front();
          rm.ats_inval_done(inv.func, inv.page, inv.range_log2);
        end
        while (moved_cpl_q.size() > 0) drop_moved(moved_cpl_q.pop_front());
        vif.ats_req_ready = vif.rst_n &&
            !(knobs.ats_req_stall_pct > 0 && rng.chance(knobs.ats_req_stall_pct));
        vif.ats_cpl_ready = vif.rst_n &&
            !(knobs.ats_cpl_stall_pct > 0 && rng.chance(knobs.ats_cpl_stall_pct));
        if (!vif.rst_n) begin
          vif.ats_in_valid = 1'b0;
        end else if (!in_held) begin
          if (out_q.size() > 0 && out_q[0].due <= cyc) begin
            vif.ats_in_valid = 1'b1;
            vif.ats_in = out_q[0].msg;
          end else begin
            vif.ats_in_valid = 1'b0;
          end
        end
      end
    join_none
  endtask
endclass
