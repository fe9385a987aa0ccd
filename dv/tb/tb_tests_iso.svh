// Isolation, interrupt coalescing, firmware register and random tests

class tb_tests_iso extends tb_tests_perf;
  localparam int CQE_UNLOADED = 64;
  localparam int CQE_BURST = 512;
  // Admin slots of a function, of which firmware keeps at most 4 on event requests (AERL = 3)
  localparam int ADMIN_SLOTS = 8;
  localparam int EVENTS_MAX = 4;
  localparam int ADMIN_HOLD = 20000;
  // Admin grant bound of the specification: 16 cycles to the arbiter, then 64 grants of 4
  localparam int ADMIN_FETCH_BOUND = 16 + 4 * 64;
  // Asynchronous Event Request Limit Exceeded, a command specific status of the NVMe
  // specification's Asynchronous Event Request command
  localparam bit [STATUS_W-1:0] ST_AER_LIMIT = 15'h4105;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "ats_hold": t_ats_hold();
      "cqe_burst": t_cqe_burst();
      "bme_cutoff": t_bme_cutoff();
      "aer_isolation": t_aer_isolation();
      "coal_vector": t_coal_vector();
      "delete_at_cap": t_delete_at_cap(0);
      "delete_near_cap": t_delete_at_cap(1);
      default: found = 0;
    endcase
  endtask

  function longint cqe_delay(host_cmd c);
    if (c.complete_cycle < 0 || c.cqe_sop_cycle < 0) return -1;
    return c.cqe_sop_cycle - c.complete_cycle;
  endfunction

  task wait_all(host_cmd cmds[$], int limit, string what);
    longint unsigned start = cyc;
    foreach (cmds[i])
    while (!cmds[i].done && !cmds[i].discarded) begin
      cycles(16);
      if (cyc - start > limit)
        tb_fail($sformatf("%s: f%0d cid %0d not completed in %0d cycles", what, cmds[i].func,
                          cmds[i].cid, limit));
    end
  endtask

  // Delete I/O SQ while the back end keeps every command the function can have in flight (its 32
  // reserved tracker slots and SHARED_CAP shared ones, less spare), so the deletion's abort is
  // the only way they can finish
  task t_delete_at_cap(int spare);
    int f = 3;
    int held = 32 + 32 - spare;
    longint unsigned start;
    setup_fn(f, 2, 64, 64);
    env.be.latency_of[f] = 50_000_000;
    for (int i = 0; i < held; i++) host.submit(make_cmd(f, 1 + i % 2, 0, 0), 0);
    host.ring_sq(f, 1);
    host.ring_sq(f, 2);
    start = cyc;
    while (env.be.commands < held) begin
      cycles(16);
      if (cyc - start > 100000)
        tb_fail($sformatf("%0d of %0d commands dispatched", env.be.commands, held));
    end
    cycles(500);
    tb_check(env.be.commands == held, $sformatf(
             "%0d commands dispatched, the tracker allows f%0d %0d", env.be.commands, f, 64));
    tb_info($sformatf("f%0d: %0d commands held in the back end, deleting SQ 1", f, held));
    start = cyc;
    host.delete_sq(f, 1);
    tb_info($sformatf("f%0d: SQ 1 deleted in %0d cycles", f, cyc - start));
    host.delete_sq(f, 2);
    env.drain(20000, "delete_at_cap");
  endtask

  // Translation responses of functions 1 to 8 held for 20,000 cycles, so their CQEs wait on CQ
  // page translations, while functions 9 to 63 run 4 KiB reads with ATS off. The TX link is not
  // limited, as the latency rule assumes an unstalled TX stream.
  task t_ats_hold();
    int nf = TB_NUM_FUNC;
    int hold = 20000;
    host_cmd held_cmds[$];
    longint worst = 0;
    int worst_idx = -1;
    int measured = 0;
    int overlapped = 0;
    longint held_first = -1;
    longint held_last = -1;
    longint held_wait = 0;

    knobs.link_limit = 0;
    knobs.be_latency = 0;
    knobs.lba_size = 512;
    host.fill_reads = 0;
    @(negedge vif.clk);
    for (int f = 1; f <= 8; f++) vif.fn_ats_en[f] = 1'b1;
    setup_range(1, nf - 1, 1, 64, 64);

    // The I/O queue pages of functions 1 to 8 are not translated yet. One command each brings in
    // the SQ page, and the rest follow once it is dispatched, so they all wait on the CQ page.
    for (int f = 1; f <= 8; f++) env.ats.hold_of[f] = hold;
    recording = 1;
    start_feeders(9, nf - 1, 1, 8, 4);
    for (int f = 1; f <= 8; f++) begin
      host_cmd c = host.flush_cmd(f, 1);
      host.submit(c);
      held_cmds.push_back(c);
    end
    begin
      longint unsigned start = cyc;
      foreach (held_cmds[i])
      while (!held_cmds[i].dispatched) begin
        cycles(16);
        if (cyc - start > 2 * hold) tb_fail("ats_hold: first commands of functions 1 to 8 not dispatched");
      end
    end
    for (int f = 1; f <= 8; f++) begin
      for (int i = 0; i < 15; i++) begin
        host_cmd c = host.flush_cmd(f, 1);
        host.submit(c, 0);
        held_cmds.push_back(c);
      end
      host.ring_sq(f, 1);
    end
    wait_all(held_cmds, 10 * hold, "ats_hold held functions");
    recording = 0;
    feeding = 0;
    env.drain(400000, "ats_hold");

    foreach (held_cmds[i]) begin
      longint d = cqe_delay(held_cmds[i]);
      if (d > held_wait) held_wait = d;
      if (held_first < 0 || held_cmds[i].complete_cycle < held_first)
        held_first = held_cmds[i].complete_cycle;
      if (held_cmds[i].cqe_sop_cycle > held_last) held_last = held_cmds[i].cqe_sop_cycle;
    end
    tb_info($sformatf(
            "ats_hold: functions 1 to 8 waited up to %0d cycles from COMPLETE to CQE (%0d to %0d)",
            held_wait,
            held_first,
            held_last
            ));
    tb_check(held_wait >= hold / 2, $sformatf(
             "ats_hold: no CQE of functions 1 to 8 waited on its held translation (longest %0d)",
             held_wait));

    foreach (made[i]) begin
      longint d = cqe_delay(made[i]);
      tb_check(d >= 0, $sformatf("ats_hold: f%0d cid %0d has no COMPLETE or CQE time", made[i].func,
                                 made[i].cid));
      measured++;
      if (made[i].complete_cycle >= held_first && made[i].complete_cycle <= held_last) overlapped++;
      if (d > worst) begin
        worst = d;
        worst_idx = i;
      end
    end
    tb_info($sformatf(
            "ats_hold: functions 9 to %0d, %0d commands (%0d while held CQEs waited), COMPLETE to CQE worst %0d cycles (bound %0d)",
            nf - 1,
            measured,
            overlapped,
            worst,
            CQE_UNLOADED
            ));
    if (worst_idx >= 0)
      tb_check(worst <= CQE_UNLOADED, $sformatf(
               "ats_hold: f%0d cid %0d CQE started %0d cycles after its COMPLETE, bound %0d",
               made[worst_idx].func,
               made[worst_idx].cid,
               worst,
               CQE_UNLOADED
               ));
    tb_check(overlapped >= 100, $sformatf(
             "ats_hold: only %0d commands of the other functions ran beside the held CQEs", overlapped
             ));
  endtask

  // One function's back end completes 64 commands back to back
  task t_cqe_burst();
    int f = 5;
    host_cmd cmds[$];
    longint worst = 0;
    longint first_cpl = -1;
    longint last_cpl = -1;
    knobs.be_latency = 0;
    setup_fn(f, 1, 128, 128);
    // Warm the queue pages and the path
    fork_stream(f, 1, 8, 2, 3, 1, 1);
    wait_streams(1, 100000);

    env.be.hold_completes[f] = 1;
    for (int i = 0; i < 64; i++) begin
      host_cmd c = host.flush_cmd(f, 1);
      host.submit(c, 0);
      cmds.push_back(c);
    end
    host.ring_sq(f, 1);
    begin
      longint unsigned start = cyc;
      while (!env.be.held_completes.exists(f) || env.be.held_completes[f].size() < 64) begin
        cycles(4);
        if (cyc - start > 50000) tb_fail("cqe_burst: 64 commands did not reach the back end");
      end
    end
    cycles(200);
    env.be.hold_completes.delete(f);
    env.be.release_completes(f);
    wait_all(cmds, 50000, "cqe_burst");

    foreach (cmds[i]) begin
      longint d = cqe_delay(cmds[i]);
      tb_check(d >= 0, $sformatf("cqe_burst: cid %0d has no COMPLETE or CQE time", cmds[i].cid));
      if (d > worst) worst = d;
      if (first_cpl < 0 || cmds[i].complete_cycle < first_cpl) first_cpl = cmds[i].complete_cycle;
      if (cmds[i].complete_cycle > last_cpl) last_cpl = cmds[i].complete_cycle;
    end
    tb_info($sformatf(
            "cqe_burst: 64 COMPLETEs taken over %0d cycles, COMPLETE to CQE worst %0d cycles (bound %0d)",
            last_cpl - first_cpl + 1,
            worst,
            CQE_BURST
            ));
    tb_check(worst <= CQE_BURST, $sformatf(
             "cqe_burst: a CQE started %0d cycles after its COMPLETE, bound %0d", worst, CQE_BURST));
    env.drain(20000, "cqe_burst");
  endtask

  // Bus mastering cleared at random cycles while reads, writes, CQEs and interrupts are in
  // flight. The port checker holds every function to the cutoff; here the victims are reset and
  // brought back.
  task t_bme_cutoff();
    int nf = 8;
    int victims[$];
    int streams = 0;
    env.fw_setup();
    @(negedge vif.clk);
    for (int f = 4; f < nf; f++) vif.fn_ats_en[f] = 1'b1;
    for (int f = 0; f < nf; f++) begin
      host.enable(f);
      for (int v = 1; v <= 2; v++)
      host.msix_program(f, v, 64'hfee0_0000 + 64'(f) * 64'h100 + 64'(v) * 64'h10,
                        32'h4000 + 32'(f) * 32'h10 + 32'(v), 0);
      for (int q = 1; q <= 2; q++) host.create_cq(f, q, 64, q, 1);
      for (int q = 1; q <= 2; q++) host.create_sq(f, q, 64, q);
    end
    for (int f = 0; f < nf; f++)
    for (int q = 1; q <= 2; q++) begin
      fork_stream(f, q, 200, 8, 2, 1, 32);
      streams++;
    end

    while (victims.size() < 3) begin
      int v = int'(rng.range(1, nf - 1));
      int pending = 0;
      bit seen = 0;
      foreach (victims[i]) if (victims[i] == v) seen = 1;
      if (seen) continue;
      cycles(int'(rng.range(2000, 8000)));
      foreach (host.outstanding[k]) if (host.outstanding[k].func == v) pending++;
      tb_info($sformatf("bme_cutoff: clearing fn_bme of f%0d with %0d commands outstanding", v,
                        pending));
      tb_check(pending > 0, $sformatf("bme_cutoff: f%0d had no traffic when fn_bme fell", v));
      halted[v] = 1;
      @(negedge vif.clk);
      vif.fn_bme[v] = 1'b0;
      victims.push_back(v);
    end

    foreach (victims[i]) begin
      int v = victims[i];
      expect_event(v, EV_FATAL, 32'h20, 20000);
    end
    // Long enough for anything still queued inside the block to surface
    cycles(5000);
    foreach (victims[i]) begin
      int v = victims[i];
      env.pcie.flr_pulse(v);
      begin
        longint unsigned start = cyc;
        while (!env.pcie.flr_done_count.exists(v)) begin
          cycles(16);
          if (cyc - start > 100000) tb_fail($sformatf("f%0d FLR not done in 100000 cycles", v));
        end
      end
      host.forget_fn(v);
    end
    @(negedge vif.clk);
    foreach (victims[i]) vif.fn_bme[victims[i]] = 1'b1;
    wait_streams(streams, 4000000);

    // Victims work again
    foreach (victims[i]) begin
      int v = victims[i];
      halted.delete(v);
      setup_fn(v, 1);
      fork_stream(v, 1, 16, 4, 2, 1, 16);
    end
    wait_streams(victims.size(), 400000);
    env.drain(100000, "bme_cutoff");
  endtask

  function host_cmd admin_cmd(int f, bit [7:0] opc, int hold);
    host_cmd c = host.new_cmd(f, 0, opc);
    if (opc == OPC_ASYNC_EVENT) c.sqe = host.make_sqe(opc, c.cid, 0, 0, 0, 0, 0, 0);
    else c.sqe = host.make_sqe(opc, c.cid, 0, 0, 0, 32'h7, 32'h000f_000f, 0);
    c.be_hold = hold;
    return c;
  endfunction

  task wait_dispatched(host_cmd c, int limit, string what);
    longint unsigned start = cyc;
    while (!c.dispatched) begin
      cycles(16);
      if (cyc - start > limit)
        tb_fail($sformatf("aer_isolation: %s: f%0d admin %02h cid %0d not dispatched in %0d cycles",
                          what, c.func, c.opc, c.cid, limit));
    end
  endtask

  task wait_cqes(host_cq cq, longint unsigned count, int limit, string what);
    longint unsigned start = cyc;
    while (cq.cqes < count) begin
      cycles(16);
      if (cyc - start > limit)
        tb_fail($sformatf("aer_isolation: %s: f%0d admin CQ took %0d of %0d CQEs in %0d cycles",
                          what, cq.func, cq.cqes, count, limit));
    end
  endtask

  function void check_admin_fetch(host_cmd c, string what);
    longint took = c.fetch_mrd_cycle - c.db_cycle;
    tb_check(c.db_cycle >= 0 && c.fetch_mrd_cycle >= 0, $sformatf(
             "aer_isolation: %s has no doorbell or SQE read time", what));
    tb_info($sformatf("aer_isolation: %s read %0d cycles after its doorbell (bound %0d)", what,
                      took, ADMIN_FETCH_BOUND));
    tb_check(took <= ADMIN_FETCH_BOUND, $sformatf(
             "aer_isolation: %s read %0d cycles after its doorbell, bound %0d", what, took,
             ADMIN_FETCH_BOUND));
  endfunction

  // Firmware answers an event request beyond its limit at once
  function void refuse_event(host_cmd c);
    be_rsp_t m = '0;
    env.be.tags[c.be_tag].held = 0;
    m.kind = BE_COMPLETE;
    m.tag = TAG_W'(c.be_tag);
    m.status = ST_AER_LIMIT;
    env.be.send(m);
  endfunction

  // Function A keeps its four event requests outstanding and fills its other four admin slots,
  // while function B's admin commands and event request go through the admin lane. Then A's
  // events complete into its full admin CQ and must not hold up B's event CQE.
  task t_aer_isolation();
    int a = 1;
    int b = 2;
    host_cmd events_a[$];
    host_cmd held_a[$];
    host_cmd extra;
    host_cmd ninth;
    host_cmd admin_b;
    host_cmd event_b;
    host_cq acq;
    longint unsigned base;
    longint first_free = -1;
    longint d;
    knobs.be_latency = 0;
    host.enable(a, 32, 8);
    host.enable(b, 32, 32);
    acq = host.fns[a].cqs[0];

    // A's full set of event requests, which firmware keeps
    for (int i = 0; i < EVENTS_MAX; i++) begin
      host_cmd c = admin_cmd(a, OPC_ASYNC_EVENT, 0);
      host.submit(c, 0);
      events_a.push_back(c);
    end
    host.ring_sq(a, 0);
    foreach (events_a[i]) wait_dispatched(events_a[i], 20000, "A's event requests");

    // A fifth goes to firmware like any admin command, and firmware refuses it
    extra = admin_cmd(a, OPC_ASYNC_EVENT, 0);
    extra.exp_status = ST_AER_LIMIT;
    extra.alt_status = ST_AER_LIMIT;
    host.submit(extra);
    wait_dispatched(extra, 20000, "A's fifth event request");
    refuse_event(extra);
    host.wait_done(extra, 20000);
    tb_check(extra.status == ST_AER_LIMIT, $sformatf(
             "aer_isolation: A's fifth event request completed with 0x%04h, firmware gave 0x%04h",
             extra.status, ST_AER_LIMIT));

    // A's other four slots, held by the back end, then a ninth admin command that must wait
    cycles(200);
    acq.paused = 1;
    base = acq.cqes;
    for (int i = 0; i < ADMIN_SLOTS - EVENTS_MAX; i++) begin
      host_cmd c = admin_cmd(a, 8'h09, ADMIN_HOLD);
      host.submit(c, 0);
      held_a.push_back(c);
    end
    host.ring_sq(a, 0);
    foreach (held_a[i])
    wait_dispatched(held_a[i], 20000, "A's admin commands beside its event requests");
    ninth = admin_cmd(a, 8'h09, 0);
    host.submit(ninth);

    // B's admin command and event request pass A's waiting one
    admin_b = admin_cmd(b, 8'h09, 0);
    event_b = admin_cmd(b, OPC_ASYNC_EVENT, 0);
    host.submit(admin_b, 0);
    host.submit(event_b, 0);
    host.ring_sq(b, 0);
    host.wait_done(admin_b, 20000);
    wait_dispatched(event_b, 20000, "B's event request");
    check_admin_fetch(admin_b, "B's admin command beside A's eight");
    check_admin_fetch(event_b, "B's event request beside A's eight");
    tb_check(!ninth.dispatched, $sformatf(
             "aer_isolation: A's ninth admin command dispatched at cycle %0d with eight outstanding",
             ninth.dispatch_cycle));

    // A's held commands complete, and only then its ninth is dispatched
    wait_cqes(acq, base + ADMIN_SLOTS - EVENTS_MAX + 1, 3 * ADMIN_HOLD, "A's held commands");
    foreach (held_a[i])
    if (first_free < 0 || held_a[i].complete_cycle < first_free) first_free = held_a[i].complete_cycle;
    tb_check(ninth.dispatched && ninth.dispatch_cycle > first_free, $sformatf(
             "aer_isolation: A's ninth admin command dispatched at cycle %0d, its first slot freed at %0d",
             ninth.dispatch_cycle, first_free));

    // Fill A's admin CQ, which the host no longer drains
    for (longint unsigned n = acq.cqes - base; n < acq.entries - 1; n++) begin
      host_cmd c = admin_cmd(a, 8'h09, 0);
      host.submit(c);
    end
    wait_cqes(acq, base + acq.entries - 1, 20000, "filling A's admin CQ");

    // A's events complete and wait for room in its own admin CQ
    tb_check(env.be.complete_events(a, EVENTS_MAX) == EVENTS_MAX, $sformatf(
             "aer_isolation: firmware holds fewer than %0d event requests of A", EVENTS_MAX));
    cycles(2000);
    tb_check(acq.cqes == base + acq.entries - 1, $sformatf(
             "aer_isolation: A's full admin CQ took %0d CQEs", acq.cqes - base));

    // B's event CQE is not delayed by them, and B's admin commands still flow
    tb_check(env.be.complete_events(b, 1) == 1, "aer_isolation: firmware holds no event request of B");
    host.wait_done(event_b, 20000);
    d = cqe_delay(event_b);
    tb_info($sformatf(
            "aer_isolation: B's event CQE %0d cycles after its COMPLETE with %0d of A's waiting (bound %0d)",
            d, EVENTS_MAX, CQE_UNLOADED));
    tb_check(d >= 0 && d <= CQE_UNLOADED, $sformatf(
             "aer_isolation: B's event CQE %0d cycles after its COMPLETE, bound %0d", d, CQE_UNLOADED
             ));
    admin_b = admin_cmd(b, 8'h09, 0);
    host.submit(admin_b);
    host.wait_done(admin_b, 20000);
    check_admin_fetch(admin_b, "B's admin command beside A's full admin CQ");

    // A drains and gets every event
    host.unpause(acq);
    wait_all(events_a, 50000, "aer_isolation events of A");
    wait_all(held_a, 50000, "aer_isolation admin commands of A");
    env.drain(20000, "aer_isolation");
  endtask

  // Interrupt coalescing per vector
  function int messages(int f, int v);
    return host.fns[f].msix_count.exists(v) ? host.fns[f].msix_count[v] : 0;
  endfunction

  task coal_set(int f, int count, int ticks, bit [31:0] disable_mask);
    env.be.apb_write(16'h1000 + 16'h40 * f + 16'h24, {16'(ticks), 8'h0, 8'(count)});
    env.be.apb_write(16'h1000 + 16'h40 * f + 16'h30, disable_mask);
  endtask

  task run_flush(int f, int sqid, int n, output longint last_cqe);
    host_cmd cmds[$];
    for (int i = 0; i < n; i++) begin
      host_cmd c = host.flush_cmd(f, sqid);
      host.submit(c);
      cmds.push_back(c);
    end
    wait_all(cmds, 20000, "coal_vector");
    last_cqe = 0;
    foreach (cmds[i]) if (cmds[i].cqe_sop_cycle > last_cqe) last_cqe = cmds[i].cqe_sop_cycle;
  endtask

  task expect_messages(int f, int v, int want, string what);
    int got = messages(f, v);
    tb_check(got == want, $sformatf(
             "coal_vector %s: vector %0d sent %0d messages, expected %0d", what, v, got, want));
  endtask

  task t_coal_vector();
    int f = 3;
    int ticks = 3;
    int scan = 2112;
    longint last_cqe;
    longint first_cqe;
    longint msg_cycle;
    bit [31:0] pba;
    knobs.be_latency = 0;
    knobs.link_limit = 0;
    host.enable(f);
    for (int v = 0; v <= 4; v++)
    host.msix_program(f, v, 64'hfee0_2000 + 64'(v) * 64'h10, 32'h5000 + 32'(v), 0);
    for (int q = 1; q <= 4; q++) host.create_cq(f, q, 64, q, 1);
    for (int q = 1; q <= 4; q++) host.create_sq(f, q, 64, q);

    // Count: vector 1 reaches 4 while vector 2 stays at 3
    coal_set(f, 4, 0, 0);
    run_flush(f, 1, 6, last_cqe);
    run_flush(f, 2, 3, last_cqe);
    cycles(3000);
    expect_messages(f, 1, 1, "count of 4");
    expect_messages(f, 2, 0, "count of 4");

    // Admin CQEs are never coalesced
    begin
      bit [STATUS_W-1:0] st;
      bit [31:0] dw0;
      int prior = messages(f, 0);
      for (int i = 0; i < 2; i++)
      host.admin(f, 8'h09, 0, 32'h0000_0007, 32'h000f_000f, st, dw0, ST_SUCCESS);
      cycles(200);
      expect_messages(f, 0, prior + 2, "admin CQ");
    end

    // Time: the CQEs left on vectors 1 and 2 are released once a time limit is set
    coal_set(f, 0, ticks, 0);
    cycles(ticks * 400 + scan + 200);
    expect_messages(f, 1, 2, "time set over counted CQEs");
    expect_messages(f, 2, 1, "time set over counted CQEs");

    // Time runs from the first CQE counted on the vector
    run_flush(f, 3, 1, first_cqe);
    cycles(400);
    run_flush(f, 3, 2, last_cqe);
    begin
      longint unsigned start = cyc;
      while (messages(f, 3) == 0) begin
        cycles(1);
        if (cyc - start > ticks * 400 + scan + 1000) tb_fail("coal_vector: vector 3 never released");
      end
    end
    foreach (host.msix_log[i])
    if (host.msix_log[i].func == f && host.msix_log[i].vector == 3) msg_cycle = host.msix_log[i].cycle;
    tb_info($sformatf(
            "coal_vector: vector 3 released %0d cycles after its first CQE (window %0d to %0d)",
            msg_cycle - first_cqe,
            (ticks - 1) * 400 + 1,
            ticks * 400 + scan
            ));
    tb_check(msg_cycle - first_cqe > (ticks - 1) * 400 - 64, $sformatf(
             "coal_vector: vector 3 released %0d cycles after its first CQE, before the time",
             msg_cycle - first_cqe));
    tb_check(msg_cycle - first_cqe <= ticks * 400 + scan + 64, $sformatf(
             "coal_vector: vector 3 released %0d cycles after its first CQE, past the time and one scan",
             msg_cycle - first_cqe));
    cycles(200);
    expect_messages(f, 3, 1, "one message for three CQEs");

    // A masked vector sets its PBA bit at the count and delivers on unmask
    coal_set(f, 2, 0, 0);
    host.msix_mask(f, 1, 1);
    cycles(50);
    run_flush(f, 1, 2, last_cqe);
    cycles(3000);
    expect_messages(f, 1, 2, "masked vector");
    host.reg_read32(f, 32'h5000, pba);
    tb_check(pba[1] == 1'b1, $sformatf("coal_vector: PBA 0x%08h, bit 1 not set while masked", pba));
    host.msix_mask(f, 1, 0);
    cycles(3000);
    expect_messages(f, 1, 3, "vector unmasked");
    host.reg_read32(f, 32'h5000, pba);
    tb_check(pba[1] == 1'b0, $sformatf("coal_vector: PBA 0x%08h, bit 1 still set after unmask", pba));
    // Coalescing disabled on vector 4 only
    coal_set(f, 8, 0, 32'h10);
    run_flush(f, 4, 3, last_cqe);
    run_flush(f, 3, 3, last_cqe);
    cycles(3000);
    expect_messages(f, 4, 3, "vector 4 disabled");
    expect_messages(f, 3, 1, "vector 3 below the count");

    env.drain(20000, "coal_vector");
  endtask
endclass
