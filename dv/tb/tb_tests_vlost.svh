// Other functions beside a lost data completion and beside an empty list tag pool

class tb_tests_vlost extends tb_tests_atc;
  // lost_cpl_isolation: function 0 writes, functions 1 and 3 read, 2 and 4 write
  localparam int LOST_FN = 0;
  localparam int LOAD_FIRST = 1;
  localparam int LOAD_LAST = 4;
  localparam int LOST_READ_TIMEOUT = 8000;
  localparam int LOST_SETTLE = 4000;
  localparam int CQE_GAP_BOUND = 1000;
  // The specification gives no slack for the end of a read that timed out. We allow the 160
  // cycles that it gives a read cut at the bus master cutoff.
  localparam int TIMEOUT_SLACK = 160;
  // list_tag_pool: every list read of function 1 is lost, function 2 walks lists
  localparam int STUCK_FN = 1;
  localparam int WALK_FN = 2;
  localparam int LIST_TAGS = DATA_TAG_BASE - PRP_TAG_BASE;
  localparam int POOL_READ_TIMEOUT = 3000;
  localparam int POOL_QUARANTINE = 15000;
  localparam int STUCK_CONTEXTS = 8;
  localparam int WALK_ALONE = 12;
  // The block may start a read's timer when it hands the read to TX, a few cycles before the
  // sop beat that we log, so a quarantined tag may come back that much early
  localparam int TIMER_LEAD = 64;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "lost_cpl_isolation": t_lost_cpl_isolation();
      "list_tag_pool": t_list_tag_pool();
      default: found = 0;
    endcase
  endtask

  function void expect_transfer_error(host_cmd c);
    c.exp_status = ST_DATA_XFER_ERROR;
    c.alt_status = ST_DATA_XFER_ERROR;
    c.fixed_status = 1;
  endfunction

  function bit load_reads(int f);
    return f % 2 == 1;
  endfunction

  function int load_depth(int f);
    return (f <= 2) ? 4 : 8;
  endfunction

  // Longest stretch of a window without a CQE of function f, or of any loaded function for -1
  function longint cqe_gap(longint first, longint last, int f);
    longint landed[$];
    longint previous = first;
    longint gap = 0;
    foreach (made[i])
    if (made[i].func >= LOAD_FIRST && made[i].func <= LOAD_LAST && (f < 0 || made[i].func == f) &&
        made[i].cqe_sop_cycle >= first && made[i].cqe_sop_cycle <= last)
      landed.push_back(made[i].cqe_sop_cycle);
    landed.sort();
    foreach (landed[i]) begin
      if (landed[i] - previous > gap) gap = landed[i] - previous;
      previous = landed[i];
    end
    if (last - previous > gap) gap = last - previous;
    return gap;
  endfunction

  // COMMAND to CQE of the loaded functions' commands dispatched in a window, their CQEs in it, the
  // longest stretch without one of them, and the longest without one of a single function
  function void window_figures(longint first, longint last, output longint latency[$],
                               output int cqes, output longint gap, output longint fn_gap,
                               output int fn_worst);
    latency.delete();
    cqes = 0;
    foreach (made[i]) begin
      host_cmd c = made[i];
      if (c.func < LOAD_FIRST || c.func > LOAD_LAST) continue;
      if (c.dispatch_cycle >= first && c.dispatch_cycle <= last)
        latency.push_back(c.cqe_sop_cycle - c.dispatch_cycle);
      if (c.cqe_sop_cycle >= first && c.cqe_sop_cycle <= last) cqes++;
    end
    gap = cqe_gap(first, last, -1);
    fn_gap = 0;
    fn_worst = LOAD_FIRST;
    for (int f = LOAD_FIRST; f <= LOAD_LAST; f++)
      if (cqe_gap(first, last, f) > fn_gap) begin
        fn_gap = cqe_gap(first, last, f);
        fn_worst = f;
      end
  endfunction

  task wait_xfer(host_cmd c, int limit, string what);
    longint unsigned start = cyc;
    while (c.xfer_cycle < 0) begin
      cycles(1);
      if (cyc - start > limit) tb_fail($sformatf("%s: no XFER in %0d cycles", what, limit));
    end
  endtask

  // Functions 1 to 4 move 4 KiB commands while one read of a write of function 0 loses its last
  // completion. They must go on as they do beside the same write with every completion answered.
  task t_lost_cpl_isolation();
    host_cmd clean;
    host_cmd lost;
    host_read_t cut;
    longint clean_from;
    longint clean_until;
    longint lost_from;
    longint lost_until;
    longint clean_latency[$];
    longint lost_latency[$];
    int clean_cqes;
    int lost_cqes;
    longint clean_gap;
    longint lost_gap;
    longint clean_fn_gap;
    longint lost_fn_gap;
    int clean_fn_worst;
    int lost_fn_worst;
    real clean_p99;
    real lost_p99;
    longint unsigned start;
    string load;

    env.fw_setup();
    env.be.apb_write(16'h0010, LOST_READ_TIMEOUT);
    setup_fn(LOST_FN, 2);
    for (int f = LOAD_FIRST; f <= LOAD_LAST; f++) setup_fn(f, 1);
    rm.allow_errors(LOST_FN, 1);
    load = "f1 and f3 reading, f2 and f4 writing 4 KiB at queue depth 4, 4, 8 and 8";

    // Function 0 writes on SQ 1 throughout
    recording = 1;
    feeding = 1;
    fork
      feed_depth(LOST_FN, 1, 2, 8, 4);
    join_none
    for (int f = LOAD_FIRST; f <= LOAD_LAST; f++) begin
      automatic int fn = f;
      fork
        feed_depth(fn, 1, load_reads(fn) ? 1 : 2, 8, load_depth(fn));
      join_none
    end
    start = cyc;
    for (int f = LOAD_FIRST; f <= LOAD_LAST; f++)
      while (host.io_cqes(f) == 0) begin
        cycles(16);
        if (cyc - start > 40000)
          tb_fail($sformatf("lost_cpl_isolation: f%0d completed nothing in 40000 cycles", f));
      end
    cycles(LOST_SETTLE);

    // Reference window with a write on SQ 2 whose reads are all answered
    clean = host.io_cmd(LOST_FN, 2, 0, rng.range(0, 1 << 20), 8);
    host.submit(clean);
    wait_xfer(clean, 40000, "lost_cpl_isolation: f0 write on SQ 2");
    clean_from = clean.xfer_cycle;
    clean_until = clean_from + LOST_READ_TIMEOUT;
    host.wait_done(clean, 40000);
    tb_check(clean.status == ST_SUCCESS, $sformatf(
             "lost_cpl_isolation: f0 write with every completion answered ended with 0x%04h",
             clean.status));
    while (longint'(cyc) < clean_until) cycles(16);
    cycles(LOST_SETTLE);

    // The same write with the last completion of its first read lost
    lost = host.io_cmd(LOST_FN, 2, 0, rng.range(0, 1 << 20), 8);
    env.pcie.fault_page[dma_guard::key(LOST_FN, lost.pages[0] >> 12)] = CPL_FAULT_LOSE_LAST;
    expect_transfer_error(lost);
    host.submit(lost);
    host.wait_done(lost, LOST_READ_TIMEOUT + 40000);
    lost_from = lost.xfer_cycle;
    lost_until = lost.xfer_done_cycle;
    cycles(LOST_SETTLE);
    feeding = 0;
    env.drain(200000, "lost_cpl_isolation");

    tb_check(env.pcie.fault_log.size() == 1 && env.pcie.fault_log[0].func == LOST_FN &&
                 env.pcie.fault_log[0].tag >= DATA_TAG_BASE,
             "lost_cpl_isolation: the completion to lose did not meet a data read of f0");
    cut = env.pcie.fault_log[0];
    window_figures(clean_from, clean_until, clean_latency, clean_cqes, clean_gap, clean_fn_gap,
                   clean_fn_worst);
    window_figures(lost_from, lost_until, lost_latency, lost_cqes, lost_gap, lost_fn_gap,
                   lost_fn_worst);
    tb_check(clean_latency.size() > 0 && lost_latency.size() > 0,
             "lost_cpl_isolation: no command of f1 to f4 was dispatched in a window");
    clean_p99 = percentile(clean_latency, 0.99);
    lost_p99 = percentile(lost_latency, 0.99);
    tb_info($sformatf(
            "lost_cpl_isolation: f0 read of %0d bytes at 0x%0h (tag %0d) sent at %0d lost its last completion, XFER at %0d, XFER_DONE 0x%04h at %0d (%0d after the MRd, READ_TIMEOUT %0d), CQE at %0d",
            cut.bytes, cut.iova, cut.tag, cut.mrd_cycle, lost.xfer_cycle, lost.xfer_done_status,
            lost.xfer_done_cycle, lost.xfer_done_cycle - cut.mrd_cycle, LOST_READ_TIMEOUT,
            lost.cqe_sop_cycle));
    tb_info($sformatf(
            "lost_cpl_isolation: f1 to f4 with every read answered: COMMAND to CQE p50 %0.0f p99 %0.0f over %0d commands, %0d CQEs in %0d cycles, longest stretch without a CQE %0d, without one of f%0d %0d",
            percentile(clean_latency, 0.5), clean_p99, clean_latency.size(), clean_cqes,
            clean_until - clean_from, clean_gap, clean_fn_worst, clean_fn_gap));
    tb_info($sformatf(
            "lost_cpl_isolation: f1 to f4 while f0's read waits: COMMAND to CQE p50 %0.0f p99 %0.0f over %0d commands, %0d CQEs in %0d cycles, longest stretch without a CQE %0d, without one of f%0d %0d",
            percentile(lost_latency, 0.5), lost_p99, lost_latency.size(), lost_cqes,
            lost_until - lost_from, lost_gap, lost_fn_worst, lost_fn_gap));

    // The lost read ends on its timeout
    tb_check(lost.xfer_done_status == ST_DATA_XFER_ERROR && lost.status == ST_DATA_XFER_ERROR,
             $sformatf(
             "lost_cpl_isolation: f0 write whose read lost its last completion: XFER_DONE 0x%04h, CQE 0x%04h, expected 0x%04h",
             lost.xfer_done_status, lost.status, ST_DATA_XFER_ERROR));
    tb_check(lost.xfer_done_cycle >= lost.xfer_cycle + LOST_READ_TIMEOUT, $sformatf(
             "lost_cpl_isolation: f0 write answered %0d cycles after its XFER, before READ_TIMEOUT %0d",
             lost.xfer_done_cycle - lost.xfer_cycle, LOST_READ_TIMEOUT));
    tb_check(lost.xfer_done_cycle <= cut.mrd_cycle + LOST_READ_TIMEOUT + TIMEOUT_SLACK, $sformatf(
             "lost_cpl_isolation: f0 write answered %0d cycles after the MRd whose completion was lost, bound READ_TIMEOUT %0d + %0d",
             lost.xfer_done_cycle - cut.mrd_cycle, LOST_READ_TIMEOUT, TIMEOUT_SLACK));

    // The other functions go on as before
    tb_check(lost_p99 <= clean_p99 + COMPLETION_MARGIN, $sformatf(
             "lost_cpl_isolation: f1 to f4 COMMAND to CQE p99 %0.0f while one f0 read waits %0d cycles for READ_TIMEOUT, %0.0f with every read answered, allowance %0d (%s)",
             lost_p99, lost_until - cut.mrd_cycle, clean_p99, COMPLETION_MARGIN, load));
    // The bound is on the four functions together, because alone one of them can go 1,700
    // cycles without a CQE at this load with every read answered
    tb_check(lost_gap <= CQE_GAP_BOUND, $sformatf(
             "lost_cpl_isolation: f1 to f4 went %0d cycles without a CQE while one f0 read waits for READ_TIMEOUT, bound %0d (%0d with every read answered)",
             lost_gap, CQE_GAP_BOUND, clean_gap));
  endtask

  // First list MRd of a command's list page at or after its XFER
  function longint first_list_read(host_cmd c);
    longint unsigned page = c.sqe[8*32+12+:52];
    foreach (env.pcie.req_log[i]) begin
      tx_req_t r = env.pcie.req_log[i];
      if (r.func == c.func && !r.write && r.tag >= PRP_TAG_BASE && r.tag < DATA_TAG_BASE &&
          (r.addr >> 12) == page && r.sop_cycle >= c.xfer_cycle)
        return r.sop_cycle;
    end
    return -1;
  endfunction

  // List tags that the block may still hold for the lost list reads at a cycle: a tag is held
  // from its MRd for at most READ_TIMEOUT and then QUARANTINE_TIMEOUT
  function int stuck_tags_held(longint at);
    int held = 0;
    foreach (env.pcie.fault_log[i])
    if (env.pcie.fault_log[i].mrd_cycle <= at &&
        at < env.pcie.fault_log[i].mrd_cycle + POOL_READ_TIMEOUT + POOL_QUARANTINE)
      held++;
    return held;
  endfunction

  // First cycle from which some list tag stays free for a whole allowance
  function longint tag_free_from(longint from, int allowance);
    longint run_start = from;
    longint at = from;
    while (at - run_start < allowance) begin
      if (stuck_tags_held(at) >= LIST_TAGS) run_start = at + 1;
      at++;
    end
    return run_start;
  endfunction

  function host_cmd walk_cmd(int i);
    int list_off = (i % 4 >= 2) ? int'(rng.range(0, 500)) * 8 : 0;
    return host.io_cmd(WALK_FN, 1, i % 2 == 1, rng.range(0, 1 << 20), int'(rng.range(32, 48)), 0,
                       list_off);
  endfunction

  // Function 1's list reads are never answered, so its 32 commands take every list tag into
  // quarantine. Function 2 walks lists one command at a time. A list read of function 2 may wait
  // only while no list tag is free, and once one is, no longer than it does alone.
  task t_list_tag_pool();
    host_cmd stuck[$];
    host_cmd walks[$];
    longint alone_wait[$];
    longint alone_latency[$];
    longint beside_latency[$];
    int allowance;
    int most_held = 0;
    int full_waits = 0;
    longint full_worst = 0;
    longint free_worst = 0;
    longint release_end;
    longint unsigned start;
    bit tags_seen[int];

    env.fw_setup();
    env.be.apb_write(16'h0010, POOL_READ_TIMEOUT);
    env.be.apb_write(16'h0014, POOL_QUARANTINE);
    env.be.apb_write(16'h1000 + 16'h40 * STUCK_FN + 16'h1c, STUCK_CONTEXTS);
    env.pcie.drop_tag_hold = POOL_READ_TIMEOUT + POOL_QUARANTINE - TIMER_LEAD;
    env.pcie.log_requests = 1;
    knobs.lba_size = 512;
    knobs.be_xfer_chunk = 0;
    setup_fn(STUCK_FN, 1);
    setup_fn(WALK_FN, 1);
    rm.allow_errors(STUCK_FN, 1);

    // Function 2 alone
    for (int i = 0; i < WALK_ALONE; i++) begin
      host_cmd c = walk_cmd(i);
      longint read_at;
      host.submit(c);
      host.wait_done(c, 40000);
      read_at = first_list_read(c);
      tb_check(c.status == ST_SUCCESS && read_at >= 0, $sformatf(
               "list_tag_pool: f%0d command %0d alone: status 0x%04h, list read at %0d", WALK_FN,
               i, c.status, read_at));
      alone_wait.push_back(read_at - c.xfer_cycle);
      alone_latency.push_back(c.cqe_sop_cycle - c.dispatch_cycle);
    end
    allowance = int'(percentile(alone_wait, 1.0)) + COMPLETION_MARGIN;

    // Function 1's 16 KiB writes, each with one list read that is lost
    for (int i = 0; i < LIST_TAGS; i++) begin
      host_cmd c = host.io_cmd(STUCK_FN, 1, 0, rng.range(0, 1 << 20), 32);
      env.pcie.fault_page[dma_guard::key(STUCK_FN, c.sqe[8*32+12+:52])] = CPL_FAULT_DROP;
      expect_transfer_error(c);
      host.submit(c, 0);
      stuck.push_back(c);
    end
    host.ring_sq(STUCK_FN, 1);

    // Function 2 walks until the first quarantined tag has come back and then some
    start = cyc;
    release_end = -1;
    for (int i = 0; release_end < 0 || longint'(cyc) < release_end; i++) begin
      host_cmd c = walk_cmd(i);
      host.submit(c);
      host.wait_done(c, POOL_READ_TIMEOUT + POOL_QUARANTINE + 40000);
      walks.push_back(c);
      if (release_end < 0 && env.pcie.fault_log.size() > 0)
        release_end = env.pcie.fault_log[0].mrd_cycle + POOL_READ_TIMEOUT + POOL_QUARANTINE + 4000;
      if (cyc - start > 200000) tb_fail("list_tag_pool: f1 sent no list read in 200000 cycles");
    end
    foreach (stuck[i]) host.wait_done(stuck[i], 40000);
    env.pcie.log_requests = 0;

    // Function 1's list reads were all lost and took every list tag
    foreach (env.pcie.fault_log[i]) begin
      host_read_t r = env.pcie.fault_log[i];
      tb_check(r.func == STUCK_FN && r.tag >= PRP_TAG_BASE && r.tag < DATA_TAG_BASE, $sformatf(
               "list_tag_pool: a lost read of f%0d at 0x%0h has tag %0d, not a list tag", r.func,
               r.iova, r.tag));
      tags_seen[int'(r.tag)] = 1;
      if (stuck_tags_held(r.mrd_cycle) > most_held) most_held = stuck_tags_held(r.mrd_cycle);
    end
    tb_info($sformatf(
            "list_tag_pool: f%0d sent %0d lost list reads from cycle %0d to %0d on %0d tags and held up to %0d list tags at once",
            STUCK_FN, env.pcie.fault_log.size(), env.pcie.fault_log[0].mrd_cycle,
            env.pcie.fault_log[$].mrd_cycle, tags_seen.size(), most_held));
    tb_check(env.pcie.fault_log.size() == LIST_TAGS && most_held == LIST_TAGS, $sformatf(
             "list_tag_pool: f%0d's %0d lost list reads held at most %0d of the %0d list tags at once",
             STUCK_FN, env.pcie.fault_log.size(), most_held, LIST_TAGS));

    // Function 2's list reads against the tags the lost reads left free
    foreach (walks[i]) begin
      host_cmd c = walks[i];
      longint read_at = first_list_read(c);
      longint free_from;
      tb_check(c.status == ST_SUCCESS && read_at >= 0, $sformatf(
               "list_tag_pool: f%0d command %0d beside f%0d's lost list reads: status 0x%04h, list read at %0d",
               WALK_FN, i, STUCK_FN, c.status, read_at));
      free_from = tag_free_from(c.xfer_cycle, allowance);
      beside_latency.push_back(c.cqe_sop_cycle - c.dispatch_cycle);
      tb_info($sformatf(
              "list_tag_pool: f%0d %0d KiB %s %0d: COMMAND at %0d, XFER %0d later, list read %0d after that, XFER_DONE %0d after that, CQE %0d after that, %0d list tags held at the XFER",
              WALK_FN, c.total / 1024, c.to_host ? "read" : "write", i, c.dispatch_cycle,
              c.xfer_cycle - c.dispatch_cycle, read_at - c.xfer_cycle,
              c.xfer_done_cycle - read_at, c.cqe_sop_cycle - c.xfer_done_cycle,
              stuck_tags_held(c.xfer_cycle)));
      if (free_from > c.xfer_cycle) begin
        full_waits++;
        if (read_at - c.xfer_cycle > full_worst) full_worst = read_at - c.xfer_cycle;
      end else if (read_at - c.xfer_cycle > free_worst) begin
        free_worst = read_at - c.xfer_cycle;
      end
      tb_check(read_at <= free_from + allowance, $sformatf(
               "list_tag_pool: f%0d %0d KiB %s %0d (list at 0x%0h), XFER at %0d: first list read at %0d, %0d cycles later, while f%0d's lost reads left a list tag free from cycle %0d, allowance %0d",
               WALK_FN, c.total / 1024, c.to_host ? "read" : "write", i, c.sqe[8*32+:64],
               c.xfer_cycle, read_at, read_at - c.xfer_cycle, STUCK_FN, free_from, allowance));
    end
    tb_info($sformatf(
            "list_tag_pool: f%0d XFER to first list read worst %0d alone, %0d beside with a list tag free, %0d over %0d commands that met an empty pool (READ_TIMEOUT %0d, QUARANTINE_TIMEOUT %0d)",
            WALK_FN, int'(percentile(alone_wait, 1.0)), free_worst, full_worst, full_waits,
            POOL_READ_TIMEOUT, POOL_QUARANTINE));
    tb_info($sformatf(
            "list_tag_pool: f%0d COMMAND to CQE p50 %0.0f worst %0.0f over %0d commands alone, p50 %0.0f worst %0.0f over %0d beside",
            WALK_FN, percentile(alone_latency, 0.5), percentile(alone_latency, 1.0),
            alone_latency.size(), percentile(beside_latency, 0.5), percentile(beside_latency, 1.0),
            beside_latency.size()));
    tb_check(full_waits > 0, $sformatf(
             "list_tag_pool: no list read of f%0d met the empty pool", WALK_FN));
    env.drain(100000, "list_tag_pool");
  endtask
endclass
