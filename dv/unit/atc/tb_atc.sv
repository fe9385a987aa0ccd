// Unit testbench for the address translation cache
module tb_atc;
  import bnv_pkg::*;

  localparam int unsigned NUM_FUNC = 4;
  localparam int unsigned NUM_CLIENT = 4;
  localparam int unsigned NUM_ID = 64;
  localparam int unsigned NUM_PORT = 5;

  logic clk;
  logic rst_n;

  logic [NUM_CLIENT-1:0] req_valid;
  logic [NUM_CLIENT-1:0] req_ready;
  atc_req_t [NUM_CLIENT-1:0] req;
  logic [NUM_CLIENT-1:0] rsp_valid;
  atc_rsp_t [NUM_CLIENT-1:0] rsp;
  logic [NUM_PORT-1:0] rel_valid;
  epoch_rel_t [NUM_PORT-1:0] rel;
  logic ats_req_valid;
  logic ats_req_ready;
  ats_req_t ats_req;
  logic ats_in_valid;
  logic ats_in_ready;
  ats_in_t ats_in;
  logic ats_cpl_valid;
  logic ats_cpl_ready;
  ats_cpl_t ats_cpl;
  logic life_atc_flush_valid;
  logic [FUNC_W-1:0] life_atc_flush_func;
  logic [NUM_FUNC-1:0] atc_fn_busy;
  logic [NUM_FUNC-1:0] fn_ats_en;
  logic [NUM_FUNC-1:0] fn_bme;
  fn_state_e [NUM_FUNC-1:0] life_fn_state;
  logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen;
  fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg;

  bnv_atc #(
      .NUM_FUNC(NUM_FUNC)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fetch_atc_req_valid(req_valid[0]),
      .fetch_atc_req_ready(req_ready[0]),
      .fetch_atc_req(req[0]),
      .atc_fetch_rsp_valid(rsp_valid[0]),
      .atc_fetch_rsp(rsp[0]),
      .prp_atc_req_valid(req_valid[1]),
      .prp_atc_req_ready(req_ready[1]),
      .prp_atc_req(req[1]),
      .atc_prp_rsp_valid(rsp_valid[1]),
      .atc_prp_rsp(rsp[1]),
      .dma_atc_req_valid(req_valid[2]),
      .dma_atc_req_ready(req_ready[2]),
      .dma_atc_req(req[2]),
      .atc_dma_rsp_valid(rsp_valid[2]),
      .atc_dma_rsp(rsp[2]),
      .cpl_atc_req_valid(req_valid[3]),
      .cpl_atc_req_ready(req_ready[3]),
      .cpl_atc_req(req[3]),
      .atc_cpl_rsp_valid(rsp_valid[3]),
      .atc_cpl_rsp(rsp[3]),
      .fetch_atc_rel_valid(rel_valid[0]),
      .fetch_atc_rel(rel[0]),
      .prp_atc_rel_valid(rel_valid[1]),
      .prp_atc_rel(rel[1]),
      .dma_atc_rel_valid(rel_valid[2]),
      .dma_atc_rel(rel[2]),
      .tx_atc_rel_valid(rel_valid[3]),
      .tx_atc_rel(rel[3]),
      .cpl_atc_rel_valid(rel_valid[4]),
      .cpl_atc_rel(rel[4]),
      .ats_req_valid(ats_req_valid),
      .ats_req_ready(ats_req_ready),
      .ats_req(ats_req),
      .ats_in_valid(ats_in_valid),
      .ats_in_ready(ats_in_ready),
      .ats_in(ats_in),
      .ats_cpl_valid(ats_cpl_valid),
      .ats_cpl_ready(ats_cpl_ready),
      .ats_cpl(ats_cpl),
      .life_atc_flush_valid(life_atc_flush_valid),
      .life_atc_flush_func(life_atc_flush_func),
      .atc_fn_busy(atc_fn_busy),
      .fn_ats_en(fn_ats_en),
      .fn_bme(fn_bme),
      .life_fn_state(life_fn_state),
      .life_fn_gen(life_fn_gen),
      .fw_fn_cfg(fw_fn_cfg)
  );

  string test_name;
  int unsigned seed;
  string seed_text;
  longint unsigned cycle;
  longint unsigned watchdog_limit;
  int ats_delay_max;
  int ats_delay_min;
  int ats_ready_pct;
  int cpl_ready_pct;
  int hold_max;
  int latency_limit;

  // Named seeds hash to a number, a number is taken as is
  function automatic int unsigned seed_from_text(input string text);
    int unsigned hash;
    if ((text.len() != 0) && (text[0] >= "0") && (text[0] <= "9")) return text.atoi();
    hash = 5381;
    for (int i = 0; i < text.len(); i++) hash = hash * 33 + int'(text[i]);
    return hash;
  endfunction

  task automatic fail(input string why);
    $display("TEST FAILED: %s: %s", test_name, why);
    $fatal(1);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) fail("watchdog expired");
  end

  // Host IOMMU model. A translated page carries the versions of its mapping in its upper bits.
  int fver[NUM_FUNC];
  int fver_floor[NUM_FUNC];
  int pver[longint unsigned];
  int pver_floor[longint unsigned];

  function automatic longint unsigned pkey(int f, longint unsigned page);
    return (longint'(f) << 40) | page;
  endfunction

  function automatic int pver_of(int f, longint unsigned page);
    return pver.exists(pkey(f, page)) ? pver[pkey(f, page)] : 0;
  endfunction

  function automatic int pfloor_of(int f, longint unsigned page);
    return pver_floor.exists(pkey(f, page)) ? pver_floor[pkey(f, page)] : 0;
  endfunction

  function automatic logic [PAGE_W-1:0] xlate(int f, longint unsigned page);
    return {8'(fver[f]), 8'(pver_of(f, page)), 36'(page)};
  endfunction

  // Page permissions: pages that are multiples of 13 fail, multiples of 7 are read-only
  function automatic bit page_fails(longint unsigned page);
    return (page % 13) == 5;
  endfunction
  function automatic bit page_read_only(longint unsigned page);
    return (page % 7) == 3;
  endfunction

  // Ordered ATS stream
  typedef struct {
    ats_in_t item;
    longint unsigned due;
  } stream_t;
  stream_t stream_q[$];
  longint unsigned stream_last_due;
  int ats_requests[NUM_FUNC];
  int ats_open[NUM_FUNC];
  int ats_open_max[NUM_FUNC];
  bit [NUM_MSHR-1:0] ats_id_busy;
  int ats_id_func[NUM_MSHR];

  typedef struct {
    int func;
    int range_log2;
    longint unsigned page;
    int new_ver;
    bit open;
  } inval_t;
  inval_t inval_tab[NUM_INV];
  int block_ver[NUM_INV][$];
  int inval_order[NUM_FUNC][$];
  int inval_sent;
  int inval_done;

  // Responses held back by a test, so that an invalidation can overtake them
  typedef struct {
    ats_in_t item;
    longint unsigned page;
  } gated_t;
  bit rsp_gate;
  gated_t gated_q[$];

  // A page may be requested again while its request is outstanding only once an invalidation
  // of the page or a flush of the function has closed the first request's MSHR. A flush can
  // close an MSHR up to latency_limit cycles before its request goes out. An invalidation
  // closes only MSHRs whose request went out no later than the cycle it arrived, because a
  // request sent after it is answered with the new mapping.
  typedef struct {
    int func;
    longint unsigned page;
    int range_log2;
    longint unsigned last;
    int inval_id;
    bit inval;
    longint unsigned arrived;
  } closure_t;
  closure_t closures[$];
  longint unsigned ats_id_page[NUM_MSHR];
  longint unsigned ats_id_sent[NUM_MSHR];

  function automatic bit closure_covers(closure_t e, int f, longint unsigned page);
    if (e.func != f) return 0;
    if (e.range_log2 >= 52) return 1;
    return (page >> e.range_log2) == (e.page >> e.range_log2);
  endfunction

  function automatic bit request_closed(int m);
    foreach (closures[k]) begin
      if (!closure_covers(closures[k], ats_id_func[m], ats_id_page[m])) continue;
      if (closures[k].inval ? (ats_id_sent[m] <= closures[k].arrived) :
          (closures[k].last + latency_limit >= ats_id_sent[m]))
        return 1;
    end
    return 0;
  endfunction

  function automatic void stream_push(ats_in_t item);
    longint unsigned due;
    due = cycle + 1 + ats_delay_min + ($urandom % (ats_delay_max + 1));
    if (due < stream_last_due) due = stream_last_due;
    stream_last_due = due;
    stream_q.push_back('{item: item, due: due});
  endfunction

  always @(negedge clk) begin
    ats_req_ready <= rst_n && (($urandom % 100) < ats_ready_pct);
    ats_cpl_ready <= ($urandom % 100) < cpl_ready_pct;
  end

  // No translation request of a function starts more than 8 cycles after its bus mastering
  // went off or its reset started
  int blocked_cycles[NUM_FUNC];
  bit ats_req_held;
  always @(posedge clk) begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (!fn_bme[f] || life_fn_state[f] == FN_RESET) blocked_cycles[f]++;
      else blocked_cycles[f] = 0;
    end
    if (rst_n && ats_req_valid && !ats_req_held && blocked_cycles[ats_req.func] > 8)
      fail($sformatf("translation request of function %0d started %0d cycles after it was blocked",
                     ats_req.func, blocked_cycles[ats_req.func]));
    ats_req_held <= rst_n && ats_req_valid && !ats_req_ready;
  end

  always @(posedge clk) begin
    if (rst_n && ats_req_valid && ats_req_ready) begin
      ats_in_t r;
      if (ats_id_busy[ats_req.id]) fail("ATS request id reused while outstanding");
      for (int m = 0; m < NUM_MSHR; m++) begin
        if (ats_id_busy[m] && (ats_id_func[m] == int'(ats_req.func)) &&
            (ats_id_page[m] == longint'(ats_req.page)) && !request_closed(m))
          fail($sformatf("second translation request for function %0d page %0h", ats_req.func,
                         ats_req.page));
      end
      ats_id_busy[ats_req.id] = 1'b1;
      ats_id_func[ats_req.id] = int'(ats_req.func);
      ats_id_page[ats_req.id] = longint'(ats_req.page);
      ats_id_sent[ats_req.id] = cycle;
      ats_requests[ats_req.func]++;
      ats_open[ats_req.func]++;
      if (ats_open[ats_req.func] > ats_open_max[ats_req.func])
        ats_open_max[ats_req.func] = ats_open[ats_req.func];
      r = '0;
      r.inval = 1'b0;
      r.id = ats_req.id;
      r.func = ats_req.func;
      r.page = xlate(ats_req.func, ats_req.page);
      if (page_fails(ats_req.page)) begin
        r.status = ATS_FAIL;
      end else begin
        r.status   = ATS_OK;
        r.read_ok  = 1'b1;
        r.write_ok = !page_read_only(ats_req.page);
      end
      if (rsp_gate) gated_q.push_back('{item: r, page: ats_req.page});
      else stream_push(r);
    end
  end

  // A held response goes out with the mapping of the time it is sent
  task automatic release_gated();
    while (gated_q.size() > 0) begin
      gated_t g;
      g = gated_q.pop_front();
      g.item.page = xlate(int'(g.item.func), g.page);
      stream_push(g.item);
    end
    rsp_gate = 1'b0;
  endtask

  // Closures from flushes and ATS disables, and old ones dropped
  logic [NUM_FUNC-1:0] ats_en_seen;
  always @(posedge clk) begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      if ((life_atc_flush_valid && (int'(life_atc_flush_func) == f)) ||
          (ats_en_seen[f] && !fn_ats_en[f]))
        closures.push_back('{func: f, page: 0, range_log2: 52, last: cycle, inval_id: -1,
                             inval: 0, arrived: 0});
    end
    ats_en_seen = fn_ats_en;
    for (int k = 0; k < closures.size(); k++) begin
      if ((closures[k].inval_id < 0) && (closures[k].last + 20000 < cycle)) begin
        closures.delete(k);
        k--;
      end
    end
  end

  always @(negedge clk) begin
    ats_in_valid = 1'b0;
    ats_in = '0;
    if (rst_n && stream_q.size() > 0 && stream_q[0].due <= cycle) begin
      ats_in_valid = 1'b1;
      ats_in = stream_q[0].item;
    end
  end

  always @(posedge clk) begin
    if (rst_n && ats_in_valid) begin
      if (!ats_in_ready) fail("ATS stream stalled");
      if (!ats_in.inval) begin
        ats_id_busy[ats_in.id] = 1'b0;
        ats_open[ats_id_func[ats_in.id]]--;
      end else begin
        closures.push_back('{func: int'(ats_in.func), page: ats_in.page,
                           range_log2: int'(ats_in.range_log2), last: cycle,
                           inval_id: int'(ats_in.id), inval: 1, arrived: cycle});
      end
      void'(stream_q.pop_front());
    end
  end

  // A range below 52 pages bumps the version of each page of its aligned block
  task automatic send_inval_log2(input int f, input int range_log2, input longint unsigned page);
    ats_in_t r;
    int id;
    longint unsigned base;
    id = -1;
    for (int i = 0; i < NUM_INV; i++) if (id < 0 && !inval_tab[i].open) id = i;
    if (id < 0) fail("test ran out of invalidation tags");
    block_ver[id].delete();
    if (range_log2 >= 52) begin
      fver[f]++;
      inval_tab[id] = '{func: f, range_log2: range_log2, page: page, new_ver: fver[f], open: 1};
    end else begin
      base = (page >> range_log2) << range_log2;
      for (longint unsigned p = base; p < base + (64'd1 << range_log2); p++) begin
        pver[pkey(f, p)] = pver_of(f, p) + 1;
        block_ver[id].push_back(pver_of(f, p));
      end
      inval_tab[id] = '{func: f, range_log2: range_log2, page: base, new_ver: 0, open: 1};
    end
    r = '0;
    r.inval = 1'b1;
    r.id = MSHR_W'(id);
    r.func = FUNC_W'(f);
    r.page = PAGE_W'(page);
    r.range_log2 = 6'(range_log2);
    stream_push(r);
    inval_order[f].push_back(id);
    inval_sent++;
  endtask

  task automatic send_inval(input int f, input bit range, input longint unsigned page);
    send_inval_log2(f, range ? 52 : 0, page);
  endtask

  // Translations in use by the clients
  typedef struct {
    int func;
    int client;
    longint unsigned page;
    logic [PAGE_W-1:0] xpage;
    bit at;
    int epoch;
    longint unsigned due;
    bit held;
  } use_t;
  use_t in_use[$];
  int epoch_model[NUM_FUNC][4];

  function automatic bit use_is_stale(use_t u);
    if (!u.at) return 0;
    if (int'(u.xpage[51:44]) < fver_floor[u.func]) return 1;
    if (int'(u.xpage[43:36]) < pfloor_of(u.func, u.page)) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && ats_cpl_valid && ats_cpl_ready) begin
      inval_t iv;
      iv = inval_tab[ats_cpl.id];
      if (!iv.open || iv.func != int'(ats_cpl.func)) fail("completion for no open invalidation");
      if (inval_order[iv.func][0] != int'(ats_cpl.id))
        fail($sformatf("invalidation %0d of function %0d completed before the older %0d",
                       ats_cpl.id, iv.func, inval_order[iv.func][0]));
      void'(inval_order[iv.func].pop_front());
      foreach (closures[k]) begin
        if (closures[k].inval_id == int'(ats_cpl.id)) begin
          closures[k].inval_id = -1;
          closures[k].last = cycle;
        end
      end
      if (iv.range_log2 >= 52) begin
        fver_floor[iv.func] = iv.new_ver;
      end else begin
        foreach (block_ver[ats_cpl.id][k]) begin
          if (pfloor_of(iv.func, iv.page + k) < block_ver[ats_cpl.id][k])
            pver_floor[pkey(iv.func, iv.page + k)] = block_ver[ats_cpl.id][k];
        end
      end
      inval_tab[ats_cpl.id].open = 0;
      inval_done++;
      foreach (in_use[i]) begin
        if (in_use[i].func == iv.func && use_is_stale(in_use[i]))
          fail($sformatf(
               "invalidation of function %0d completed while page %0h was in use",
               iv.func,
               in_use[i].page
               ));
      end
    end
  end

  // Client requests
  typedef struct {
    int func;
    longint unsigned page;
    bit write;
    longint unsigned issued;
    longint unsigned offered;
    bit busy;
    bit hold;
  } out_t;
  out_t outstanding[NUM_CLIENT][NUM_ID];
  atc_req_t pend_q[NUM_CLIENT][$];
  bit pend_hold[NUM_CLIENT][$];
  int responses;
  int requests;
  int worst_wait;
  int fails_seen;
  bit [NUM_FUNC-1:0] blocked_ok;
  int blocked_fails;

  task automatic request(input int c, input int f, input longint unsigned page, input bit write,
                         input bit hold);
    atc_req_t r;
    int id;
    int n;
    id = -1;
    n  = 0;
    while (id < 0) begin
      for (int i = 0; i < NUM_ID; i++) begin
        bit queued;
        queued = 0;
        foreach (pend_q[c][k]) if (pend_q[c][k].id == ATC_REQ_ID_W'(i)) queued = 1;
        if (id < 0 && !outstanding[c][i].busy && !queued) id = i;
      end
      if (id < 0) begin
        @(negedge clk);
        if (++n > 5000) fail("client ids never came back");
      end
    end
    r = '{
        func: FUNC_W'(f),
        gen: life_fn_gen[f],
        page: PAGE_W'(page),
        write: write,
        id: ATC_REQ_ID_W'(id)
    };
    pend_q[c].push_back(r);
    pend_hold[c].push_back(hold);
    requests++;
  endtask

  bit [NUM_CLIENT-1:0] req_taken;
  bit manual_drive;
  int req_skip_pct;
  longint unsigned offered_at[NUM_CLIENT];

  // Latency of one function's responses on one client, counted from the cycle the request was
  // first offered, split at the first response to another function
  int iso_func;
  int iso_client;
  int iso_other;
  bit iso_on;
  longint unsigned iso_other_first;
  int iso_early_min;
  int iso_early_max;
  int iso_early_n;
  int iso_late_max;
  int iso_late_n;

  for (genvar c = 0; c < NUM_CLIENT; c++) begin : g_client
    always @(negedge clk) begin
      if (!manual_drive && (!req_valid[c] || req_taken[c])) begin
        req_taken[c] = 1'b0;
        if (pend_q[c].size() > 0 && rst_n && (($urandom % 100) >= req_skip_pct)) begin
          req_valid[c] = 1'b1;
          req[c] = pend_q[c][0];
          offered_at[c] = cycle;
        end else begin
          req_valid[c] = 1'b0;
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n && req_valid[c] && req_ready[c]) begin
        atc_req_t r;
        req_taken[c] = 1'b1;
        r = manual_drive ? req[c] : pend_q[c].pop_front();
        outstanding[c][r.id] = '{
            func: r.func,
            page: r.page,
            write: r.write,
            issued: cycle,
            offered: manual_drive ? cycle : offered_at[c],
            busy: 1,
            hold: manual_drive ? 1'b0 : pend_hold[c].pop_front()
        };
      end
      if (rst_n && rsp_valid[c]) begin
        out_t o;
        use_t u;
        bit   exp_ok;
        o = outstanding[c][rsp[c].id];
        if (!o.busy) fail($sformatf("response to client %0d for idle id %0d", c, rsp[c].id));
        outstanding[c][rsp[c].id].busy = 0;
        responses++;
        if (iso_on && (o.func == iso_other) && (iso_other_first == 0)) iso_other_first = cycle;
        if (iso_on && (o.func == iso_func) && (c == iso_client)) begin
          int lat;
          lat = int'(cycle - o.offered);
          if (iso_other_first == 0 || o.offered < iso_other_first) begin
            iso_early_n++;
            if (lat < iso_early_min) iso_early_min = lat;
            if (lat > iso_early_max) iso_early_max = lat;
          end else begin
            iso_late_n++;
            if (lat > iso_late_max) iso_late_max = lat;
          end
        end
        if (int'(cycle - o.issued) > worst_wait) worst_wait = int'(cycle - o.issued);
        if (cycle - o.issued > latency_limit)
          fail($sformatf("client %0d function %0d waited %0d cycles", c, o.func, cycle - o.issued));
        if (!fn_ats_en[o.func]) begin
          if (rsp[c].at || !rsp[c].ok || rsp[c].page != PAGE_W'(o.page))
            fail("pass-through response");
        end else begin
          exp_ok = !page_fails(o.page) && !(o.write && page_read_only(o.page));
          // A blocked function's misses may fail whatever the page
          if (blocked_ok[o.func] && exp_ok && !rsp[c].ok) blocked_fails++;
          else if (rsp[c].ok != exp_ok)
            fail($sformatf(
                 "page %0h write %0d ok %0d, expected %0d", o.page, o.write, rsp[c].ok, exp_ok));
          if (exp_ok && rsp[c].ok && (!rsp[c].at || rsp[c].page[35:0] != 36'(o.page)))
            fail($sformatf("page %0h translated to %0h", o.page, rsp[c].page));
        end
        if (!rsp[c].ok) fails_seen++;
        if (rsp[c].ok) begin
          u = '{
              func: o.func,
              client: c,
              page: o.page,
              xpage: rsp[c].page,
              at: rsp[c].at,
              epoch: rsp[c].epoch,
              due: cycle + 1 + ($urandom % (hold_max + 1)),
              held: o.hold
          };
          if (use_is_stale(u))
            fail($sformatf(
                 "function %0d page %0h got a translation invalidated before", o.func, o.page));
          epoch_model[o.func][rsp[c].epoch]++;
          in_use.push_back(u);
        end
      end
    end
  end

  // Writes of the DMA and completion clients release through transmit
  function automatic int release_port(int c);
    if (c == 0 || c == 1) return c;
    if ($urandom % 2) return 3;
    return (c == 2) ? 2 : 4;
  endfunction

  // Releases, at most one per port and cycle. A function in fn_hold keeps every translation.
  bit release_held;
  bit [NUM_FUNC-1:0] fn_hold;
  always @(negedge clk) begin
    bit [NUM_PORT-1:0] port_used;
    rel_valid = '0;
    rel = '0;
    port_used = '0;
    if (rst_n) begin
      for (int i = 0; i < in_use.size(); i++) begin
        if ((in_use[i].due <= cycle) && (!in_use[i].held || release_held) &&
            !fn_hold[in_use[i].func]) begin
          int p;
          p = release_port(in_use[i].client);
          if (!port_used[p]) begin
            port_used[p] = 1'b1;
            rel_valid[p] = 1'b1;
            rel[p].func  = FUNC_W'(in_use[i].func);
            rel[p].epoch = EPOCH_W'(in_use[i].epoch);
            epoch_model[in_use[i].func][in_use[i].epoch]--;
            in_use.delete(i);
            i--;
          end
        end
      end
    end
  end

  task automatic reset_dut();
    rst_n = 1'b0;
    req_valid = '0;
    req = '0;
    rel_valid = '0;
    rel = '0;
    life_atc_flush_valid = 1'b0;
    life_atc_flush_func = '0;
    life_fn_gen = '0;
    fn_ats_en = '1;
    fn_bme = '1;
    for (int f = 0; f < NUM_FUNC; f++) begin
      life_fn_state[f] = FN_RUN;
      fw_fn_cfg[f] = '0;
      fw_fn_cfg[f].cache_set_base = 7'(2 * f);
      fw_fn_cfg[f].cache_set_log2 = 3'd1;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_responses(input int limit);
    int n;
    n = 0;
    while (responses != requests) begin
      @(negedge clk);
      if (++n > limit) fail($sformatf("%0d of %0d requests answered", responses, requests));
    end
  endtask

  task automatic wait_quiet(input int limit);
    int n;
    wait_responses(limit);
    n = 0;
    while (in_use.size() != 0 || inval_done != inval_sent || stream_q.size() != 0) begin
      @(negedge clk);
      if (++n > limit) fail("translations or invalidations left open");
    end
    repeat (10) @(negedge clk);
  endtask

  // Tests
  task automatic test_hit();
    request(0, 1, 'h100, 0, 0);
    wait_responses(500);
    for (int i = 0; i < 20; i++) request(i % 4, 1, 'h100, i % 2, 0);
    wait_responses(500);
    if (ats_requests[1] != 1) fail($sformatf("%0d ATS requests for one page", ats_requests[1]));
  endtask

  task automatic test_merge();
    ats_delay_max = 60;
    for (int i = 0; i < 24; i++) request(i % 4, 2, 'h222, 0, 0);
    for (int i = 0; i < 8; i++) request(i % 4, 2, 'h223 + 2 * i, i % 2, 0);
    wait_responses(2000);
    if (ats_requests[2] != 9) fail($sformatf("%0d ATS requests, expected 9", ats_requests[2]));
  endtask

  task automatic test_quota();
    request(0, 0, 'h40, 0, 0);
    request(0, 0, 'h41, 0, 0);
    wait_responses(500);
    for (int p = 0; p < 200; p++) request(p % 4, 1, 'h1000 + p, 0, 0);
    wait_responses(20000);
    request(1, 0, 'h40, 0, 0);
    request(2, 0, 'h41, 1, 0);
    wait_responses(500);
    if (ats_requests[0] != 2) fail("another function's fills evicted function 0");
    if (ats_requests[1] != 200) fail("function 1 request count");
  endtask

  task automatic test_fail();
    request(0, 3, 'h5, 0, 0);
    request(1, 3, 'h3, 1, 0);
    request(2, 3, 'h3, 0, 0);
    request(3, 3, 'h12, 1, 0);
    wait_responses(500);
    request(0, 3, 'h3, 1, 0);
    request(1, 3, 'h3, 0, 0);
    request(2, 3, 'h5, 0, 0);
    wait_responses(500);
    if (fails_seen < 4) fail("failures not reported");
  endtask

  task automatic test_pass();
    fn_ats_en = 4'b1101;
    for (int i = 0; i < 50; i++) request(i % 4, 1, 64'h12345 + i, i % 2, 0);
    request(0, 0, 'h77, 0, 0);
    wait_responses(2000);
    if (ats_requests[1] != 0) fail("pass-through function sent ATS requests");
  endtask

  task automatic test_epoch();
    int n;
    hold_max = 30;
    for (int i = 0; i < 40; i++) request(i % 4, i % 2, 'h300 + (i % 5), i % 2, i == 7 || i == 8);
    wait_responses(2000);
    repeat (40) @(negedge clk);
    if (atc_fn_busy != 4'b0011) fail("busy not set exactly while translations are in use");
    release_held = 1'b1;
    n = 0;
    while (in_use.size() != 0) begin
      @(negedge clk);
      if (++n > 1000) fail("releases stuck");
    end
    repeat (3) @(negedge clk);
    if (atc_fn_busy != '0) fail("busy left set after every release");
  endtask

  task automatic test_inval_drain();
    int n;
    hold_max = 0;
    request(2, 1, 'h500, 1, 1);
    request(0, 1, 'h501, 0, 0);
    wait_responses(500);
    send_inval(1, 0, 'h500);
    n = 0;
    repeat (300) begin
      @(negedge clk);
      if (inval_done != 0) fail("invalidation completed while its page was in use");
    end
    // New users see the new mapping; their use does not hold the invalidation
    request(3, 1, 'h500, 1, 0);
    wait_responses(500);
    if (ats_requests[1] != 3) fail("invalidated page was not fetched again");
    release_held = 1'b1;
    while (inval_done == 0) begin
      @(negedge clk);
      if (++n > 500) fail("invalidation not completed after the release");
    end
  endtask

  task automatic test_inval_b2b();
    hold_max = 200;
    latency_limit = 300;
    ats_delay_max = 20;
    for (int i = 0; i < 30; i++) request(i % 4, 0, 'h600 + (i % 6), 0, 0);
    repeat (40) @(negedge clk);
    for (int k = 0; k < 12; k++) begin
      send_inval(0, k % 3 == 2, 'h600 + (k % 6));
      request(k % 4, 0, 'h600 + (k % 6), 0, 0);
      for (int j = 0; j < 4; j++) request((k + j) % 4, 2, 'h700 + ($urandom % 12), j % 2, 0);
      @(negedge clk);
    end
    for (int i = 0; i < 400; i++) begin
      request(i % 4, 2, 'h700 + ($urandom % 12), 0, 0);
      if (i % 2 == 0) @(negedge clk);
    end
    wait_quiet(20000);
  endtask

  // Function 1 has 8 misses waiting for the ATS port and 12 parked behind its MSHR cap when its
  // bus mastering goes off (first round) or its reset starts (second round). Nothing of it may
  // start on the port later than 8 cycles after that, every one of its misses is answered, and
  // function 2 keeps translating. Afterwards function 1 translates again.
  task automatic test_blocked();
    for (int round = 0; round < 2; round++) begin
      int sent_before;
      int fails_before;
      int good;
      ats_ready_pct = 0;
      repeat (5) @(negedge clk);
      good = 0;
      for (int i = 0; i < 20; i++) begin
        longint unsigned page;
        page = 'ha00 + 'h40 * round + i;
        request(i % 4, 1, page, i % 2, 0);
        if (!page_fails(page) && !((i % 2 == 1) && page_read_only(page))) good++;
      end
      repeat (100) @(negedge clk);
      if (ats_requests[1] != 0 && round == 0) fail("request taken while the port was stalled");
      blocked_ok[1] = 1'b1;
      fails_before = blocked_fails;
      if (round == 0) fn_bme[1] = 1'b0;
      else life_fn_state[1] = FN_RESET;
      sent_before = ats_requests[1];
      repeat (20) @(negedge clk);
      ats_ready_pct = 100;
      for (int i = 0; i < 40; i++) request(i % 4, 2, 'hb00 + (i % 10), i % 2, 0);
      wait_responses(5000);
      $display("atc: round %0d, %0d requests of the blocked function sent after the cut, %0d of its misses failed",
               round, ats_requests[1] - sent_before, blocked_fails - fails_before);
      // Only the request already offered on the port may still go
      if (ats_requests[1] - sent_before > 1) fail("misses of a blocked function were sent");
      // The pages differ, so only the request already on the port can answer a miss with success
      if (blocked_fails - fails_before < good - 1)
        fail($sformatf("%0d of %0d good misses of a blocked function failed",
                       blocked_fails - fails_before, good));
      fn_bme[1] = 1'b1;
      life_fn_state[1] = FN_RUN;
      repeat (3) @(negedge clk);
      blocked_ok[1] = 1'b0;
      sent_before = ats_requests[1];
      for (int i = 0; i < 20; i++) request(i % 4, 1, 'hc00 + 'h40 * round + i, i % 2, 0);
      wait_responses(5000);
      if (ats_requests[1] - sent_before != 20) fail("function 1 did not translate again");
    end
  endtask

  // A lookup that reads a set in the cycle a fill writes it must see the fill, not the old
  // contents of a way that an invalidation had cleared
  task automatic test_fill_race();
    ats_delay_max = 0;
    ats_ready_pct = 100;
    hold_max = 0;
    for (int it = 0; it < 64; it++) begin
      longint unsigned page_p;
      longint unsigned page_q;
      page_p = 'h900 + 4 * it;
      page_q = page_p + 1;
      @(negedge clk);
      fw_fn_cfg[3].cache_set_base = 7'(16 + it);
      fw_fn_cfg[3].cache_set_log2 = 3'd0;
      request(0, 3, page_p, 0, 0);
      wait_quiet(500);
      send_inval(3, 0, page_p);
      wait_quiet(500);
      request(1, 3, page_q, 0, 0);
      repeat (it % 8) @(negedge clk);
      request(2, 3, page_p, 0, 0);
      request(3, 3, page_p, 0, 0);
      wait_quiet(500);
    end
  endtask

  // Hits from one client at one lookup per cycle
  task automatic test_throughput();
    longint unsigned start;
    request(0, 1, 'h140, 0, 0);
    request(0, 1, 'h141, 0, 0);
    wait_responses(500);
    req_skip_pct = 0;
    hold_max = 0;
    for (int i = 0; i < 60; i++) request(0, 1, 'h140 + (i % 2), 0, 0);
    start = cycle;
    wait_responses(500);
    if (cycle - start > 70) fail($sformatf("60 hits took %0d cycles", cycle - start));
  endtask

  task automatic test_flush();
    request(0, 2, 'h800, 0, 0);
    wait_responses(500);
    @(negedge clk);
    life_atc_flush_valid = 1'b1;
    life_atc_flush_func  = 2;
    @(negedge clk);
    life_atc_flush_valid = 1'b0;
    request(0, 2, 'h800, 0, 0);
    request(1, 3, 'h800, 0, 0);
    wait_responses(500);
    if (ats_requests[2] != 2) fail("flushed function hit its old entry");
    // Clearing ATS enable drops the function's cached translations too
    request(2, 1, 'h810, 0, 0);
    wait_responses(500);
    @(negedge clk);
    fn_ats_en[1] = 1'b0;
    request(3, 1, 'h810, 0, 0);
    wait_responses(500);
    @(negedge clk);
    fn_ats_en[1] = 1'b1;
    request(0, 1, 'h810, 0, 0);
    wait_responses(500);
    if (ats_requests[1] != 2) fail("translation cached before ATS was disabled was used");
  endtask

  // Function 0 misses on more pages than the MSHRs hold while function 1 hits on the completion
  // client. Until function 0's first translation returns, every hit of function 1 must take the
  // idle latency; afterwards function 0's deliveries and replays may cost it one cycle now and
  // then. Function 0 never has more than its share of 8 translation requests outstanding.
  task automatic test_isolate();
    int base;
    req_skip_pct = 0;
    hold_max = 0;
    latency_limit = 5000;
    ats_delay_max = 0;
    request(3, 1, 'h140, 0, 0);
    request(3, 1, 'h141, 0, 0);
    wait_responses(500);

    // Idle latency of a hit
    iso_func = 1;
    iso_client = 3;
    iso_other = 0;
    iso_other_first = 0;
    iso_early_min = 1 << 30;
    iso_early_max = 0;
    iso_early_n = 0;
    iso_on = 1;
    for (int i = 0; i < 40; i++) request(3, 1, 'h140 + (i % 2), 0, 0);
    wait_responses(500);
    if (iso_early_min != iso_early_max)
      fail($sformatf("idle hit latency varies from %0d to %0d", iso_early_min, iso_early_max));
    base = iso_early_max;

    // Function 0 misses on 48 pages through the other three clients, with a slow ATS agent
    ats_delay_min = 400;
    for (int p = 0; p < 48; p++) request(p % 3, 0, 'h2000 + p, p % 2, 0);
    repeat (60) @(negedge clk);
    iso_early_min = 1 << 30;
    iso_early_max = 0;
    iso_early_n = 0;
    iso_late_max = 0;
    iso_late_n = 0;
    for (int i = 0; i < 700; i++) request(3, 1, 'h140 + (i % 2), 0, 0);
    wait_responses(5000);
    iso_on = 0;
    $display(
        "isolate: idle hit %0d cycles, %0d hits at %0d to %0d while function 0 missed, %0d at up to %0d after",
        base, iso_early_n, iso_early_min, iso_early_max, iso_late_n, iso_late_max);
    if (iso_early_min != base || iso_early_max != base)
      fail($sformatf(
           "hits of function 1 took %0d to %0d cycles while function 0 missed, idle %0d",
           iso_early_min,
           iso_early_max,
           base
           ));
    if (iso_late_max > base + 2)
      fail($sformatf(
           "hits of function 1 took up to %0d cycles while function 0's misses returned",
           iso_late_max
           ));
    if (iso_early_n < 100 || iso_late_n < 100)
      fail($sformatf(
           "only %0d hits before and %0d after the first miss returned", iso_early_n, iso_late_n));
    if (ats_requests[0] != 48) fail($sformatf("%0d ATS requests for 48 pages", ats_requests[0]));
    if (ats_open_max[0] > 8)
      fail($sformatf("function 0 had %0d translation requests outstanding", ats_open_max[0]));
    ats_delay_min = 0;
  endtask

  task automatic test_random();
    hold_max = 80;
    latency_limit = 2000;
    fn_ats_en = 4'b1011;
    for (int i = 0; i < 6000; i++) begin
      int f;
      f = $urandom % NUM_FUNC;
      request($urandom % 4, f, 'h40 * f + ($urandom % 24), $urandom % 2, 0);
      if ($urandom % 60 == 0 && (inval_sent - inval_done) < 24) begin
        int g;
        g = $urandom % NUM_FUNC;
        send_inval(g, $urandom % 4 == 0, 'h40 * g + ($urandom % 24));
      end
      if ($urandom % 400 == 0) begin
        life_atc_flush_valid = 1'b1;
        life_atc_flush_func  = FUNC_W'($urandom % NUM_FUNC);
        @(negedge clk);
        life_atc_flush_valid = 1'b0;
      end
      if ($urandom % 3 == 0) @(negedge clk);
    end
    wait_quiet(50000);
  endtask

  // A slow ATS agent keeps most misses parked behind their function's share of eight MSHRs,
  // with invalidations and flushes among them. The load stays below what the MSHRs retire.
  task automatic test_random_slow();
    hold_max = 80;
    latency_limit = 2000;
    ats_delay_min = 150;
    fn_ats_en = 4'b1011;
    for (int i = 0; i < 1500; i++) begin
      int f;
      f = $urandom % NUM_FUNC;
      request($urandom % 4, f, 'h40 * f + ($urandom % 24), $urandom % 2, 0);
      if ($urandom % 40 == 0 && (inval_sent - inval_done) < 24) begin
        int g;
        g = $urandom % NUM_FUNC;
        send_inval(g, $urandom % 4 == 0, 'h40 * g + ($urandom % 24));
      end
      if ($urandom % 300 == 0) begin
        life_atc_flush_valid = 1'b1;
        life_atc_flush_func  = FUNC_W'($urandom % NUM_FUNC);
        @(negedge clk);
        life_atc_flush_valid = 1'b0;
      end
      repeat ($urandom % 12) @(negedge clk);
    end
    wait_quiet(50000);
    $display("random_slow: longest wait %0d cycles", worst_wait);
    ats_delay_min = 0;
  endtask

  // Reset with lookups, misses and invalidations in flight, then a request in the first cycle
  task automatic test_reset_mid();
    for (int i = 0; i < 300; i++) begin
      int f;
      f = $urandom % NUM_FUNC;
      request($urandom % 4, f, 'h40 * f + ($urandom % 24), $urandom % 2, i % 5 == 0);
      if (i % 20 == 0) send_inval(f, i % 40 == 0, 'h40 * f + ($urandom % 24));
    end
    repeat (30) @(negedge clk);
    rst_n = 1'b0;
    stream_q.delete();
    in_use.delete();
    gated_q.delete();
    closures.delete();
    ats_id_busy = '0;
    for (int f = 0; f < NUM_FUNC; f++) inval_order[f].delete();
    for (int c = 0; c < NUM_CLIENT; c++) begin
      pend_q[c].delete();
      pend_hold[c].delete();
      req_valid[c] = 1'b0;
      for (int i = 0; i < NUM_ID; i++) outstanding[c][i].busy = 0;
    end
    for (int i = 0; i < NUM_INV; i++) inval_tab[i].open = 0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      fver_floor[f] = fver[f];
      for (int e = 0; e < 4; e++) epoch_model[f][e] = 0;
    end
    foreach (pver[k]) pver_floor[k] = pver[k];
    responses  = 0;
    requests   = 0;
    inval_sent = 0;
    inval_done = 0;
    repeat (3) @(negedge clk);
    if (ats_req_valid || ats_cpl_valid || ats_in_ready || (|rsp_valid) || (|req_ready))
      fail("outputs active in reset");
    if (atc_fn_busy != '0) fail("busy in reset");
    manual_drive = 1'b1;
    rst_n = 1'b1;
    req_valid[1] = 1'b1;
    req[1] = '{func: 2, gen: 0, page: 'h91, write: 0, id: 0};
    requests++;
    #1;
    if (req_ready[1] || ats_in_ready) fail("ready in the first cycle after reset");
    @(negedge clk);
    if (!req_ready[1] || !ats_in_ready) fail("not ready in the second cycle after reset");
    @(negedge clk);
    req_valid[1] = 1'b0;
    req_taken[1] = 1'b0;
    manual_drive = 1'b0;
    for (int i = 0; i < 1000; i++) begin
      int f;
      f = $urandom % NUM_FUNC;
      request($urandom % 4, f, 'h40 * f + ($urandom % 24), $urandom % 2, 0);
      if ($urandom % 50 == 0) send_inval(f, $urandom % 4 == 0, 'h40 * f + ($urandom % 24));
      if ($urandom % 2 == 0) @(negedge clk);
    end
    wait_quiet(50000);
  endtask

  // Watch the ATS stream for the response to one page of one function
  longint unsigned rsp_seen_at;
  int rsp_seen_func;
  longint unsigned rsp_seen_page;
  bit rsp_seen_on;

  always @(posedge clk) begin
    if (rst_n && rsp_seen_on && ats_in_valid && !ats_in.inval &&
        (int'(ats_in.func) == rsp_seen_func) && (ats_in.page[35:0] == 36'(rsp_seen_page)))
      rsp_seen_at = cycle;
  end

  // Point function 3 at one set of its own
  task automatic one_set(input int set);
    @(negedge clk);
    fw_fn_cfg[3].cache_set_base = 7'(set);
    fw_fn_cfg[3].cache_set_log2 = 3'd0;
  endtask

  // A lookup that reads a set in the cycles around the write of a fill or a clear of that set.
  // A single waiter leaves its MSHR at once, so a lookup right after the fill must hit the
  // cache itself, and a lookup right after a page invalidation must miss. The offset between
  // the response and the lookup sweeps the cycles around the write.
  task automatic test_rw_same();
    ats_delay_max = 0;
    ats_ready_pct = 100;
    hold_max = 0;
    req_skip_pct = 0;
    rsp_seen_func = 3;
    for (int it = 0; it < 96; it++) begin
      longint unsigned page;
      int sent_start;
      int offset;
      page = 'h4000 + it;
      offset = it % 12;
      if (page_fails(page)) continue;
      one_set(32 + (it % 8));
      sent_start = ats_requests[3];
      rsp_seen_page = page;
      rsp_seen_at = 0;
      rsp_seen_on = 1;
      request(0, 3, page, 0, 0);
      while (rsp_seen_at == 0) @(negedge clk);
      repeat (offset) @(negedge clk);
      request(1, 3, page, 0, 0);
      wait_quiet(500);
      rsp_seen_on = 0;
      if (ats_requests[3] - sent_start != 1)
        fail($sformatf("lookup %0d cycles after the fill of page %0h missed", offset, page));

      // Clear the way again and look it up around the clear, holding the translation so that a
      // stale hit is caught when the invalidation completes
      send_inval(3, 0, page);
      repeat (offset) @(negedge clk);
      request(2, 3, page, 0, 1);
      request(3, 3, page, 0, 1);
      wait_responses(500);
      repeat (20) @(negedge clk);
      release_held = 1'b1;
      wait_quiet(1000);
      release_held = 1'b0;
    end
  endtask

  // Every port of the cache arrays back to back: lookups from all four clients in every cycle,
  // a burst of fills into one set (so the set and its replacement state are read right after
  // their own write), and clears on consecutive invalidations
  task automatic test_b2b_ports();
    int sent_start;
    ats_delay_max = 0;
    ats_ready_pct = 100;
    hold_max = 0;
    req_skip_pct = 0;
    one_set(48);

    // Eight pages fill the set's eight ways from a burst of responses. Pages 5001h
    // to 500Ah neither fail nor are read-only for reads.
    for (int p = 0; p < 8; p++) request(p % 4, 3, 'h5001 + p, 0, 0);
    wait_quiet(1000);
    if (ats_requests[3] != 8) fail($sformatf("%0d ATS requests for 8 pages", ats_requests[3]));

    // All four clients look up the eight pages in every cycle, and every lookup hits
    for (int i = 0; i < 64; i++) request(i % 4, 3, 'h5001 + (i % 8), 0, 0);
    wait_quiet(1000);
    if (ats_requests[3] != 8) fail("a lookup of a filled way missed");

    // In a second set, two more pages than ways evict two different ways, so both hit right
    // afterwards. Pages 5105h to 510Eh neither fail nor are read-only for reads.
    one_set(49);
    for (int p = 0; p < 8; p++) request(p % 4, 3, 'h5105 + p, 0, 0);
    wait_quiet(1000);
    sent_start = ats_requests[3];
    request(0, 3, 'h510d, 0, 0);
    request(1, 3, 'h510e, 0, 0);
    wait_quiet(1000);
    request(2, 3, 'h510d, 0, 0);
    request(3, 3, 'h510e, 0, 0);
    wait_quiet(1000);
    if (ats_requests[3] - sent_start != 2)
      fail("two fills in a row took the same victim way");

    // Page invalidations on consecutive cycles in the first set, with lookups of the same pages
    // between them
    one_set(48);
    for (int p = 0; p < 8; p++) begin
      send_inval(3, 0, 'h5001 + p);
      request(p % 4, 3, 'h5001 + p, 0, 1);
    end
    wait_responses(2000);
    repeat (40) @(negedge clk);
    release_held = 1'b1;
    wait_quiet(2000);
    release_held = 1'b0;

    // The set holds only these eight pages, so each is fetched again at most once
    sent_start = ats_requests[3];
    for (int i = 0; i < 32; i++) request(i % 4, 3, 'h5001 + (i % 8), 0, 0);
    wait_quiet(2000);
    if (ats_requests[3] - sent_start > 8)
      fail($sformatf("%0d ATS requests to refill 8 pages", ats_requests[3] - sent_start));
  endtask

  // Read latency: a hit is delivered two cycles after its request is taken (p0 reads the set,
  // p1 compares, then the delivery register), and a miss answered at once by the ATS agent
  // within the fixed path through the MSHR, the ATS port and the fill
  task automatic test_latency();
    ats_delay_max = 0;
    ats_ready_pct = 100;
    hold_max = 0;
    req_skip_pct = 0;
    latency_limit = 1000;
    one_set(56);
    for (int c = 0; c < NUM_CLIENT; c++) begin
      int start;
      int miss_lat;
      int hit_lat;
      start = responses;
      worst_wait = 0;
      request(c, 3, 'h6000 + c, 0, 0);
      wait_quiet(500);
      miss_lat = worst_wait;
      worst_wait = 0;
      for (int i = 0; i < 16; i++) request(c, 3, 'h6000 + c, i % 2, 0);
      wait_quiet(500);
      hit_lat = worst_wait;
      $display("latency: client %0d miss %0d cycles, hit %0d cycles", c, miss_lat, hit_lat);
      if (hit_lat != 2) fail($sformatf("client %0d hit took %0d cycles", c, hit_lat));
      if (miss_lat > 12) fail($sformatf("client %0d idle miss took %0d cycles", c, miss_lat));
    end
  endtask

  task automatic wait_stream(input int limit);
    int n;
    n = 0;
    while (stream_q.size() != 0) begin
      @(negedge clk);
      if (++n > limit) fail("ATS stream not drained");
    end
  endtask

  task automatic wait_inval_done(input int count, input int limit, input string what);
    int n;
    n = 0;
    while (inval_done < count) begin
      @(negedge clk);
      if (++n > limit)
        fail($sformatf("%s: %0d of %0d invalidations completed", what, inval_done, count));
    end
  endtask

  // Function 0 holds a translation in each of three epochs, so its fourth invalidation finds no
  // free epoch and waits, with two more behind it. 100 translation responses of functions 1 and
  // 2 pass while it waits, and then the stream goes quiet. Once the epochs drain, all six must
  // complete.
  task automatic test_inval_wrap();
    int sent_before;
    hold_max = 0;
    ats_ready_pct = 100;
    cpl_ready_pct = 100;
    fn_hold[0] = 1'b1;
    for (int k = 0; k < 3; k++) begin
      request(k, 0, 'h2000 + k, 0, 0);
      wait_responses(500);
      send_inval(0, 0, 'h2000 + k);
      wait_stream(500);
      repeat (20) @(negedge clk);
    end
    for (int k = 3; k < 6; k++) send_inval(0, 0, 'h2000 + k);
    wait_stream(500);
    repeat (20) @(negedge clk);
    if (inval_done != 0) fail("an invalidation completed while its epoch was held");

    sent_before = ats_requests[1] + ats_requests[2];
    for (int p = 0; p < 100; p++) request(p % 4, 1 + p % 2, 'h3000 + p, 0, 0);
    wait_responses(5000);
    wait_stream(500);
    if (ats_requests[1] + ats_requests[2] - sent_before != 100)
      fail($sformatf("%0d responses passed, expected 100",
                     ats_requests[1] + ats_requests[2] - sent_before));
    repeat (50) @(negedge clk);
    if (inval_done != 0) fail("an invalidation completed while its epoch was held");

    fn_hold[0] = 1'b0;
    wait_inval_done(6, 500, "after the epochs drained");
  endtask

  // Function 1's older invalidation sits in a higher slot than its younger one, and both become
  // done while the completion register holds another function's completion. The older one must
  // leave first.
  task automatic test_inval_order();
    hold_max = 0;
    ats_ready_pct = 100;
    cpl_ready_pct = 100;

    // Slot 0 for function 2, slot 1 for function 1, each waiting on a held translation
    fn_hold[2] = 1'b1;
    fn_hold[1] = 1'b1;
    request(0, 2, 'h2200, 0, 0);
    request(1, 1, 'h2100, 0, 0);
    wait_responses(500);
    send_inval(2, 0, 'h2200);
    send_inval(1, 0, 'h2100);
    wait_stream(500);
    repeat (20) @(negedge clk);
    if (inval_done != 0) fail("an invalidation completed while its page was in use");

    // Function 2's completion waits in the register and frees slot 0 for function 1's next one
    cpl_ready_pct = 0;
    fn_hold[2] = 1'b0;
    repeat (30) @(negedge clk);
    if (!ats_cpl_valid || ats_cpl.func != 2) fail("function 2's completion is not waiting");
    send_inval(1, 1, 'h2180);
    wait_stream(500);
    repeat (20) @(negedge clk);

    // Both of function 1's invalidations drain behind the waiting completion
    fn_hold[1] = 1'b0;
    repeat (30) @(negedge clk);
    cpl_ready_pct = 100;
    wait_inval_done(3, 200, "after the drain");
  endtask

  // A page invalidation of function 3, and ranges beside and over the page, while the
  // function's request for one page is outstanding. A miss on the page after an invalidation
  // that does not cover it joins the outstanding request. The answer is held back, so the
  // invalidations overtake it on the stream.
  task automatic test_inval_mshr();
    longint unsigned page;
    int sent_start;
    ats_ready_pct = 100;
    hold_max = 0;
    for (int round = 0; round < 4; round++) begin
      int range_log2;
      longint unsigned inval_page;
      bit covers;
      page = 'h7013 + 'h40 * round;
      case (round)
        0: begin
          range_log2 = 0;
          inval_page = page + 1;
        end
        1: begin
          range_log2 = 4;
          inval_page = page + 'h10;
        end
        2: begin
          range_log2 = 4;
          inval_page = page - 3;
        end
        default: begin
          range_log2 = 0;
          inval_page = page;
        end
      endcase
      covers = (inval_page >> range_log2) == (page >> range_log2);
      sent_start = ats_requests[3];
      rsp_gate = 1'b1;
      request(0, 3, page, 0, 0);
      while (ats_requests[3] == sent_start) @(negedge clk);
      send_inval_log2(3, range_log2, inval_page);
      wait_inval_done(inval_sent, 500, "invalidation beside an outstanding request");
      for (int c = 1; c < 4; c++) request(c, 3, page, c % 2, 0);
      repeat (30) @(negedge clk);
      $display("inval_mshr: range %0d, page %0s, %0d requests for the page", range_log2,
               covers ? "covered" : "beside", ats_requests[3] - sent_start);
      if (!covers && (ats_requests[3] - sent_start != 1))
        fail($sformatf("invalidation of range %0d at %0h sent a second request for page %0h",
                       range_log2, inval_page, page));
      release_gated();
      wait_quiet(2000);
    end
  endtask

  // Function 3 holds a translation in each of three epochs, so an invalidation of page 7400
  // waits in the table for a free epoch. A miss on the page then sends its request, whose answer
  // is held back. Once the epochs drain the invalidation is applied, and later misses on the
  // page must join the request, which went out after the invalidation arrived.
  task automatic test_inval_mshr_late();
    longint unsigned page;
    int sent_start;
    hold_max = 0;
    ats_ready_pct = 100;
    cpl_ready_pct = 100;
    page = 'h7400;
    fn_hold[3] = 1'b1;
    for (int k = 0; k < 3; k++) begin
      request(k, 3, 'h7200 + k, 0, 0);
      wait_responses(500);
      send_inval(3, 0, 'h7200 + k);
      wait_stream(500);
      repeat (20) @(negedge clk);
    end
    send_inval(3, 0, page);
    wait_stream(500);
    repeat (20) @(negedge clk);
    if (inval_done != 0) fail("an invalidation completed while its epoch was held");

    sent_start = ats_requests[3];
    rsp_gate = 1'b1;
    request(0, 3, page, 0, 0);
    while (ats_requests[3] == sent_start) @(negedge clk);
    repeat (20) @(negedge clk);

    fn_hold[3] = 1'b0;
    wait_inval_done(4, 500, "after the epochs drained");
    for (int c = 1; c < 4; c++) request(c, 3, page, c % 2, 0);
    repeat (30) @(negedge clk);
    $display("inval_mshr_late: %0d requests for page %0h", ats_requests[3] - sent_start, page);
    if (ats_requests[3] - sent_start != 1)
      fail($sformatf("applied invalidation closed the later request for page %0h", page));
    release_gated();
    wait_quiet(2000);
  endtask

  // Function 0 takes its epoch ring once around with four invalidations while the completion
  // port is stalled behind another function's completion. A fifth invalidation then closes the
  // epoch number of the first while a translation is held in it. The first four must still
  // complete, in order, and the fifth waits for the held translation.
  task automatic test_inval_lap();
    hold_max = 0;
    ats_ready_pct = 100;
    cpl_ready_pct = 0;
    send_inval(1, 0, 'h2300);
    wait_stream(500);
    repeat (20) @(negedge clk);
    if (!ats_cpl_valid || ats_cpl.func != 1) fail("function 1's completion is not waiting");
    for (int k = 0; k < 4; k++) begin
      send_inval(0, 0, 'h2400 + k);
      wait_stream(500);
      repeat (20) @(negedge clk);
    end
    fn_hold[0] = 1'b1;
    request(0, 0, 'h2500, 0, 0);
    wait_responses(500);
    send_inval(0, 0, 'h2500);
    wait_stream(500);
    repeat (20) @(negedge clk);
    cpl_ready_pct = 100;
    wait_inval_done(5, 200, "with a translation held in the reused epoch");
    repeat (200) @(negedge clk);
    if (inval_done != 5) fail("invalidation completed while a translation it covers was held");
    fn_hold[0] = 1'b0;
    wait_inval_done(6, 200, "after the release");
  endtask

  // Like random_slow, with invalidations of one page, of aligned blocks of 2 to 64 pages and of
  // whole functions, so that many land beside outstanding requests of their function
  task automatic test_inval_mix();
    hold_max = 80;
    latency_limit = 2000;
    ats_delay_min = 100;
    for (int i = 0; i < 1500; i++) begin
      int f;
      f = $urandom % NUM_FUNC;
      request($urandom % 4, f, 'h40 * f + ($urandom % 24), $urandom % 2, 0);
      if ($urandom % 20 == 0 && (inval_sent - inval_done) < 24) begin
        int g;
        int range_log2;
        g = $urandom % NUM_FUNC;
        case ($urandom % 4)
          0: range_log2 = 0;
          1: range_log2 = 1 + $urandom % 3;
          2: range_log2 = 4 + $urandom % 3;
          default: range_log2 = ($urandom % 2) ? 0 : 52;
        endcase
        send_inval_log2(g, range_log2, 'h40 * g + ($urandom % 24));
      end
      repeat ($urandom % 12) @(negedge clk);
    end
    wait_quiet(50000);
    ats_delay_min = 0;
  endtask

  task automatic final_checks();
    release_held = 1'b1;
    wait_quiet(20000);
    for (int f = 0; f < NUM_FUNC; f++) begin
      for (int e = 0; e < 4; e++) if (epoch_model[f][e] != 0) fail("epoch model count left");
    end
    if (atc_fn_busy != '0) fail($sformatf("busy %b left set", atc_fn_busy));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if ($value$plusargs("seed=%s", seed_text)) seed = seed_from_text(seed_text);
    else seed = 1;
    void'($urandom(seed));
    watchdog_limit = 400000;
    ats_delay_max = 20;
    ats_delay_min = 0;
    iso_on = 0;
    ats_ready_pct = 80;
    cpl_ready_pct = 80;
    hold_max = 20;
    latency_limit = 1000;
    release_held = 1'b0;
    cycle = 0;
    stream_last_due = 0;
    inval_sent = 0;
    inval_done = 0;
    responses = 0;
    requests = 0;
    worst_wait = 0;
    fails_seen = 0;
    blocked_ok = '0;
    blocked_fails = 0;
    rsp_seen_on = 0;
    ats_id_busy = '0;
    ats_en_seen = '1;
    rsp_gate = 1'b0;
    fn_hold = '0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      fver[f] = 0;
      fver_floor[f] = 0;
      ats_requests[f] = 0;
      ats_open[f] = 0;
      ats_open_max[f] = 0;
      for (int e = 0; e < 4; e++) epoch_model[f][e] = 0;
    end
    for (int i = 0; i < NUM_INV; i++) inval_tab[i].open = 0;
    for (int c = 0; c < NUM_CLIENT; c++)
    for (int i = 0; i < NUM_ID; i++) outstanding[c][i].busy = 0;
    req_taken = '0;
    manual_drive = 1'b0;
    req_skip_pct = 25;
    reset_dut();
    case (test_name)
      "hit": test_hit();
      "merge": test_merge();
      "quota": test_quota();
      "fail": test_fail();
      "pass": test_pass();
      "epoch": test_epoch();
      "inval_drain": test_inval_drain();
      "inval_b2b": test_inval_b2b();
      "flush": test_flush();
      "throughput": test_throughput();
      "fill_race": test_fill_race();
      "random": test_random();
      "reset_mid": test_reset_mid();
      "blocked": test_blocked();
      "isolate": test_isolate();
      "random_slow": test_random_slow();
      "rw_same": test_rw_same();
      "b2b_ports": test_b2b_ports();
      "latency": test_latency();
      "inval_wrap": test_inval_wrap();
      "inval_order": test_inval_order();
      "inval_mshr": test_inval_mshr();
      "inval_mshr_late": test_inval_mshr_late();
      "inval_lap": test_inval_lap();
      "inval_mix": test_inval_mix();
      default: fail("unknown test");
    endcase
    final_checks();
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
