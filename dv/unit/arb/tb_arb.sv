// Unit testbench for the two-level arbiter
module tb_arb;
  import bnv_pkg::*;

  localparam int unsigned NUM_FUNC = 8;
  localparam int unsigned NUM_POOL = 24;
  localparam int unsigned NUM_TAG = 512;
  localparam int unsigned NUM_QUEUE = NUM_FUNC + NUM_POOL;
  // From the fetch done that frees an SQ at the fetch limit to its next grant, arbiter idle
  localparam int unsigned RELIST_GRANT_CYCLES = 12;
  localparam int unsigned SHARED_TAGS = NUM_TAG - (TAG_RSV_PER_FUNC + TAG_ADMIN_PER_FUNC) * NUM_FUNC;

  logic clk;
  logic rst_n;

  logic regs_arb_db_valid;
  logic regs_arb_db_ready;
  db_event_t regs_arb_db;
  logic arb_fw_baddb_valid;
  baddb_t arb_fw_baddb;
  logic qctx_init_valid;
  q_init_t qctx_init;
  logic arb_qctx_init_done;
  logic arb_fetch_grant_valid;
  logic arb_fetch_grant_ready;
  grant_t arb_fetch_grant;
  logic fetch_arb_done_valid;
  logic fetch_arb_done_ready;
  fetch_done_t fetch_arb_done;
  logic fetch_arb_credit_valid;
  credit_rel_t fetch_arb_credit;
  logic track_arb_credit_valid;
  credit_rel_t track_arb_credit;
  logic track_arb_slot_valid;
  logic track_arb_slot_ready;
  slot_req_t track_arb_slot;
  logic arb_track_slot_grant_valid;
  logic [TAG_W-1:0] arb_track_slot_grant_tag;
  logic dma_arb_bytes_valid;
  logic [FUNC_W-1:0] dma_arb_bytes_func;
  logic [12:0] dma_arb_bytes_count;
  fn_state_e [NUM_FUNC-1:0] life_fn_state;
  logic [NUM_FUNC-1:0][GEN_W-1:0] life_fn_gen;
  logic [NUM_FUNC-1:0][31:0] regs_fn_cc;
  fn_cfg_t [NUM_FUNC-1:0] fw_fn_cfg;
  glb_cfg_t fw_glb_cfg;
  logic [ADMIT_W-1:0] admit_window;
  logic [NUM_FUNC-1:0][2:0] fn_mrrs;
  logic [NUM_FUNC-1:0] arb_fn_busy;

  bnv_arb #(
      .NUM_FUNC(NUM_FUNC),
      .NUM_POOL(NUM_POOL),
      .NUM_TAG (NUM_TAG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .regs_arb_db_valid(regs_arb_db_valid),
      .regs_arb_db_ready(regs_arb_db_ready),
      .regs_arb_db(regs_arb_db),
      .arb_fw_baddb_valid(arb_fw_baddb_valid),
      .arb_fw_baddb(arb_fw_baddb),
      .qctx_init_valid(qctx_init_valid),
      .qctx_init(qctx_init),
      .arb_qctx_init_done(arb_qctx_init_done),
      .arb_fetch_grant_valid(arb_fetch_grant_valid),
      .arb_fetch_grant_ready(arb_fetch_grant_ready),
      .arb_fetch_grant(arb_fetch_grant),
      .fetch_arb_done_valid(fetch_arb_done_valid),
      .fetch_arb_done_ready(fetch_arb_done_ready),
      .fetch_arb_done(fetch_arb_done),
      .fetch_arb_credit_valid(fetch_arb_credit_valid),
      .fetch_arb_credit(fetch_arb_credit),
      .track_arb_credit_valid(track_arb_credit_valid),
      .track_arb_credit(track_arb_credit),
      .track_arb_slot_valid(track_arb_slot_valid),
      .track_arb_slot_ready(track_arb_slot_ready),
      .track_arb_slot(track_arb_slot),
      .arb_track_slot_grant_valid(arb_track_slot_grant_valid),
      .arb_track_slot_grant_tag(arb_track_slot_grant_tag),
      .dma_arb_bytes_valid(dma_arb_bytes_valid),
      .dma_arb_bytes_func(dma_arb_bytes_func),
      .dma_arb_bytes_count(dma_arb_bytes_count),
      .life_fn_state(life_fn_state),
      .life_fn_gen(life_fn_gen),
      .regs_fn_cc(regs_fn_cc),
      .fw_fn_cfg(fw_fn_cfg),
      .fw_glb_cfg(fw_glb_cfg),
      .fw_arb_admit_window(admit_window),
      .fn_mrrs(fn_mrrs),
      .arb_fn_busy(arb_fn_busy)
  );

  // The drained condition of the express grant is internal to the function stage
  logic [NUM_FUNC-1:0] fn_drained;
  assign fn_drained = dut.u_fn.fn_drained;

  // Test control
  string test_name;
  int unsigned seed;
  string seed_text;
  longint unsigned cycle;
  longint unsigned watchdog_limit;
  int grant_ready_pct;
  int done_latency;
  int credit_latency;
  int done_jitter;
  // Fetch dones wait while held and then leave one per cycle
  bit done_hold;
  // Doorbells refused while running, counted while enabled
  bit count_refusals;
  int refusals;
  int done_refusals;
  bit flood_on;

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

  // Reference model state, written from the specification
  int sq_exists[NUM_QUEUE];
  int sq_func[NUM_QUEUE];
  int sq_cq[NUM_QUEUE];
  int sq_size[NUM_QUEUE];
  int sq_tail[NUM_QUEUE];
  int sq_head[NUM_QUEUE];
  int sq_fetching[NUM_QUEUE];
  int sq_granted[NUM_QUEUE];
  int cq_size[NUM_QUEUE];
  int cq_used[NUM_QUEUE];
  int cq_host_head[NUM_QUEUE];
  int cq_completed[NUM_QUEUE];
  bit cq_auto[NUM_QUEUE];
  longint cq_last_ring[NUM_QUEUE];
  int cq_batch;
  int fn_credits[NUM_FUNC];
  int fn_admin_credits[NUM_FUNC];
  // Window places by the specification: I/O commands granted and not freed, less those handed
  // back early by a reset, plus the express commands among them
  int fn_places[NUM_FUNC];
  int fn_orphan[NUM_FUNC];
  int fn_express[NUM_FUNC];
  int window_peak;
  int window_over;
  longint express_grants;
  longint fn_express_grants[NUM_FUNC];
  longint fn_io_grants[NUM_FUNC];
  longint admin_grants;
  longint fn_admin_grants[NUM_FUNC];
  longint fn_admin_grant_total[NUM_FUNC];
  bit hold_func[NUM_FUNC];
  int check_cap;
  longint fn_cmds[NUM_FUNC];
  longint total_cmds;
  longint total_grants;
  longint last_grant_cycle;
  int init_done_count;
  int baddb_count;
  baddb_t last_baddb;
  int slot_grants;
  logic [TAG_W-1:0] last_slot_tag;
  bit auto_topup;
  int topup_level;
  bit [NUM_QUEUE-1:0] topup_sq;
  longint db_accept_cycle[NUM_QUEUE];
  longint db_accept_grants[NUM_QUEUE];
  longint grant_seen_cycle[NUM_QUEUE];
  int max_grant_latency;
  int fetch_peak;
  longint gen_change_cycle;
  longint grants_at_reset;

  typedef struct {
    int sqid;
    int func;
    int count;
    bit express;
    longint due;
  } done_rec_t;

  typedef struct {
    int func;
    bit admin;
    int count;
    bit express;
    longint due;
  } credit_rec_t;

  db_event_t db_queue[$];
  int dma_queue[$];
  bit aer_model;
  int aer_waiting[NUM_QUEUE];
  int dma_count_queue[$];
  int lines_per_cmd;
  done_rec_t done_queue[$];
  credit_rec_t credit_queue[$];

  function automatic int ring_sub(input int a, input int b, input int size);
    return (a >= b) ? a - b : a - b + size + 1;
  endfunction

  // Configuration
  task automatic set_defaults();
    // The window is off unless a test sets it, because the scaled tracker never fills 512 places
    admit_window = '0;
    check_cap = 0;
    window_peak = 0;
    express_grants = 0;
    admin_grants = 0;
    fw_glb_cfg = '0;
    fw_glb_cfg.quantum_scale = 8'd1;
    for (int f = 0; f < NUM_FUNC; f++) begin
      fw_fn_cfg[f] = '0;
      fw_fn_cfg[f].weight = 4'd1;
      fw_fn_cfg[f].arb_burst = 3'd7;
      fw_fn_cfg[f].shared_cap = 12'(SHARED_TAGS / NUM_FUNC);
      life_fn_state[f] = FN_RUN;
      life_fn_gen[f] = '0;
      regs_fn_cc[f] = '0;
      fn_mrrs[f] = 3'd2;
      fn_credits[f] = 0;
      fn_admin_credits[f] = 0;
      fn_places[f] = 0;
      fn_orphan[f] = 0;
      fn_express[f] = 0;
      fn_express_grants[f] = 0;
      fn_io_grants[f] = 0;
      fn_admin_grants[f] = 0;
      hold_func[f] = 1'b0;
      fn_cmds[f] = 0;
    end
    for (int q = 0; q < NUM_QUEUE; q++) begin
      sq_exists[q] = 0;
      sq_fetching[q] = 0;
      sq_granted[q] = 0;
      cq_auto[q] = 1'b1;
      cq_completed[q] = 0;
      cq_last_ring[q] = 0;
      aer_waiting[q] = 0;
    end
  endtask

  task automatic send_init(input q_init_t ev);
    int count_before;
    int waited;
    count_before = init_done_count;
    @(negedge clk);
    qctx_init_valid = 1'b1;
    qctx_init = ev;
    @(negedge clk);
    qctx_init_valid = 1'b0;
    waited = 0;
    while (init_done_count == count_before) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) fail($sformatf("no init done for queue %0d", ev.qid));
    end
    repeat (3) @(negedge clk);
    if (init_done_count != count_before + 1) fail("init done count wrong");
  endtask

  task automatic create_cq(input int qid, input int func, input int size);
    q_init_t ev;
    ev = '0;
    ev.is_cq = 1'b1;
    ev.qid = QID_W'(qid);
    ev.host_qid = HQID_W'((qid < NUM_FUNC) ? 0 : qid - NUM_FUNC + 1);
    ev.func = FUNC_W'(func);
    ev.size = QPTR_W'(size);
    cq_size[qid] = size;
    cq_used[qid] = 0;
    cq_host_head[qid] = 0;
    cq_completed[qid] = 0;
    send_init(ev);
  endtask

  task automatic create_sq(input int qid, input int func, input int cqid, input int size,
                           input int prio);
    q_init_t ev;
    ev = '0;
    ev.qid = QID_W'(qid);
    ev.host_qid = HQID_W'((qid < NUM_FUNC) ? 0 : qid - NUM_FUNC + 1);
    ev.func = FUNC_W'(func);
    ev.size = QPTR_W'(size);
    ev.cqid = QID_W'(cqid);
    ev.prio = prio_e'(prio);
    sq_func[qid] = func;
    sq_cq[qid] = cqid;
    sq_size[qid] = size;
    sq_tail[qid] = 0;
    sq_head[qid] = 0;
    sq_fetching[qid] = 0;
    sq_granted[qid] = 0;
    send_init(ev);
    sq_exists[qid] = 1;
  endtask

  task automatic delete_sq(input int qid);
    q_init_t ev;
    ev = '0;
    ev.del = 1'b1;
    ev.qid = QID_W'(qid);
    ev.func = FUNC_W'(sq_func[qid]);
    ev.cqid = QID_W'(sq_cq[qid]);
    send_init(ev);
    sq_exists[qid] = 0;
    if (sq_fetching[qid] != 0) fail("SQ delete answered with a fetch in flight");
  endtask

  // Host side: post n new entries with one tail doorbell
  task automatic post_sq(input int qid, input int n);
    db_event_t ev;
    int space;
    space = sq_size[qid] - ring_sub(sq_tail[qid], sq_head[qid], sq_size[qid]);
    if (n > space) n = space;
    if (n == 0) return;
    sq_tail[qid] = (sq_tail[qid] + n) % (sq_size[qid] + 1);
    ev.func = FUNC_W'(sq_func[qid]);
    ev.is_cq = 1'b0;
    ev.qid = QID_W'(qid);
    ev.value = QPTR_W'(sq_tail[qid]);
    db_queue.push_back(ev);
  endtask

  task automatic free_cq(input int qid, input int n);
    db_event_t ev;
    cq_host_head[qid] = (cq_host_head[qid] + n) % (cq_size[qid] + 1);
    cq_used[qid] -= n;
    ev.func  = '0;
    ev.is_cq = 1'b1;
    ev.qid   = QID_W'(qid);
    ev.value = QPTR_W'(cq_host_head[qid]);
    db_queue.push_back(ev);
  endtask

  task automatic slot_request(input bit reserve, input int cqid, input int tag);
    int waited;
    @(negedge clk);
    track_arb_slot_valid = 1'b1;
    track_arb_slot.reserve = reserve;
    track_arb_slot.cqid = QID_W'(cqid);
    track_arb_slot.tag = TAG_W'(tag);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 200) fail("slot request never accepted");
    end while (!track_arb_slot_ready);
    @(negedge clk);
    track_arb_slot_valid = 1'b0;
    if (!reserve) cq_used[cqid] -= 1;
  endtask

  function automatic int pending_entries();
    int total;
    total = 0;
    for (int q = 0; q < NUM_QUEUE; q++) begin
      if (sq_exists[q] != 0) total += ring_sub(sq_tail[q], sq_head[q], sq_size[q]);
    end
    return total;
  endfunction

  function automatic longint total_grants_since_reset();
    return total_grants - grants_at_reset;
  endfunction

  function automatic bit quiet();
    return (db_queue.size() == 0) && (done_queue.size() == 0) && (credit_queue.size() == 0) &&
        !arb_fetch_grant_valid;
  endfunction

  task automatic wait_idle(input int max_cycles);
    int waited;
    int calm;
    waited = 0;
    calm   = 0;
    while (calm < 40) begin
      @(negedge clk);
      waited++;
      calm = (quiet() && ((cycle - last_grant_cycle) > 20)) ? calm + 1 : 0;
      if (waited > max_cycles) fail("no quiescence");
    end
  endtask

  task automatic check_all_granted(input string where);
    for (int q = 0; q < NUM_QUEUE; q++) begin
      if ((sq_exists[q] != 0) && (sq_head[q] != sq_tail[q])) begin
        fail($sformatf(
             "%s: SQ %0d left %0d entries ungranted",
             where,
             q,
             ring_sub(
                 sq_tail[q], sq_head[q], sq_size[q]
             )
             ));
      end
    end
  endtask

  // Grant rate over a measured window
  bit measure;
  longint db_accepted;
  longint meas_cycles;
  longint meas_grants;
  longint meas_last;
  int meas_max_gap;

  always @(posedge clk) begin
    if (rst_n && measure) begin
      meas_cycles++;
      if (arb_fetch_grant_valid && arb_fetch_grant_ready) begin
        meas_grants++;
        if ((meas_last != 0) && (int'(cycle - meas_last) > meas_max_gap)) begin
          meas_max_gap = int'(cycle - meas_last);
        end
        meas_last = cycle;
      end
    end
  end

  function automatic int first_due();
    for (int i = 0; i < credit_queue.size(); i++) begin
      if (credit_queue[i].due <= cycle) return i;
    end
    return -1;
  endfunction

  // Released commands leave the window, after any places a reset already handed back
  function automatic void release_model(input credit_rec_t c);
    fn_credits[c.func] -= c.count;
    if (c.admin) begin
      fn_admin_credits[c.func] -= c.count;
    end else begin
      int paid;
      paid = (c.count < fn_orphan[c.func]) ? c.count : fn_orphan[c.func];
      fn_orphan[c.func] -= paid;
      fn_places[c.func] -= c.count - paid;
      if (c.express) fn_express[c.func]--;
    end
  endfunction

  // A reset, a deletion or CFS hands a function's places back at once
  task automatic return_places(input int func);
    fn_orphan[func] += fn_places[func];
    fn_places[func] = 0;
    fn_express[func] = 0;
  endtask

  // Active for the cap: entries in its I/O SQs or I/O commands in flight
  function automatic bit fn_active_model(input int func);
    if ((fn_credits[func] - fn_admin_credits[func]) != 0) return 1'b1;
    for (int q = NUM_FUNC; q < NUM_QUEUE; q++) begin
      if ((sq_exists[q] != 0) && (sq_func[q] == func) && (sq_head[q] != sq_tail[q])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic longint grant_count_at(input int func);
    return fn_admin_grant_total[func];
  endfunction

  // Clock, reset and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) fail("watchdog expired");
  end

  // Fetch engine and tracker model: grants, fetch done, credit release
  always @(posedge clk) begin
    if (rst_n) begin
      if (arb_fetch_grant_valid && arb_fetch_grant_ready) begin
        grant_t g;
        int s;
        int avail;
        int free_slots;
        int limit;
        done_rec_t d;
        g = arb_fetch_grant;
        s = int'(g.sqid);
        if ((s >= NUM_QUEUE) || (sq_exists[s] == 0)) fail($sformatf("grant for absent SQ %0d", s));
        if (int'(g.func) != sq_func[s]) fail("grant function mismatch");
        if (int'(g.cqid) != sq_cq[s]) fail("grant CQ mismatch");
        if (int'(g.size) != sq_size[s]) fail("grant size mismatch");
        if ((g.gen != life_fn_gen[g.func]) && ((cycle - gen_change_cycle) > 8)) begin
          fail("grant generation mismatch");
        end
        if ((g.gen == life_fn_gen[g.func]) && (life_fn_state[g.func] != FN_RUN) &&
            ((cycle - gen_change_cycle) > 8)) begin
          fail($sformatf("grant for function %0d outside run state", g.func));
        end
        if (int'(g.head) != sq_head[s]) begin
          fail($sformatf("SQ %0d grant head %0d, expected %0d", s, g.head, sq_head[s]));
        end
        avail = ring_sub(sq_tail[s], sq_head[s], sq_size[s]);
        free_slots = cq_size[sq_cq[s]] - cq_used[sq_cq[s]];
        limit = 8;
        if ((sq_size[s] + 1 - sq_head[s]) < limit) limit = sq_size[s] + 1 - sq_head[s];
        if ((64 - (sq_head[s] % 64)) < limit) limit = 64 - (sq_head[s] % 64);
        if (g.count == 0) fail("grant of zero entries");
        if (int'(g.count) > avail)
          fail($sformatf("SQ %0d grant %0d > %0d posted", s, g.count, avail));
        if (int'(g.count) > free_slots) begin
          fail($sformatf("CQ %0d grant %0d > %0d free slots", sq_cq[s], g.count, free_slots));
        end
        if (int'(g.count) > limit) fail($sformatf("grant %0d past ring or page limit", g.count));
        if (int'(g.count) > (2 << fn_mrrs[g.func])) fail("grant above MRRS");
        if ((fw_fn_cfg[g.func].arb_burst != 3'd7) &&
            (int'(g.count) > (1 << fw_fn_cfg[g.func].arb_burst))) begin
          fail("grant above arbitration burst");
        end
        if (sq_fetching[s] >= SQ_FETCH_LIMIT) fail($sformatf("SQ %0d granted at the fetch limit", s));
        sq_fetching[s] += int'(g.count);
        if (sq_fetching[s] > fetch_peak) fetch_peak = sq_fetching[s];
        sq_head[s] = (sq_head[s] + g.count) % (sq_size[s] + 1);
        sq_granted[s] += g.count;
        cq_used[sq_cq[s]] += g.count;
        if (s < NUM_FUNC) begin
          // Admin lane: one command on an admin slot of its own, outside the window
          if (g.count != 1) fail($sformatf("admin SQ %0d granted %0d commands at once", s, g.count));
          if (g.express) fail("admin grant marked express");
          if (fn_admin_credits[g.func] >= TAG_ADMIN_PER_FUNC) begin
            fail($sformatf("function %0d admin grant past its %0d admin slots", g.func,
                           TAG_ADMIN_PER_FUNC));
          end
          fn_admin_credits[g.func] += 1;
          fn_admin_grants[g.func]++;
          fn_admin_grant_total[g.func] = total_grants + 1;
          admin_grants++;
        end else begin
          int occupancy;
          int weight_sum;
          int weight;
          int quantum;
          int window_used;
          int express_held;
          occupancy = fn_places[g.func];
          weight_sum = 0;
          for (int f = 0; f < NUM_FUNC; f++) begin
            if (fn_active_model(f)) begin
              weight_sum += (fw_fn_cfg[f].weight == 0) ? 1 : int'(fw_fn_cfg[f].weight);
            end
          end
          weight = (fw_fn_cfg[g.func].weight == 0) ? 1 : int'(fw_fn_cfg[g.func].weight);
          quantum = weight * ((fw_glb_cfg.quantum_scale == 0) ? 1 : int'(fw_glb_cfg.quantum_scale));
          if (g.express) begin
            // Express: one command for a function with nothing in flight
            if (g.count != 1) fail($sformatf("express grant of %0d commands", g.count));
            if ((fn_credits[g.func] - fn_admin_credits[g.func]) != 0) begin
              fail($sformatf("express grant for function %0d with %0d commands in flight", g.func,
                             fn_credits[g.func] - fn_admin_credits[g.func]));
            end
            fn_express[g.func]++;
            fn_express_grants[g.func]++;
            express_grants++;
          end else if ((admit_window != '0) && (check_cap != 0)) begin
            // The cap before the grant, with S from functions backlogged since long before
            if (occupancy * weight_sum > int'(admit_window) * weight + quantum * weight_sum) begin
              fail($sformatf("function %0d granted at occupancy %0d over its cap (S %0d)", g.func,
                             occupancy, weight_sum));
            end
          end
          fn_places[g.func] += int'(g.count);
          fn_io_grants[g.func]++;
          window_used = 0;
          express_held = 0;
          for (int f = 0; f < NUM_FUNC; f++) begin
            window_used += fn_places[f];
            express_held += fn_express[f];
          end
          if (window_used > window_peak) window_peak = window_used;
          if ((admit_window != '0) && (window_used > int'(admit_window) + 7 + express_held)) begin
            fail($sformatf("window holds %0d with W %0d and %0d express commands", window_used,
                           admit_window, express_held));
          end
        end
        fn_credits[g.func] += g.count;
        begin
          int total_used;
          int regular;
          int shared_total;
          total_used = 0;
          shared_total = 0;
          for (int f = 0; f < NUM_FUNC; f++) begin
            total_used += fn_credits[f];
            regular = fn_credits[f] - fn_admin_credits[f];
            if (regular > TAG_RSV_PER_FUNC) shared_total += regular - TAG_RSV_PER_FUNC;
          end
          regular = fn_credits[g.func] - fn_admin_credits[g.func];
          if (regular > TAG_RSV_PER_FUNC + fw_fn_cfg[g.func].shared_cap) begin
            fail($sformatf("function %0d over its tracker credits", g.func));
          end
          if (shared_total > SHARED_TAGS) fail("shared pool over-committed");
          if (total_used > NUM_TAG) fail("tracker over-committed");
        end
        fn_cmds[g.func] += g.count;
        total_cmds += g.count;
        total_grants++;
        last_grant_cycle = cycle;
        grant_seen_cycle[s] = cycle;
        d.sqid = s;
        d.func = int'(g.func);
        d.count = int'(g.count);
        d.express = g.express;
        d.due = cycle + done_latency;
        done_queue.push_back(d);
      end
      arb_fetch_grant_ready <= ($urandom_range(99) < grant_ready_pct);

      // Fetch done in issue order
      if (fetch_arb_done_valid && fetch_arb_done_ready) begin
        done_rec_t   d;
        credit_rec_t c;
        d = done_queue.pop_front();
        sq_fetching[d.sqid] -= d.count;
        if (lines_per_cmd != 0) begin
          dma_queue.push_back(d.func);
          dma_count_queue.push_back(d.count * lines_per_cmd);
        end
        cq_completed[sq_cq[d.sqid]] += d.count;
        c.func  = d.func;
        c.admin = (d.sqid < NUM_FUNC);
        c.count = d.count;
        c.express = d.express;
        c.due   = cycle + credit_latency;
        if (hold_func[d.func] && !c.admin) c.due = cycle + 64'd1_000_000_000;
        credit_queue.push_back(c);
      end
      if (count_refusals && regs_arb_db_valid && !regs_arb_db_ready) refusals++;
      if (fetch_arb_done_valid && !fetch_arb_done_ready) done_refusals++;
      if (!done_hold && (done_queue.size() != 0) && (done_queue[0].due <= cycle) &&
          !(fetch_arb_done_valid && !fetch_arb_done_ready)) begin
        fetch_arb_done_valid <= 1'b1;
        fetch_arb_done.sqid  <= QID_W'(done_queue[0].sqid);
        fetch_arb_done.count <= GRANT_W'(done_queue[0].count);
      end else if (fetch_arb_done_valid && fetch_arb_done_ready) begin
        fetch_arb_done_valid <= 1'b0;
      end

      // Lines moved, reported per fetch
      dma_arb_bytes_valid <= 1'b0;
      if (dma_queue.size() != 0) begin
        dma_arb_bytes_valid <= 1'b1;
        dma_arb_bytes_func  <= FUNC_W'(dma_queue.pop_front());
        dma_arb_bytes_count <= 13'(dma_count_queue.pop_front());
      end

      // Credits back on two lanes, both may pulse in one cycle. Commands that the back end holds
      // do not hold up the ones behind them.
      track_arb_credit_valid <= 1'b0;
      fetch_arb_credit_valid <= 1'b0;
      if (first_due() >= 0) begin
        credit_rec_t c;
        c = credit_queue[first_due()];
        credit_queue.delete(first_due());
        track_arb_credit_valid <= 1'b1;
        track_arb_credit.func  <= FUNC_W'(c.func);
        track_arb_credit.admin <= c.admin;
        track_arb_credit.count <= GRANT_W'(c.count);
        release_model(c);
        if (first_due() >= 0) begin
          c = credit_queue[first_due()];
          credit_queue.delete(first_due());
          fetch_arb_credit_valid <= 1'b1;
          fetch_arb_credit.func  <= FUNC_W'(c.func);
          fetch_arb_credit.admin <= c.admin;
          fetch_arb_credit.count <= GRANT_W'(c.count);
          release_model(c);
        end
      end

      // Doorbells
      if (regs_arb_db_valid && regs_arb_db_ready) begin
        db_event_t ev;
        db_accepted++;
        ev = db_queue.pop_front();
        if (!ev.is_cq) begin
          db_accept_cycle[ev.qid] = cycle;
          db_accept_grants[ev.qid] = total_grants;
        end
      end
      if (db_queue.size() != 0) begin
        regs_arb_db_valid <= 1'b1;
        regs_arb_db <= db_queue[0];
      end else begin
        regs_arb_db_valid <= 1'b0;
      end
      if (regs_arb_db_valid && !regs_arb_db_ready && (regs_arb_db != db_queue[0])) begin
        fail("doorbell payload changed while waiting");
      end

      // Host drains completed entries of CQs that it services
      for (int c = 0; c < NUM_QUEUE; c++) begin
        if (cq_auto[c] && (cq_completed[c] != 0) &&
            ((cq_completed[c] >= cq_batch) || ((cycle - cq_last_ring[c]) > 32))) begin
          free_cq(c, cq_completed[c]);
          cq_completed[c] = 0;
          cq_last_ring[c] = cycle;
        end
      end

      // Keep backlogged SQs topped up
      if (auto_topup) begin
        for (int q = 0; q < NUM_QUEUE; q++) begin
          if (topup_sq[q] && (ring_sub(sq_tail[q], sq_head[q], sq_size[q]) < topup_level)) begin
            post_sq(q, topup_level);
          end
        end
      end

      if (arb_qctx_init_done) init_done_count++;
      if (arb_fw_baddb_valid) begin
        baddb_count++;
        last_baddb = arb_fw_baddb;
      end
      if (arb_track_slot_grant_valid) begin
        slot_grants++;
        last_slot_tag = arb_track_slot_grant_tag;
        if (aer_model) begin
          int c;
          c = int'(arb_track_slot_grant_tag);
          if (aer_waiting[c] == 0) fail("slot granted without a request");
          if (cq_used[c] >= cq_size[c]) fail("slot granted on a full CQ");
          aer_waiting[c]--;
          cq_used[c]++;
          cq_completed[c]++;
        end
      end
    end
  end

  // Tests
  task automatic test_race();
    int total;
    create_cq(NUM_FUNC, 0, 63);
    create_sq(NUM_FUNC, 0, NUM_FUNC, 31, 2);
    total = 0;
    for (int lat = 0; lat < 6; lat++) begin
      done_latency = lat;
      for (int offset = 0; offset < 14; offset++) begin
        for (int burst = 1; burst <= 3; burst++) begin
          post_sq(NUM_FUNC, burst);
          repeat (offset) @(negedge clk);
          post_sq(NUM_FUNC, 1);
          repeat (offset % 3) @(negedge clk);
          post_sq(NUM_FUNC, 2);
          total += burst + 3;
          wait_idle(2000);
          check_all_granted($sformatf("latency %0d offset %0d", lat, offset));
        end
      end
    end
    if (sq_granted[NUM_FUNC] != total) fail("granted count differs from posted count");
  endtask

  task automatic test_deep();
    create_cq(NUM_FUNC, 0, 63);
    create_sq(NUM_FUNC, 0, NUM_FUNC, 63, 2);
    done_latency = 30;
    post_sq(NUM_FUNC, 20);
    wait_idle(2000);
    check_all_granted("deep submit");
    if (sq_granted[NUM_FUNC] != 20) fail("deep submit did not grant 20");
  endtask

  task automatic test_idle_latency();
    create_cq(NUM_FUNC, 0, 63);
    create_sq(NUM_FUNC, 0, NUM_FUNC, 63, 2);
    max_grant_latency = 0;
    for (int i = 0; i < 20; i++) begin
      longint start;
      post_sq(NUM_FUNC, 1);
      @(posedge clk);
      while (!(regs_arb_db_valid && regs_arb_db_ready)) @(posedge clk);
      start = cycle;
      while (!arb_fetch_grant_valid) @(posedge clk);
      if (int'(cycle - start) > max_grant_latency) max_grant_latency = int'(cycle - start);
      wait_idle(500);
    end
    $display("idle doorbell to grant: %0d cycles", max_grant_latency);
    if (max_grant_latency > 6) fail($sformatf("idle latency %0d cycles", max_grant_latency));
  endtask

  // Eight SQs share a CQ of three usable slots; the host frees slots at a swept offset after a grant
  task automatic test_park_sweep();
    int cq;
    cq = NUM_FUNC;
    create_cq(cq, 0, 3);
    for (int i = 0; i < 8; i++) create_sq(NUM_FUNC + i, 0, cq, 15, i % 4);
    cq_auto[cq]  = 1'b0;
    done_latency = 1;
    for (int offset = 0; offset < 16; offset++) begin
      for (int i = 0; i < 8; i++) post_sq(NUM_FUNC + i, 1 + (offset + i) % 3);
      while (pending_entries() != 0) begin
        longint seen;
        int waited;
        seen   = last_grant_cycle;
        waited = 0;
        while ((last_grant_cycle == seen) && (cq_used[cq] < 3)) begin
          @(negedge clk);
          if (++waited > 500) fail($sformatf("offset %0d: grants stopped", offset));
        end
        repeat (offset) @(negedge clk);
        waited = 0;
        while ((cq_completed[cq] == 0) && (pending_entries() != 0)) begin
          @(negedge clk);
          if (++waited > 500) fail($sformatf("offset %0d: no completions", offset));
        end
        if (cq_completed[cq] != 0) begin
          free_cq(cq, cq_completed[cq]);
          cq_completed[cq] = 0;
        end
      end
      wait_idle(2000);
      if (cq_completed[cq] != 0) begin
        free_cq(cq, cq_completed[cq]);
        cq_completed[cq] = 0;
      end
      check_all_granted($sformatf("park offset %0d", offset));
    end
  endtask

  // Eight SQs on a CQ the host stops draining, other CQs and functions keep flowing
  task automatic test_undrained_cq();
    int stuck_cq;
    int flow_cq;
    longint start;
    stuck_cq = NUM_FUNC;
    flow_cq  = NUM_FUNC + 1;
    create_cq(stuck_cq, 0, 7);
    create_cq(flow_cq, 0, 31);
    create_cq(NUM_FUNC + 2, 1, 31);
    for (int i = 0; i < 8; i++) create_sq(NUM_FUNC + 3 + i, 0, stuck_cq, 31, 2);
    create_sq(NUM_FUNC + 11, 0, flow_cq, 63, 2);
    create_sq(NUM_FUNC + 12, 0, flow_cq, 63, 2);
    create_sq(NUM_FUNC + 13, 1, NUM_FUNC + 2, 63, 2);
    cq_auto[stuck_cq] = 1'b0;
    fw_glb_cfg.quantum_scale = 8'd8;
    done_latency = 3;
    for (int i = 0; i < 8; i++) post_sq(NUM_FUNC + 3 + i, 20);
    repeat (100) @(negedge clk);
    start = cycle;
    for (int round = 0; round < 20; round++) begin
      post_sq(NUM_FUNC + 11, 30);
      post_sq(NUM_FUNC + 12, 30);
      post_sq(NUM_FUNC + 13, 30);
      while ((sq_head[NUM_FUNC+11] != sq_tail[NUM_FUNC+11]) ||
             (sq_head[NUM_FUNC+12] != sq_tail[NUM_FUNC+12]) ||
             (sq_head[NUM_FUNC+13] != sq_tail[NUM_FUNC+13])) begin
        @(negedge clk);
        if ((cycle - start) > 20000) fail("SQs on other CQs stalled behind the full CQ");
      end
    end
    if (cq_used[stuck_cq] != 7) begin
      fail($sformatf("full CQ holds %0d reservations, expected 7", cq_used[stuck_cq]));
    end
    $display("flowing SQs took 1800 commands in %0d cycles beside the full CQ", cycle - start);
    cq_auto[stuck_cq] = 1'b1;
    wait_idle(20000);
    check_all_granted("after draining the full CQ");
  endtask

  // Weighted share with every function backlogged
  task automatic test_share();
    longint window_start[NUM_FUNC];
    longint window_total;
    int weight_sum;
    weight_sum = 0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      fw_fn_cfg[f].weight = 4'(f + 1);
      weight_sum += f + 1;
      create_cq(NUM_FUNC + 3 * f, f, 255);
      create_sq(NUM_FUNC + 3 * f + 1, f, NUM_FUNC + 3 * f, 255, 2);
      create_sq(NUM_FUNC + 3 * f + 2, f, NUM_FUNC + 3 * f, 255, 3);
      topup_sq[NUM_FUNC+3*f+1] = 1'b1;
      topup_sq[NUM_FUNC+3*f+2] = 1'b1;
    end
    // Commands stay in flight long enough that no function runs dry, as the share bound assumes
    done_latency = 2;
    credit_latency = 60;
    cq_batch = 16;
    topup_level = 64;
    auto_topup = 1'b1;
    while (total_cmds < 4096) @(negedge clk);
    for (int w = 0; w < 4; w++) begin
      for (int f = 0; f < NUM_FUNC; f++) window_start[f] = fn_cmds[f];
      window_total = total_cmds;
      while (total_cmds < window_total + 16384) @(negedge clk);
      window_total = total_cmds - window_total;
      for (int f = 0; f < NUM_FUNC; f++) begin
        real share;
        real expect_share;
        share = real'(fn_cmds[f] - window_start[f]) / real'(window_total);
        expect_share = real'(f + 1) / real'(weight_sum);
        if ((share > expect_share * 1.05) || (share < expect_share * 0.95)) begin
          fail($sformatf("window %0d function %0d share %f, expected %f", w, f, share, expect_share
               ));
        end
      end
      $display("window %0d: %0d commands, shares within 5%%", w, window_total);
    end
    auto_topup = 1'b0;
  endtask

  // Asynchronous Event Request slot return and reservation on the admin CQ
  task automatic test_aer_slot();
    int waited;
    create_cq(0, 0, 3);
    create_sq(0, 0, 0, 15, 0);
    cq_auto[0]   = 1'b0;
    done_latency = 1;
    post_sq(0, 4);
    repeat (60) @(negedge clk);
    if (sq_granted[0] != 3) fail($sformatf("admin SQ granted %0d, expected 3", sq_granted[0]));
    slot_request(1'b0, 0, 0);
    repeat (40) @(negedge clk);
    if (sq_granted[0] != 4) fail("returned slot did not wake the parked admin SQ");
    slot_request(1'b1, 0, 12'h123);
    repeat (40) @(negedge clk);
    if (slot_grants != 0) fail("slot granted on a full CQ");
    free_cq(0, 1);
    cq_completed[0] -= 1;
    waited = 0;
    while (slot_grants == 0) begin
      @(negedge clk);
      if (++waited > 100) fail("slot request not answered after the host freed a slot");
    end
    if (last_slot_tag != 12'h123) fail("slot grant carries the wrong tag");
    cq_used[0] += 1;
    slot_request(1'b1, 0, 12'h045);
    repeat (20) @(negedge clk);
    if (slot_grants != 1) fail("second slot granted on a full CQ");
    free_cq(0, 2);
    cq_completed[0] -= 2;
    waited = 0;
    while (slot_grants == 1) begin
      @(negedge clk);
      if (++waited > 100) fail("second slot request not answered");
    end
    if (last_slot_tag != 12'h045) fail("second slot grant carries the wrong tag");
    cq_used[0] += 1;
  endtask

  // SQ deleted while parked on a full CQ
  task automatic test_delete_parked();
    int cq;
    int victim;
    int granted_before;
    cq = NUM_FUNC;
    victim = NUM_FUNC + 2;
    create_cq(cq, 0, 2);
    for (int i = 1; i <= 3; i++) create_sq(NUM_FUNC + i, 0, cq, 15, 2);
    cq_auto[cq]  = 1'b0;
    done_latency = 1;
    for (int i = 1; i <= 3; i++) post_sq(NUM_FUNC + i, 3);
    repeat (60) @(negedge clk);
    if (cq_used[cq] != 2) fail("CQ not full before the delete");
    granted_before = sq_granted[victim];
    delete_sq(victim);
    cq_auto[cq] = 1'b1;
    wait_idle(4000);
    if (sq_granted[victim] != granted_before) fail("deleted SQ granted after its delete");
    check_all_granted("after delete");
  endtask

  // Queue-depth-1 function beside saturated functions
  task automatic test_qd1_load();
    int lat;
    int worst;
    for (int f = 0; f < NUM_FUNC - 1; f++) begin
      fw_fn_cfg[f].weight = 4'd8;
      create_cq(NUM_FUNC + 2 * f, f, 255);
      create_sq(NUM_FUNC + 2 * f + 1, f, NUM_FUNC + 2 * f, 255, 2);
      topup_sq[NUM_FUNC+2*f+1] = 1'b1;
    end
    create_cq(NUM_FUNC + 20, NUM_FUNC - 1, 63);
    create_sq(NUM_FUNC + 21, NUM_FUNC - 1, NUM_FUNC + 20, 63, 2);
    done_latency = 6;
    credit_latency = 40;
    topup_level = 64;
    auto_topup = 1'b1;
    repeat (500) @(negedge clk);
    worst = 0;
    for (int i = 0; i < 200; i++) begin
      longint seen;
      seen = grant_seen_cycle[NUM_FUNC+21];
      post_sq(NUM_FUNC + 21, 1);
      while (grant_seen_cycle[NUM_FUNC+21] == seen) @(negedge clk);
      lat = int'(grant_seen_cycle[NUM_FUNC+21] - db_accept_cycle[NUM_FUNC+21]);
      if (lat > worst) worst = lat;
      repeat (50 + (i % 7)) @(negedge clk);
    end
    auto_topup = 1'b0;
    $display("queue-depth-1 doorbell to grant beside 7 saturated functions: worst %0d cycles",
             worst);
    if (worst > 24) fail($sformatf("queue-depth-1 latency %0d cycles", worst));
  endtask

  // Invalid doorbells that pass the fetch head or free more CQ slots than reserved
  task automatic test_bad_doorbell();
    db_event_t ev;
    int waited;
    create_cq(NUM_FUNC, 0, 3);
    create_sq(NUM_FUNC + 1, 0, NUM_FUNC, 15, 2);
    create_cq(NUM_FUNC + 2, 0, 15);
    create_sq(NUM_FUNC + 3, 0, NUM_FUNC + 2, 15, 2);
    cq_auto[NUM_FUNC] = 1'b0;
    cq_auto[NUM_FUNC+2] = 1'b0;
    done_latency = 2;
    post_sq(NUM_FUNC + 1, 6);
    post_sq(NUM_FUNC + 3, 2);
    repeat (40) @(negedge clk);
    if (sq_head[NUM_FUNC+1] != 3) fail("SQ did not stop at the CQ limit");
    // Tail 4 lies behind the tail copy 6 counting from the fetch head 3
    ev.func  = '0;
    ev.is_cq = 1'b0;
    ev.qid   = QID_W'(NUM_FUNC + 1);
    ev.value = 16'd4;
    db_queue.push_back(ev);
    waited = 0;
    while (baddb_count == 0) begin
      @(negedge clk);
      if (++waited > 50) fail("tail behind the tail copy not reported");
    end
    if ((last_baddb.reason != BADDB_PASSES_HEAD) || last_baddb.is_cq ||
        (last_baddb.host_qid != 16'd2) || (last_baddb.value != 16'd4)) begin
      fail("wrong report for an SQ tail that passes the head");
    end
    // CQ head advancing 5 slots with 2 reserved
    ev.is_cq = 1'b1;
    ev.qid   = QID_W'(NUM_FUNC + 2);
    ev.value = 16'd5;
    db_queue.push_back(ev);
    waited = 0;
    while (baddb_count == 1) begin
      @(negedge clk);
      if (++waited > 50) fail("CQ head past the reserved slots not reported");
    end
    if ((last_baddb.reason != BADDB_PASSES_HEAD) || !last_baddb.is_cq ||
        (last_baddb.host_qid != 16'd3) || (last_baddb.value != 16'd5)) begin
      fail("wrong report for a CQ head that passes the tail");
    end
    // State untouched: valid traffic continues
    cq_auto[NUM_FUNC]   = 1'b1;
    cq_auto[NUM_FUNC+2] = 1'b1;
    post_sq(NUM_FUNC + 3, 5);
    wait_idle(2000);
    check_all_granted("after invalid doorbells");
    if (baddb_count != 2) fail("extra invalid doorbell reports");
    baddb_count = 0;
  endtask

  // Function reset with SQs ready and parked, then delete and re-create its queues
  task automatic test_fn_reset();
    longint flows;
    create_cq(NUM_FUNC, 1, 3);
    create_sq(NUM_FUNC + 1, 1, NUM_FUNC, 31, 2);
    create_sq(NUM_FUNC + 2, 1, NUM_FUNC, 31, 3);
    create_sq(NUM_FUNC + 3, 1, NUM_FUNC, 31, 1);
    create_cq(NUM_FUNC + 4, 0, 63);
    create_sq(NUM_FUNC + 5, 0, NUM_FUNC + 4, 255, 2);
    create_sq(NUM_FUNC + 6, 1, NUM_FUNC + 4, 255, 2);
    cq_auto[NUM_FUNC] = 1'b0;
    topup_sq[NUM_FUNC+5] = 1'b1;
    topup_sq[NUM_FUNC+6] = 1'b1;
    topup_level = 32;
    auto_topup = 1'b1;
    done_latency = 20;
    for (int i = 1; i <= 3; i++) post_sq(NUM_FUNC + i, 10);
    repeat (200) @(negedge clk);
    // Reset function 1 while its SQs are listed, parked and fetching
    @(negedge clk);
    life_fn_state[1] = FN_RESET;
    life_fn_gen[1] = life_fn_gen[1] + 1'b1;
    gen_change_cycle = cycle;
    topup_sq[NUM_FUNC+6] = 1'b0;
    flows = fn_cmds[0];
    repeat (300) @(negedge clk);
    if (fn_cmds[0] == flows) fail("function 0 stopped during the reset of function 1");
    for (int i = 1; i <= 3; i++) delete_sq(NUM_FUNC + i);
    delete_sq(NUM_FUNC + 6);
    begin
      q_init_t ev;
      ev = '0;
      ev.del = 1'b1;
      ev.is_cq = 1'b1;
      ev.qid = QID_W'(NUM_FUNC);
      ev.func = 3'd1;
      send_init(ev);
    end
    // Enable again and run fresh queues
    life_fn_state[1]  = FN_RUN;
    cq_auto[NUM_FUNC] = 1'b1;
    create_cq(NUM_FUNC, 1, 15);
    create_sq(NUM_FUNC + 1, 1, NUM_FUNC, 31, 2);
    post_sq(NUM_FUNC + 1, 25);
    auto_topup = 1'b0;
    wait_idle(5000);
    check_all_granted("after function reset");
  endtask

  // Class order inside a function under weighted round robin with urgent
  task automatic test_wrr();
    int turns[5];
    int sq_of_class[5];
    longint seen;
    regs_fn_cc[0][13:11] = 3'b001;
    fw_fn_cfg[0].arb_burst = 3'd0;
    fw_fn_cfg[0].wrr_high = 8'd3;
    fw_fn_cfg[0].wrr_medium = 8'd1;
    fw_fn_cfg[0].wrr_low = 8'd0;
    fw_glb_cfg.quantum_scale = 8'd16;
    create_cq(0, 0, 255);
    create_sq(0, 0, 0, 63, 0);
    sq_of_class[0] = 0;
    for (int p = 0; p < 4; p++) begin
      create_sq(NUM_FUNC + p, 0, 0, 255, p);
      sq_of_class[p+1] = NUM_FUNC + p;
    end
    done_latency = 1;
    post_sq(0, 10);
    for (int p = 0; p < 4; p++) post_sq(NUM_FUNC + p, 20);
    // Urgent goes first by strict priority, and the admin lane takes every other grant meanwhile
    while (sq_granted[NUM_FUNC] < 20) begin
      @(negedge clk);
      for (int p = 1; p < 4; p++) begin
        if (sq_granted[NUM_FUNC+p] != 0) fail("lower class served before urgent drained");
      end
      if ((sq_granted[0] < 10) && (sq_granted[NUM_FUNC] > sq_granted[0] + 1)) begin
        fail($sformatf("admin lane passed over: %0d admin, %0d urgent", sq_granted[0],
                       sq_granted[NUM_FUNC]));
      end
      if (cycle > 5000) fail("urgent class did not drain");
    end
    if (sq_granted[0] != 10) fail("admin commands left when urgent drained");
    // High, medium and low by weights 4, 2 and 1 in single-command turns
    for (int p = 1; p < 4; p++) begin
      topup_sq[NUM_FUNC+p] = 1'b1;
    end
    topup_level = 32;
    auto_topup  = 1'b1;
    for (int i = 0; i < 5; i++) turns[i] = sq_granted[sq_of_class[i]];
    seen = total_cmds;
    while (total_cmds < seen + 700) @(negedge clk);
    auto_topup = 1'b0;
    for (int i = 2; i < 5; i++) turns[i] = sq_granted[sq_of_class[i]] - turns[i];
    $display("high %0d medium %0d low %0d", turns[2], turns[3], turns[4]);
    if ((turns[2] < 390) || (turns[2] > 410) || (turns[3] < 190) || (turns[3] > 210) ||
        (turns[4] < 90) || (turns[4] > 110)) begin
      fail("weighted round robin shares off 4:2:1");
    end
  endtask

  // IOPS bucket caps one function while another is unlimited
  task automatic test_iops();
    longint start;
    longint cmds0;
    longint cmds1;
    real rate;
    fw_fn_cfg[0].iops_rate   = 16'd128;
    fw_fn_cfg[0].iops_burst  = 16'd4;
    fw_glb_cfg.quantum_scale = 8'd8;
    for (int f = 0; f < 2; f++) begin
      create_cq(NUM_FUNC + 2 * f, f, 255);
      create_sq(NUM_FUNC + 2 * f + 1, f, NUM_FUNC + 2 * f, 255, 2);
      topup_sq[NUM_FUNC+2*f+1] = 1'b1;
    end
    topup_level = 64;
    auto_topup  = 1'b1;
    repeat (500) @(negedge clk);
    start = cycle;
    cmds0 = fn_cmds[0];
    cmds1 = fn_cmds[1];
    repeat (8000) @(negedge clk);
    auto_topup = 1'b0;
    // 128/256 commands per visit, one visit every NUM_FUNC cycles
    rate = real'(fn_cmds[0] - cmds0) / real'(cycle - start);
    $display("capped function %f commands per cycle, other function %0d commands", rate,
             fn_cmds[1] - cmds1);
    if ((rate > 0.5 / NUM_FUNC * 1.05) || (rate < 0.5 / NUM_FUNC * 0.95)) begin
      fail("IOPS bucket rate off");
    end
    if ((fn_cmds[1] - cmds1) < 20 * (fn_cmds[0] - cmds0)) fail("unlimited function held back");
  endtask

  // Random traffic over several functions with host stalls and backpressure
  task automatic test_random(input bit life_events);
    int deletes;
    int slot_swaps;
    int sqs[$];
    int cqs[$];
    int q;
    int c;
    for (int f = 0; f < 4; f++) begin
      fw_fn_cfg[f].weight = 4'($urandom_range(1, 8));
      fw_fn_cfg[f].arb_burst = 3'($urandom_range(0, 7));
      fn_mrrs[f] = 3'($urandom_range(0, 3));
      regs_fn_cc[f][13:11] = ($urandom_range(1) != 0) ? 3'b001 : 3'b000;
      fw_fn_cfg[f].wrr_high = 8'($urandom_range(3));
      fw_fn_cfg[f].wrr_medium = 8'($urandom_range(3));
      create_cq(f, f, $urandom_range(2, 12));
      create_sq(f, f, f, $urandom_range(2, 20), 0);
      sqs.push_back(f);
      cqs.push_back(f);
      for (int k = 0; k < 2; k++) begin
        c = NUM_FUNC + 5 * f + k;
        create_cq(c, f, $urandom_range(2, 30));
        cqs.push_back(c);
      end
      for (int k = 2; k < 5; k++) begin
        q = NUM_FUNC + 5 * f + k;
        create_sq(q, f, NUM_FUNC + 5 * f + $urandom_range(1), (k == 4) ? 100 : $urandom_range(1, 40
                  ), $urandom_range(3));
        sqs.push_back(q);
      end
    end
    fw_glb_cfg.quantum_scale = 8'($urandom_range(1, 4));
    grant_ready_pct = $urandom_range(50, 100);
    done_latency = $urandom_range(0, 4);
    done_jitter = $urandom_range(0, 12);
    credit_latency = $urandom_range(1, 30);
    cq_batch = $urandom_range(1, 8);
    aer_model = 1'b1;
    deletes = 0;
    slot_swaps = 0;
    for (int t = 0; t < 20000; t++) begin
      @(negedge clk);
      if ($urandom_range(99) < 30) begin
        q = sqs[$urandom_range(sqs.size()-1)];
        post_sq(q, $urandom_range(1, 12));
      end
      if ($urandom_range(999) < 5) begin
        c = cqs[$urandom_range(cqs.size()-1)];
        cq_auto[c] = !cq_auto[c];
      end
      if (life_events && ($urandom_range(999) < 4)) begin
        // Event request slot given back at dispatch, asked for again at completion
        c = $urandom_range(3);
        if ((cq_completed[c] != 0) && (aer_waiting[c] == 0)) begin
          cq_completed[c]--;
          slot_request(1'b0, c, c);
          aer_waiting[c]++;
          slot_request(1'b1, c, c);
          slot_swaps++;
        end
      end
      if (life_events && ($urandom_range(999) < 2)) begin
        // Delete a pool SQ with its doorbells delivered, then create it again
        int victim;
        int f;
        victim = sqs[$urandom_range(sqs.size()-1)];
        if (victim >= NUM_FUNC) begin
          while (db_queue.size() != 0) @(negedge clk);
          f = sq_func[victim];
          delete_sq(victim);
          deletes++;
          create_sq(victim, f, NUM_FUNC + 5 * f + $urandom_range(1), $urandom_range(1, 40),
                    $urandom_range(3));
        end
      end
    end
    for (int i = 0; i < cqs.size(); i++) cq_auto[cqs[i]] = 1'b1;
    grant_ready_pct = 100;
    wait_idle(20000);
    check_all_granted("random traffic");
    for (int i = 0; i < NUM_FUNC; i++) begin
      if (aer_waiting[i] != 0) fail("event request slot never granted");
    end
    $display("random traffic: %0d grants, %0d commands, %0d SQ deletes, %0d event slot swaps",
             total_grants, total_cmds, deletes, slot_swaps);
  endtask

  // Block reset in mid-traffic, outputs quiet during reset, a doorbell offered in the first cycle
  // after it and taken in the second
  task automatic test_reset_mid();
    bit first_ready;
    bit second_ready;
    create_cq(NUM_FUNC, 0, 63);
    create_sq(NUM_FUNC + 1, 0, NUM_FUNC, 63, 2);
    topup_sq[NUM_FUNC+1] = 1'b1;
    topup_level = 16;
    auto_topup = 1'b1;
    done_latency = 5;
    repeat (300) @(negedge clk);
    auto_topup = 1'b0;
    rst_n = 1'b0;
    grants_at_reset = total_grants;
    db_queue.delete();
    done_queue.delete();
    credit_queue.delete();
    regs_arb_db_valid = 1'b1;
    fetch_arb_done_valid = 1'b1;
    track_arb_slot_valid = 1'b1;
    for (int i = 0; i < 10; i++) begin
      @(posedge clk);
      #1;
      if (regs_arb_db_ready || fetch_arb_done_ready || track_arb_slot_ready ||
          arb_fetch_grant_valid || arb_qctx_init_done || arb_track_slot_grant_valid ||
          arb_fw_baddb_valid) begin
        fail("arbiter output active during reset");
      end
    end
    fetch_arb_done_valid = 1'b0;
    track_arb_slot_valid = 1'b0;
    set_defaults();
    for (int f = 0; f < NUM_FUNC; f++) begin
      fn_credits[f] = 0;
      fn_admin_credits[f] = 0;
    end
    @(negedge clk);
    rst_n = 1'b1;
    regs_arb_db = '0;
    regs_arb_db.qid = QID_W'(NUM_FUNC + 1);
    regs_arb_db.value = 16'd3;
    regs_arb_db_valid = 1'b1;
    db_queue.push_back(regs_arb_db);
    #1;
    first_ready = regs_arb_db_ready;
    @(negedge clk);
    #1;
    second_ready = regs_arb_db_ready;
    @(negedge clk);
    if (first_ready) fail("doorbell ready in the first cycle after reset");
    if (!second_ready) fail("doorbell not taken in the second cycle after reset");
    repeat (20) @(negedge clk);
    if (total_grants_since_reset() != 0) fail("grant for a queue that reset removed");
    create_cq(NUM_FUNC, 0, 31);
    create_sq(NUM_FUNC + 1, 0, NUM_FUNC, 31, 2);
    post_sq(NUM_FUNC + 1, 20);
    wait_idle(3000);
    check_all_granted("after block reset");
  endtask

  // A queue init and a doorbell offered in the first cycle after the reset that the bench started
  // with. The init is taken at once and the doorbell in the second cycle. The doorbell's SQ does
  // not exist yet, so it grants nothing.
  task automatic test_first_access();
    q_init_t ev;
    bit first_ready;
    bit second_ready;
    int waited;
    ev = '0;
    ev.is_cq = 1'b1;
    ev.qid = QID_W'(NUM_FUNC);
    ev.host_qid = HQID_W'(1);
    ev.size = QPTR_W'(63);
    cq_size[NUM_FUNC] = 63;
    cq_used[NUM_FUNC] = 0;
    cq_host_head[NUM_FUNC] = 0;
    cq_completed[NUM_FUNC] = 0;
    grants_at_reset = total_grants;

    @(negedge clk);
    rst_n = 1'b1;
    qctx_init_valid = 1'b1;
    qctx_init = ev;
    regs_arb_db = '0;
    regs_arb_db.qid = QID_W'(NUM_FUNC + 1);
    regs_arb_db.value = 16'd3;
    regs_arb_db_valid = 1'b1;
    db_queue.push_back(regs_arb_db);
    #1;
    first_ready = regs_arb_db_ready;
    @(negedge clk);
    qctx_init_valid = 1'b0;
    #1;
    second_ready = regs_arb_db_ready;
    if (first_ready) fail("doorbell ready in the first cycle after reset");
    if (!second_ready) fail("doorbell not taken in the second cycle after reset");

    waited = 0;
    while (init_done_count == 0) begin
      @(negedge clk);
      if (++waited > 2000) fail("no init done for the CQ created in the first cycle");
    end
    repeat (20) @(negedge clk);
    if (init_done_count != 1) fail("init done count wrong");
    if (total_grants_since_reset() != 0) fail("grant for an SQ that does not exist");

    // The CQ serves an SQ created afterwards
    create_sq(NUM_FUNC + 1, 0, NUM_FUNC, 31, 2);
    post_sq(NUM_FUNC + 1, 20);
    wait_idle(3000);
    check_all_granted("after an init in the first cycle");
  endtask

  // One function rings its CQ head doorbell every cycle while another runs at queue depth 1
  task automatic test_db_flood();
    int worst;
    int lat;
    int deepest;
    int stalls;
    db_event_t ev;
    stalls = 0;
    create_cq(NUM_FUNC, 0, 15);
    create_cq(NUM_FUNC + 1, 1, 15);
    create_sq(NUM_FUNC + 2, 1, NUM_FUNC + 1, 15, 2);
    done_latency = 4;
    worst = 0;
    deepest = 0;
    ev.func = '0;
    ev.is_cq = 1'b1;
    ev.qid = QID_W'(NUM_FUNC);
    ev.value = '0;
    for (int i = 0; i < 100; i++) begin
      longint seen;
      seen = grant_seen_cycle[NUM_FUNC+2];
      post_sq(NUM_FUNC + 2, 1);
      while (grant_seen_cycle[NUM_FUNC+2] == seen) begin
        @(negedge clk);
        if (db_queue.size() == 0) db_queue.push_back(ev);
        if (db_queue.size() > deepest) deepest = db_queue.size();
        if (regs_arb_db_valid && !regs_arb_db_ready) stalls++;
        if (cycle > 100000) fail("queue-depth-1 grant lost under the doorbell flood");
      end
      lat = int'(grant_seen_cycle[NUM_FUNC+2] - db_accept_cycle[NUM_FUNC+2]);
      if (lat > worst) worst = lat;
      repeat (10 + (i % 5)) begin
        @(negedge clk);
        if (db_queue.size() == 0) db_queue.push_back(ev);
        if (db_queue.size() > deepest) deepest = db_queue.size();
        if (regs_arb_db_valid && !regs_arb_db_ready) stalls++;
      end
    end
    $display(
        "doorbell flood: %0d stalled cycles, deepest backlog %0d, queue-depth-1 worst %0d cycles",
        stalls, deepest, worst);
    if ((deepest > 4) || (stalls > 50)) fail("doorbell flood not absorbed at one per cycle");
    if (worst > 12) fail($sformatf("queue-depth-1 latency %0d cycles under the flood", worst));
    wait_idle(2000);
    check_all_granted("after the flood");
  endtask

  // Bandwidth bucket debited by the lines the DMA engine reports
  task automatic test_bw();
    longint start;
    longint cmds0;
    longint cmds1;
    real rate;
    real expect_rate;
    lines_per_cmd = 8;
    fw_fn_cfg[0].bw_rate = 16'd64;
    fw_fn_cfg[0].bw_burst = 16'd16;
    fw_glb_cfg.quantum_scale = 8'd8;
    for (int f = 0; f < 2; f++) begin
      create_cq(NUM_FUNC + 2 * f, f, 255);
      create_sq(NUM_FUNC + 2 * f + 1, f, NUM_FUNC + 2 * f, 255, 2);
      topup_sq[NUM_FUNC+2*f+1] = 1'b1;
    end
    topup_level = 64;
    auto_topup  = 1'b1;
    repeat (2000) @(negedge clk);
    start = cycle;
    cmds0 = fn_cmds[0];
    cmds1 = fn_cmds[1];
    repeat (40000) @(negedge clk);
    auto_topup = 1'b0;
    // 64/256 lines per visit, one visit every NUM_FUNC cycles, 8 lines per command
    expect_rate = 0.25 / NUM_FUNC / 8.0;
    rate = real'(fn_cmds[0] - cmds0) / real'(cycle - start);
    $display("bandwidth-capped function %f commands per cycle, expected %f", rate, expect_rate);
    if ((rate > expect_rate * 1.1) || (rate < expect_rate * 0.9)) fail("bandwidth bucket rate off");
    if ((fn_cmds[1] - cmds1) < 20 * (fn_cmds[0] - cmds0)) fail("unlimited function held back");
  endtask


  // Host doorbells at the RX rate. The register target cannot stall RX and holds 8 writes.
  task automatic push_tail(input int qid, input int n);
    db_event_t ev;
    int space;
    space = sq_size[qid] - ring_sub(sq_tail[qid], sq_head[qid], sq_size[qid]);
    if (n > space) n = space;
    sq_tail[qid] = (sq_tail[qid] + n) % (sq_size[qid] + 1);
    ev.func = FUNC_W'(sq_func[qid]);
    ev.is_cq = 1'b0;
    ev.qid = QID_W'(qid);
    ev.value = QPTR_W'(sq_tail[qid]);
    db_queue.push_back(ev);
  endtask

  task automatic push_head(input int qid);
    db_event_t ev;
    int n;
    n = cq_completed[qid];
    cq_completed[qid] = 0;
    cq_host_head[qid] = (cq_host_head[qid] + n) % (cq_size[qid] + 1);
    cq_used[qid] -= n;
    ev.func  = '0;
    ev.is_cq = 1'b1;
    ev.qid   = QID_W'(qid);
    ev.value = QPTR_W'(cq_host_head[qid]);
    db_queue.push_back(ev);
  endtask

  task automatic test_db_rate(input bit sq_only);
    int pair;
    int events;
    int fifo_events;
    for (int k = 0; k < 16; k++) begin
      create_cq(NUM_FUNC + k, k / 4, 63);
      create_sq(NUM_FUNC + k, k / 4, NUM_FUNC + k, 63, k % 4);
      cq_auto[NUM_FUNC+k] = 1'b0;
    end
    done_latency = 3;
    credit_latency = 4;
    cq_batch = 8;
    fifo_events = sq_only ? 8 : 16;
    events = 0;
    pair = 0;
    for (int t = 0; t < 4000; t++) begin
      @(negedge clk);
      if (db_queue.size() > fifo_events) begin
        fail($sformatf(
             "register FIFO overflow at cycle %0d, %0d events written, %0d taken",
             cycle,
             events,
             db_accepted
             ));
      end
      // A 64-bit write of both doorbells every two cycles, or a 32-bit write of one
      if (!sq_only || ((t % 2) == 0)) begin
        if (((t / (sq_only ? 2 : 1)) % 2) == 0) begin
          push_tail(NUM_FUNC + pair, $urandom_range(0, 3));
        end else begin
          push_head(NUM_FUNC + pair);
          pair = (pair + 1) % 16;
        end
        events++;
      end
    end
    for (int k = 0; k < 16; k++) cq_auto[NUM_FUNC+k] = 1'b1;
    wait_idle(5000);
    check_all_granted("doorbells at the RX rate");
    for (int k = 0; k < 16; k++) begin
      if (sq_granted[NUM_FUNC+k] == 0) fail($sformatf("SQ %0d never granted", NUM_FUNC + k));
    end
    $display("%0d doorbell events in 4000 cycles, %0d commands granted", events, total_cmds);
  endtask

  // Event slot request waiting on a full admin CQ when its function starts a reset
  task automatic test_aer_reset();
    int waited;
    create_cq(1, 1, 2);
    create_sq(1, 1, 1, 15, 0);
    cq_auto[1]   = 1'b0;
    done_latency = 1;
    post_sq(1, 2);
    repeat (60) @(negedge clk);
    if (cq_used[1] != 2) fail("admin CQ of function 1 not full");
    slot_request(1'b1, 1, 150);
    repeat (40) @(negedge clk);
    if (slot_grants != 0) fail("slot granted on a full CQ");
    // Generation bump alone
    @(negedge clk);
    life_fn_gen[1] = life_fn_gen[1] + 1'b1;
    gen_change_cycle = cycle;
    waited = 0;
    while (slot_grants == 0) begin
      @(negedge clk);
      if (++waited > 20) fail("waiting slot request not granted after the function reset began");
    end
    if (last_slot_tag != 12'd150) fail("reset grant carries the wrong tag");
    repeat (40) @(negedge clk);
    if (slot_grants != 1) fail($sformatf("%0d slot grants for one request", slot_grants));
    // A request that arrives during the reset is granted at once
    life_fn_state[1] = FN_RESET;
    slot_request(1'b1, 1, 151);
    waited = 0;
    while (slot_grants == 1) begin
      @(negedge clk);
      if (++waited > 20) fail("request of a function in reset not granted");
    end
    if (last_slot_tag != 12'd151) fail("grant in reset carries the wrong tag");
    repeat (40) @(negedge clk);
    if (slot_grants != 2) fail("extra slot grant during the reset");
  endtask

  // Every function has an event slot request waiting on its own full admin CQ. A slot freed on one
  // admin CQ answers that function's request at once, whatever the others wait for.
  task automatic test_aer_depth();
    int order[$];
    int waited;
    for (int f = 0; f < NUM_FUNC; f++) begin
      create_cq(f, f, 2);
      create_sq(f, f, f, 15, 0);
      cq_auto[f] = 1'b0;
      order.push_back(f);
    end
    done_latency = 1;
    for (int f = 0; f < NUM_FUNC; f++) post_sq(f, 2);
    repeat (200) @(negedge clk);
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (cq_used[f] != 2) fail($sformatf("admin CQ of function %0d not full", f));
    end
    for (int f = 0; f < NUM_FUNC; f++) slot_request(1'b1, f, 300 + f);
    repeat (40) @(negedge clk);
    if (slot_grants != 0) fail("slot granted on a full CQ");
    order.shuffle();
    foreach (order[i]) begin
      int f;
      f = order[i];
      free_cq(f, 1);
      cq_completed[f] -= 1;
      waited = 0;
      while (slot_grants == i) begin
        @(negedge clk);
        if (++waited > 40) fail($sformatf("function %0d not granted after its slot was freed", f));
      end
      if (last_slot_tag != TAG_W'(300 + f)) fail("slot grant carries another function's tag");
      cq_used[f] += 1;
      repeat (20) @(negedge clk);
      if (slot_grants != i + 1) fail("more than one grant for one freed slot");
    end
  endtask

  // Busy from the grant pop until the fetch engine takes the grant, and drained only after a
  // quiet spell with no SQ of the function waiting
  task automatic test_fn_busy();
    int seen_busy_before;
    create_cq(NUM_FUNC, 3, 63);
    create_sq(NUM_FUNC + 1, 3, NUM_FUNC, 63, 2);
    grant_ready_pct = 0;
    repeat (20) @(negedge clk);
    if (arb_fn_busy != '0) fail("busy with nothing granted");
    if (fn_drained != '1) fail("function not drained with nothing posted");
    post_sq(NUM_FUNC + 1, 3);
    seen_busy_before = 0;
    while (!arb_fetch_grant_valid) begin
      @(negedge clk);
      if (arb_fn_busy[3]) seen_busy_before++;
      if (cycle > 5000) fail("no grant");
    end
    // The grant spends two cycles in the pipeline before it reaches the grant queue
    if (seen_busy_before < 2) fail("grant in the pipeline not counted as busy");
    if (fn_drained[3]) fail("function drained right after its grant");
    if ((fn_drained | 8'h08) != '1) fail("another function's drained flag dropped");
    repeat (30) begin
      @(negedge clk);
      if (!arb_fn_busy[3]) fail("grant waiting for the fetch engine not counted as busy");
      if ((arb_fn_busy & ~8'h08) != '0) fail("busy for another function");
    end
    grant_ready_pct = 100;
    while (arb_fetch_grant_valid) @(negedge clk);
    repeat (3) @(negedge clk);
    if (arb_fn_busy != '0) fail("busy after the fetch engine took the grant");
    wait_idle(500);
    check_all_granted("busy test");
    if (!fn_drained[3]) fail("function not drained again after its grants");

    // Seen at the ports, a drained function with nothing in flight gets an express grant
    begin
      longint express_before;
      express_before = fn_express_grants[3];
      post_sq(NUM_FUNC + 1, 1);
      wait_idle(500);
      check_all_granted("busy test, last command");
      if (fn_express_grants[3] != express_before + 1) fail("drained function took a normal grant");
    end
  endtask

  // Grant rate with every source busy: backlogged SQs, doorbells, fetch done and slot requests
  task automatic test_grant_rate();
    int requests;
    int db_before;
    create_cq(0, 0, 63);
    for (int f = 0; f < NUM_FUNC; f++) begin
      create_cq(NUM_FUNC + 3 * f, f, 255);
      create_sq(NUM_FUNC + 3 * f + 1, f, NUM_FUNC + 3 * f, 255, 2);
      create_sq(NUM_FUNC + 3 * f + 2, f, NUM_FUNC + 3 * f, 255, 3);
      topup_sq[NUM_FUNC+3*f+1] = 1'b1;
      topup_sq[NUM_FUNC+3*f+2] = 1'b1;
      fn_mrrs[f] = 3'd0;
    end
    fw_glb_cfg.quantum_scale = 8'd4;
    done_latency = 2;
    credit_latency = 3;
    cq_batch = 2;
    topup_level = 16;
    aer_model = 1'b1;
    auto_topup = 1'b1;
    repeat (500) @(negedge clk);
    meas_cycles = 0;
    meas_grants = 0;
    meas_last = 0;
    meas_max_gap = 0;
    requests = 0;
    db_before = int'(db_accepted);
    measure = 1'b1;
    for (int t = 0; t < 100; t++) begin
      repeat (40) @(negedge clk);
      while (aer_waiting[0] != 0) @(negedge clk);
      aer_waiting[0]++;
      slot_request(1'b1, 0, 0);
      requests++;
    end
    measure = 1'b0;
    auto_topup = 1'b0;
    $display("grant rate %0d grants in %0d cycles (%f per cycle), longest gap %0d cycles",
             meas_grants, meas_cycles, real'(meas_grants) / real'(meas_cycles), meas_max_gap);
    $display("served during the window: %0d doorbells, %0d slot requests, %0d fetch done",
             int'(db_accepted) - db_before, requests, meas_grants);
    if (meas_max_gap > 2) fail($sformatf("%0d cycles between grants under load", meas_max_gap));
    if (2 * meas_grants < meas_cycles - 2) fail("fewer than one grant every two cycles");
    wait_idle(5000);
    check_all_granted("grant rate");
    if (aer_waiting[0] != 0) fail("slot request not served under load");
  endtask

  // Admin SQ fetched while the I/O SQs hold every tracker credit they may
  task automatic test_admin_slot();
    int io_cap;
    int io_granted;
    int waited;
    io_cap = TAG_RSV_PER_FUNC + int'(fw_fn_cfg[2].shared_cap);
    create_cq(2, 2, 15);
    create_sq(2, 2, 2, 15, 0);
    create_cq(NUM_FUNC, 2, 255);
    create_sq(NUM_FUNC + 1, 2, NUM_FUNC, 255, 2);
    create_sq(NUM_FUNC + 2, 2, NUM_FUNC, 255, 3);
    cq_auto[NUM_FUNC] = 1'b1;

    // Back end keeps every command
    credit_latency = 10_000_000;
    post_sq(NUM_FUNC + 1, 60);
    post_sq(NUM_FUNC + 2, 60);
    wait_grants_settle(4000);
    io_granted = sq_granted[NUM_FUNC+1] + sq_granted[NUM_FUNC+2];
    if (io_granted != io_cap) fail($sformatf("I/O SQs granted %0d, expected %0d", io_granted, io_cap));

    // Admin commands take the admin credits, then wait
    post_sq(2, TAG_ADMIN_PER_FUNC + 2);
    waited = 0;
    while (sq_granted[2] == 0) begin
      @(negedge clk);
      if (++waited > 400) fail("admin SQ not granted with the I/O SQs at their cap");
    end
    wait_grants_settle(4000);
    if (sq_granted[2] != TAG_ADMIN_PER_FUNC) begin
      fail($sformatf("admin SQ granted %0d, expected %0d", sq_granted[2], TAG_ADMIN_PER_FUNC));
    end
    if (fn_credits[2] != io_cap + TAG_ADMIN_PER_FUNC) begin
      fail($sformatf("function holds %0d credits", fn_credits[2]));
    end
    io_granted = sq_granted[NUM_FUNC+1] + sq_granted[NUM_FUNC+2];
    if (io_granted != io_cap) fail("I/O SQ granted beyond its credits");

    // Back end lets go, and every entry is served
    for (int i = 0; i < credit_queue.size(); i++) credit_queue[i].due = cycle + 1;
    credit_latency = 5;
    wait_idle(20000);
    check_all_granted("admin slot");
  endtask

  // Admin commands past the function's admin slots wait for one to free and never take I/O slots
  task automatic test_admin_hold();
    int waited;
    int io_cap;
    io_cap = TAG_RSV_PER_FUNC + int'(fw_fn_cfg[2].shared_cap);
    create_cq(2, 2, 31);
    create_sq(2, 2, 2, 31, 0);
    create_cq(NUM_FUNC, 2, 255);
    create_sq(NUM_FUNC + 1, 2, NUM_FUNC, 255, 2);
    cq_auto[NUM_FUNC] = 1'b1;

    // Back end keeps every command
    credit_latency = 10_000_000;
    post_sq(2, TAG_ADMIN_PER_FUNC + 6);
    wait_grants_settle(4000);
    if (sq_granted[2] != TAG_ADMIN_PER_FUNC) begin
      fail($sformatf("admin SQ granted %0d with %0d admin slots", sq_granted[2], TAG_ADMIN_PER_FUNC));
    end

    // The I/O SQ gets every I/O slot beside them
    post_sq(NUM_FUNC + 1, 100);
    wait_grants_settle(4000);
    if (sq_granted[NUM_FUNC+1] != io_cap) begin
      fail($sformatf("I/O SQ granted %0d beside 8 admin commands, expected %0d",
                     sq_granted[NUM_FUNC+1], io_cap));
    end

    // One admin command completes, and exactly one more is granted
    for (int i = 0; i < credit_queue.size(); i++) begin
      if (credit_queue[i].admin) begin
        credit_queue[i].due = cycle + 1;
        break;
      end
    end
    waited = 0;
    while (sq_granted[2] != TAG_ADMIN_PER_FUNC + 1) begin
      @(negedge clk);
      if (++waited > 400) fail("admin SQ not granted after an admin slot freed");
    end
    wait_grants_settle(4000);
    if ((sq_granted[2] != TAG_ADMIN_PER_FUNC + 1) || (sq_granted[NUM_FUNC+1] != io_cap)) begin
      fail("grants past the slots after one admin command completed");
    end

    for (int i = 0; i < credit_queue.size(); i++) credit_queue[i].due = cycle + 1;
    credit_latency = 5;
    wait_idle(20000);
    check_all_granted("admin hold");
  endtask

  // Places in the window while every function is backlogged
  function automatic int window_now();
    int used;
    used = 0;
    for (int f = 0; f < NUM_FUNC; f++) used += fn_places[f];
    return used;
  endfunction

  // Every function backlogged behind a window the slow commands fill. Each freed place goes to
  // the deficit pick, so shares follow the weights, and the window overruns by at most 7.
  task automatic test_window_full();
    longint window_start[NUM_FUNC];
    longint window_total;
    int weight_sum;
    admit_window = 13'd48;
    weight_sum = 0;
    for (int f = 0; f < NUM_FUNC; f++) begin
      fw_fn_cfg[f].weight = 4'(f + 1);
      weight_sum += f + 1;
      create_cq(NUM_FUNC + 2 * f, f, 255);
      create_sq(NUM_FUNC + 2 * f + 1, f, NUM_FUNC + 2 * f, 255, 2);
      topup_sq[NUM_FUNC+2*f+1] = 1'b1;
    end
    done_latency = 20;
    credit_latency = 400;
    cq_batch = 8;
    topup_level = 64;
    auto_topup = 1'b1;
    repeat (200) @(negedge clk);
    check_cap = 1;
    while (total_cmds < 1024) @(negedge clk);
    window_peak = 0;
    for (int w = 0; w < 3; w++) begin
      for (int f = 0; f < NUM_FUNC; f++) window_start[f] = fn_cmds[f];
      window_total = total_cmds;
      while (total_cmds < window_total + 4096) @(negedge clk);
      window_total = total_cmds - window_total;
      for (int f = 0; f < NUM_FUNC; f++) begin
        real share;
        real expect_share;
        share = real'(fn_cmds[f] - window_start[f]) / real'(window_total);
        expect_share = real'(f + 1) / real'(weight_sum);
        if ((share > expect_share * 1.05) || (share < expect_share * 0.95)) begin
          fail($sformatf("window %0d function %0d share %f, expected %f", w, f, share,
                         expect_share));
        end
      end
      $display("window %0d: %0d commands, shares within 5%%", w, window_total);
    end
    // A weight-1 function holds about one command and may run dry, so the bound checked at every
    // grant is W + 7 plus the express commands held
    if (window_peak < 48) fail($sformatf("window peak %0d below W", window_peak));
    $display("window peak %0d with W 48, %0d express grants", window_peak, express_grants);
    auto_topup = 1'b0;
    check_cap = 0;
  endtask

  // A queue-depth-1 function beside functions that keep the window full takes every command by
  // an express grant, soon after its doorbell
  task automatic test_express();
    int lat;
    int worst;
    int qd1;
    int qsq;
    longint backlog_express[NUM_FUNC];
    qd1 = NUM_FUNC - 1;
    qsq = NUM_FUNC + 21;
    admit_window = 13'd32;
    for (int f = 0; f < NUM_FUNC - 1; f++) begin
      fw_fn_cfg[f].weight = 4'd8;
      create_cq(NUM_FUNC + 2 * f, f, 255);
      create_sq(NUM_FUNC + 2 * f + 1, f, NUM_FUNC + 2 * f, 255, 2);
      topup_sq[NUM_FUNC+2*f+1] = 1'b1;
    end
    create_cq(NUM_FUNC + 20, qd1, 63);
    create_sq(qsq, qd1, NUM_FUNC + 20, 63, 2);
    done_latency = 6;
    credit_latency = 300;
    topup_level = 64;
    auto_topup = 1'b1;
    repeat (1000) @(negedge clk);
    if (window_peak < 32) fail($sformatf("window never full, peak %0d", window_peak));
    for (int f = 0; f < NUM_FUNC - 1; f++) backlog_express[f] = fn_express_grants[f];
    worst = 0;
    for (int i = 0; i < 40; i++) begin
      longint seen;
      longint grants_before;
      seen = grant_seen_cycle[qsq];
      grants_before = fn_express_grants[qd1];
      post_sq(qsq, 1);
      while (grant_seen_cycle[qsq] == seen) @(negedge clk);
      if (fn_express_grants[qd1] != grants_before + 1) fail("queue-depth-1 grant not express");
      lat = int'(grant_seen_cycle[qsq] - db_accept_cycle[qsq]);
      if (lat > worst) worst = lat;
      // Next doorbell after the command has completed
      while ((fn_credits[qd1] - fn_admin_credits[qd1]) != 0) @(negedge clk);
      repeat (20 + (i % 5)) @(negedge clk);
    end
    auto_topup = 1'b0;
    $display("express doorbell to grant with the window full: worst %0d cycles", worst);
    if (worst > 24) fail($sformatf("express latency %0d cycles", worst));
    if (fn_express_grants[qd1] != fn_cmds[qd1]) fail("queue-depth-1 function took a normal grant");

    // The window holds the saturated functions back until some have nothing in flight, but
    // their SQs never run dry, so they stay on the deficit
    for (int f = 0; f < NUM_FUNC - 1; f++) begin
      if (fn_express_grants[f] != backlog_express[f]) begin
        fail($sformatf("backlogged function %0d took %0d express grants", f,
                       fn_express_grants[f] - backlog_express[f]));
      end
    end
  endtask

  // A function whose commands never complete stops at its share of the window plus a quantum,
  // and the others keep the rest
  task automatic test_cap();
    longint others;
    admit_window = 13'd64;
    for (int f = 0; f < NUM_FUNC; f++) begin
      create_cq(NUM_FUNC + 2 * f, f, 255);
      create_sq(NUM_FUNC + 2 * f + 1, f, NUM_FUNC + 2 * f, 255, 2);
      topup_sq[NUM_FUNC+2*f+1] = 1'b1;
    end
    hold_func[0] = 1'b1;
    done_latency = 6;
    credit_latency = 150;
    topup_level = 64;
    auto_topup = 1'b1;
    repeat (200) @(negedge clk);
    check_cap = 1;
    repeat (3000) @(negedge clk);
    // Weights 1 and S = 8: granted while 8 x occupancy <= 64 + 8, so at most 9 + 2
    if (fn_places[0] < 9) fail($sformatf("held function stopped at %0d places, below its cap", fn_places[0]));
    if (fn_places[0] > 11) fail($sformatf("held function holds %0d places", fn_places[0]));
    others = total_cmds - fn_cmds[0];
    repeat (3000) @(negedge clk);
    if (fn_places[0] > 11) fail($sformatf("held function holds %0d places", fn_places[0]));
    $display("capped function holds %0d places, others took %0d commands in 3000 cycles",
             fn_places[0], total_cmds - fn_cmds[0] - others);
    if ((total_cmds - fn_cmds[0] - others) < 3000 * (64 - 11) / 320) fail("others starved");
    check_cap = 0;
    hold_func[0] = 1'b0;
    for (int i = 0; i < credit_queue.size(); i++) begin
      if (credit_queue[i].due > cycle + 100000) credit_queue[i].due = cycle + 1;
    end
    auto_topup = 1'b0;
    wait_idle(20000);
    check_all_granted("after the cap");
  endtask

  // Admin SQs of every function are served in their own lane while the window is full
  task automatic test_admin_lane();
    admit_window = 13'd32;
    for (int f = 0; f < NUM_FUNC; f++) begin
      create_cq(f, f, 63);
      create_sq(f, f, f, 63, 0);
      create_cq(NUM_FUNC + 2 * f, f, 255);
      create_sq(NUM_FUNC + 2 * f + 1, f, NUM_FUNC + 2 * f, 255, 2);
      topup_sq[NUM_FUNC+2*f+1] = 1'b1;
    end
    done_latency = 6;
    credit_latency = 300;
    topup_level = 64;
    auto_topup = 1'b1;
    repeat (1000) @(negedge clk);
    for (int round = 0; round < 6; round++) begin
      int waited;
      if (window_peak < 32) fail("window never full before the admin commands");
      for (int f = 0; f < NUM_FUNC; f++) post_sq(f, 1);
      waited = 0;
      for (int f = 0; f < NUM_FUNC; f++) begin
        while (sq_head[f] != sq_tail[f]) begin
          @(negedge clk);
          if (++waited > 2000) fail($sformatf("admin command of function %0d not granted", f));
        end
        // Grants made after the doorbell, this admin grant included
        if (grant_count_at(f) - db_accept_grants[f] > 2 * NUM_FUNC) begin
          fail($sformatf("admin command of function %0d granted after %0d grants", f,
                         grant_count_at(f) - db_accept_grants[f]));
        end
      end
      repeat (100) @(negedge clk);
    end
    auto_topup = 1'b0;
    $display("admin grants %0d beside a full window", admin_grants);
  endtask

  // A reset or deletion returns a function's places at once, and the later release of its
  // commands does not return them a second time
  task automatic test_win_return(input bit by_delete);
    int places_before;
    admit_window = 13'd16;
    for (int f = 0; f < 2; f++) begin
      create_cq(NUM_FUNC + 2 * f, f, 255);
      create_sq(NUM_FUNC + 2 * f + 1, f, NUM_FUNC + 2 * f, 255, 2);
    end
    topup_sq[NUM_FUNC+1] = 1'b1;
    hold_func[1] = 1'b1;
    done_latency = 6;
    credit_latency = 200;
    topup_level = 64;
    auto_topup = 1'b1;
    post_sq(NUM_FUNC + 3, 40);
    repeat (2000) @(negedge clk);
    // Weights 1 and S = 2: the held function stops at 9 to 11 places
    if ((fn_places[1] < 9) || (fn_places[1] > 11)) begin
      fail($sformatf("held function holds %0d places", fn_places[1]));
    end
    places_before = fn_places[0];
    @(negedge clk);
    if (by_delete) begin
      fork
        delete_sq(NUM_FUNC + 3);
      join_none
      // The deletion is taken when its init event enters the arbiter
      @(posedge qctx_init_valid);
    end else begin
      life_fn_state[1] = FN_RESET;
      life_fn_gen[1] = life_fn_gen[1] + 1'b1;
      gen_change_cycle = cycle;
    end
    return_places(1);
    repeat (1200) @(negedge clk);
    if (fn_places[0] <= places_before) fail($sformatf("function 0 still at %0d places after the return", fn_places[0]));
    // The held commands are freed now and must not open the window further
    for (int i = 0; i < credit_queue.size(); i++) begin
      if (credit_queue[i].due > cycle + 100000) credit_queue[i].due = cycle + 1;
    end
    hold_func[1] = 1'b0;
    repeat (2000) @(negedge clk);
    $display("function 0 went from %0d to %0d places, window peak %0d", places_before, fn_places[0],
             window_peak);
    auto_topup = 1'b0;
    wait_idle(20000);
    if (by_delete) wait fork;
  endtask

  // Wait until no grant has been seen for 200 cycles, and for at least 200 cycles
  task automatic wait_grants_settle(input int max_cycles);
    int waited;
    waited = 0;
    do begin
      @(negedge clk);
      if (++waited > max_cycles) fail("grants did not settle");
    end while ((waited < 200) || ((cycle - last_grant_cycle) < 200) || (db_queue.size() != 0) ||
               (done_queue.size() != 0));
  endtask

  // An SQ stopped at its fetch limit is listed again by the fetch done that frees it
  task automatic test_fetch_limit();
    create_cq(NUM_FUNC, 0, 255);
    create_sq(NUM_FUNC + 1, 0, NUM_FUNC, 255, 2);
    fn_mrrs[0] = 3'd0;
    for (int lat = 20; lat < 120; lat += 9) begin
      done_latency = lat;
      post_sq(NUM_FUNC + 1, 100);
      wait_idle(3000);
      check_all_granted($sformatf("fetch limit, done latency %0d", lat));
    end
  endtask

  // Grants of eight SQEs take one SQ to its fetch limit, so only the done that frees it can list
  // it again, because no doorbell follows
  task automatic test_fetch_limit_burst();
    create_cq(NUM_FUNC, 0, 255);
    create_sq(NUM_FUNC + 1, 0, NUM_FUNC, 255, 2);
    fw_glb_cfg.quantum_scale = 8'd8;
    for (int lat = 40; lat < 200; lat += 23) begin
      done_latency = lat;
      fetch_peak = 0;
      post_sq(NUM_FUNC + 1, 200);
      wait_idle(5000);
      check_all_granted($sformatf("fetch limit burst, done latency %0d", lat));
      if (fetch_peak < SQ_FETCH_LIMIT) begin
        fail($sformatf("done latency %0d: %0d SQEs in fetch at most, the limit was not reached",
                       lat, fetch_peak));
      end
    end
  endtask

  // Twelve SQs of eight functions stop at the fetch limit while their fetch dones are held. The
  // dones then arrive one per cycle while a doorbell flood takes pipeline cycles, so relist checks
  // pile up in the relist queue and fetch done is refused while it is full. Every SQ must be
  // listed again by the done that frees it.
  // Keeps two copies of one doorbell event queued until flood_on falls
  task automatic start_db_flood(input db_event_t ev);
    flood_on = 1'b1;
    fork
      while (flood_on) begin
        @(negedge clk);
        while (db_queue.size() < 2) db_queue.push_back(ev);
      end
    join_none
  endtask

  task automatic test_done_burst();
    db_event_t ev;
    int sq_count;
    sq_count = 12;
    for (int f = 0; f < NUM_FUNC; f++) create_cq(NUM_FUNC + 13 + f, f, 255);
    for (int i = 0; i < sq_count; i++) begin
      create_sq(NUM_FUNC + 1 + i, i % NUM_FUNC, NUM_FUNC + 13 + (i % NUM_FUNC), 255, 2);
    end
    for (int f = 0; f < 4; f++) fw_fn_cfg[f].shared_cap = 12'd40;
    create_cq(NUM_FUNC + 21, 0, 15);
    ev = '0;
    ev.is_cq = 1'b1;
    ev.qid = QID_W'(NUM_FUNC + 21);
    fw_glb_cfg.quantum_scale = 8'd8;
    done_latency = 0;
    for (int round = 0; round < 4; round++) begin
      int waited;
      bit all_full;
      done_hold = 1'b1;
      for (int i = 0; i < sq_count; i++) post_sq(NUM_FUNC + 1 + i, 60);
      waited = 0;
      do begin
        @(negedge clk);
        all_full = 1'b1;
        for (int i = 0; i < sq_count; i++) begin
          if (sq_fetching[NUM_FUNC+1+i] < SQ_FETCH_LIMIT) all_full = 1'b0;
        end
        if (++waited > 3000) fail($sformatf("round %0d: SQs did not reach the fetch limit", round));
      end while (!all_full);
      repeat (30) @(negedge clk);
      start_db_flood(ev);
      done_hold = 1'b0;
      while (done_queue.size() != 0) @(negedge clk);
      flood_on = 1'b0;
      wait_idle(5000);
      check_all_granted($sformatf("done burst round %0d", round));
    end
    $display("fetch done refused in %0d cycles", done_refusals);
    if (done_refusals == 0) fail("the relist queue never filled");
  endtask

  // An SQ at the fetch limit is granted again within a fixed number of cycles of the fetch done
  // that frees it, with the arbiter otherwise idle. Its four dones arrive in consecutive cycles,
  // so the done path reads each SQ count right after writing it.
  task automatic test_relist_latency();
    int worst;
    int sq;
    sq = NUM_FUNC + 1;
    create_cq(NUM_FUNC, 0, 255);
    create_sq(sq, 0, NUM_FUNC, 255, 2);
    fw_glb_cfg.quantum_scale = 8'd8;
    done_latency = 0;
    worst = 0;
    for (int round = 0; round < 10; round++) begin
      longint seen;
      longint taken;
      int lat;
      done_hold = 1'b1;
      post_sq(sq, 40);
      while (sq_fetching[sq] < SQ_FETCH_LIMIT) @(negedge clk);
      repeat (20 + round) @(negedge clk);
      seen = grant_seen_cycle[sq];
      done_hold = 1'b0;
      @(posedge clk);
      while (!(fetch_arb_done_valid && fetch_arb_done_ready)) @(posedge clk);
      taken = cycle;
      while (grant_seen_cycle[sq] == seen) @(negedge clk);
      lat = int'(grant_seen_cycle[sq] - taken);
      if (lat > worst) worst = lat;
      wait_idle(3000);
      check_all_granted($sformatf("relist latency round %0d", round));
    end
    $display("fetch done to the next grant of an SQ at the fetch limit: %0d cycles", worst);
    if (worst > RELIST_GRANT_CYCLES) begin
      fail($sformatf("next grant %0d cycles after the freeing fetch done", worst));
    end
  endtask

  // Queue inits meet a flood of doorbells, two waiting in every cycle. A doorbell is refused only in
  // the cycle after each init is taken, and every queue is served afterwards.
  task automatic test_init_refusal();
    db_event_t ev;
    int inits;
    create_cq(NUM_FUNC, 0, 15);
    ev = '0;
    ev.is_cq = 1'b1;
    ev.qid = QID_W'(NUM_FUNC);
    start_db_flood(ev);
    repeat (10) @(negedge clk);
    refusals = 0;
    count_refusals = 1'b1;
    inits = 0;
    for (int i = 0; i < 6; i++) begin
      create_cq(NUM_FUNC + 1 + 2 * i, 1, 15);
      create_sq(NUM_FUNC + 2 + 2 * i, 1, NUM_FUNC + 1 + 2 * i, 15, 2);
      post_sq(NUM_FUNC + 2 + 2 * i, 5);
      inits += 2;
    end
    for (int i = 0; i < 6; i++) begin
      while (sq_head[NUM_FUNC+2+2*i] != sq_tail[NUM_FUNC+2+2*i]) @(negedge clk);
      while (sq_fetching[NUM_FUNC+2+2*i] != 0) @(negedge clk);
      delete_sq(NUM_FUNC + 2 + 2 * i);
      inits++;
    end
    count_refusals = 1'b0;
    flood_on = 1'b0;
    $display("%0d queue inits, %0d doorbells refused", inits, refusals);
    if (refusals != inits) fail($sformatf("%0d refusals for %0d inits", refusals, inits));
    wait_idle(3000);
    check_all_granted("after the inits");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "race";
    if ($value$plusargs("seed=%s", seed_text)) seed = seed_from_text(seed_text);
    else seed = 1;
    void'($urandom(seed));
    watchdog_limit = 400000;
    cycle = 0;
    // Reset falls at power-up, so it acts before the first clock edge whatever the flops held
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    grant_ready_pct = 100;
    done_latency = 2;
    credit_latency = 5;
    done_jitter = 0;
    done_hold = 1'b0;
    count_refusals = 1'b0;
    refusals = 0;
    done_refusals = 0;
    lines_per_cmd = 0;
    measure = 1'b0;
    db_accepted = 0;
    aer_model = 1'b0;
    auto_topup = 1'b0;
    cq_batch = 1;
    topup_sq = '0;
    topup_level = 0;
    total_cmds = 0;
    fetch_peak = 0;
    total_grants = 0;
    gen_change_cycle = 0;
    last_grant_cycle = 0;
    init_done_count = 0;
    baddb_count = 0;
    slot_grants = 0;
    regs_arb_db_valid = 1'b0;
    regs_arb_db = '0;
    qctx_init_valid = 1'b0;
    qctx_init = '0;
    arb_fetch_grant_ready = 1'b0;
    fetch_arb_done_valid = 1'b0;
    fetch_arb_done = '0;
    fetch_arb_credit_valid = 1'b0;
    fetch_arb_credit = '0;
    track_arb_credit_valid = 1'b0;
    track_arb_credit = '0;
    track_arb_slot_valid = 1'b0;
    track_arb_slot = '0;
    dma_arb_bytes_valid = 1'b0;
    dma_arb_bytes_func = '0;
    dma_arb_bytes_count = '0;
    set_defaults();
    if (test_name == "race") grant_ready_pct = 70;
    repeat (5) @(negedge clk);
    if (test_name != "first_access") rst_n = 1'b1;
    repeat (5) @(negedge clk);
    case (test_name)
      "race": test_race();
      "deep": test_deep();
      "idle_latency": test_idle_latency();
      "park_sweep": test_park_sweep();
      "undrained_cq": test_undrained_cq();
      "share": test_share();
      "aer_slot": test_aer_slot();
      "delete_parked": test_delete_parked();
      "qd1_load": test_qd1_load();
      "bad_doorbell": test_bad_doorbell();
      "fn_reset": test_fn_reset();
      "wrr": test_wrr();
      "iops": test_iops();
      "random": test_random(1'b0);
      "random_life": test_random(1'b1);
      "reset_mid": test_reset_mid();
      "db_flood": test_db_flood();
      "bw": test_bw();
      "db_rate": test_db_rate(1'b0);
      "db_rate_sq": test_db_rate(1'b1);
      "aer_reset": test_aer_reset();
      "aer_depth": test_aer_depth();
      "fn_busy": test_fn_busy();
      "grant_rate": test_grant_rate();
      "fetch_limit": test_fetch_limit();
      "fetch_limit_burst": test_fetch_limit_burst();
      "admin_slot": test_admin_slot();
      "admin_hold": test_admin_hold();
      "window_full": test_window_full();
      "express": test_express();
      "cap": test_cap();
      "admin_lane": test_admin_lane();
      "win_reset": test_win_return(1'b0);
      "win_delete": test_win_return(1'b1);
      "first_access": test_first_access();
      "done_burst": test_done_burst();
      "relist_latency": test_relist_latency();
      "init_refusal": test_init_refusal();
      default: fail("unknown test");
    endcase
    if (baddb_count != 0) fail("unexpected invalid doorbell report");
    $display("TEST PASSED: %s", test_name);
    $finish;
  end

endmodule
