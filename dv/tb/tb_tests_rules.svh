// Interface rules without another test: isolation, checks at enable and create, registers, limits

class tb_tests_rules extends tb_tests_window;
  // Status values as the specification's table gives them, kept apart from the package so that
  // a wrong code there cannot hide here
  localparam bit [STATUS_W-1:0] SUCCESS = 15'h0000;
  localparam bit [STATUS_W-1:0] INVALID_FIELD = 15'h4002;
  localparam bit [STATUS_W-1:0] CQ_INVALID = 15'h4100;
  localparam bit [STATUS_W-1:0] INVALID_QID = 15'h4101;
  localparam bit [STATUS_W-1:0] INVALID_QSIZE = 15'h4102;
  localparam bit [STATUS_W-1:0] INVALID_VECTOR = 15'h4108;
  localparam bit [STATUS_W-1:0] INVALID_PRP_OFFSET = 15'h4013;

  localparam int IDLE_LATENCY = 80;
  localparam bit [31:0] CAUSE_CC_EN = 32'h1;
  localparam bit [31:0] CAUSE_FLR = 32'h2;
  localparam bit [31:0] CAUSE_ENABLE_CHECK = 32'h10;
  localparam bit [31:0] CAP_MISC_RESET = 32'h0428;
  localparam int RESERVED_SLOTS = 32;
  localparam int ADMIN_SLOTS = 8;
  localparam int SHARED_CAP_MAX = 12'hfff;

  bit flooding;
  int flood_writes;
  bit probing;
  bit probe_running;
  bit feed_running;
  host_cmd probe_log[$];

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "iso_doorbell_flood": t_iso_doorbell_flood();
      "iso_reset_latency": t_iso_reset_latency();
      "iso_bad_prp": t_iso_bad_prp();
      "enable_checks": t_enable_checks();
      "create_entry_size": t_create_entry_size();
      "doorbell_forms": t_doorbell_forms();
      "pool_rules": t_pool_rules();
      "bar0_fields": t_bar0_fields();
      "window_off_pool": t_window_off_pool();
      "admin_no_timeout": t_admin_no_timeout();
      "sq_tail_backwards": t_sq_tail_backwards();
      "shutdown_shn11": t_shutdown_shn11();
      "arb_burst": t_arb_burst();
      default: found = 0;
    endcase
  endtask

  // Register helpers

  function int fn_reg(int f, int off);
    return 16'h1000 + 16'h40 * f + off;
  endfunction

  task apb_is(int addr, bit [31:0] want, string what);
    bit [31:0] v;
    bit slverr;
    env.be.apb_access(0, addr, 0, v, slverr);
    tb_check(!slverr, $sformatf("%s: APB read of 0x%04h got PSLVERR", what, addr));
    tb_check(v == want, $sformatf("%s: APB 0x%04h reads 0x%08h, expected 0x%08h", what, addr, v,
                                  want));
  endtask

  task bar_is(int f, int off, bit [31:0] want, string what);
    bit [31:0] v;
    host.reg_read32(f, off, v);
    tb_check(v == want, $sformatf("%s: f%0d BAR0 0x%04h reads 0x%08h, expected 0x%08h", what, f,
                                  off, v, want));
  endtask

  task bar64_is(int f, int off, bit [63:0] want, string what);
    bit [63:0] v;
    host.reg_read64(f, off, v);
    tb_check(v == want, $sformatf("%s: f%0d BAR0 0x%04h reads 0x%016h, expected 0x%016h", what, f,
                                  off, v, want));
  endtask

  // A one-dword register write with its own first byte enables. The model is told at once, so
  // RX must hold nothing older that it has not yet been told about.
  task write_bytes(int f, int off, bit [31:0] value, bit [3:0] fbe);
    tlp_t t = env.pcie.mk_mem(1, f, env.pcie.bar_base(f) + off, 1, fbe, 4'h0, 8'h00);
    bit high = (off % 8 == 4);
    while (env.pcie.rx_q.size() > 0) cycles(1);
    cycles(4);
    t.data.push_back(value);
    rm.mmio_write(f, off & ~7, high ? {value, 32'h0} : {32'h0, value},
                  high ? {fbe, 4'h0} : {4'h0, fbe});
    env.pcie.rx_q.push_back(t);
  endtask

  task wait_csts_is(int f, bit [31:0] want, int limit, string what);
    bit [31:0] v;
    longint unsigned start = cyc;
    forever begin
      host.reg_read32(f, 32'h1c, v);
      if (v == want) return;
      if (cyc - start > limit)
        tb_fail($sformatf("%s: f%0d CSTS 0x%08h after %0d cycles, expected 0x%08h", what, f, v,
                          limit, want));
      cycles(20);
    end
  endtask

  function int events_count(int f, fw_event_code_e code);
    int n = 0;
    foreach (env.fw.events[i]) if (env.fw.events[i].func == f && env.fw.events[i].code == code) n++;
    return n;
  endfunction

  task take_one(int f, fw_event_code_e code, int limit, output bit [31:0] info);
    longint unsigned start = cyc;
    forever begin
      foreach (env.fw.events[i])
      if (env.fw.events[i].func == f && env.fw.events[i].code == code) begin
        info = env.fw.events[i].info;
        env.fw.events.delete(i);
        return;
      end
      if (cyc - start > limit) tb_fail($sformatf("f%0d event %s not raised", f, code.name()));
      cycles(1);
    end
  endtask

  function bit [31:0] cc_word(int mps, int css, int iosqes, int iocqes, bit en);
    return {8'h00, 4'(iocqes), 4'(iosqes), 2'b00, 3'b000, 4'(mps), 3'(css), 3'b000, en};
  endfunction

  // Admin queue setup and CC.EN = 1 with a CC of the test's choice
  task write_enable(int f, bit [31:0] cc, int asq_entries, int acq_entries);
    longint unsigned asq = host.alloc(f, 4096);
    longint unsigned acq = host.alloc(f, 4096);
    void'(host.add_sq(f, 0, asq, asq_entries, 0, 0));
    void'(host.add_cq(f, 0, acq, acq_entries, 0, 1));
    host.reg_write32(f, 32'h24, {4'h0, 12'(acq_entries - 1), 4'h0, 12'(asq_entries - 1)});
    host.reg_write64(f, 32'h28, asq);
    host.reg_write64(f, 32'h30, acq);
    host.reg_write32(f, 32'h14, cc);
  endtask

  task enable_with(int f, bit [31:0] cc, int mps);
    write_enable(f, cc, 32, 32);
    wait_csts_is(f, 32'h1, 40000, "enable");
    host.fns[f].mps = mps;
    host.fns[f].ready = 1;
  endtask

  // CC.EN cleared, CSTS back to zero and EV_RESET_DONE for CC.EN
  task cc_clear(int f, bit [31:0] cc);
    bit [31:0] info;
    host.reg_write32(f, 32'h14, cc & ~32'h1);
    wait_csts_is(f, 32'h0, 60000, "CC.EN cleared");
    take_one(f, EV_RESET_DONE, 4000, info);
    tb_check(info[0] && info[3:1] == 0, $sformatf(
             "f%0d EV_RESET_DONE info 0x%0h after CC.EN cleared, expected bit 0 and no FLR, VF or abrupt bit",
             f, info));
    host.forget_fn(f);
  endtask

  task flr_wait(int f, int limit);
    int done_before = env.pcie.flr_done_count.exists(f) ? env.pcie.flr_done_count[f] : 0;
    longint unsigned start = cyc;
    env.pcie.flr_pulse(f);
    while (!env.pcie.flr_done_count.exists(f) || env.pcie.flr_done_count[f] == done_before) begin
      cycles(4);
      if (cyc - start > limit) tb_fail($sformatf("f%0d FLR not done in %0d cycles", f, limit));
    end
    host.forget_fn(f);
  endtask

  // Doorbell to COMMAND less the host model's SQE read, or -1 where a probe point is missing
  function longint net_latency(host_cmd c);
    if (c.db_cycle < 0 || c.dispatch_cycle < 0 || c.fetch_mrd_cycle < 0 || c.fetch_cpl_cycle < 0)
      return -1;
    return (c.dispatch_cycle - c.db_cycle) - (c.fetch_cpl_cycle - c.fetch_mrd_cycle);
  endfunction

  // Queue depth 1 on SQ 1 of f, 4 KiB reads, until probing is cleared
  task probe(int f);
    probe_running = 1;
    while (probing) begin
      host_cmd c;
      cycles(100);
      c = host.io_cmd(f, 1, 1, rng.range(0, 1 << 20), 8);
      c.fixed_status = 1;
      host.submit(c);
      host.wait_done(c, 40000);
      tb_check(c.status == SUCCESS, $sformatf("f%0d probe cid %0d status 0x%04h", f, c.cid,
                                              c.status));
      probe_log.push_back(c);
    end
    probe_running = 0;
  endtask

  task probe_for(int f, int count);
    probe_log.delete();
    probing = 1;
    fork
      probe(f);
    join_none
    while (probe_log.size() < count) cycles(16);
    probing = 0;
    while (probe_running) cycles(16);
  endtask

  // Worst controller latency of the probes whose doorbell was taken from first on, and their count
  function longint worst_since(longint first, longint last, output int count);
    longint worst = 0;
    count = 0;
    foreach (probe_log[i]) begin
      longint net = net_latency(probe_log[i]);
      if (probe_log[i].db_cycle < first || probe_log[i].db_cycle > last) continue;
      tb_check(net >= 0, $sformatf("f%0d cid %0d: latency probe points missing",
                                   probe_log[i].func, probe_log[i].cid));
      if (net > worst) worst = net;
      count++;
    end
    return worst;
  endfunction

  // Line-rate doorbells of f: its own SQ tail and CQ head rewritten with their current values,
  // and a tail for a queue that does not exist
  task flood(int f, int bad_qid);
    int k = 0;
    while (flooding) begin
      if (env.pcie.rx_q.size() < 2) begin
        case (k % 3)
          0: host.ring_sq(f, 1);
          1: void'(host.ring_cq(f, 1));
          default: void'(env.pcie.mmio_write(f, 'h1000 + 8 * bad_qid, 64'(k), 1));
        endcase
        k++;
        flood_writes++;
      end
      cycles(1);
    end
  endtask

  // One guest floods doorbells while another at queue depth 1 keeps its idle latency
  task t_iso_doorbell_flood();
    int victim = 2;
    int flooder = 1;
    int bad_qid = 9;
    int count;
    longint worst_alone;
    longint worst_flood;
    longint flood_start;
    bit [31:0] v;

    env.fw_setup();
    setup_fn(victim, 1);
    setup_fn(flooder, 1, 16, 16);

    // Victim alone
    probe_for(victim, 12);
    worst_alone = worst_since(probe_log[3].db_cycle, cyc, count);
    tb_info($sformatf("iso_doorbell_flood: f%0d alone, worst %0d cycles over %0d commands",
                      victim, worst_alone, count));

    // Victim under the flood
    flooding = 1;
    fork
      flood(flooder, bad_qid);
    join_none
    cycles(200);
    flood_start = longint'(cyc);
    probe_for(victim, 16);
    flooding = 0;
    worst_flood = worst_since(flood_start, cyc, count);
    tb_info($sformatf(
            "iso_doorbell_flood: f%0d beside %0d doorbells of f%0d, worst %0d cycles over %0d commands",
            victim, flood_writes, flooder, worst_flood, count));
    tb_check(count >= 16, $sformatf("only %0d probes ran during the flood", count));
    tb_check(worst_alone <= IDLE_LATENCY, $sformatf(
             "f%0d alone: doorbell to COMMAND %0d cycles, target %0d", victim, worst_alone,
             IDLE_LATENCY));
    tb_check(worst_flood <= IDLE_LATENCY, $sformatf(
             "f%0d beside a doorbell flood: doorbell to COMMAND %0d cycles, target %0d", victim,
             worst_flood, IDLE_LATENCY));

    // One event for the whole flood, holding the first bad value (k = 2)
    cycles(1000);
    tb_check(events_count(flooder, EV_BAD_DOORBELL) == 1, $sformatf(
             "f%0d raised %0d bad doorbell events for a flood with the sticky flag never cleared",
             flooder, events_count(flooder, EV_BAD_DOORBELL)));
    tb_check(events_count(victim, EV_BAD_DOORBELL) == 0, "bad doorbell event of the victim");
    apb_is(fn_reg(flooder, 'h28), {16'(bad_qid), 16'd2}, "BADDB_VALUE after the flood");
    apb_is(fn_reg(flooder, 'h2c), {28'h0, 2'(BADDB_NO_QUEUE), 1'b0, 1'b1},
           "BADDB_STATUS after the flood");
    apb_is(fn_reg(victim, 'h2c), 32'h0, "victim BADDB_STATUS");

    // The flooder's own queue still works
    fork_stream(flooder, 1, 8, 2, 2, 1, 8);
    wait_streams(1, 200000);
    host.reg_read32(victim, 32'h1c, v);
    tb_check(v == 32'h1, $sformatf("victim CSTS 0x%08h", v));
    env.drain(100000, "iso_doorbell_flood");
  endtask

  // Commands of f whose PRPs break the alignment rules, kept 8 deep, taking turns over PRP1,
  // PRP2 as a data pointer and a list entry
  task bad_prp_feed(int f);
    host_cmd inflight[$];
    int k = 0;
    feed_running = 1;
    while (flooding) begin
      for (int j = inflight.size() - 1; j >= 0; j--)
      if (inflight[j].done) begin
        tb_check(inflight[j].status == INVALID_PRP_OFFSET, $sformatf(
                 "f%0d cid %0d with a misaligned PRP: status 0x%04h, expected 0x%04h", f,
                 inflight[j].cid, inflight[j].status, INVALID_PRP_OFFSET));
        inflight.delete(j);
      end
      if (inflight.size() < 8) begin
        host_cmd c;
        case (k % 3)
          0: c = host.io_cmd(f, 1, k % 2, rng.range(0, 1 << 20), 8, 2);
          1: begin
            c = host.io_cmd(f, 1, k % 2, rng.range(0, 1 << 20), 16);
            c.sqe[8*32+:64] = c.sqe[8*32+:64] + 64'h100;
          end
          default: begin
            c = host.io_cmd(f, 1, k % 2, rng.range(0, 1 << 20), 24);
            host.wr32(f, c.sqe[8*32+:64] + 8, c.pages[2][31:0] + 32'h200);
          end
        endcase
        c.exp_status = INVALID_PRP_OFFSET;
        c.alt_status = INVALID_PRP_OFFSET;
        c.fixed_status = 1;
        host.submit(c);
        inflight.push_back(c);
        k++;
        flood_writes++;
      end
      cycles(4);
    end
    foreach (inflight[j]) host.wait_done(inflight[j], 40000);
    foreach (inflight[j])
    tb_check(inflight[j].status == INVALID_PRP_OFFSET, $sformatf(
             "f%0d cid %0d with a misaligned PRP: status 0x%04h", f, inflight[j].cid,
             inflight[j].status));
    feed_running = 0;
  endtask

  // One guest keeps misprogrammed PRPs in flight while another at queue depth 1 keeps its idle
  // latency and its data
  task t_iso_bad_prp();
    int victim = 2;
    int guest = 1;
    int count;
    longint worst;
    longint start;
    bit [31:0] v;

    env.fw_setup();
    setup_fn(victim, 1);
    setup_fn(guest, 1);
    rm.allow_errors(guest, 1);
    flooding = 1;
    fork
      bad_prp_feed(guest);
    join_none
    cycles(2000);
    start = longint'(cyc);
    probe_for(victim, 16);
    flooding = 0;
    worst = worst_since(start, cyc, count);
    tb_info($sformatf(
            "iso_bad_prp: f%0d beside %0d misaligned commands of f%0d, worst %0d cycles over %0d commands",
            victim, flood_writes, guest, worst, count));
    tb_check(flood_writes >= 48, $sformatf("only %0d misaligned commands were sent", flood_writes));
    tb_check(worst <= IDLE_LATENCY, $sformatf(
             "f%0d beside misaligned PRPs of f%0d: doorbell to COMMAND %0d cycles, target %0d",
             victim, guest, worst, IDLE_LATENCY));
    while (feed_running) cycles(16);
    host.reg_read32(guest, 32'h1c, v);
    tb_check(v == 32'h1, $sformatf("f%0d CSTS 0x%08h after misaligned PRPs", guest, v));
    tb_check(events_count(guest, EV_FATAL) == 0, "misaligned PRPs raised EV_FATAL");
    rm.allow_errors(guest, 0);
    fork_stream(guest, 1, 8, 2, 2, 1, 16);
    wait_streams(1, 200000);
    env.drain(100000, "iso_bad_prp");
  endtask

  // FLR and CC.EN cleared of one function with 64 commands held in the back end, while another
  // function at queue depth 1 keeps its idle latency
  task t_iso_reset_latency();
    int victim = 2;
    int resetter = 1;
    longint worst;
    int count;
    bit [31:0] cc = 32'h0046_0001;

    env.fw_setup();
    setup_fn(victim, 1);
    probe_for(victim, 8);
    worst = worst_since(probe_log[3].db_cycle, cyc, count);
    tb_info($sformatf("iso_reset_latency: f%0d alone, worst %0d cycles over %0d commands", victim,
                      worst, count));
    tb_check(worst <= IDLE_LATENCY, $sformatf("f%0d alone: doorbell to COMMAND %0d cycles", victim,
                                              worst));

    for (int kind = 0; kind < 2; kind++) begin
      longint reset_start;
      longint reset_end;
      string what = (kind == 0) ? "FLR" : "CC.EN cleared";
      setup_fn(resetter, 2, 64, 64);
      env.be.latency_of[resetter] = 50_000_000;
      for (int i = 0; i < 64; i++) host.submit(host.flush_cmd(resetter, 1 + i % 2), 0);
      host.ring_sq(resetter, 1);
      host.ring_sq(resetter, 2);
      wait_held(resetter, resetter, 64, 100000, "iso_reset_latency");

      probe_log.delete();
      probing = 1;
      fork
        probe(victim);
      join_none
      cycles(3000);
      reset_start = longint'(cyc);
      if (kind == 0) begin
        bit [31:0] info;
        flr_wait(resetter, 100000);
        take_one(resetter, EV_RESET_DONE, 4000, info);
        tb_check(info == CAUSE_FLR, $sformatf("EV_RESET_DONE info 0x%0h, expected 0x2", info));
      end else begin
        bit [31:0] info;
        host.reg_write32(resetter, 32'h14, cc & ~32'h1);
        wait_csts_is(resetter, 32'h0, 100000, "CC.EN cleared with 64 commands held");
        take_one(resetter, EV_RESET_DONE, 4000, info);
        tb_check(info == CAUSE_CC_EN, $sformatf("EV_RESET_DONE info 0x%0h, expected 0x1", info));
        host.forget_fn(resetter);
      end
      reset_end = longint'(cyc);
      cycles(2000);
      probing = 0;
      while (probe_running) cycles(16);
      env.be.latency_of.delete(resetter);
      worst = worst_since(reset_start, reset_end, count);
      tb_info($sformatf(
              "iso_reset_latency: %s of f%0d took %0d cycles, f%0d worst %0d cycles over %0d commands",
              what, resetter, reset_end - reset_start, victim, worst, count));
      tb_check(count >= 3, $sformatf("%s: only %0d probes ran during the reset", what, count));
      tb_check(worst <= IDLE_LATENCY, $sformatf(
               "f%0d during the %s of f%0d: doorbell to COMMAND %0d cycles, target %0d", victim,
               what, resetter, worst, IDLE_LATENCY));
      tb_check(held_of(resetter) == 0, $sformatf("%s: the back end still holds %0d commands", what,
                                                 held_of(resetter)));
    end
    env.drain(100000, "iso_reset_latency");
  endtask

  // CC.EN = 1 that fails an enable check: CFS without RDY, EV_FATAL for the enable check, and
  // CC.EN cleared brings CSTS back to zero
  task enable_fails(int f, bit [31:0] cc, int asq_entries, int acq_entries, string what);
    bit [31:0] info;
    bit [31:0] v;
    longint unsigned start;
    write_enable(f, cc, asq_entries, acq_entries);
    start = cyc;
    forever begin
      host.reg_read32(f, 32'h1c, v);
      tb_check(!v[0], $sformatf("%s: CSTS.RDY set (CSTS 0x%08h)", what, v));
      if (v[1]) break;
      if (cyc - start > 40000) tb_fail($sformatf("%s: CSTS.CFS not set", what));
      cycles(20);
    end
    cycles(100);
    bar_is(f, 32'h1c, 32'h2, what);
    take_one(f, EV_FATAL, 4000, info);
    tb_check(info == CAUSE_ENABLE_CHECK, $sformatf("%s: EV_FATAL info 0x%0h, expected 0x%0h", what,
                                                   info, CAUSE_ENABLE_CHECK));
    cc_clear(f, cc);
  endtask

  // Every enable check of the specification on one VF, the last at a lowered CAP.MPSMAX, while
  // another function moves data
  task t_enable_checks();
    int f = 4;
    int bystander = 5;
    bit [63:0] cap;
    bit [31:0] v;

    env.fw_setup();
    setup_fn(bystander, 2);
    fork_stream(bystander, 1, 40, 4, 0, 1, 16);
    fork_stream(bystander, 2, 40, 4, 1, 1, 16);

    enable_fails(f, cc_word(5, 0, 6, 4, 1), 32, 32, "CC.MPS 5 above CAP.MPSMAX 4");
    enable_fails(f, cc_word(0, 1, 6, 4, 1), 32, 32, "CC.CSS 001b");
    enable_fails(f, cc_word(0, 6, 6, 4, 1), 32, 32, "CC.CSS 110b");
    enable_fails(f, cc_word(0, 0, 6, 4, 1), 32, 1, "AQA.ACQS 0");
    enable_fails(f, cc_word(0, 0, 6, 4, 1), 1, 1, "AQA.ASQS and ACQS 0");

    // CAP.MPSMAX follows CAP_MISC for the next enable
    env.be.apb_write(16'h000c, 32'h0128);
    host.reg_read64(f, 0, cap);
    tb_check(cap[55:52] == 4'd1 && cap[31:24] == 8'h28, $sformatf(
             "f%0d CAP 0x%016h after CAP_MISC 0128h", f, cap));
    enable_fails(f, cc_word(2, 0, 6, 4, 1), 32, 32, "CC.MPS 2 above CAP.MPSMAX 1");
    enable_with(f, cc_word(1, 0, 6, 4, 1), 1);
    env.be.apb_write(16'h000c, CAP_MISC_RESET);
    host.create_cq(f, 1, 16, 1, 0);
    host.create_sq(f, 1, 16, 1);
    fork_stream(f, 1, 12, 2, 2, 8, 40);
    wait_streams(3, 400000);

    host.reg_read32(bystander, 32'h1c, v);
    tb_check(v == 32'h1, $sformatf("bystander f%0d CSTS 0x%08h", bystander, v));
    tb_check(events_count(bystander, EV_FATAL) == 0 && events_count(bystander, EV_RESET_DONE) == 0,
             "bystander raised a fatal or reset event");
    env.drain(100000, "enable_checks");
  endtask

  // CC.IOCQES and CC.IOSQES at Create, and the place of those checks in the order
  task t_create_entry_size();
    int f = 6;
    bit [31:0] cc;

    env.fw_setup();
    cc = cc_word(0, 0, 6, 5, 1);
    enable_with(f, cc, 0);
    host.create_cq(f, 1, 16, 1, 0, INVALID_FIELD);
    host.create_cq(f, 1, 1, 1, 0, INVALID_QSIZE);
    host.create_cq(f, 0, 16, 1, 0, INVALID_QID);
    host.create_cq(f, 1, 16, 1, 0, INVALID_FIELD, 0);
    host.create_cq(f, 1, 16, 32, 1, INVALID_VECTOR);
    cc_clear(f, cc);

    cc = cc_word(0, 0, 7, 4, 1);
    enable_with(f, cc, 0);
    host.create_cq(f, 1, 16, 31, 1);
    host.create_sq(f, 1, 16, 1, 0, INVALID_FIELD);
    host.create_sq(f, 1, 16, 0, 0, CQ_INVALID);
    host.create_sq(f, 1, 16, 2, 0, CQ_INVALID);
    host.create_sq(f, 1, 1, 1, 0, INVALID_QSIZE);
    host.create_sq(f, 17, 16, 1, 0, INVALID_QID);
    cc_clear(f, cc);

    // Queues of CAP.MQES + 1 entries are the largest accepted
    cc = cc_word(0, 0, 6, 4, 1);
    enable_with(f, cc, 0);
    host.create_cq(f, 1, 65536, 1, 0);
    host.create_sq(f, 1, 65536, 1, 2);
    fork_stream(f, 1, 8, 2, 2, 1, 8);
    wait_streams(1, 200000);
    host.delete_sq(f, 1);
    host.delete_cq(f, 1);
    env.drain(100000, "create_entry_size");
  endtask

  // Doorbell dwords with some byte enables clear are ignored, and one 64-bit write carries the
  // SQ tail and the CQ head
  task t_doorbell_forms();
    int f = 6;
    host_sq sq;
    host_cq cq;
    host_cmd held[$];
    tlp_t t;
    bit [31:0] v;
    bit [3:0] partial[3] = '{4'h7, 4'h3, 4'he};

    env.fw_setup();
    setup_fn(f, 1, 16, 16);
    sq = host.fns[f].sqs[1];
    cq = host.fns[f].cqs[1];

    // Partial byte enables: nothing fetched and nothing recorded
    for (int i = 0; i < 2; i++) begin
      host_cmd c = host.flush_cmd(f, 1);
      host.submit(c, 0);
      held.push_back(c);
    end
    foreach (partial[i]) write_bytes(f, 'h1000 + 8, 32'(sq.tail), partial[i]);
    write_bytes(f, 'h1004 + 8, 32'd9, 4'h1);
    cycles(3000);
    foreach (held[i])
    tb_check(held[i].fetch_mrd_cycle < 0 && !held[i].dispatched, $sformatf(
             "cid %0d fetched after tail doorbells with partial byte enables", held[i].cid));
    tb_check(events_count(f, EV_BAD_DOORBELL) == 0, "partial doorbell raised EV_BAD_DOORBELL");
    apb_is(fn_reg(f, 'h2c), 32'h0, "BADDB_STATUS after partial doorbells");

    // Tail and head in one qword
    t = env.pcie.mmio_write(f, 'h1000 + 8, {32'(cq.head), 32'(sq.tail)}, 2);
    t.db_kind = 1;
    t.db_func = f;
    t.db_qid = 1;
    t.db_value = sq.tail;
    t.db_prev = sq.rung;
    sq.rung = sq.tail;
    foreach (held[i]) host.wait_done(held[i], 20000);
    foreach (held[i])
    tb_check(held[i].status == SUCCESS, $sformatf("cid %0d status 0x%04h", held[i].cid,
                                                   held[i].status));

    // A valid tail beside an out-of-range head: the tail is applied, the head recorded
    held.delete();
    env.drain(20000, "doorbell_forms");
    cycles(200);
    begin
      host_cmd c = host.flush_cmd(f, 1);
      host.submit(c, 0);
      held.push_back(c);
    end
    t = env.pcie.mmio_write(f, 'h1000 + 8, {32'd20, 32'(sq.tail)}, 2);
    t.db_kind = 1;
    t.db_func = f;
    t.db_qid = 1;
    t.db_value = sq.tail;
    t.db_prev = sq.rung;
    sq.rung = sq.tail;
    host.wait_done(held[0], 20000);
    tb_check(held[0].status == SUCCESS, $sformatf("cid %0d status 0x%04h", held[0].cid,
                                                   held[0].status));
    begin
      bit [31:0] info;
      take_one(f, EV_BAD_DOORBELL, 3000, info);
      tb_check(info == 32'(BADDB_RANGE), $sformatf("bad CQ head event info 0x%0h", info));
    end
    apb_is(fn_reg(f, 'h28), {16'd1, 16'd20}, "BADDB_VALUE of the CQ head half");
    apb_is(fn_reg(f, 'h2c), {28'h0, 2'(BADDB_RANGE), 1'b1, 1'b1}, "BADDB_STATUS of the CQ head half");
    env.be.apb_write(fn_reg(f, 'h2c), 32'h1);

    fork_stream(f, 1, 20, 4, 2, 1, 8);
    wait_streams(1, 200000);
    host.reg_read32(f, 32'h1c, v);
    tb_check(v == 32'h1, $sformatf("f%0d CSTS 0x%08h", f, v));
    env.drain(100000, "doorbell_forms");
  endtask

  // POOL takes writes only while its function is disabled, and a narrowed range at the end of
  // the pool bounds the host queue IDs
  task t_pool_rules();
    int enabled_fn = 7;
    int f = 8;
    int per_fn = TB_NUM_POOL / TB_NUM_FUNC;
    bit [31:0] reset_pool = {5'h0, 11'(per_fn), 6'h0, 10'(f * per_fn)};
    bit [31:0] narrow = {5'h0, 11'd2, 6'h0, 10'(TB_NUM_POOL - 2)};
    bit [31:0] cc = 32'h0046_0001;

    env.fw_setup();
    setup_fn(enabled_fn, 1);
    env.be.apb_write(fn_reg(enabled_fn, 'h00), {5'h0, 11'd4, 6'h0, 10'd900});
    apb_is(fn_reg(enabled_fn, 'h00), {5'h0, 11'(per_fn), 6'h0, 10'(enabled_fn * per_fn)},
           "POOL written while enabled");

    env.be.apb_write(fn_reg(f, 'h00), narrow);
    apb_is(fn_reg(f, 'h00), narrow, "POOL written while disabled");
    host.enable(f);
    env.be.apb_write(fn_reg(f, 'h00), reset_pool);
    apb_is(fn_reg(f, 'h00), narrow, "POOL written after enable");

    host.create_cq(f, 3, 16, 1, 0, INVALID_QID);
    host.create_cq(f, 1, 16, 1, 0);
    host.create_cq(f, 2, 16, 2, 0);
    host.create_sq(f, 3, 16, 1, 0, INVALID_QID);
    host.create_sq(f, 1, 16, 2);
    host.create_sq(f, 2, 16, 1);

    // Host SQ 2 is the last pool pair; host SQ 3 would lie beyond the pool
    void'(env.pcie.mmio_write(f, 'h1000 + 8 * 3, 64'd1, 1));
    begin
      bit [31:0] info;
      take_one(f, EV_BAD_DOORBELL, 3000, info);
      tb_check(info == 32'(BADDB_NO_QUEUE), $sformatf("SQ 3 doorbell event info 0x%0h", info));
    end
    apb_is(fn_reg(f, 'h28), {16'd3, 16'd1}, "BADDB_VALUE of SQ 3");
    env.be.apb_write(fn_reg(f, 'h2c), 32'h1);
    fork_stream(f, 1, 16, 4, 2, 1, 8);
    fork_stream(f, 2, 16, 4, 2, 1, 8);
    fork_stream(enabled_fn, 1, 16, 4, 2, 1, 8);
    wait_streams(3, 300000);
    env.drain(100000, "pool_rules");

    // Disabled again, the function takes the write
    cc_clear(f, cc);
    env.be.apb_write(fn_reg(f, 'h00), reset_pool);
    apb_is(fn_reg(f, 'h00), reset_pool, "POOL written after CC.EN cleared");
    setup_fn(f, 2, 16, 16);
    fork_stream(f, 2, 8, 2, 2, 1, 8);
    wait_streams(1, 200000);
    env.drain(100000, "pool_rules");
  endtask

  // BAR0 fields of a function that was never enabled, then the fields frozen by CC.EN
  task t_bar0_fields();
    int f = 12;
    bit [63:0] cap;
    bit [63:0] q;
    int ignored[4] = '{'h0c, 'h10, 'h20, 'h1c};

    host.reg_read64(f, 0, cap);

    // Read-only and reserved offsets ignore writes
    host.reg_write64(f, 32'h0, 64'hffff_ffff_ffff_ffff);
    host.reg_write32(f, 32'h8, 32'hffff_ffff);
    foreach (ignored[i]) host.reg_write32(f, ignored[i], 32'hffff_ffff);
    bar64_is(f, 32'h0, cap, "CAP after a write");
    bar_is(f, 32'h8, 32'h0002_0400, "VS after a write");
    foreach (ignored[i]) bar_is(f, ignored[i], 32'h0, "read-only or reserved offset after a write");

    // CC keeps its fields only, with EN clear
    host.reg_write32(f, 32'h14, 32'hffff_fffe);
    bar_is(f, 32'h14, 32'h00ff_fff0, "CC with every bit but EN written");
    host.reg_write32(f, 32'h14, 32'h0);
    bar_is(f, 32'h14, 32'h0, "CC cleared");

    // AQA, ASQ and ACQ field widths, halves and byte enables
    host.reg_write32(f, 32'h24, 32'hffff_ffff);
    bar_is(f, 32'h24, 32'h0fff_0fff, "AQA with every bit written");
    write_bytes(f, 32'h24, 32'h1234_0005, 4'h1);
    bar_is(f, 32'h24, 32'h0fff_0f05, "AQA after a byte 0 write");
    write_bytes(f, 32'h24, 32'h0003_0000, 4'h4);
    bar_is(f, 32'h24, 32'h0f03_0f05, "AQA after a byte 2 write");
    host.reg_write64(f, 32'h28, 64'hffff_ffff_ffff_ffff);
    bar64_is(f, 32'h28, 64'hffff_ffff_ffff_f000, "ASQ with every bit written");
    host.reg_write32(f, 32'h30, 32'h1234_5fff);
    host.reg_write32(f, 32'h34, 32'h0000_00ab);
    bar64_is(f, 32'h30, 64'h0000_00ab_1234_5000, "ACQ written as two halves");
    bar_is(f, 32'h34, 32'h0000_00ab, "ACQ upper half");

    // MSI-X table and PBA out of reset
    for (int v = 0; v < 32; v++) begin
      bar_is(f, 32'h4000 + 16 * v, 32'h0, "MSI-X address low out of reset");
      bar_is(f, 32'h4000 + 16 * v + 4, 32'h0, "MSI-X address high out of reset");
      bar_is(f, 32'h4000 + 16 * v + 8, 32'h0, "MSI-X data out of reset");
      bar_is(f, 32'h4000 + 16 * v + 12, 32'h1, "MSI-X vector control out of reset");
    end
    host.reg_write32(f, 32'h4000 + 16 * 5, 32'hffff_ffff);
    host.reg_write32(f, 32'h4000 + 16 * 5 + 12, 32'hffff_ffff);
    bar_is(f, 32'h4000 + 16 * 5, 32'hffff_fffc, "MSI-X address low with every bit written");
    bar_is(f, 32'h4000 + 16 * 5 + 12, 32'h1, "MSI-X vector control with every bit written");
    host.reg_write32(f, 32'h4000 + 16 * 5 + 12, 32'h0);
    bar_is(f, 32'h4000 + 16 * 5 + 12, 32'h0, "MSI-X vector control cleared");
    host.reg_write32(f, 32'h4200, 32'hffff_ffff);
    host.reg_write32(f, 32'h4ffc, 32'hffff_ffff);
    bar_is(f, 32'h4200, 32'h0, "offset 4200h");
    bar_is(f, 32'h4ffc, 32'h0, "offset 4FFCh");
    host.reg_write64(f, 32'h5000, 64'hffff_ffff_ffff_ffff);
    bar64_is(f, 32'h5000, 64'h0, "PBA after a write");

    // While CC.EN is 1, CC keeps all but EN and SHN, and AQA, ASQ and ACQ ignore writes
    host.reg_write32(f, 32'h14, 32'h0);
    host.reg_write32(f, 32'h4000 + 16 * 5 + 12, 32'h1);
    host.enable(f);
    begin
      bit [31:0] aqa;
      bit [63:0] asq;
      bit [63:0] acq;
      host.reg_read32(f, 32'h24, aqa);
      host.reg_read64(f, 32'h28, asq);
      host.reg_read64(f, 32'h30, acq);
      host.reg_write32(f, 32'h14, 32'h00f7_3fd1);
      bar_is(f, 32'h14, 32'h0046_0001, "CC written while enabled");
      host.reg_write32(f, 32'h24, 32'h0001_0001);
      host.reg_write64(f, 32'h28, asq + 64'h1000);
      host.reg_write32(f, 32'h34, 32'h0000_0077);
      bar_is(f, 32'h24, aqa, "AQA written while enabled");
      bar64_is(f, 32'h28, asq, "ASQ written while enabled");
      bar64_is(f, 32'h30, acq, "ACQ written while enabled");
    end
    host.create_cq(f, 1, 16, 1, 0);
    host.create_sq(f, 1, 16, 1);
    fork_stream(f, 1, 8, 2, 2, 1, 8);
    wait_streams(1, 200000);
    env.drain(100000, "bar0_fields");
  endtask

  // ADMIT_WINDOW 0 turns the window and the cap off, so the tracker's own limits decide: one
  // function takes its 32 reserved slots and the whole shared pool, the next only its reserved
  // slots, and admin commands still have their own slots
  task t_window_off_pool();
    int f = 9;
    int g = 10;
    int pool = TB_NUM_TAG - (RESERVED_SLOTS + ADMIN_SLOTS) * TB_NUM_FUNC;
    int want_f = RESERVED_SLOTS + pool;
    int held;
    bit [STATUS_W-1:0] st;
    bit [31:0] dw0;

    env.fw_setup();
    set_window(0);
    env.be.apb_write(fn_reg(f, 'h0c), SHARED_CAP_MAX);
    setup_fn(f, 4, 512, 512);
    setup_fn(g, 1, 64, 64);
    env.be.latency_of[f] = 50_000_000;
    env.be.latency_of[g] = 50_000_000;
    for (int q = 1; q <= 4; q++) submit_flushes(f, q, (want_f + 100) / 4);
    settle(f, f, 3000, 400000, "window_off_pool", held);
    tb_info($sformatf("window_off_pool: f%0d holds %0d commands with the window off", f, held));
    tb_check(held == want_f, $sformatf(
             "f%0d with SHARED_CAP FFFh and the window off holds %0d commands, expected %0d (32 reserved and a shared pool of %0d)",
             f, held, want_f, pool));
    for (int q = 1; q <= 4; q++) check_backlog(f, q, "window_off_pool");

    submit_flushes(g, 1, RESERVED_SLOTS + 10);
    settle(g, g, 3000, 200000, "window_off_pool", held);
    tb_check(held == RESERVED_SLOTS, $sformatf(
             "f%0d holds %0d commands with the shared pool taken, expected its %0d reserved", g,
             held, RESERVED_SLOTS));
    check_backlog(g, 1, "window_off_pool");
    tb_check(held_of(f) == want_f, $sformatf("f%0d count moved to %0d", f, held_of(f)));

    // The back-end model holds every command of a function with a latency of its own, admin
    // commands included, so g's latency goes before its admin command. Its I/O commands stay held.
    env.be.latency_of.delete(g);
    host.admin(g, 8'h09, 0, 32'h0000_0007, 32'h000f_000f, st, dw0, SUCCESS);
    tb_check(held_of(g) == RESERVED_SLOTS, $sformatf("f%0d count moved to %0d", g, held_of(g)));

    flr_wait(f, 200000);
    flr_wait(g, 200000);
    env.be.latency_of.delete(f);
    set_window(WINDOW_RESET);
    env.be.apb_write(fn_reg(f, 'h0c), 32'd32);
    setup_fn(f, 1);
    fork_stream(f, 1, 16, 4, 2, 1, 8);
    wait_streams(1, 200000);
    env.drain(100000, "window_off_pool");
  endtask

  // Command timeouts fire for I/O and back-end admin commands but never for an Asynchronous
  // Event Request
  task t_admin_no_timeout();
    int f = 13;
    host_cmd aer;
    host_cmd admin_cmd;
    host_cmd io;
    int hold = 30000;
    int io_hits = 0;
    int admin_hits = 0;
    int aer_hits = 0;
    longint unsigned start;

    env.fw_setup();
    setup_fn(f, 1);
    env.be.apb_write(16'h0018, 32'd100);
    env.be.apb_write(fn_reg(f, 'h20), 32'd2);

    aer = host.new_cmd(f, 0, 8'h0c);
    aer.sqe = host.make_sqe(8'h0c, aer.cid, 0, 0, 0, 0, 0, 0);
    aer.check_dw0 = 0;
    host.submit(aer);
    admin_cmd = host.new_cmd(f, 0, 8'h09);
    admin_cmd.sqe = host.make_sqe(8'h09, admin_cmd.cid, 0, 0, 0, 32'h7, 32'h000f_000f, 0);
    admin_cmd.check_dw0 = 0;
    admin_cmd.be_hold = hold;
    host.submit(admin_cmd);
    io = host.flush_cmd(f, 1);
    io.be_hold = hold;
    host.submit(io);

    start = cyc;
    cycles(hold / 2);
    tb_check(aer.dispatched && admin_cmd.dispatched && io.dispatched,
             "admin_no_timeout: commands not dispatched");
    while (!io.done || !admin_cmd.done) begin
      cycles(64);
      tb_check(cyc - start < 4 * hold, "admin_no_timeout: held commands never completed");
    end
    cycles(2000);
    foreach (env.fw.events[i])
    if (env.fw.events[i].func == f && env.fw.events[i].code == EV_TIMEOUT) begin
      if (env.fw.events[i].info == 32'(io.be_tag)) io_hits++;
      else if (env.fw.events[i].info == 32'(admin_cmd.be_tag)) admin_hits++;
      else if (env.fw.events[i].info == 32'(aer.be_tag)) aer_hits++;
    end
    tb_info($sformatf("admin_no_timeout: EV_TIMEOUT for I/O %0d, Set Features %0d, AER %0d",
                      io_hits, admin_hits, aer_hits));
    tb_check(io_hits >= 1, $sformatf("no EV_TIMEOUT for the I/O command (tag %0d) held %0d cycles",
                                     io.be_tag, hold));
    tb_check(admin_hits >= 1, $sformatf(
             "no EV_TIMEOUT for the Set Features (tag %0d) held %0d cycles", admin_cmd.be_tag,
             hold));
    tb_check(aer_hits == 0, $sformatf("%0d EV_TIMEOUT for the Asynchronous Event Request",
                                      aer_hits));
    env.be.apb_write(fn_reg(f, 'h20), 32'd0);
    void'(env.be.complete_events(f, 1));
    host.wait_done(aer, 20000);
    env.drain(100000, "admin_no_timeout");
  endtask

  // An SQ tail that moves back past entries not yet fetched is dropped and recorded, and the
  // SQ goes on from the tail it had
  task t_sq_tail_backwards();
    int f = 14;
    host_cq cq;
    host_sq sq;
    host_cmd cmds[$];
    tlp_t t;
    bit [31:0] info;
    bit [31:0] v;

    env.fw_setup();
    host.enable(f);
    host.create_cq(f, 1, 4, 1, 0);
    host.create_sq(f, 1, 16, 1);
    cq = host.fns[f].cqs[1];
    sq = host.fns[f].sqs[1];

    // Three CQEs fill the CQ, so the next five entries stay behind the fetch head at 3
    cq.paused = 1;
    for (int i = 0; i < 8; i++) begin
      host_cmd c = host.flush_cmd(f, 1);
      host.submit(c, i == 2 || i == 7);
      cmds.push_back(c);
      if (i == 2) while (cq.cqes < 3) cycles(16);
    end
    cycles(2000);
    tb_check(cq.cqes == 3, $sformatf("CQ of 4 entries holds %0d CQEs, expected 3", cq.cqes));
    for (int i = 3; i < 8; i++)
    tb_check(cmds[i].fetch_mrd_cycle < 0, $sformatf("entry %0d fetched with the CQ full", i));

    // Tail 5 lies before the current tail 8 counted from the fetch head. The model cannot know
    // the fetch head, so it is not told of this write, which the block must drop.
    t = env.pcie.mmio_write(f, 'h1000 + 8, 64'd5, 1);
    t.is_mmio_write = 0;
    take_one(f, EV_BAD_DOORBELL, 3000, info);
    tb_check(info == 32'(BADDB_PASSES_HEAD), $sformatf(
             "SQ tail behind the fetch head: event info 0x%0h, expected %0d", info,
             BADDB_PASSES_HEAD));
    apb_is(fn_reg(f, 'h28), {16'd1, 16'd5}, "BADDB_VALUE of the backward tail");
    apb_is(fn_reg(f, 'h2c), {28'h0, 2'(BADDB_PASSES_HEAD), 1'b0, 1'b1},
           "BADDB_STATUS of the backward tail");
    env.be.apb_write(fn_reg(f, 'h2c), 32'h1);

    host.unpause(cq);
    foreach (cmds[i]) host.wait_done(cmds[i], 40000);
    foreach (cmds[i])
    tb_check(cmds[i].status == SUCCESS, $sformatf("cid %0d status 0x%04h", cmds[i].cid,
                                                   cmds[i].status));
    tb_check(sq.fetch_ptr == 8, $sformatf("fetch head %0d after the backward tail, expected 8",
                                          sq.fetch_ptr));
    fork_stream(f, 1, 12, 2, 2, 1, 8);
    wait_streams(1, 200000);
    host.reg_read32(f, 32'h1c, v);
    tb_check(v == 32'h1, $sformatf("f%0d CSTS 0x%08h", f, v));
    env.drain(100000, "sq_tail_backwards");
  endtask

  // CC.SHN = 11b is a normal shutdown: fetched commands finish, nothing more is fetched, SHST
  // goes 01b and then 10b once firmware acknowledges EV_SHUTDOWN
  task t_shutdown_shn11();
    int f = 15;
    bit [31:0] cc = 32'h0046_0001;
    bit [31:0] info;
    host_cmd running[$];
    host_cmd late;

    env.fw_setup();
    setup_fn(f, 1);
    for (int i = 0; i < 4; i++) begin
      host_cmd c = host.io_cmd(f, 1, 1, rng.range(0, 1 << 20), 8);
      c.be_hold = 4000;
      host.submit(c);
      running.push_back(c);
    end
    for (int n = 0; !running[3].dispatched; n++) begin
      tb_check(n < 2000, "shutdown_shn11: commands not dispatched");
      cycles(16);
    end
    host.reg_write32(f, 32'h14, cc | 32'h0000_c000);
    wait_csts_is(f, 32'h5, 2000, "CC.SHN 11b with commands held for 4,000 cycles");
    tb_check(!running[0].done, "held command done before SHST 01b was read");
    late = host.flush_cmd(f, 1);
    host.submit(late);
    wait_csts_is(f, 32'h9, 200000, "CC.SHN 11b");
    take_one(f, EV_SHUTDOWN, 4000, info);
    foreach (running[i])
    tb_check(running[i].done && running[i].status == SUCCESS, $sformatf(
             "cid %0d done %0b status 0x%04h at SHST 10b", running[i].cid, running[i].done,
             running[i].status));
    tb_check(late.fetch_mrd_cycle < 0 && !late.dispatched,
             "command rung after CC.SHN 11b was fetched");
    bar_is(f, 32'h14, cc | 32'h0000_c000, "CC during the shutdown");
    cc_clear(f, cc);
    setup_fn(f, 1);
    fork_stream(f, 1, 8, 2, 2, 1, 8);
    wait_streams(1, 200000);
    env.drain(100000, "shutdown_shn11");
  endtask

  // Largest I/O SQE read of f since mark, in entries
  function int largest_read(int f, int mark);
    int most = 0;
    for (int i = mark; i < host.fetch_func_log.size(); i++)
    if (host.fetch_func_log[i] == f && host.fetch_count_log[i] > most)
      most = host.fetch_count_log[i];
    return most;
  endfunction

  // ARB.BURST caps every grant at 2^BURST commands, and a zero QSCALE or WEIGHT is read as 1
  task t_arb_burst();
    int f = 16;
    int bursts[4] = '{0, 1, 2, 7};
    int scale[4] = '{1, 1, 0, 8};
    int weight[4] = '{8, 8, 8, 0};

    env.fw_setup();
    setup_fn(f, 1, 64, 64);
    foreach (bursts[i]) begin
      int mark = host.fetch_func_log.size();
      int want = (bursts[i] == 7) ? 8 : (1 << bursts[i]);
      int most;
      env.be.apb_write(16'h0004, 32'(scale[i]));
      env.be.apb_write(fn_reg(f, 'h04), {13'h0, 3'(bursts[i]), 12'h0, 4'(weight[i])});
      submit_flushes(f, 1, 48);
      env.drain(200000, "arb_burst");
      most = largest_read(f, mark);
      tb_info($sformatf("arb_burst: BURST %0d, QSCALE %0d, WEIGHT %0d: largest SQE read %0d",
                        bursts[i], scale[i], weight[i], most));
      tb_check(most == want, $sformatf(
               "BURST %0d, QSCALE %0d, WEIGHT %0d: largest SQE read of %0d entries, expected %0d",
               bursts[i], scale[i], weight[i], most, want));
      cycles(500);
    end
    env.be.apb_write(16'h0004, 32'd1);
    env.be.apb_write(fn_reg(f, 'h04), 32'h0007_0001);
  endtask
endclass
