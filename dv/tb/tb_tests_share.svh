// Shares and lanes past the arbiter: draining and slow guests, admin commands beside a full window

class tb_tests_share extends tb_tests_perf;
  // Admin tracker slots of a function, of which firmware keeps at most 4 on event requests
  localparam int ADMIN_SLOTS = 8;
  localparam int EVENTS_HELD = 4;
  // Admin grant bound of the specification: 16 cycles to the arbiter, then 64 grants of 4
  localparam int FETCH_BOUND = 16 + 4 * 64;
  localparam int DELETE_LIMIT = 400000;
  localparam int SHARED_CAP_RESET = (TB_NUM_TAG - TAG_RSV_PER_FUNC * TB_NUM_FUNC) / TB_NUM_FUNC;
  localparam int HOLD_FOREVER = 50_000_000;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "share_drain_guest": t_fairness(2, 0);
      "share_slow_guests": t_slow_guests();
      "admin_lane_full": t_admin_lane_full();
      default: found = 0;
    endcase
  endtask

  // I/O commands of a set of functions that the back end holds
  function int held_io(bit which[int]);
    int n = 0;
    foreach (env.be.tags[t])
    if (env.be.tags[t].busy && env.be.tags[t].sqid != 0 && which.exists(env.be.tags[t].func)) n++;
    return n;
  endfunction

  // Wait until the back end's hold of those functions has reached no new high for quiet cycles
  task wait_steady(bit which[int], int quiet, int limit, string what, output int held);
    longint unsigned start = cyc;
    longint unsigned still = cyc;
    held = held_io(which);
    while (cyc - still < quiet) begin
      int now;
      cycles(1000);
      now = held_io(which);
      if (now > held) begin
        still = cyc;
        held  = now;
      end
      if (cyc - start > limit)
        tb_fail($sformatf("%s: the back end's hold still grows after %0d cycles", what, limit));
    end
  endtask

  // CQEs of the listed functions over a span, with every one of their SQs kept backlogged
  task others_window(bit others[int], int span, string what, output longint unsigned total);
    longint unsigned prior[int];
    int empty_before[int];
    total = 0;
    foreach (others[f]) begin
      prior[f] = host.io_cqes(f);
      empty_before[f] = host.fns[f].sqs[1].empty_count;
    end
    cycles(span);
    foreach (others[f]) begin
      total += host.io_cqes(f) - prior[f];
      tb_check(host.fns[f].sqs[1].empty_count == empty_before[f], $sformatf(
               "share_slow_guests: f%0d SQ ran empty at cycle %0d %s",
               f,
               host.fns[f].sqs[1].empty_cycle,
               what
               ));
    end
  endtask

  // Five guests whose 4 KiB reads the back end holds for 400,000 cycles, beside 59 backlogged
  // functions running the same reads. The others' completions over a window must stay within 5%
  // of an equal window taken before the guests started.
  task t_slow_guests();
    int nf = TB_NUM_FUNC;
    int guests[5] = '{2, 13, 24, 35, 46};
    int hold = 400_000;
    int span = 100_000;
    int admit;
    bit admit_present;
    bit is_guest[int];
    bit others[int];
    int held;
    longint unsigned alone;
    longint unsigned beside;
    real dev;
    knobs.host_rt = 400;
    knobs.host_rt_jitter = 0;
    knobs.be_latency = 0;
    knobs.lba_size = 512;
    host.fill_reads = 0;
    read_admit_window(admit, admit_present);
    for (int f = 0; f < nf; f++) set_weight(f, (f % 8) + 1);
    setup_range(0, nf - 1, 1, 128, 128);
    foreach (guests[i]) begin
      is_guest[guests[i]] = 1;
      env.be.latency_of[guests[i]] = hold;
    end
    for (int f = 0; f < nf; f++) if (!is_guest.exists(f)) others[f] = 1;
    tb_info($sformatf(
            "share_slow_guests: %0d functions set up, ADMIT_WINDOW %0d%s",
            nf,
            admit,
            admit_present ? "" : " (no register)"
            ));

    // The others alone
    feeding = 1;
    foreach (others[f]) begin
      automatic int fn = f;
      sent[fn] = 0;
      fork
        feed_full(fn, 1, 1, 8, 16);
      join_none
    end
    begin
      int base = env.be.cmd_func_log.size();
      int warm = ((admit < TB_NUM_TAG) ? admit : TB_NUM_TAG) + 1024;
      while (env.be.cmd_func_log.size() - base < warm) cycles(64);
    end
    others_window(others, span, "before the guests started", alone);
    tb_info($sformatf(
            "share_slow_guests: %0d functions completed %0d commands in %0d cycles alone",
            others.size(),
            alone,
            span
            ));

    // The guests keep their SQs full as well and climb to whatever they are allowed to hold
    foreach (guests[i]) begin
      automatic int fn = guests[i];
      sent[fn] = 0;
      fork
        feed_full(fn, 1, 1, 8, 16);
      join_none
    end
    wait_steady(is_guest, 20000, hold, "share_slow_guests guests", held);
    tb_info($sformatf("share_slow_guests: the back end holds %0d commands of the 5 guests", held));
    others_window(others, span, "beside the guests", beside);
    dev = (real'(beside) - real'(alone)) / real'(alone);
    if (dev < 0) dev = -dev;
    tb_info($sformatf(
            "share_slow_guests: %0d functions completed %0d commands in %0d cycles beside the guests, %0.2f%% off the run without them, target 5%%",
            others.size(),
            beside,
            span,
            100.0 * dev
            ));
    tb_check(dev <= 0.05, $sformatf(
             "share_slow_guests: the others' throughput moved %0.2f%% beside the slow guests",
             100.0 * dev
             ));
    feeding = 0;
    flr_all(0, nf - 1, 400000);
    tb_info("share_slow_guests: every function reset");
  endtask

  function host_cmd admin_cmd(int f, bit [7:0] opc, bit [31:0] cdw10, bit [31:0] cdw11);
    host_cmd c = host.new_cmd(f, 0, opc);
    c.sqe = host.make_sqe(opc, c.cid, 0, 0, 0, cdw10, cdw11, 0);
    c.check_dw0 = 0;
    return c;
  endfunction

  // A Delete I/O SQ of one SQ of every function at once, each fetched within the admin lane's
  // bound of its own doorbell and completed
  task delete_all(int sqid, string what);
    int nf = TB_NUM_FUNC;
    host_cmd deletes[$];
    longint worst = 0;
    int worst_fn = -1;
    longint unsigned start;
    for (int f = 0; f < nf; f++) begin
      host_cmd c = admin_cmd(f, OPC_DELETE_SQ, 32'(sqid), 0);
      host.submit(c, 0);
      deletes.push_back(c);
    end
    for (int f = 0; f < nf; f++) host.ring_sq(f, 0);
    start = cyc;
    foreach (deletes[i])
      while (!deletes[i].done) begin
        cycles(16);
        if (cyc - start > DELETE_LIMIT)
          tb_fail($sformatf(
                  "admin_lane_full %s: f%0d Delete I/O SQ %0d open after %0d cycles",
                  what,
                  deletes[i].func,
                  sqid,
                  DELETE_LIMIT
                  ));
      end
    foreach (deletes[i]) begin
      host_cmd c = deletes[i];
      longint  took = c.fetch_mrd_cycle - c.db_cycle;
      tb_check(c.status == ST_SUCCESS, $sformatf(
               "admin_lane_full %s: f%0d Delete I/O SQ status 0x%0h", what, c.func, c.status));
      tb_check(c.db_cycle >= 0 && c.fetch_mrd_cycle >= 0, $sformatf(
               "admin_lane_full %s: f%0d Delete I/O SQ has no doorbell or SQE read", what, c.func));
      if (took > worst) begin
        worst = took;
        worst_fn = c.func;
      end
      host.drop_sq(c.func, sqid);
    end
    tb_info($sformatf(
            "admin_lane_full %s: %0d Delete I/O SQ completed in %0d cycles, slowest SQE read f%0d %0d cycles after its doorbell (bound %0d)",
            what,
            nf,
            cyc - start,
            worst_fn,
            worst,
            FETCH_BOUND
            ));
    tb_check(worst <= FETCH_BOUND, $sformatf(
             "admin_lane_full %s: f%0d Delete I/O SQ read %0d cycles after its doorbell, bound %0d",
             what,
             worst_fn,
             worst,
             FETCH_BOUND
             ));
  endtask

  // Every function keeps its 4 event requests and 3 other admin commands in the back end, which
  // leaves one admin slot, while functions 16 to 63 hold the window with I/O commands that the
  // back end keeps. A Delete I/O SQ of every function then goes through the admin lane. Then the
  // window is turned off, the same functions take the whole shared pool, and it is done again.
  task t_admin_lane_full();
    int nf = TB_NUM_FUNC;
    int first_load = 16;
    int admit;
    bit admit_present;
    bit loaders[int];
    int held;
    int full_at;
    host_cmd admins[$];
    knobs.be_latency = 0;
    read_admit_window(admit, admit_present);
    setup_range(0, nf - 1, 3, 128, 128);
    for (int f = 0; f < nf; f++) env.be.latency_of[f] = HOLD_FOREVER;
    for (int f = first_load; f < nf; f++) loaders[f] = 1;
    tb_info($sformatf(
            "admin_lane_full: %0d functions set up, ADMIT_WINDOW %0d%s",
            nf,
            admit,
            admit_present ? "" : " (no register)"
            ));

    // The load: commands without data that the back end keeps
    feeding = 1;
    foreach (loaders[f]) begin
      automatic int fn = f;
      sent[fn] = 0;
      fork
        feed_full(fn, 1, 0, 0, 16);
      join_none
    end
    wait_steady(loaders, 10000, 400000, "admin_lane_full load", held);
    full_at = loaders.size() * (TAG_RSV_PER_FUNC + SHARED_CAP_RESET);
    if (admit < full_at) full_at = admit;
    tb_info($sformatf(
            "admin_lane_full: the back end holds %0d I/O commands of %0d functions",
            held,
            loaders.size()
            ));
    tb_check(held >= full_at, $sformatf(
             "admin_lane_full: the load holds %0d I/O commands, so neither the window (%0d) nor the pool is full",
             held,
             admit
             ));

    // Event requests and other admin commands of every function, held by the back end
    for (int f = 0; f < nf; f++) begin
      for (int i = 0; i < EVENTS_HELD; i++) begin
        host_cmd c = admin_cmd(f, OPC_ASYNC_EVENT, 0, 0);
        host.submit(c, 0);
        admins.push_back(c);
      end
      for (int i = 0; i < ADMIN_SLOTS - EVENTS_HELD - 1; i++) begin
        host_cmd c = admin_cmd(f, 8'h0a, 32'h7, 0);
        host.submit(c, 0);
        admins.push_back(c);
      end
      host.ring_sq(f, 0);
    end
    begin
      longint unsigned start = cyc;
      foreach (admins[i])
      while (!admins[i].dispatched) begin
        cycles(16);
        if (cyc - start > 200000)
          tb_fail($sformatf(
                  "admin_lane_full: f%0d admin %02h not dispatched in 200000 cycles",
                  admins[i].func,
                  admins[i].opc
                  ));
      end
      tb_info($sformatf(
              "admin_lane_full: %0d admin commands of %0d functions held, dispatched in %0d cycles",
              admins.size(),
              nf,
              cyc - start
              ));
    end
    tb_check(held_io(loaders) >= full_at, "admin_lane_full: the load lost its hold");
    delete_all(2, "window held");
    tb_check(held_io(loaders) >= full_at, "admin_lane_full: the load lost its hold");

    // The window off: the loaders climb to their reserve and shared cap, which is the whole pool
    if (admit_present) begin
      bit [31:0] value;
      bit slverr;
      env.be.apb_access(1, 16'h0038, 0, value, slverr);
      tb_check(!slverr, "admin_lane_full: ADMIT_WINDOW write got PSLVERR");
      wait_steady(loaders, 10000, 400000, "admin_lane_full load without the window", held);
      full_at = loaders.size() * (TAG_RSV_PER_FUNC + SHARED_CAP_RESET);
      tb_info($sformatf(
              "admin_lane_full: without the window the back end holds %0d I/O commands", held));
      tb_check(held >= full_at, $sformatf(
               "admin_lane_full: the load holds %0d I/O commands of the %0d that fill the pool",
               held,
               full_at
               ));
    end
    delete_all(3, "pool held");
    tb_check(held_io(loaders) >= full_at, "admin_lane_full: the load lost its hold");
    feeding = 0;
    flr_all(0, nf - 1, 400000);
    tb_info("admin_lane_full: every function reset");
  endtask
endclass
