// Unit testbench for the SQ fetch engine
module tb_fetch;
  import bnv_pkg::*;

  localparam int unsigned NUM_FUNC = 4;
  localparam int unsigned NUM_POOL = 16;
  localparam int unsigned NUM_QUEUE = NUM_FUNC + NUM_POOL;
  localparam int unsigned RING_SIZE = 64;
  localparam int unsigned WATCHDOG = 400000;
  localparam logic [PAGE_W-1:0] XLATE_OFFSET = 52'h0010_0000;

  logic clk;
  logic rst_n;

  logic arb_fetch_grant_valid;
  logic arb_fetch_grant_ready;
  grant_t arb_fetch_grant;
  logic fetch_arb_done_valid;
  logic fetch_arb_done_ready;
  fetch_done_t fetch_arb_done;
  logic fetch_arb_credit_valid;
  credit_rel_t fetch_arb_credit;
  logic fetch_atc_req_valid;
  logic fetch_atc_req_ready;
  atc_req_t fetch_atc_req;
  logic atc_fetch_rsp_valid;
  atc_rsp_t atc_fetch_rsp;
  logic fetch_atc_rel_valid;
  epoch_rel_t fetch_atc_rel;
  logic fetch_tx_valid;
  logic fetch_tx_ready;
  tx_hdr_t fetch_tx_hdr;
  logic [TLP_W-1:0] fetch_tx_data;
  logic fetch_tx_last;
  logic rx_fetch_cpl_valid;
  rx_cpl_t rx_cpl_beat;
  logic tx_rd_drop_valid;
  logic [RD_TAG_W-1:0] tx_rd_drop_tag;
  logic fetch_track_sqe_valid;
  logic fetch_track_sqe_ready;
  sqe_msg_t fetch_track_sqe;
  logic fetch_track_express_valid;
  logic fetch_track_express_ready;
  sqe_msg_t fetch_track_express;
  logic qctx_init_valid;
  q_init_t qctx_init;
  logic fetch_qctx_init_done;
  logic cpl_fetch_sqhd_valid;
  logic [QID_W-1:0] cpl_fetch_sqhd_qid;
  logic [QPTR_W-1:0] fetch_cpl_sqhd;
  logic fetch_life_fatal_valid;
  logic [FUNC_W-1:0] fetch_life_fatal_func;
  logic [NUM_FUNC-1:0] fetch_fn_busy;
  logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen;
  fn_state_e [NUM_FUNC-1:0] life_fn_state;
  logic [NUM_FUNC-1:0][15:0] fn_rid;
  logic [NUM_FUNC-1:0] fn_bme;
  glb_cfg_t fw_glb_cfg;

  bnv_fetch #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_POOL(NUM_POOL)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .arb_fetch_grant_valid(arb_fetch_grant_valid),
      .arb_fetch_grant_ready(arb_fetch_grant_ready),
      .arb_fetch_grant(arb_fetch_grant),
      .fetch_arb_done_valid(fetch_arb_done_valid),
      .fetch_arb_done_ready(fetch_arb_done_ready),
      .fetch_arb_done(fetch_arb_done),
      .fetch_arb_credit_valid(fetch_arb_credit_valid),
      .fetch_arb_credit(fetch_arb_credit),
      .fetch_atc_req_valid(fetch_atc_req_valid),
      .fetch_atc_req_ready(fetch_atc_req_ready),
      .fetch_atc_req(fetch_atc_req),
      .atc_fetch_rsp_valid(atc_fetch_rsp_valid),
      .atc_fetch_rsp(atc_fetch_rsp),
      .fetch_atc_rel_valid(fetch_atc_rel_valid),
      .fetch_atc_rel(fetch_atc_rel),
      .fetch_tx_valid(fetch_tx_valid),
      .fetch_tx_ready(fetch_tx_ready),
      .fetch_tx_hdr(fetch_tx_hdr),
      .fetch_tx_data(fetch_tx_data),
      .fetch_tx_last(fetch_tx_last),
      .rx_fetch_cpl_valid(rx_fetch_cpl_valid),
      .rx_cpl_beat(rx_cpl_beat),
      .tx_rd_drop_valid(tx_rd_drop_valid),
      .tx_rd_drop_tag(tx_rd_drop_tag),
      .fetch_track_sqe_valid(fetch_track_sqe_valid),
      .fetch_track_sqe_ready(fetch_track_sqe_ready),
      .fetch_track_sqe(fetch_track_sqe),
      .fetch_track_express_valid(fetch_track_express_valid),
      .fetch_track_express_ready(fetch_track_express_ready),
      .fetch_track_express(fetch_track_express),
      .qctx_init_valid(qctx_init_valid),
      .qctx_init(qctx_init),
      .fetch_qctx_init_done(fetch_qctx_init_done),
      .cpl_fetch_sqhd_valid(cpl_fetch_sqhd_valid),
      .cpl_fetch_sqhd_qid(cpl_fetch_sqhd_qid),
      .fetch_cpl_sqhd(fetch_cpl_sqhd),
      .fetch_life_fatal_valid(fetch_life_fatal_valid),
      .fetch_life_fatal_func(fetch_life_fatal_func),
      .fetch_fn_busy(fetch_fn_busy),
      .life_fn_gen(life_fn_gen),
      .life_fn_state(life_fn_state),
      .fn_rid(fn_rid),
      .fn_bme(fn_bme),
      .fw_glb_cfg(fw_glb_cfg)
  );

  localparam realtime CLK_PERIOD = 10;

  initial clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = ~clk;

  // Test selection
  string test_name;
  int unsigned seed;
  int unsigned cycle;
  int unsigned errors;

  // Knobs
  int unsigned ready_pct;
  int unsigned rsp_delay_max;
  int unsigned cpl_delay_max;
  bit reverse_cpl;
  bit split_header;
  logic [NUM_FUNC-1:0] fail_func;
  logic [NUM_FUNC-1:0] fatal_ok;
  logic [NUM_FUNC-1:0] quiet_func;

  // One record per grant
  typedef struct {
    int unsigned id;
    int unsigned func;
    logic [GEN_W-1:0] gen;
    int unsigned sqid;
    int unsigned head;
    int unsigned count;
    int unsigned head_next;
    bit must_deliver;
    bit must_discard;
    bit expect_fatal;
    bit hold_cpl;
    bit express;
    int unsigned delivered;
    logic [SQE_W-1:0] sqe[8];
  } rec_t;

  // Express grants: the share drawn at random, a stalled tracker, and SQEs taken ahead of the
  // first express SQE
  int unsigned express_pct;
  bit track_stall;
  int unsigned express_taken;
  // Express SQEs that went on the normal stream, because their SQ had SQEs there already
  int unsigned express_on_normal;
  int unsigned normal_taken;
  int unsigned normal_before_express;

  rec_t recs[$];
  int unsigned order_q[NUM_QUEUE][$];
  int unsigned done_q[NUM_QUEUE][$];
  grant_t grant_pend[$];
  int unsigned grant_rec_pend[$];
  int unsigned atc_order[$];
  int unsigned slot_rec[64];
  bit slot_busy[64];
  // SQEs in fetch per SQ, held below the arbiter's limit
  int unsigned inflight[NUM_QUEUE];
  int unsigned sq_head[NUM_QUEUE];
  logic [PAGE_W-1:0] sq_base[NUM_QUEUE];
  int unsigned sqhd_model[NUM_QUEUE];
  logic [SQE_W-1:0] host_mem[logic [ADDR_W-1:0]];
  int unsigned credit_exp[NUM_FUNC];
  int unsigned credit_seen[NUM_FUNC];
  int unsigned fatal_seen[NUM_FUNC];
  int epoch_count[NUM_FUNC];
  int unsigned delivered_total;
  int unsigned done_total;
  int unsigned mrd_total;
  int unsigned bme_cut_cycle;
  int unsigned bme_cut_func;

  // Host side completion model
  typedef struct {
    int unsigned tag;
    int unsigned due;
    logic [15:0] rid;
    logic [2:0] status;
    int unsigned byte_count;
    int unsigned lines;
    logic [SQE_W-1:0] data[8];
  } cpl_t;

  cpl_t cpl_pool[$];
  cpl_t held_cpl[$];

  task automatic fail(input string why);
    errors++;
    $display("[%0d] ERROR %s", cycle, why);
    if (errors > 10) begin
      $display("TEST FAILED: %s: %s", test_name, why);
      $fatal(1);
    end
  endtask

  function automatic logic [SQE_W-1:0] rand_sqe();
    logic [SQE_W-1:0] v;
    for (int i = 0; i < SQE_W / 32; i++) begin
      v[i*32+:32] = $urandom();
    end
    return v;
  endfunction

  function automatic logic [ADDR_W-1:0] sq_addr(input int unsigned sqid, input int unsigned index);
    return {sq_base[sqid], 12'h000} + ADDR_W'(index * 64);
  endfunction

  function automatic logic [ADDR_W-1:0] xlate(input logic [ADDR_W-1:0] addr);
    return {addr[ADDR_W-1:12] + XLATE_OFFSET, addr[11:0]};
  endfunction

  // Create one grant the way the arbiter would, host writes the SQEs first
  function automatic bit make_grant(input int unsigned func, input int unsigned sqid,
                                    input int unsigned count);
    rec_t r;
    grant_t g;
    int unsigned to_wrap;
    int unsigned to_page;
    if (inflight[sqid] >= SQ_FETCH_LIMIT) return 0;
    to_wrap = RING_SIZE - sq_head[sqid];
    to_page = 64 - (sq_head[sqid] % 64);
    if (count > to_wrap) count = to_wrap;
    if (count > to_page) count = to_page;
    r.id = recs.size();
    r.func = func;
    r.gen = life_fn_gen[func];
    r.sqid = sqid;
    r.head = sq_head[sqid];
    r.count = count;
    r.head_next = (sq_head[sqid] + count) % RING_SIZE;
    r.must_deliver = !fail_func[func];
    r.must_discard = fail_func[func];
    r.expect_fatal = fail_func[func];
    r.hold_cpl = 0;
    r.express = (express_pct != 0) && ($urandom_range(99) < express_pct);
    r.delivered = 0;
    for (int i = 0; i < 8; i++) begin
      r.sqe[i] = '0;
    end
    for (int i = 0; i < count; i++) begin
      r.sqe[i] = rand_sqe();
      host_mem[xlate(sq_addr(sqid, r.head+i))] = r.sqe[i];
    end
    recs.push_back(r);
    g.func = FUNC_W'(func);
    g.gen = r.gen;
    g.sqid = QID_W'(sqid);
    g.host_sqid = HQID_W'(sqid + 100);
    g.cqid = QID_W'(sqid ^ 1);
    g.head = QPTR_W'(r.head);
    g.size = QPTR_W'(RING_SIZE - 1);
    g.count = GRANT_W'(count);
    g.express = r.express;
    grant_pend.push_back(g);
    grant_rec_pend.push_back(r.id);
    sq_head[sqid] = r.head_next;
    inflight[sqid] += count;
    return 1;
  endfunction

  // Grant driver
  always @(posedge clk) begin
    if (rst_n) begin
      if (arb_fetch_grant_valid && arb_fetch_grant_ready) begin
        int unsigned id;
        id = grant_rec_pend.pop_front();
        void'(grant_pend.pop_front());
        order_q[recs[id].sqid].push_back(id);
        done_q[recs[id].sqid].push_back(id);
        atc_order.push_back(id);
        grant_time[id] = $time;
      end
      if (!arb_fetch_grant_valid || arb_fetch_grant_ready) begin
        if (grant_pend.size() != 0 && ($urandom_range(99) < ready_pct)) begin
          arb_fetch_grant_valid <= 1'b1;
          arb_fetch_grant <= grant_pend[0];
        end else begin
          arb_fetch_grant_valid <= 1'b0;
        end
      end
    end
  end

  // Translation agent model
  typedef struct {
    int unsigned due;
    atc_rsp_t rsp;
  } atc_pend_t;
  atc_pend_t atc_pend[$];

  always @(posedge clk) begin
    atc_fetch_rsp_valid <= 1'b0;
    if (rst_n) begin
      fetch_atc_req_ready <= ($urandom_range(99) < ready_pct);
      if (fetch_atc_req_valid && fetch_atc_req_ready) begin
        atc_pend_t   p;
        int unsigned id;
        // Grants of a function without bus mastering may never ask for a translation
        while (atc_order.size() > 1 && bme_cut_cycle != 0 && recs[atc_order[0]].func == bme_cut_func &&
               fetch_atc_req.page != sq_addr(recs[atc_order[0]].sqid, recs[atc_order[0]].head) >> 12)
        void'(atc_order.pop_front());
        id = atc_order.pop_front();
        if (bme_cut_cycle != 0 && cycle > bme_cut_cycle + 1 && fetch_atc_req.func == FUNC_W'(bme_cut_func))
          fail("translation request of a function without bus mastering");
        if (fetch_atc_req.page != sq_addr(recs[id].sqid, recs[id].head) >> 12) begin
          fail($sformatf("atc page %h for record %0d", fetch_atc_req.page, id));
        end
        if (fetch_atc_req.func != FUNC_W'(recs[id].func) || fetch_atc_req.write) begin
          fail("atc request fields");
        end
        slot_rec[fetch_atc_req.id[5:0]] = id;
        p.due = cycle + $urandom_range(rsp_delay_max);
        p.rsp.id = fetch_atc_req.id;
        p.rsp.page = fetch_atc_req.page + XLATE_OFFSET;
        p.rsp.at = 1'b1;
        p.rsp.ok = !fail_func[fetch_atc_req.func];
        p.rsp.epoch = EPOCH_W'(fetch_atc_req.func);
        atc_pend.push_back(p);
      end
      if (atc_pend.size() != 0 && atc_pend[0].due <= cycle) begin
        atc_fetch_rsp_valid <= 1'b1;
        atc_fetch_rsp <= atc_pend[0].rsp;
        if (atc_pend[0].rsp.ok) begin
          epoch_count[recs[slot_rec[atc_pend[0].rsp.id[5:0]]].func]++;
        end
        void'(atc_pend.pop_front());
      end
    end
  end

  // Translation releases
  always @(posedge clk) begin
    if (rst_n && fetch_atc_rel_valid) begin
      epoch_count[fetch_atc_rel.func]--;
      if (fetch_atc_rel.epoch != EPOCH_W'(fetch_atc_rel.func)) fail("epoch release value");
      if (epoch_count[fetch_atc_rel.func] < 0) fail("epoch released twice");
    end
  end

  // A read of a function whose bus mastering is off must not be offered to TX
  bit tx_held_q;
  always @(posedge clk) begin
    if (!rst_n) begin
      tx_held_q <= 0;
    end else begin
      if (fetch_tx_valid && !tx_held_q && bme_cut_cycle != 0 && cycle > bme_cut_cycle &&
          fetch_tx_hdr.func == FUNC_W'(bme_cut_func)) begin
        fail($sformatf("MRd of function %0d offered %0d cycles after bus mastering went off",
                       bme_cut_func, cycle - bme_cut_cycle));
      end
      tx_held_q <= fetch_tx_valid && !fetch_tx_ready;
    end
  end

  // TX sink, turns each MRd into completions
  always @(posedge clk) begin
    if (rst_n) begin
      fetch_tx_ready <= ($urandom_range(99) < ready_pct);
      if (fetch_tx_valid && fetch_tx_ready) begin
        int unsigned tag;
        int unsigned id;
        int unsigned left;
        int unsigned line;
        logic [ADDR_W-1:0] addr;
        tag = fetch_tx_hdr.tag;
        mrd_total++;
        if (tag >= 64) fail("read tag outside the fetch range");
        if (slot_busy[tag]) fail($sformatf("read tag %0d reused before its completion", tag));
        slot_busy[tag] = 1;
        id = slot_rec[tag];
        if (lat_test) begin
          int unsigned lat;
          lat = int'(($time - grant_time[id]) / CLK_PERIOD);
          if (lat > issue_lat_max) issue_lat_max = lat;
        end
        addr = xlate(sq_addr(recs[id].sqid, recs[id].head));
        if (fetch_tx_hdr.kind != TX_MRD || fetch_tx_hdr.addr != addr || !fetch_tx_hdr.at ||
            fetch_tx_hdr.len_dw != 10'(recs[id].count * 16) ||
            fetch_tx_hdr.func != FUNC_W'(recs[id].func) || !fetch_tx_last ||
            fetch_tx_hdr.req_id != fn_rid[recs[id].func]) begin
          fail($sformatf(
               "MRd header for record %0d: addr %h exp %h len %0d",
               id,
               fetch_tx_hdr.addr,
               addr,
               fetch_tx_hdr.len_dw
               ));
        end
        left = recs[id].count;
        line = 0;
        while (left != 0) begin
          cpl_t c;
          int unsigned n;
          n = $urandom_range(left, 1);
          c.tag = tag;
          c.due = cycle + 4 + $urandom_range(cpl_delay_max);
          if (reverse_cpl) c.due = cycle + 400 - 8 * mrd_total;
          c.rid = fn_rid[recs[id].func];
          c.status = CPL_SC;
          c.byte_count = left * 64;
          c.lines = n;
          for (int i = 0; i < 8; i++) begin
            c.data[i] = (i < n) ? host_mem[addr+ADDR_W'((line+i)*64)] : '0;
          end
          if (recs[id].hold_cpl) held_cpl.push_back(c);
          else cpl_pool.push_back(c);
          left -= n;
          line += n;
        end
      end
    end
  end

  // RX driver: one TLP at a time, tags interleaved, each tag in order
  cpl_t cur_cpl;
  int unsigned cur_beat;
  bit cur_active;
  bit cur_hdr_beat;

  function automatic int pick_cpl();
    int cand[ $];
    bit seen[64];
    for (int i = 0; i < cpl_pool.size(); i++) begin
      if (!seen[cpl_pool[i].tag]) begin
        seen[cpl_pool[i].tag] = 1;
        if (cpl_pool[i].due <= cycle) cand.push_back(i);
      end
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  always @(posedge clk) begin
    rx_fetch_cpl_valid <= 1'b0;
    if (rst_n) begin
      if (!cur_active) begin
        int k;
        k = pick_cpl();
        if (k >= 0) begin
          cur_cpl = cpl_pool[k];
          cpl_pool.delete(k);
          cur_active = 1;
          cur_beat = 0;
          cur_hdr_beat = split_header && $urandom_range(1);
        end
      end
      if (cur_active) begin
        rx_drive_beat();
      end
    end
  end

  task automatic rx_drive_beat();
    rx_cpl_t b;
    int unsigned nbeats;
    int unsigned data_index;
    nbeats = cur_cpl.lines + (cur_hdr_beat ? 1 : 0);
    data_index = cur_hdr_beat ? cur_beat - 1 : cur_beat;
    b.tag = RD_TAG_W'(cur_cpl.tag);
    b.req_id = cur_cpl.rid;
    b.status = cur_cpl.status;
    b.byte_count = 12'(cur_cpl.byte_count);
    b.lower_addr = 7'(cur_cpl.byte_count[5:0]);
    b.len_dw = 10'(cur_cpl.lines * 16);
    b.first = (cur_beat == 0);
    b.last = (cur_beat == nbeats - 1);
    b.has_data = !(cur_hdr_beat && cur_beat == 0) && (cur_cpl.lines != 0);
    b.data = b.has_data ? cur_cpl.data[data_index] : '0;
    rx_fetch_cpl_valid <= 1'b1;
    rx_cpl_beat <= b;
    cur_beat++;
    if (cur_beat == nbeats) begin
      cur_active = 0;
      last_beat_time = $time;
      lat_armed = 1;
      if (b.byte_count == 12'(cur_cpl.lines * 64)) slot_busy[cur_cpl.tag] = 0;
    end
  endtask

  // Last completion beat to first SQE, counted in cycles on the two ports
  always @(posedge clk) begin
    if (rst_n && lat_test) begin
      if ((fetch_track_sqe_valid || fetch_track_express_valid) && lat_armed) begin
        int unsigned lat;
        lat = int'(($time - last_beat_time) / CLK_PERIOD) - 1;
        if (lat > rx_lat_max) rx_lat_max = lat;
        lat_armed = 0;
      end
    end
  end

  // An SQE on its way to the tracker, and for one cycle after the tracker takes it, keeps its
  // function busy, because the tracker counts the command only from the following cycle
  bit took_prev;
  int unsigned took_prev_func;
  always @(posedge clk) begin
    if (!rst_n) begin
      took_prev <= 0;
    end else begin
      if (fetch_track_sqe_valid && !fetch_fn_busy[fetch_track_sqe.func])
        fail($sformatf("function %0d idle with an SQE waiting for the tracker", fetch_track_sqe.func
             ));
      if (fetch_track_express_valid && !fetch_fn_busy[fetch_track_express.func])
        fail($sformatf("function %0d idle with an express SQE waiting for the tracker",
                       fetch_track_express.func));
      if (took_prev && !fetch_fn_busy[took_prev_func])
        fail($sformatf("function %0d idle the cycle after the tracker took an SQE", took_prev_func
             ));
      took_prev <= (fetch_track_sqe_valid && fetch_track_sqe_ready) ||
          (fetch_track_express_valid && fetch_track_express_ready);
      took_prev_func <= (fetch_track_express_valid && fetch_track_express_ready) ?
          32'(fetch_track_express.func) : 32'(fetch_track_sqe.func);
    end
  end

  // Tracker sink. As the tracker does, it takes one SQE per cycle over the two streams, and a
  // stall holds only the normal one, whose COMMANDs queue for the back end.
  always @(posedge clk) begin
    if (rst_n) begin
      bit take_express;
      take_express = fetch_track_express_valid && ($urandom_range(99) < ready_pct);
      fetch_track_express_ready <= take_express;
      fetch_track_sqe_ready <= !take_express && !track_stall && ($urandom_range(99) < ready_pct);
      if ((fetch_track_sqe_valid && fetch_track_sqe_ready) ||
          (fetch_track_express_valid && fetch_track_express_ready)) begin
        int unsigned sq;
        int unsigned id;
        bit matched;
        bit on_express;
        sqe_msg_t m;
        on_express = fetch_track_express_valid && fetch_track_express_ready;
        m = on_express ? fetch_track_express : fetch_track_sqe;
        sq = m.sqid;
        matched = 0;
        while (!matched && order_q[sq].size() != 0) begin
          id = order_q[sq][0];
          if (recs[id].delivered < recs[id].count &&
              m.sqe == recs[id].sqe[recs[id].delivered]) begin
            matched = 1;
          end else if (recs[id].delivered == 0 && !recs[id].must_deliver) begin
            void'(order_q[sq].pop_front());
          end else begin
            break;
          end
        end
        if (!matched) begin
          fail($sformatf("SQE on SQ %0d out of order or corrupt", sq));
        end else begin
          if (recs[id].must_discard) fail("SQE of a discarded fetch was delivered");
          if (m.func != FUNC_W'(recs[id].func) || m.gen != recs[id].gen ||
              m.host_sqid != HQID_W'(sq + 100) ||
              m.cqid != QID_W'(sq ^ 1)) begin
            fail("SQE message fields");
          end
          if (m.express != recs[id].express) fail("SQE express flag");
          if (on_express && !recs[id].express) fail("normal SQE on the express stream");
          if (recs[id].express && !on_express) express_on_normal++;
          if (recs[id].express) begin
            if (express_taken == 0) normal_before_express = normal_taken;
            express_taken++;
          end else begin
            normal_taken++;
          end
          recs[id].delivered++;
          delivered_total++;
          // The consumed head moves with every SQE the tracker takes
          sqhd_model[sq] = (recs[id].head + recs[id].delivered) % RING_SIZE;
          if (recs[id].delivered == recs[id].count) begin
            void'(order_q[sq].pop_front());
          end
        end
      end
    end
  end

  // Arbiter done and credit sinks
  always @(posedge clk) begin
    if (rst_n) begin
      fetch_arb_done_ready <= ($urandom_range(99) < ready_pct);
      if (fetch_arb_done_valid && fetch_arb_done_ready) begin
        int unsigned sq;
        int unsigned id;
        sq = fetch_arb_done.sqid;
        if (done_q[sq].size() == 0) begin
          fail("fetch done without a grant");
        end else begin
          id = done_q[sq].pop_front();
          done_total++;
          if (fetch_arb_done.count != GRANT_W'(recs[id].count)) fail("fetch done count");
          if (recs[id].delivered != 0 && recs[id].delivered != recs[id].count) begin
            fail("fetch done before the last SQE");
          end
          if (recs[id].delivered == 0) begin
            if (recs[id].must_deliver) fail($sformatf("fetch %0d discarded", id));
            credit_exp[recs[id].func] += recs[id].count;
          end
          inflight[sq] -= recs[id].count;
        end
      end
      if (fetch_arb_credit_valid) begin
        credit_seen[fetch_arb_credit.func] += fetch_arb_credit.count;
      end
      if (fetch_life_fatal_valid) begin
        fatal_seen[fetch_life_fatal_func]++;
        if (!fatal_ok[fetch_life_fatal_func]) begin
          fail($sformatf("fatal raised for function %0d", fetch_life_fatal_func));
        end
      end
    end
  end

  bit init_done_seen;
  bit stale_bumped;
  bit lat_test;
  bit lat_armed;
  realtime grant_time[int unsigned];
  realtime last_beat_time;
  int unsigned issue_lat_max;
  int unsigned rx_lat_max;
  always @(posedge clk) begin
    if (!rst_n) init_done_seen <= 1'b0;
    else if (fetch_qctx_init_done) init_done_seen <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) cycle++;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: %s: watchdog", test_name);
      $fatal(1);
    end
  end

  task automatic create_sq(input int unsigned func, input int unsigned sqid);
    q_init_t e;
    e = '0;
    e.qid = QID_W'(sqid);
    e.func = FUNC_W'(func);
    e.size = QPTR_W'(RING_SIZE - 1);
    e.base = {sq_base[sqid], 12'h000};
    @(posedge clk);
    qctx_init_valid <= 1'b1;
    qctx_init <= e;
    @(posedge clk);
    qctx_init_valid <= 1'b0;
    while (!fetch_qctx_init_done) @(posedge clk);
  endtask

  task automatic wait_idle(input int unsigned limit);
    int unsigned start;
    start = cycle;
    while ((grant_pend.size() != 0 || done_total != recs.size()) && cycle - start < limit) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
  endtask

  // Random traffic over several SQs
  task automatic run_traffic(input int unsigned grants);
    int unsigned made;
    made = 0;
    while (made < grants) begin
      int unsigned f;
      int unsigned sq;
      @(posedge clk);
      if (grant_pend.size() < 4) begin
        f = $urandom_range(NUM_FUNC - 1);
        while (quiet_func[f]) f = $urandom_range(NUM_FUNC - 1);
        sq = NUM_FUNC + f * 4 + $urandom_range(3);
        if ($urandom_range(7) == 0) sq = f;
        if (make_grant(f, sq, $urandom_range(8, 1))) made++;
      end
    end
  endtask

  // One read on every tag at once, completions held until all 64 MRds have left
  task automatic every_tag_in_use(input string when);
    int unsigned mrd_start;
    int unsigned start;
    mrd_start = mrd_total;
    for (int k = 0; k < 64; k++) begin
      int unsigned f;
      f = k % NUM_FUNC;
      while (!make_grant(f, NUM_FUNC + f * 4 + (k / NUM_FUNC) % 4, 1)) @(posedge clk);
      recs[recs.size()-1].hold_cpl = 1;
    end
    start = cycle;
    while (mrd_total - mrd_start < 64 && cycle - start < 3000) @(posedge clk);
    if (mrd_total - mrd_start != 64)
      fail($sformatf("%0d of 64 tags in use %s", mrd_total - mrd_start, when));
    for (int i = 0; i < held_cpl.size(); i++) begin
      held_cpl[i].due = cycle;
      cpl_pool.push_back(held_cpl[i]);
    end
    held_cpl.delete();
    wait_idle(20000);
  endtask

  task automatic check_end();
    for (int q = 0; q < NUM_QUEUE; q++) begin
      if (done_q[q].size() != 0)
        fail($sformatf("SQ %0d has %0d fetches not done", q, done_q[q].size()));
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (credit_exp[f] != credit_seen[f]) begin
        fail($sformatf("function %0d credits %0d expected %0d", f, credit_seen[f], credit_exp[f]));
      end
      if (epoch_count[f] != 0)
        fail($sformatf("function %0d holds %0d translations", f, epoch_count[f]));
      if (fetch_fn_busy[f]) fail($sformatf("function %0d still busy", f));
    end
    // Every SQ head through the read port
    for (int q = 0; q < NUM_QUEUE; q++) begin
      @(posedge clk);
      cpl_fetch_sqhd_valid <= 1'b1;
      cpl_fetch_sqhd_qid   <= QID_W'(q);
      @(posedge clk);
      cpl_fetch_sqhd_valid <= 1'b0;
      #1;
      if (fetch_cpl_sqhd != QPTR_W'(sqhd_model[q])) begin
        fail($sformatf("SQHD of SQ %0d is %0d expected %0d", q, fetch_cpl_sqhd, sqhd_model[q]));
      end
    end
  endtask

  // SQHD polled every cycle while one SQ runs. A value read one cycle after its request must
  // count exactly the SQEs the tracker took up to and including the request cycle.
  bit poll_en;
  int unsigned poll_sq;
  int unsigned poll_reads;
  always @(posedge clk) begin
    if (rst_n && poll_en) begin
      cpl_fetch_sqhd_valid <= 1'b1;
      cpl_fetch_sqhd_qid   <= QID_W'(poll_sq);
    end
  end

  always @(posedge clk) begin
    if (rst_n && poll_en && cpl_fetch_sqhd_valid && (cpl_fetch_sqhd_qid == QID_W'(poll_sq))) begin
      #1;
      poll_reads++;
      if (fetch_cpl_sqhd != QPTR_W'(sqhd_model[poll_sq]))
        fail($sformatf("SQHD poll read %0d model %0d", fetch_cpl_sqhd, sqhd_model[poll_sq]));
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "fetch_ooo_rcb";
    begin
      string seed_text;
      seed = 1;
      if ($value$plusargs("seed=%s", seed_text)) begin
        seed = 17;
        foreach (seed_text[i]) seed = seed * 31 + seed_text[i];
      end
    end
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    ready_pct = 80;
    rsp_delay_max = 6;
    cpl_delay_max = 60;
    reverse_cpl = 0;
    split_header = 1;
    fail_func = '0;
    fatal_ok = '0;
    quiet_func = '0;
    poll_en = 0;
    express_pct = 0;
    track_stall = 0;
    express_taken = 0;
    express_on_normal = 0;
    normal_taken = 0;
    normal_before_express = 0;
    rst_n = 1'b0;
    arb_fetch_grant_valid = 1'b0;
    arb_fetch_grant = '0;
    fetch_arb_done_ready = 1'b0;
    fetch_atc_req_ready = 1'b0;
    atc_fetch_rsp_valid = 1'b0;
    atc_fetch_rsp = '0;
    fetch_tx_ready = 1'b0;
    rx_fetch_cpl_valid = 1'b0;
    rx_cpl_beat = '0;
    tx_rd_drop_valid = 1'b0;
    tx_rd_drop_tag = '0;
    fetch_track_sqe_ready = 1'b0;
    fetch_track_express_ready = 1'b0;
    qctx_init_valid = 1'b0;
    qctx_init = '0;
    cpl_fetch_sqhd_valid = 1'b0;
    cpl_fetch_sqhd_qid = '0;
    fw_glb_cfg = '0;
    fn_bme = '1;
    bme_cut_cycle = 0;
    bme_cut_func = 0;
    fw_glb_cfg.read_timeout = 24'd100000;
    fw_glb_cfg.quarantine_timeout = 24'd1000000;
    for (int f = 0; f < NUM_FUNC; f++) begin
      life_fn_gen[f] = GEN_W'(f * 3);
      life_fn_state[f] = FN_RUN;
      fn_rid[f] = 16'h0100 + 16'(f);
    end
    for (int q = 0; q < NUM_QUEUE; q++) begin
      sq_base[q] = PAGE_W'(52'h0000_8000_0000 + q * 16);
      sq_head[q] = 0;
      inflight[q] = 0;
      sqhd_model[q] = 0;
    end
    for (int i = 0; i < 64; i++) slot_busy[i] = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int q = 0; q < NUM_QUEUE; q++) create_sq(q < NUM_FUNC ? q : (q - NUM_FUNC) / 4, q);

    case (test_name)
      "fetch_ooo_rcb": begin
        run_traffic(600);
        wait_idle(100000);
      end
      "fetch_express": begin
        // Six finished slots of eight SQEs wait for a stalled tracker, then an express slot of
        // one SQE finishes. It must leave right after the slot already being streamed.
        ready_pct = 100;
        track_stall = 1;
        for (int k = 0; k < 6; k++) void'(make_grant(k % 3, NUM_FUNC + (k % 3) * 4 + k / 3, 8));
        repeat (300) @(posedge clk);
        express_pct = 100;
        void'(make_grant(3, NUM_FUNC + 12, 1));
        express_pct = 0;
        repeat (300) @(posedge clk);
        if (express_taken != 1) fail("express SQE not taken while the normal stream stalls");
        track_stall = 0;
        wait_idle(5000);
        $display("fetch: %0d SQEs ahead of the express one", normal_before_express);
        if (express_taken != 1 || normal_before_express > 8) begin
          fail($sformatf("express SQE after %0d others", normal_before_express));
        end
        // Random traffic with the flag on a fifth of the grants
        ready_pct = 80;
        express_pct = 20;
        run_traffic(600);
        wait_idle(100000);
        $display("fetch: %0d express SQEs carried, %0d of them on the normal stream", express_taken,
                 express_on_normal);
        if (express_taken < 50) fail("too few express grants");
      end
      "fetch_order4": begin
        // Four fetches of one SQ, completions in reverse issue order
        reverse_cpl = 1;
        ready_pct   = 100;
        for (int round = 0; round < 6; round++) begin
          for (int k = 0; k < 4; k++) void'(make_grant(1, NUM_FUNC + 5, 8));
          wait_idle(5000);
        end
      end
      "fetch_sqhd_port": begin
        poll_sq = NUM_FUNC + 2;
        poll_en = 1;
        for (int k = 0; k < 40; k++) begin
          while (!make_grant(0, poll_sq, $urandom_range(8, 1))) @(posedge clk);
          repeat ($urandom_range(20)) @(posedge clk);
        end
        wait_idle(20000);
        poll_en = 0;
        if (poll_reads < 100) fail("too few SQHD polls");
        // CQEs of a deleted SQ still carry its consumed head, and a new SQ starts from zero
        repeat (4) @(posedge clk);
        if (sqhd_model[poll_sq] == 0) fail("SQ head still zero before the delete");
        qctx_init_valid <= 1'b1;
        qctx_init <= '0;
        qctx_init.del <= 1'b1;
        qctx_init.qid <= QID_W'(poll_sq);
        @(posedge clk);
        qctx_init_valid <= 1'b0;
        while (!fetch_qctx_init_done) @(posedge clk);
        @(posedge clk);
        cpl_fetch_sqhd_valid <= 1'b1;
        cpl_fetch_sqhd_qid   <= QID_W'(poll_sq);
        @(posedge clk);
        cpl_fetch_sqhd_valid <= 1'b0;
        #1;
        if (fetch_cpl_sqhd != QPTR_W'(sqhd_model[poll_sq]))
          fail($sformatf(
               "SQHD after delete is %0d expected %0d", fetch_cpl_sqhd, sqhd_model[poll_sq]));
        create_sq(0, poll_sq);
        sqhd_model[poll_sq] = 0;
        sq_head[poll_sq] = 0;
      end
      "fetch_ram_ports": begin
        // A new SQ base read by a grant in the cycle after its write, every port of the SQ word
        // used back to back, and one SQHD lane polled while the other lanes of its word change
        int unsigned q;
        ready_pct = 100;
        reverse_cpl = 1;
        for (int round = 0; round < 4; round++) begin
          q_init_t e;
          q = NUM_FUNC + 4 + round;
          sq_base[q] = sq_base[q] + PAGE_W'((round + 1) * 256);
          e = '0;
          e.qid = QID_W'(q);
          e.func = FUNC_W'(1);
          e.size = QPTR_W'(RING_SIZE - 1);
          e.base = {sq_base[q], 12'h000};
          sq_head[q] = 0;
          sqhd_model[q] = 0;
          @(posedge clk);
          qctx_init_valid <= 1'b1;
          qctx_init <= e;
          @(posedge clk);
          qctx_init_valid <= 1'b0;
          // Held by the pending event, the grant is taken in the cycle after the base is written
          void'(make_grant(1, q, 8));
          while (!fetch_qctx_init_done) @(posedge clk);
          wait_idle(5000);
        end
        // Grants to one SQ in consecutive cycles, then two SQs taking turns
        for (int round = 0; round < 6; round++) begin
          for (int k = 0; k < 4; k++) void'(make_grant(1, NUM_FUNC + 4, $urandom_range(8, 1)));
          wait_idle(5000);
          for (int k = 0; k < 4; k++) begin
            void'(make_grant(1, NUM_FUNC + 4 + (k % 2), $urandom_range(8, 1)));
          end
          wait_idle(5000);
        end
        // Lane 0 of the word of SQs 8 to 11 is polled while all four take SQEs
        reverse_cpl = 0;
        poll_sq = NUM_FUNC + 4;
        poll_en = 1;
        for (int k = 0; k < 48; k++) begin
          while (!make_grant(1, NUM_FUNC + 4 + (k % 4), $urandom_range(8, 1))) @(posedge clk);
        end
        wait_idle(20000);
        poll_en = 0;
        if (poll_reads < 100) fail("too few SQHD polls");
      end
      "fetch_sqhd_stall": begin
        // Full grants while the tracker stalls often, so slots sit half delivered
        poll_sq   = NUM_FUNC + 3;
        poll_en   = 1;
        ready_pct = 20;
        for (int k = 0; k < 24; k++) begin
          while (!make_grant(0, poll_sq, 8)) @(posedge clk);
        end
        wait_idle(40000);
        poll_en = 0;
        if (poll_reads < 400) fail("too few SQHD polls");
        if (sqhd_model[poll_sq] != (24 * 8) % RING_SIZE) fail("SQ head at the end");
      end
      "fetch_init_stream": begin
        // Queue events meet a steady SQE stream to the tracker and must not wait for it to end
        int unsigned waited;
        int unsigned delivered_start;
        ready_pct = 100;
        rsp_delay_max = 1;
        cpl_delay_max = 4;
        quiet_func[3] = 1'b1;
        fork
          run_traffic(300);
        join_none
        repeat (100) @(posedge clk);
        delivered_start = delivered_total;
        for (int k = 0; k < 16; k++) begin
          q_init_t e;
          e = '0;
          e.is_cq = (k % 2 == 0);
          e.qid = QID_W'(e.is_cq ? NUM_FUNC + k : NUM_FUNC + 12 + (k / 2) % 4);
          e.func = FUNC_W'(3);
          e.size = QPTR_W'(RING_SIZE - 1);
          e.base = {sq_base[e.qid], 12'h000};
          @(posedge clk);
          qctx_init_valid <= 1'b1;
          qctx_init <= e;
          @(posedge clk);
          qctx_init_valid <= 1'b0;
          waited = 0;
          while (!fetch_qctx_init_done && waited < 200) begin
            @(posedge clk);
            waited++;
          end
          if (!fetch_qctx_init_done) fail($sformatf("queue event %0d not done in 200 cycles", k));
          repeat ($urandom_range(10)) @(posedge clk);
        end
        $display("SQEs delivered during the queue events: %0d", delivered_total - delivered_start);
        if (delivered_total - delivered_start < 30)
          fail("too little SQE traffic during the queue events");
        wait fork;
        wait_idle(50000);
      end
      "fetch_xlate_fail": begin
        fail_func = 4'b0010;
        fatal_ok  = 4'b0010;
        run_traffic(300);
        wait_idle(50000);
        if (fatal_seen[1] == 0) fail("no fatal for the failing function");
      end
      "fetch_late_cpl": begin
        int unsigned held_id;
        fw_glb_cfg.read_timeout = 24'd2000;
        fatal_ok = 4'b0100;
        // One read whose completion the host holds back
        void'(make_grant(2, NUM_FUNC + 9, 4));
        held_id = recs.size() - 1;
        recs[held_id].hold_cpl = 1;
        recs[held_id].must_deliver = 0;
        recs[held_id].must_discard = 1;
        wait_idle(20000);
        if (fatal_seen[2] != 1) fail("read timeout did not raise fatal once");
        // Enough traffic to cycle through every tag while it is quarantined
        life_fn_state[2] = FN_FATAL;
        quiet_func[2] = 1'b1;
        for (int k = 0; k < 3; k++) begin
          run_traffic(70);
          wait_idle(50000);
        end
        // The late completion arrives with stale data and must be dropped
        for (int i = 0; i < held_cpl.size(); i++) begin
          held_cpl[i].due = cycle;
          for (int j = 0; j < 8; j++) held_cpl[i].data[j] = {16{32'hdead_beef}};
          cpl_pool.push_back(held_cpl[i]);
        end
        held_cpl.delete();
        repeat (200) @(posedge clk);
        run_traffic(150);
        wait_idle(50000);
        if (fatal_seen[0] + fatal_seen[1] + fatal_seen[3] != 0)
          fail("fatal leaked to another function");
      end
      "fetch_reset_mid": begin
        // Block reset in the middle of traffic, then an init event in the first cycle after it
        fork
          run_traffic(150);
          begin
            repeat (300) @(posedge clk);
            rst_n <= 1'b0;
          end
        join_any
        disable fork;
        @(posedge clk);
        grant_pend.delete();
        grant_rec_pend.delete();
        atc_order.delete();
        atc_pend.delete();
        cpl_pool.delete();
        held_cpl.delete();
        cur_active = 0;
        for (int q = 0; q < NUM_QUEUE; q++) begin
          order_q[q].delete();
          done_q[q].delete();
          sq_head[q] = 0;
          inflight[q] = 0;
          sqhd_model[q] = 0;
        end
        for (int i = 0; i < 64; i++) slot_busy[i] = 0;
        for (int f = 0; f < NUM_FUNC; f++) begin
          credit_exp[f]  = 0;
          credit_seen[f] = 0;
          epoch_count[f] = 0;
        end
        recs.delete();
        done_total = 0;
        repeat (2) @(posedge clk);
        if (arb_fetch_grant_ready || fetch_tx_valid || fetch_track_sqe_valid || fetch_atc_req_valid ||
            fetch_arb_done_valid || fetch_fn_busy != '0) begin
          fail("outputs active during reset");
        end
        arb_fetch_grant_valid <= 1'b0;
        qctx_init_valid <= 1'b1;
        qctx_init.qid <= QID_W'(NUM_FUNC);
        qctx_init.is_cq <= 1'b0;
        qctx_init.del <= 1'b0;
        qctx_init.base <= {sq_base[NUM_FUNC], 12'h000};
        rst_n <= 1'b1;
        @(posedge clk);
        qctx_init_valid <= 1'b0;
        repeat (3) @(posedge clk);
        if (!init_done_seen) fail("init event in the first cycle after reset was not answered");
        for (int q = NUM_FUNC + 1; q < NUM_QUEUE; q++) create_sq((q - NUM_FUNC) / 4, q);
        for (int q = 0; q < NUM_FUNC; q++) create_sq(q, q);
        run_traffic(300);
        wait_idle(100000);
      end
      "fetch_stale": begin
        // Function 3 resets while its reads are in flight
        cpl_delay_max = 300;
        fork
          run_traffic(200);
          begin
            repeat (400) @(posedge clk);
            foreach (recs[i]) begin
              if (recs[i].func == 3) recs[i].must_deliver = 0;
            end
            life_fn_gen[3] = life_fn_gen[3] + 1'b1;
            stale_bumped   = 1;
          end
        join
        wait_idle(100000);
        if (!stale_bumped) fail("generation never moved");
        if (credit_seen[3] == 0) fail("no stale fetch was discarded");
      end
      "fetch_bme": begin
        // Function 2 loses bus mastering in mid-traffic. Reads already offered complete, later
        // ones are cut and their fetches end with credits returned and no fatal report.
        int unsigned cut_recs;
        cpl_delay_max = 100;
        fork
          run_traffic(400);
          begin
            repeat (300) @(posedge clk);
            foreach (recs[i]) begin
              if (recs[i].func == 2) recs[i].must_deliver = 0;
            end
            fn_bme[2] <= 1'b0;
            @(posedge clk);
            bme_cut_cycle = cycle;
            bme_cut_func = 2;
            quiet_func[2] = 1'b1;
            cut_recs = recs.size();
            for (int k = 0; k < 6; k++) begin
              while (!make_grant(2, NUM_FUNC + 8 + k % 4, 1 + k)) @(posedge clk);
              recs[recs.size()-1].must_deliver = 0;
              recs[recs.size()-1].must_discard = 1;
            end
          end
        join
        wait_idle(100000);
        $display("fetch: %0d SQEs of function 2 returned as credits", credit_seen[2]);
        if (credit_seen[2] == 0) fail("no fetch of function 2 was cut");
        for (int i = cut_recs; i < recs.size(); i++) begin
          if (recs[i].func == 2 && recs[i].delivered != 0) fail("cut fetch delivered SQEs");
        end
      end
      "fetch_tx_cut": begin
        // Reads of function 2 that TX cuts when bus mastering drops are reported by tag. Their
        // slots must end at once instead of waiting for the read timeout.
        int unsigned cut_count;
        cpl_delay_max = 200;
        fork
          run_traffic(300);
        join_none
        repeat (300) @(posedge clk);
        foreach (recs[i]) begin
          if (recs[i].func == 2) recs[i].must_deliver = 0;
        end
        fn_bme[2] <= 1'b0;
        quiet_func[2] = 1'b1;
        @(posedge clk);
        bme_cut_cycle = cycle;
        bme_cut_func = 2;
        cut_count = 0;
        for (int t = 0; t < 64; t++) begin
          int unsigned lines;
          if (!slot_busy[t] || recs[slot_rec[t]].func != 2) continue;
          if (cur_active && cur_cpl.tag == t) continue;
          lines = 0;
          foreach (cpl_pool[i]) if (cpl_pool[i].tag == t) lines += cpl_pool[i].lines;
          if (lines != recs[slot_rec[t]].count) continue;
          for (int i = cpl_pool.size() - 1; i >= 0; i--) begin
            if (cpl_pool[i].tag == t) cpl_pool.delete(i);
          end
          slot_busy[t] = 0;
          recs[slot_rec[t]].must_discard = 1;
          cut_count++;
          tx_rd_drop_valid <= 1'b1;
          tx_rd_drop_tag <= RD_TAG_W'(t);
          @(posedge clk);
        end
        tx_rd_drop_valid <= 1'b0;
        $display("fetch: %0d reads cut at TX", cut_count);

        if (cut_count == 0) fail("no read of function 2 was waiting to be cut");
        wait fork;
        wait_idle(5000);
      end
      "fetch_latency": begin
        // One read at a time, translation answered in one cycle, every port ready
        lat_test = 1;
        ready_pct = 100;
        rsp_delay_max = 0;
        cpl_delay_max = 0;
        split_header = 0;
        for (int k = 0; k < 20; k++) begin
          void'(make_grant(k % NUM_FUNC, NUM_FUNC + k % NUM_POOL, 1 + k % 8));
          wait_idle(2000);
        end
        $display("fetch: grant to MRd %0d cycles, last completion beat to SQE %0d cycles",
                 issue_lat_max, rx_lat_max);
        if (issue_lat_max > 8) fail($sformatf("grant to MRd took %0d cycles", issue_lat_max));
        if (rx_lat_max > 5) fail($sformatf("completion to SQE took %0d cycles", rx_lat_max));
      end
      "fetch_quar_timer": begin
        // The quarantined tag leaves its function idle and is not reused while its timer runs,
        // which the TX sink checks. Once the timer has ended every tag can be in use at once.
        int unsigned quar_tag;
        int unsigned timeout_cycle;
        fw_glb_cfg.read_timeout = 24'd1000;
        fw_glb_cfg.quarantine_timeout = 24'd3000;
        fatal_ok = 4'b1000;
        void'(make_grant(3, NUM_FUNC + 13, 2));
        recs[recs.size()-1].hold_cpl = 1;
        recs[recs.size()-1].must_deliver = 0;
        recs[recs.size()-1].must_discard = 1;
        while (fatal_seen[3] == 0 && cycle < 20000) @(posedge clk);
        timeout_cycle = cycle;
        wait_idle(20000);
        quar_tag = held_cpl[0].tag;
        if (fetch_fn_busy[3]) fail("quarantined tag keeps its function busy");
        while (cycle < timeout_cycle + 2000) begin
          run_traffic(10);
          wait_idle(2000);
        end
        while (cycle < timeout_cycle + 3200) @(posedge clk);
        slot_busy[quar_tag] = 0;
        held_cpl.delete();
        every_tag_in_use("after the quarantine timer");
        run_traffic(100);
        wait_idle(50000);
      end
      "fetch_quar_reset": begin
        // Function 3 is reset while one of its reads is quarantined. The reset must not wait for
        // the quarantine, and the late completion, carrying other data, must not reach the new
        // generation's fetches of the same SQ.
        int unsigned held_id;
        int unsigned grant_cycle;
        int unsigned idle_cycle;
        fw_glb_cfg.read_timeout = 24'd1000;
        fatal_ok = 4'b1000;
        cpl_delay_max = 100;
        grant_cycle = cycle;
        void'(make_grant(3, NUM_FUNC + 13, 4));
        held_id = recs.size() - 1;
        recs[held_id].hold_cpl = 1;
        recs[held_id].must_deliver = 0;
        recs[held_id].must_discard = 1;
        quiet_func[3] = 1'b1;
        run_traffic(60);
        while (fetch_fn_busy[3] && cycle < grant_cycle + 20000) @(posedge clk);
        idle_cycle = cycle;
        $display("fetch: function 3 idle %0d cycles after the grant, read timeout 1000",
                 idle_cycle - grant_cycle);
        if (fetch_fn_busy[3] || idle_cycle - grant_cycle > 1500)
          fail("function busy while only a quarantined read is held");
        if (fatal_seen[3] != 1) fail("read timeout did not raise fatal once");
        wait_idle(20000);
        if (held_cpl.size() == 0) fail("no completion was held back");

        // Reset of function 3, then its new generation fetches the same SQ while the late
        // completion arrives
        life_fn_gen[3] = life_fn_gen[3] + 1'b1;
        quiet_func[3]  = 1'b0;
        for (int k = 0; k < 6; k++) begin
          while (!make_grant(3, NUM_FUNC + 13, 1 + k)) @(posedge clk);
        end
        repeat (20) @(posedge clk);
        for (int i = 0; i < held_cpl.size(); i++) begin
          held_cpl[i].due = cycle;
          for (int j = 0; j < 8; j++) held_cpl[i].data[j] = {16{32'hdead_beef}};
          cpl_pool.push_back(held_cpl[i]);
        end
        held_cpl.delete();
        run_traffic(100);
        wait_idle(50000);
        if (recs[held_id].delivered != 0) fail("SQE of the quarantined read was delivered");
        every_tag_in_use("after the late completion");
        if (fatal_seen[0] + fatal_seen[1] + fatal_seen[2] != 0)
          fail("fatal leaked to another function");
      end
      default: begin
        $display("TEST FAILED: %s: unknown test", test_name);
        $fatal(1);
      end
    endcase

    check_end();
    if (delivered_total == 0) fail("nothing delivered");
    if (errors != 0) begin
      $display("TEST FAILED: %s: %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("fetch: %0d grants, %0d MRd, %0d SQEs delivered", recs.size(), mrd_total,
             delivered_total);
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
