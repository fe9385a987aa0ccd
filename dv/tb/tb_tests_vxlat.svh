// Transfer contexts of functions whose translations are pending

class tb_tests_vxlat extends tb_tests_atc;
  // Functions 0 to 3 miss on every page, function 4 is measured at queue depth 1
  localparam int MISS_FIRST = 0;
  localparam int MISS_LAST = 3;
  localparam int PROBE_FN = 4;
  localparam int PROBE_COUNT = 200;
  localparam int XCTX_LIMIT_RESET = 4;
  // The VF that is reset in xlat_ctx_hold_reset, and the specification's bound on its FLR
  localparam int RESET_FN = 2;
  localparam int RESET_BOUND = 20000;

  longint unsigned probe_base;
  int probe_done;
  // Function 4 doorbells at which each missing function had a translation held
  int held_at[int];

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "xlat_ctx_hold": t_xlat_ctx_hold(0, 0);
      "xlat_ctx_hold_mid": t_xlat_ctx_hold(1, 0);
      "xlat_ctx_hold_reset": t_xlat_ctx_hold(0, 1);
      default: found = 0;
    endcase
  endtask

  // Function 4's command on one of its four reused pages. Rewinding the allocator keeps every
  // command inside them, as the gap it leaves is 0 to 3 pages.
  function host_cmd probe_cmd(bit to_host);
    host.fns[PROBE_FN].next_page = probe_base;
    return host.io_cmd(PROBE_FN, 1, to_host, rng.range(0, 1 << 20), 4096 / int'(knobs.lba_size));
  endfunction

  // A command of a missing function on fresh pages. With mid set it is 16 KiB, and its first data
  // page and its PRP list are answered at the agent's usual latency, so the transfer has started
  // when it reaches a held translation.
  function host_cmd miss_cmd(int f, bit to_host, bit mid);
    host_cmd c = host.io_cmd(f, 1, to_host, rng.range(0, 1 << 20),
                               (mid ? 16384 : 4096) / int'(knobs.lba_size));
    if (mid) begin
      bit [63:0] list = c.sqe[8*32+:64];
      env.ats.quick_page[dma_guard::key(f, c.pages[0] >> 12)] = 1;
      env.ats.quick_page[dma_guard::key(f, list >> 12)] = 1;
    end
    return c;
  endfunction

  // Keep FLOOD_DEPTH commands of a missing function in flight
  task feed_miss(int f, bit to_host, bit mid);
    host_sq sq = host.fns[f].sqs[1];
    host_cq cq = host.fns[f].cqs[sq.cqid];
    longint unsigned base = cq.cqes;
    int count = 0;
    while (feeding && !halted.exists(f)) begin
      int inflight = count - int'(cq.cqes - base);
      if (inflight < FLOOD_DEPTH) begin
        for (int i = inflight; i < FLOOD_DEPTH; i++) host.submit(miss_cmd(f, to_host, mid), 0);
        count += FLOOD_DEPTH - inflight;
        host.ring_sq(f, 1);
      end
      cycles(4);
    end
  endtask

  // Functions 0 and 1 read, 2 and 3 write
  function bit miss_to_host(int f);
    return f < 2;
  endfunction

  function void start_miss_feeder(int f, bit mid);
    automatic int fn = f;
    automatic bit to_host = miss_to_host(f);
    fork
      feed_miss(fn, to_host, mid);
    join_none
  endfunction

  // Missing functions that have a translation held in the agent
  function void pending_functions(output bit seen[int]);
    seen.delete();
    foreach (env.ats.held_q[i]) begin
      int f = int'(env.ats.held_q[i].msg.func);
      if (f >= MISS_FIRST && f <= MISS_LAST) seen[f] = 1;
    end
  endfunction

  // Transfers of a function that the back end has asked for and the block has not answered
  function int open_transfers(int f);
    int open = 0;
    foreach (env.be.tags[t])
    if (env.be.tags[t].busy && env.be.tags[t].func == f && env.be.tags[t].xfer_out) open++;
    return open;
  endfunction

  // Function 4 alternates reads and writes at queue depth 1. A doorbell counts as loaded when
  // a missing function has a translation held.
  task probe_phase(string what, output longint reads[$], output longint writes[$],
                   output longint dispatch[$], output longint xfer[$], output int loaded);
    loaded = 0;
    probe_done = 0;
    held_at.delete();
    for (int f = MISS_FIRST; f <= MISS_LAST; f++) held_at[f] = 0;
    for (int i = 0; i < PROBE_COUNT; i++) begin
      bit to_host = (i % 2 == 0);
      host_cmd c = probe_cmd(to_host);
      cycles(int'(rng.range(50, 150)));
      begin
        bit seen[int];
        pending_functions(seen);
        if (seen.size() > 0) loaded++;
        foreach (seen[f]) held_at[f]++;
      end
      host.submit(c);
      host.wait_done(c, 100000);
      tb_check(c.status == ST_SUCCESS, $sformatf(
               "%s: f%0d cid %0d %s ended with status 0x%0h", what, PROBE_FN, c.cid,
               to_host ? "read" : "write", c.status));
      tb_check(c.db_cycle >= 0 && c.dispatch_cycle >= 0 && c.fetch_mrd_cycle >= 0 &&
                   c.fetch_cpl_cycle >= 0 && c.xfer_cycle >= 0 && c.xfer_done_cycle >= 0 &&
                   c.cqe_sop_cycle >= 0,
               $sformatf("%s: latency probe points missing for f%0d cid %0d", what, PROBE_FN,
                         c.cid));
      dispatch.push_back(c.dispatch_cycle - c.db_cycle - (c.fetch_cpl_cycle - c.fetch_mrd_cycle));
      xfer.push_back(c.xfer_done_cycle - c.xfer_cycle);
      if (to_host) reads.push_back(c.cqe_sop_cycle - c.dispatch_cycle);
      else writes.push_back(c.cqe_sop_cycle - c.dispatch_cycle);
      probe_done++;
    end
  endtask

  function void report_probe(string test, string what, longint reads[$], longint writes[$],
                             longint dispatch[$], longint xfer[$]);
    tb_info($sformatf(
            "%s %s: f%0d COMMAND to CQE p50 %0.0f p99 %0.0f for reads, p50 %0.0f p99 %0.0f for writes, XFER to XFER_DONE p99 %0.0f, doorbell to COMMAND p99 %0.0f, over %0d commands",
            test,
            what,
            PROBE_FN,
            percentile(reads, 0.5),
            percentile(reads, 0.99),
            percentile(writes, 0.5),
            percentile(writes, 0.99),
            percentile(xfer, 0.99),
            percentile(dispatch, 0.99),
            dispatch.size()
            ));
  endfunction

  // FLR of RESET_FN while transfers of it wait for translations, then the function is set up and
  // loaded again
  task reset_missing(string test);
    longint unsigned start;
    longint ack = -1;
    int done_before;
    int open;
    bit waiting = 0;

    while (probe_done < PROBE_COUNT / 4) cycles(16);
    start = cyc;
    while (!waiting) begin
      foreach (env.ats.held_q[i]) if (int'(env.ats.held_q[i].msg.func) == RESET_FN) waiting = 1;
      open = open_transfers(RESET_FN);
      waiting = waiting && open > 0;
      if (!waiting) cycles(1);
      if (cyc - start > 4 * FLOOD_HOLD)
        tb_fail($sformatf("%s: f%0d never had a transfer open while a translation was held", test,
                          RESET_FN));
    end
    done_before = env.pcie.flr_done_count.exists(RESET_FN) ? env.pcie.flr_done_count[RESET_FN] : 0;
    tb_info($sformatf("%s: FLR of f%0d at cycle %0d with %0d transfers open", test, RESET_FN, cyc,
                      open));
    halted[RESET_FN] = 1;
    env.pcie.flr_pulse(RESET_FN);

    start = cyc;
    while (!env.pcie.flr_done_count.exists(RESET_FN) ||
           env.pcie.flr_done_count[RESET_FN] == done_before) begin
      cycles(16);
      if (cyc - start > 200000)
        tb_fail($sformatf("%s: f%0d FLR not done within 200000 cycles of fn_flr_req", test,
                          RESET_FN));
    end
    foreach (env.be.aborts[i])
    if (env.be.aborts[i].func == RESET_FN && !env.be.aborts[i].sq &&
        env.be.aborts[i].cmd_cycle >= longint'(start) - 16)
      ack = env.be.aborts[i].ack_cycle;
    tb_check(ack >= 0, $sformatf("%s: no function-scope ABORT_ACK for the FLR of f%0d", test,
                                 RESET_FN));
    tb_info($sformatf("%s: f%0d FLR done %0d cycles after fn_flr_req and %0d after ABORT_ACK",
                      test, RESET_FN, env.pcie.last_flr_done_cycle(RESET_FN) - longint'(start),
                      env.pcie.last_flr_done_cycle(RESET_FN) - ack));
    tb_check(env.pcie.last_flr_done_cycle(RESET_FN) - ack <= RESET_BOUND, $sformatf(
             "%s: FLR of f%0d with transfers waiting on translations done %0d cycles after ABORT_ACK, bound %0d",
             test, RESET_FN, env.pcie.last_flr_done_cycle(RESET_FN) - ack, RESET_BOUND));

    host.forget_fn(RESET_FN);
    halted.delete(RESET_FN);
    setup_fn(RESET_FN, 1, 128, 128);
    start_miss_feeder(RESET_FN, 0);
  endtask

  // Function 4 at queue depth 1 on cached translations, alone and then beside functions 0 to 3,
  // which keep 64 commands each in flight on pages that miss. Their translations are answered
  // first at the agent's usual latency and then after FLOOD_HOLD cycles, so the second run
  // differs from the first only in the pending translations.
  task t_xlat_ctx_hold(bit mid, bit with_reset);
    string test = with_reset ? "xlat_ctx_hold_reset" : mid ? "xlat_ctx_hold_mid" : "xlat_ctx_hold";
    longint alone_reads[$];
    longint alone_writes[$];
    longint alone_dispatch[$];
    longint alone_xfer[$];
    longint beside_reads[$];
    longint beside_writes[$];
    longint beside_dispatch[$];
    longint beside_xfer[$];
    longint prompt_reads[$];
    longint prompt_writes[$];
    longint prompt_dispatch[$];
    longint prompt_xfer[$];
    int alone_loaded;
    int beside_loaded;
    int prompt_loaded;
    longint unsigned warm_requests;
    longint unsigned miss_requests[int];
    longint unsigned flood_start;
    longint unsigned miss_cqes[int];
    real alone_p99;
    real beside_p99;
    real prompt_p99;

    knobs.link_limit = 0;
    knobs.host_rt_jitter = 0;
    for (int f = MISS_FIRST; f <= PROBE_FN; f++)
      env.mmu.offset[f] = 64'h0000_0300_0000_0000 + (longint'(f) << 36);
    @(negedge vif.clk);
    for (int f = MISS_FIRST; f <= PROBE_FN; f++) vif.fn_ats_en[f] = 1'b1;
    for (int f = MISS_FIRST; f <= MISS_LAST; f++) setup_fn(f, 1, 128, 128);
    setup_fn(PROBE_FN, 1);
    probe_base = host.fns[PROBE_FN].next_page + 64'h10_0000;

    // Context limit at its reset value
    for (int f = MISS_FIRST; f <= PROBE_FN; f++) begin
      bit [31:0] limit;
      env.be.apb_read(16'h1000 + 16'h40 * f + 16'h1c, limit);
      tb_check(limit[4:0] == XCTX_LIMIT_RESET, $sformatf(
               "%s: f%0d XCTX_LIMIT reads %0d, reset value %0d", test, f, limit[4:0],
               XCTX_LIMIT_RESET));
    end

    // Warm function 4's queues and data pages
    for (int i = 0; i < 64; i++) begin
      host_cmd c = probe_cmd(i % 2 == 0);
      host.submit(c);
      host.wait_done(c, 100000);
    end
    warm_requests = env.ats.requests_by_func[PROBE_FN];

    // Function 4 alone
    probe_phase("alone", alone_reads, alone_writes, alone_dispatch, alone_xfer,
                alone_loaded);
    report_probe(test, "alone", alone_reads, alone_writes, alone_dispatch, alone_xfer);

    // Functions 0 to 3 load the block, with their translations answered at the usual latency
    feeding = 1;
    for (int f = MISS_FIRST; f <= MISS_LAST; f++) start_miss_feeder(f, mid);
    cycles(FLOOD_HOLD);
    probe_phase("prompt", prompt_reads, prompt_writes, prompt_dispatch, prompt_xfer,
                prompt_loaded);
    report_probe(test, "beside f0 to f3 with prompt translations", prompt_reads, prompt_writes,
                 prompt_dispatch, prompt_xfer);

    // Their translations now wait in the agent, and each has some held before we measure
    for (int f = MISS_FIRST; f <= MISS_LAST; f++) begin
      env.ats.hold_of[f] = FLOOD_HOLD;
      miss_requests[f] = env.ats.requests_by_func.exists(f) ? env.ats.requests_by_func[f] : 0;
      miss_cqes[f] = host.io_cqes(f);
    end
    flood_start = cyc;
    begin
      bit seen[int];
      pending_functions(seen);
      while (seen.size() < MISS_LAST - MISS_FIRST + 1) begin
        cycles(16);
        if (cyc - flood_start > 8 * FLOOD_HOLD)
          tb_fail($sformatf(
                  "%s: only %0d of the missing functions have translations held after %0d cycles",
                  test, seen.size(), 8 * FLOOD_HOLD));
        pending_functions(seen);
      end
    end

    // Function 4 beside them
    if (with_reset) begin
      fork
        probe_phase("beside", beside_reads, beside_writes, beside_dispatch,
                    beside_xfer, beside_loaded);
        reset_missing(test);
      join
    end else begin
      probe_phase("beside", beside_reads, beside_writes, beside_dispatch,
                  beside_xfer, beside_loaded);
    end
    report_probe(test, "beside f0 to f3 with pending translations", beside_reads, beside_writes, beside_dispatch,
                 beside_xfer);
    for (int f = MISS_FIRST; f <= MISS_LAST; f++)
      if (!with_reset || f != RESET_FN)
        tb_info($sformatf(
              "%s: f%0d made %0d translation requests and completed %0d commands in %0d cycles, and had translations held at %0d f%0d doorbells",
              test,
              f,
              env.ats.requests_by_func[f] - miss_requests[f],
              host.io_cqes(f) - miss_cqes[f],
              cyc - flood_start,
              held_at[f],
              PROBE_FN
              ));
    tb_info($sformatf(
            "%s: the missing functions had translations held at %0d of %0d f%0d doorbells", test,
            beside_loaded, PROBE_COUNT, PROBE_FN));
    feeding = 0;
    env.drain(400000, test);
    for (int f = MISS_FIRST; f <= MISS_LAST; f++) env.ats.hold_of.delete(f);

    // COMMAND to CQE in each direction against the same load with prompt translations
    prompt_p99 = percentile(prompt_reads, 0.99);
    beside_p99 = percentile(beside_reads, 0.99);
    tb_check(beside_p99 <= prompt_p99 + COMPLETION_MARGIN, $sformatf(
             "%s: f%0d 4 KiB read at queue depth 1, COMMAND to CQE p99 %0.0f beside four functions whose translations are pending, %0.0f beside the same load with prompt translations, allowance %0d",
             test, PROBE_FN, beside_p99, prompt_p99, COMPLETION_MARGIN));
    prompt_p99 = percentile(prompt_writes, 0.99);
    beside_p99 = percentile(beside_writes, 0.99);
    tb_check(beside_p99 <= prompt_p99 + COMPLETION_MARGIN, $sformatf(
             "%s: f%0d 4 KiB write at queue depth 1, COMMAND to CQE p99 %0.0f beside four functions whose translations are pending, %0.0f beside the same load with prompt translations, allowance %0d",
             test, PROBE_FN, beside_p99, prompt_p99, COMPLETION_MARGIN));

    // COMMAND to CQE in each direction against the run alone
    alone_p99 = percentile(alone_reads, 0.99);
    beside_p99 = percentile(beside_reads, 0.99);
    tb_check(beside_p99 <= alone_p99 + COMPLETION_MARGIN, $sformatf(
             "%s: f%0d 4 KiB read at queue depth 1, COMMAND to CQE p99 %0.0f beside four functions whose translations are pending, %0.0f alone, allowance %0d",
             test, PROBE_FN, beside_p99, alone_p99, COMPLETION_MARGIN));
    alone_p99 = percentile(alone_writes, 0.99);
    beside_p99 = percentile(beside_writes, 0.99);
    tb_check(beside_p99 <= alone_p99 + COMPLETION_MARGIN, $sformatf(
             "%s: f%0d 4 KiB write at queue depth 1, COMMAND to CQE p99 %0.0f beside four functions whose translations are pending, %0.0f alone, allowance %0d",
             test, PROBE_FN, beside_p99, alone_p99, COMPLETION_MARGIN));

    // The load was there and function 4 stayed on its cached translations. A design that parks
    // waiting transfers lets a missing function run in bursts, so each one needs its
    // translations held at only half of the doorbells.
    tb_check(beside_loaded >= PROBE_COUNT * 9 / 10, $sformatf(
             "%s: the missing functions had translations held at only %0d of %0d f%0d doorbells",
             test, beside_loaded, PROBE_COUNT, PROBE_FN));
    for (int f = MISS_FIRST; f <= MISS_LAST; f++)
      if (!with_reset || f != RESET_FN)
        tb_check(held_at[f] >= PROBE_COUNT / 2, $sformatf(
                 "%s: f%0d had translations held at only %0d of %0d f%0d doorbells", test, f,
                 held_at[f], PROBE_COUNT, PROBE_FN));
    tb_check(env.ats.requests_by_func[PROBE_FN] == warm_requests, $sformatf(
             "%s: f%0d made %0d translation requests after warm-up", test, PROBE_FN,
             env.ats.requests_by_func[PROBE_FN] - warm_requests));
  endtask
endclass
