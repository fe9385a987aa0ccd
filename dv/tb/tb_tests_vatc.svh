// Invalidation order, progress and request merging of the translation cache

class tb_tests_vatc extends tb_tests;
  // Responses of other functions that pass while the held invalidations wait. More than 64 and
  // fewer than 128 are wanted, so we stop the other function's traffic once 90 have passed. A
  // run with +inval_hold_responses below 64 stays short of the wrap, for comparison.
  localparam int RESPONSES_WANTED = 90;
  localparam int HELD_INVALS = 10;
  // The specification gives ats_cpl no latency of its own. We allow 1,000 cycles from the last
  // completion of the held read, which also covers the flush's trip through the back end, its CQE
  // (64 cycles) and the CQ page release (32 cycles) should the cache wait for those too.
  localparam int INVAL_BOUND = 1000;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "inval_hold_wrap": t_inval_hold_wrap();
      "inval_order": t_inval_order();
      "ats_one_request": t_ats_one_request();
      default: found = 0;
    endcase
  endtask

  task translated_fn(int f, int mps, int mrrs, int nq);
    env.mmu.offset[f] = 64'h0000_0300_0000_0000 + (longint'(f) << 36);
    @(negedge vif.clk);
    vif.fn_ats_en[f] = 1'b1;
    vif.fn_mps[f] = 3'(mps);
    vif.fn_mrrs[f] = 3'(mrrs);
    setup_fn(f, nq);
  endtask

  task wait_accepted(int id, int limit);
    longint unsigned start = cyc;
    while (env.ats.inval_pending.exists(
        id
    ) && env.ats.inval_pending[id].sent_cycle < 0) begin
      cycles(1);
      if (cyc - start > limit) tb_fail($sformatf("invalidation %0d not taken on ats_in", id));
    end
  endtask

  task wait_invals(int limit, string what);
    longint unsigned start = cyc;
    while (env.ats.inval_pending.size() > 0) begin
      cycles(1);
      if (cyc - start > limit) begin
        string open = "";
        foreach (env.ats.inval_pending[id])
        open = {
          open,
          $sformatf(
              " [id %0d f%0d page 0x%0h range_log2 %0d from cycle %0d]",
              id,
              env.ats.inval_pending[id].func,
              env.ats.inval_pending[id].page,
              env.ats.inval_pending[id].range_log2,
              env.ats.inval_pending[id].sent_cycle
          )
        };
        tb_fail($sformatf(
                "%s: %0d invalidations open %0d cycles after traffic ended:%s",
                what,
                env.ats.inval_pending.size(),
                limit,
                open
                ));
      end
    end
  endtask

  // Function 1 keeps an SQ fetch read waiting on the host while ten of its invalidations arrive,
  // so the later ones wait for epoch room. Function 17 then pulls about 90 translation responses
  // through the cache and stops. Once the read is answered, every invalidation of function 1 must
  // complete in order.
  task t_inval_hold_wrap();
    int held_fn = 1;
    int busy_fn = 17;
    longint unsigned data_pages[$];
    int ids[$];
    host_cmd held;
    host_cmd inflight[$];
    longint unsigned mark;
    longint unsigned passed;
    longint unsigned start;
    longint answered;
    int sent = 0;
    int wanted = RESPONSES_WANTED;

    void'($value$plusargs("inval_hold_responses=%d", wanted));
    knobs.ats_latency = 5;
    knobs.ats_latency_max = 200;
    knobs.ats_check_order = 1;
    knobs.lba_size = 4;
    translated_fn(held_fn, 1, 1, 2);
    translated_fn(busy_fn, 1, 1, 2);

    // Warm function 1 with one data page per read
    for (int i = 0; i < 4; i++) begin
      host_cmd c = host.io_cmd(held_fn, 1 + i % 2, 1, rng.range(0, 1 << 20), 1024);
      host.submit(c);
      host.wait_done(c, 100000);
      data_pages.push_back(c.pages[0] >> 12);
    end
    cycles(200);

    // Hold the SQ fetch of a flush
    env.pcie.cpl_hold[held_fn] = 1;
    held = host.flush_cmd(held_fn, 1);
    host.submit(held);
    start = cyc;
    while (env.pcie.reads_waiting(
        held_fn
    ) == 0) begin
      cycles(1);
      if (cyc - start > 4000) tb_fail("stimulus: the SQ fetch of f1 did not reach the host");
    end
    cycles(50);

    // Invalidations of its data pages
    for (int i = 0; i < HELD_INVALS; i++) begin
      int id;
      env.ats.invalidate(held_fn, data_pages[i%data_pages.size()], 0, id);
      ids.push_back(id);
    end
    foreach (ids[i]) wait_accepted(ids[i], 2000);
    mark = env.ats.responses;

    // Reads of 4 bytes to 16 KiB on fresh pages of function 17
    while (env.ats.responses - mark < wanted) begin
      host_cmd c;
      for (int j = inflight.size() - 1; j >= 0; j--) if (inflight[j].done) inflight.delete(j);
      if (inflight.size() >= 2) begin
        cycles(1);
        continue;
      end
      c = host.io_cmd(
          busy_fn,
          1 + sent % 2,
          1,
          rng.range(
              0, 1 << 20
          ),
          int'(rng.range(
              1, 4096
          )),
          int'(rng.range(
              0, 1023)) * 4
      );
      host.submit(c);
      inflight.push_back(c);
      sent++;
      cycles(int'(rng.range(0, 7)));
      if (cyc - start > 400000)
        tb_fail($sformatf("stimulus: f17 did not pull %0d translation responses", wanted));
    end
    foreach (inflight[j]) host.wait_done(inflight[j], 100000);
    cycles(500);
    passed = env.ats.responses - mark;
    tb_info($sformatf(
            "inval_hold_wrap: %0d f17 commands, %0d translation responses passed the %0d held invalidations of f1",
            sent,
            passed,
            HELD_INVALS
            ));
    tb_check(passed > 64 || wanted <= 64, $sformatf(
             "stimulus: only %0d translation responses passed the held invalidations", passed));
    foreach (ids[i])
      tb_check(env.ats.inval_pending.exists(ids[i]), $sformatf(
               "f1 invalidation id %0d completed while the SQ fetch read that used its old translation had no completion",
               ids[i]
               ));

    // Answer the read, then nothing more
    mark = env.ats.responses;
    env.pcie.cpl_hold.delete(held_fn);
    start = cyc;
    while (env.pcie.reads_waiting(
        held_fn
    ) > 0) begin
      cycles(1);
      if (cyc - start > 4000) tb_fail("the held SQ fetch read of f1 got no completion");
    end
    answered = longint'(cyc);
    foreach (ids[i]) begin
      while (env.ats.inval_pending.exists(
          ids[i]
      )) begin
        cycles(1);
        if (longint'(cyc) - answered > INVAL_BOUND)
          tb_fail($sformatf(
                  "f1 invalidation id %0d (%0d of %0d, taken at cycle %0d) not completed %0d cycles after the completion of f1's held read at cycle %0d. %0d translation responses of f17 passed while it waited and %0d since. Expected all %0d to complete in order within %0d cycles.",
                  ids[i],
                  i + 1,
                  HELD_INVALS,
                  env.ats.inval_pending[ids[i]].sent_cycle,
                  INVAL_BOUND,
                  answered,
                  passed,
                  env.ats.responses - mark,
                  HELD_INVALS,
                  INVAL_BOUND
                  ));
      end
    end
    tb_info($sformatf(
            "inval_hold_wrap: all %0d invalidations of f1 completed %0d cycles after the held read's completion",
            HELD_INVALS,
            longint'(cyc) - answered
            ));
    host.wait_done(held, 20000);
    env.drain(20000, "inval_hold_wrap");
  endtask

  // Four translated functions write to the block while the agent invalidates pages in use, single
  // pages, ranges and whole functions. Every function's ats_cpl must come in arrival order.
  task t_inval_order();
    int funcs[4] = '{1, 17, 33, 49};
    host_cmd made[$];
    int first_done;

    knobs.ats_latency = 5;
    knobs.ats_latency_max = 200;
    knobs.ats_check_order = 1;
    knobs.tx_stall_pct = 40;
    knobs.ats_cpl_stall_pct = 30;
    knobs.be_split_pct = 30;
    knobs.lba_size = 4;
    foreach (funcs[i]) translated_fn(funcs[i], int'(rng.range(0, 2)), int'(rng.range(0, 2)), 2);
    first_done = env.ats.inval_done;

    // Ranges of 2 to 256 pages and whole functions beside single pages
    knobs.ats_inval_period = 100;
    knobs.ats_inval_limit = 30;
    knobs.ats_inval_range_pct = 30;
    knobs.ats_inval_all_pct = 20;
    for (int i = 0; i < 400; i++) begin
      int f = funcs[rng.range(0, 3)];
      int list_off = rng.chance(30) ? int'(rng.range(1, 511)) * 8 : 0;
      host_cmd c = host.io_cmd(
          f,
          int'(rng.range(
              1, 2
          )),
          0,
          rng.range(
              0, 1 << 20
          ),
          int'(rng.range(
              1, 4096
          )),
          int'(rng.range(
              0, 1023
          )) * 4,
          list_off
      );
      host.submit(c);
      made.push_back(c);
      cycles(int'(rng.range(0, 7)));
    end
    foreach (made[i]) host.wait_done(made[i], 400000);
    knobs.ats_inval_period = 0;
    env.drain(100000, "inval_order");
    wait_invals(20000, "inval_order");
    tb_info($sformatf(
            "inval_order: 400 commands, %0d invalidations completed in order",
            env.ats.inval_done - first_done
            ));
    tb_check(env.ats.inval_done - first_done >= 20, $sformatf(
             "stimulus: only %0d invalidations were sent", env.ats.inval_done - first_done));
  endtask

  function bit request_open(int f, longint unsigned page);
    foreach (env.ats.open_reqs[i])
    if (env.ats.open_reqs[i].func == f && env.ats.open_reqs[i].page == page) return 1;
    return 0;
  endfunction

  // Function 3's first SQ ring page is invalidated and fetched again, and while its translation
  // request is out another page of the function is invalidated. Fetches of the same SQ that miss
  // right after must join the request already out. Small commands on the other two SQs and
  // invalidations of pages in use run beside it.
  task t_ats_one_request();
    int f = 3;
    longint unsigned sq_page;
    int rounds_open = 0;

    knobs.ats_latency = 100;
    knobs.ats_latency_max = 300;
    knobs.ats_check_one_request = 1;
    translated_fn(f, 0, 0, 3);
    sq_page = host.fns[f].sqs[1].base >> 12;
    tb_info($sformatf(
            "ats_one_request: f%0d SQ ring pages 0x%0h 0x%0h 0x%0h, CQ pages 0x%0h 0x%0h 0x%0h",
            f,
            sq_page,
            host.fns[f].sqs[2].base >> 12,
            host.fns[f].sqs[3].base >> 12,
            host.fns[f].cqs[1].base >> 12,
            host.fns[f].cqs[2].base >> 12,
            host.fns[f].cqs[3].base >> 12
            ));
    fork_stream(f, 2, 300, 8, 2, 1, 8);
    fork_stream(f, 3, 300, 8, 2, 1, 8);
    knobs.ats_inval_period = 200;

    for (int round = 0; round < 24; round++) begin
      host_cmd joined[$];
      longint unsigned start;
      longint unsigned other;
      int id;
      env.ats.invalidate(f, sq_page, 0, id);
      wait_accepted(id, 2000);
      joined.push_back(host.flush_cmd(f, 1));
      host.submit(joined[0]);
      start = cyc;
      while (!request_open(f, sq_page) && cyc - start < 2000) cycles(1);
      if (request_open(f, sq_page)) begin
        rounds_open++;

        // Another page of the function, then more fetches of the SQ
        other = sq_page;
        for (int i = env.ats.recent.size() - 1; i >= 0 && other == sq_page; i--)
        if (int'(env.ats.recent[i] >> 52) == f &&
            (env.ats.recent[i] & 64'h000f_ffff_ffff_ffff) != sq_page)
          other = env.ats.recent[i] & 64'h000f_ffff_ffff_ffff;
        env.ats.invalidate(f, other, 0, id);
        wait_accepted(id, 2000);
        for (int i = 0; i < 3; i++) begin
          host_cmd c = host.flush_cmd(f, 1);
          cycles(int'(rng.range(0, 7)));
          host.submit(c);
          joined.push_back(c);
        end
      end
      foreach (joined[i]) host.wait_done(joined[i], 100000);
      cycles(int'(rng.range(100, 400)));
    end
    knobs.ats_inval_period = 0;
    wait_streams(2, 2000000);
    env.drain(100000, "ats_one_request");
    wait_invals(20000, "ats_one_request");
    tb_info($sformatf(
            "ats_one_request: SQ ring page request out in %0d of 24 rounds, %0d requests of f%0d",
            rounds_open,
            env.ats.requests_by_func[f],
            f
            ));
    tb_check(rounds_open >= 12, $sformatf(
             "stimulus: the SQ ring page request was seen in only %0d of 24 rounds", rounds_open));
  endtask
endclass
