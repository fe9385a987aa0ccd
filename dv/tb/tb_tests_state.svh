// Resets in the remaining function states, accesses right after each reset, quarantined fetches

class tb_tests_state extends tb_tests_cov;
  localparam bit [31:0] MSIX_DATA_7 = 32'h4078;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "shutdown_to_abrupt": t_shutdown_then(1);
      "cc_clear_shutdown": t_shutdown_then(0);
      "fatal_shutdown": t_fatal_shutdown();
      "cc_clear_enabling": t_cc_clear_enabling();
      "cc_clear_resetting": t_cc_clear_resetting();
      "flr_disabled": t_reset_disabled(0);
      "vf_disable_disabled": t_reset_disabled(1);
      "vf_disable_fatal": t_vf_disable_fatal();
      "bme_table_clear": t_bme_table_clear();
      "flr_fetch_timeout": t_flr_quarantine(CPL_FAULT_LATE);
      "flr_fetch_badcpl": t_flr_quarantine(CPL_FAULT_COUNT);
      "first_access_flr": t_first_access(0);
      "first_access_vf": t_first_access(1);
      "first_access_cc": t_first_access(2);
      "first_access_abrupt": t_first_access(3);
      "first_access_shutdown": t_first_access(4);
      "first_access_rst": t_first_access_rst();
      default: found = 0;
    endcase
  endtask

  // Every EV_RESET_DONE of f raised so far, removed from the firmware list
  function void take_reset_events(int f, ref bit [31:0] infos[$]);
    for (int i = env.fw.events.size() - 1; i >= 0; i--) begin
      if (env.fw.events[i].func == f && env.fw.events[i].code == EV_RESET_DONE) begin
        infos.push_front(env.fw.events[i].info);
        env.fw.events.delete(i);
      end
    end
  endfunction

  // FLR or VF disable finished within 20,000 cycles of its ABORT_ACK. A function with nothing
  // dispatched may see no ABORT, and then the time counts from the request.
  task wait_fn_reset(int f, int done_before, longint since, string what);
    longint done;
    longint ack;
    while (done_count(
        f
    ) == done_before) begin
      cycles(1);
      if (longint'(cyc) - since > 400000) tb_fail($sformatf("f%0d %s not done", f, what));
    end
    done = env.pcie.flr_done_at[f];
    ack  = abort_ack(f, since);
    if (ack < 0) begin
      tb_info($sformatf("f%0d: %s done %0d cycles after the request, no ABORT", f, what,
                        done - since));
      tb_check(done - since <= 20000, $sformatf(
               "f%0d %s took %0d cycles without an ABORT", f, what, done - since));
    end else begin
      tb_info($sformatf(
              "f%0d: %s done %0d cycles after the ABORT_ACK (limit 20000)", f, what, done - ack));
      tb_check(done - ack <= 20000, $sformatf(
               "f%0d %s took %0d cycles after ABORT_ACK", f, what, done - ack));
    end
  endtask

  // Function f with four commands held in the back end, so that a normal shutdown stays in
  // progress, and data moving both ways on SQ 2. Only the four take the long latency.
  task start_held(int f);
    setup_fn(f, 2);
    hold_commands(f, 4);
    env.be.latency_of.delete(f);
    fork_stream(f, 2, 400, 8, 2, 8, 64);
    wait_xfer_open(f, 200000);
  endtask

  // Normal shutdown in progress, then an abrupt shutdown (abrupt set) or CC.EN cleared
  task t_shutdown_then(bit abrupt);
    int f = 10;
    bit [31:0] v;
    bit [31:0] info;
    env.fw_setup();
    start_bystanders();
    start_held(f);
    mark_bystanders();
    halted[f] = 1;
    host.reg_write32(f, 32'h14, CC_ON | SHN_NORMAL);
    wait_csts(f, 32'hf, 32'h5, 20000, "shutdown in progress", v);
    cycles(int'(rng.range(0, 400)));
    tb_info($sformatf("f%0d: %s during the normal shutdown with %0d host reads outstanding", f,
                      abrupt ? "abrupt shutdown" : "CC.EN cleared", reads_pending(f)));
    if (abrupt) begin
      host.reg_write32(f, 32'h14, CC_ON | SHN_ABRUPT);
      wait_csts(f, 32'hc, 32'h8, 200000, "abrupt shutdown during a normal one", v);
      tb_check(v[0], $sformatf("f%0d CSTS 0x%08h at SHST 10b, RDY must stay set", f, v));
      wait_event(f, EV_RESET_DONE, 4000, info);
      tb_check(info == 32'h8, $sformatf("f%0d EV_RESET_DONE info 0x%0h, expected 0x8", f, info));
      host.forget_fn(f);
      host.reg_write32(f, 32'h14, CC_OFF);
    end else begin
      host.reg_write32(f, 32'h14, CC_OFF);
    end
    wait_csts(f, 32'hf, 32'h0, 200000, "CC.EN reset", v);
    wait_event(f, EV_RESET_DONE, 4000, info);
    tb_check(info == 32'h1, $sformatf("f%0d EV_RESET_DONE info 0x%0h, expected 0x1", f, info));
    stop_bystanders("during the resets");
    cycles(2000);
    tb_check(event_count(f, EV_SHUTDOWN) == 0, $sformatf(
             "f%0d raised EV_SHUTDOWN for a shutdown that a reset ended", f));
    env.be.latency_of.delete(f);
    host.forget_fn(f);
    reuse_and_finish(f, 4, abrupt ? "shutdown_to_abrupt" : "cc_clear_shutdown");
  endtask

  // Bus mastering cleared mid-traffic, then CC.SHN = 01b, which runs as an abrupt shutdown
  task t_fatal_shutdown();
    int f = 11;
    bit [31:0] v;
    bit [31:0] info;
    env.fw_setup();
    env.pcie.bme_check = 1;
    start_bystanders();
    start_victim(f);
    wait_reads_pending(f, 8, 200000);
    mark_bystanders();
    halted[f] = 1;
    set_bme(f, 1'b0);
    wait_csts(f, 32'h2, 32'h2, 200000, "bus master cleared", v);
    wait_event(f, EV_FATAL, 4000, info);
    tb_check(info == 32'h20, $sformatf("f%0d EV_FATAL info 0x%0h, expected 0x20", f, info));
    cycles(int'(rng.range(0, 1000)));
    host.reg_write32(f, 32'h14, CC_ON | SHN_NORMAL);
    wait_csts(f, 32'hc, 32'h8, 200000, "shutdown of a fatal function", v);
    tb_check(v[0], $sformatf("f%0d CSTS 0x%08h at SHST 10b, RDY must stay set", f, v));
    wait_event(f, EV_RESET_DONE, 4000, info);
    tb_info($sformatf("f%0d: EV_RESET_DONE info 0x%0h after the shutdown", f, info));
    tb_check(info[3], $sformatf("f%0d EV_RESET_DONE info 0x%0h lacks the abrupt shutdown", f, info));
    stop_bystanders("while the function failed and shut down");
    cycles(2000);
    tb_check(event_count(f, EV_SHUTDOWN) == 0, $sformatf(
             "f%0d raised EV_SHUTDOWN, the shutdown must run as an abrupt one", f));
    host.forget_fn(f);
    reset_and_reuse(f, "the shutdown of a fatal function");
    wait_streams(6, 2000000);
    env.drain(200000, "fatal_shutdown");
  endtask

  // CC.EN cleared on four functions 0 to 40 cycles after their CC.EN = 1 was taken
  int enabling_left;

  task clear_in_enabling(int f, int offset);
    bit [31:0] v;
    bit [31:0] info;
    tlp_t cc_write = enable_start(f);
    wait_taken(cc_write, "CC.EN write");
    cycles(offset);
    host.reg_write32(f, 32'h14, CC_OFF);
    tb_info($sformatf("f%0d: CC.EN cleared %0d cycles after CC.EN = 1 was taken", f,
                      longint'(cyc) - cc_write.accept_cycle));
    wait_csts(f, 32'hf, 32'h0, 200000, "CC.EN cleared while enabling", v);

    // CSTS may read zero from the start here, so the event is the end of the reset. The limit is
    // the test's own and no figure of the specification.
    wait_event(f, EV_RESET_DONE, 40000, info);
    tb_check(info == 32'h1, $sformatf("f%0d EV_RESET_DONE info 0x%0h, expected 0x1", f, info));
    cycles(1000);
    host.reg_read32(f, 32'h1c, v);
    tb_check(v == 0, $sformatf("f%0d CSTS 0x%08h 1000 cycles after the reset", f, v));
    host.forget_fn(f);
    setup_fn(f, 1);
    stream(f, 1, 16, 4, 2, 1, 16);
    enabling_left--;
  endtask

  task t_cc_clear_enabling();
    int offsets[4] = '{0, 4, 12, 40};
    env.fw_setup();
    start_bystanders();
    mark_bystanders();
    enabling_left = 4;
    for (int i = 0; i < 4; i++) begin
      automatic int f = 12 + i;
      automatic int offset = offsets[i];
      fork
        clear_in_enabling(f, offset);
      join_none
    end
    while (enabling_left > 0) cycles(16);
    stop_bystanders("while four functions enabled and reset");
    wait_streams(7, 2000000);
    env.drain(200000, "cc_clear_enabling");
  endtask

  // CC.EN cleared during a reset: f9 during its abrupt shutdown, f10 during a CC.EN reset that
  // already holds a CC.EN = 1
  task t_cc_clear_resetting();
    int fa = 9;
    int fc = 10;
    tlp_t abrupt_write;
    tlp_t clear_write;
    bit [31:0] v;
    bit [31:0] infos[$];
    bit [31:0] seen = 0;
    env.fw_setup();
    start_bystanders();
    start_victim(fa);
    start_victim(fc);
    wait_reads_pending(fa, 8, 200000);
    wait_reads_pending(fc, 8, 200000);
    mark_bystanders();
    halted[fa] = 1;
    halted[fc] = 1;

    abrupt_write = env.pcie.mmio_write(fa, 32'h14, {32'h0, CC_ON | SHN_ABRUPT}, 1);
    clear_write = env.pcie.mmio_write(fc, 32'h14, {32'h0, CC_OFF}, 1);
    wait_taken(abrupt_write, "abrupt shutdown write");
    wait_taken(clear_write, "CC.EN cleared");
    cycles(int'(rng.range(0, 40)));
    host.reg_write32(fc, 32'h14, CC_ON);
    cycles(int'(rng.range(0, 40)));
    host.reg_write32(fa, 32'h14, CC_OFF);
    host.reg_write32(fc, 32'h14, CC_OFF);
    tb_info($sformatf("f%0d: CC.EN cleared %0d cycles into its abrupt shutdown, f%0d into its reset",
                      fa, longint'(cyc) - abrupt_write.accept_cycle, fc));

    wait_csts(fa, 32'hf, 32'h0, 200000, "CC.EN cleared during an abrupt shutdown", v);
    wait_csts(fc, 32'hf, 32'h0, 200000, "CC.EN cleared again during a CC.EN reset", v);
    stop_bystanders("during the resets");
    cycles(4000);

    // One joined reset or the abrupt one followed by the CC.EN one
    take_reset_events(fa, infos);
    foreach (infos[i]) seen |= infos[i];
    tb_info($sformatf("f%0d: %0d EV_RESET_DONE, info 0x%0h", fa, infos.size(), seen));
    tb_check(seen == 32'h9 && infos.size() <= 2, $sformatf(
             "f%0d EV_RESET_DONE %0d times with info 0x%0h, expected 0x9 joined or 0x8 then 0x1",
             fa, infos.size(), seen));
    infos.delete();
    take_reset_events(fc, infos);
    tb_check(infos.size() >= 1, $sformatf("f%0d raised no EV_RESET_DONE", fc));
    foreach (infos[i])
      tb_check(infos[i] == 32'h1, $sformatf("f%0d EV_RESET_DONE info 0x%0h", fc, infos[i]));

    // The dropped CC.EN = 1 never takes effect
    host.reg_read32(fc, 32'h1c, v);
    tb_check(v == 0, $sformatf("f%0d CSTS 0x%08h, CC.EN was cleared after the held enable", fc, v));
    host.forget_fn(fa);
    host.forget_fn(fc);
    halted.delete(fa);
    setup_fn(fa, 1);
    fork_stream(fa, 1, 16, 4, 2, 1, 16);
    reuse_and_finish(fc, 8, "cc_clear_resetting");
  endtask

  // FLR (kind 0) or VF disable (kind 1) of f16, never enabled, and of f17, disabled by a CC.EN
  // reset and then given an MSI-X entry and AQA
  task t_reset_disabled(int kind);
    int fa = 16;
    int fb = 17;
    int funcs[$];
    int done_before[int];
    longint since;
    bit [31:0] v;
    bit [31:0] info;
    string what = kind ? "VF disable" : "FLR";
    funcs.push_back(fa);
    funcs.push_back(fb);
    env.fw_setup();
    start_bystanders();

    setup_fn(fb, 1);
    stream(fb, 1, 24, 4, 2, 1, 16);
    host.reg_write32(fb, 32'h14, CC_OFF);
    wait_csts(fb, 32'hf, 32'h0, 200000, "CC.EN reset", v);
    wait_event(fb, EV_RESET_DONE, 4000, info);
    host.forget_fn(fb);
    host.reg_write32(fb, 32'h24, 32'h000f_000f);
    host.msix_program(fb, 3, 64'hfee0_2030, 32'h0000_5103, 0);
    host.reg_read32(fb, 32'h24, v);
    tb_check(v == 32'h000f_000f, $sformatf("f%0d AQA 0x%08h while disabled", fb, v));

    mark_bystanders();
    foreach (funcs[i]) done_before[funcs[i]] = done_count(funcs[i]);
    since = longint'(cyc);
    fn_reset_now(kind, funcs);
    foreach (funcs[i]) wait_fn_reset(funcs[i], done_before[funcs[i]], since, what);
    if (kind == 1) begin
      @(negedge vif.clk);
      foreach (funcs[i]) vif.fn_vf_en[funcs[i]] = 1'b1;
    end
    stop_bystanders($sformatf("during the %s of two disabled functions", what));
    foreach (funcs[i]) begin
      wait_event(funcs[i], EV_RESET_DONE, 4000, info);
      tb_check(info == (kind ? 32'h4 : 32'h2), $sformatf(
               "f%0d EV_RESET_DONE info 0x%0h", funcs[i], info));
      check_cleared(funcs[i], what);
    end
    host.reg_read32(fb, 32'h4038, v);
    tb_check(v == 0, $sformatf("f%0d MSI-X vector 3 data 0x%08h after the %s", fb, v, what));

    foreach (funcs[i]) begin
      setup_fn(funcs[i], 1);
      fork_stream(funcs[i], 1, 16, 4, 2, 1, 16);
    end
    wait_streams(6, 2000000);
    env.drain(200000, kind ? "vf_disable_disabled" : "flr_disabled");
  endtask

  // Bus mastering cleared mid-traffic, then the VF is disabled
  task t_vf_disable_fatal();
    int f = 18;
    int done_before;
    longint since;
    bit [31:0] v;
    bit [31:0] info;
    env.fw_setup();
    env.pcie.bme_check = 1;
    start_bystanders();
    start_victim(f);
    wait_reads_pending(f, 8, 200000);
    mark_bystanders();
    halted[f] = 1;
    set_bme(f, 1'b0);
    wait_csts(f, 32'h2, 32'h2, 200000, "bus master cleared", v);
    wait_event(f, EV_FATAL, 4000, info);
    tb_check(info == 32'h20, $sformatf("f%0d EV_FATAL info 0x%0h, expected 0x20", f, info));
    cycles(int'(rng.range(0, 1000)));
    done_before = done_count(f);
    since  = longint'(cyc);
    @(negedge vif.clk);
    vif.fn_vf_en[f] = 1'b0;
    wait_fn_reset(f, done_before, since, "VF disable");
    @(negedge vif.clk);
    vif.fn_vf_en[f] = 1'b1;
    stop_bystanders("during the VF disable of a fatal function");
    wait_event(f, EV_RESET_DONE, 4000, info);
    tb_info($sformatf("f%0d: EV_RESET_DONE info 0x%0h", f, info));
    tb_check(info[2], $sformatf("f%0d EV_RESET_DONE info 0x%0h lacks the VF disable", f, info));
    check_cleared(f, "VF disable");
    set_bme(f, 1'b1);
    cycles(10);
    host.forget_fn(f);
    reuse_and_finish(f, 5, "vf_disable_fatal");
  endtask

  // fn_bme cleared while CC.EN = 1 waits for the queue table clear that follows rst_n
  task t_bme_table_clear();
    int fa = 12;
    int fb = 13;
    int offsets[2] = '{150, 600};
    longint out_of_reset = longint'(cyc);
    tlp_t writes[2];
    bit [31:0] v;
    bit [31:0] info;
    env.fw_setup();
    env.pcie.bme_check = 1;
    writes[0] = enable_start(fa);
    writes[1] = enable_start(fb);
    wait_taken(writes[0], "CC.EN write");
    wait_taken(writes[1], "CC.EN write");
    for (int i = 0; i < 2; i++) begin
      int f = i ? fb : fa;
      while (longint'(cyc) - out_of_reset < offsets[i]) cycles(1);
      set_bme(f, 1'b0);
      tb_info($sformatf("f%0d: fn_bme cleared %0d cycles after the test began, %0d after CC.EN = 1",
                        f, longint'(cyc) - out_of_reset, longint'(cyc) - writes[i].accept_cycle));
    end
    tb_check(longint'(cyc) - out_of_reset < 1088, "fn_bme fell after the queue table clear");

    // Other functions come up after the clear and keep running
    start_bystanders(1, 2);
    mark_bystanders();
    for (int i = 0; i < 2; i++) begin
      int f = i ? fb : fa;
      wait_csts(f, 32'h2, 32'h2, 20000, "bus master cleared while enabling", v);
      wait_event(f, EV_FATAL, 4000, info);
      tb_check(info == 32'h20, $sformatf("f%0d EV_FATAL info 0x%0h, expected 0x20", f, info));
    end
    for (int i = 0; i < 2; i++) reset_and_reuse(i ? fb : fa, "bus master cleared while enabling");
    stop_bystanders("while two functions failed");
    wait_streams(5, 2000000);
    env.drain(200000, "bme_table_clear");
  endtask

  // An SQE fetch whose completion comes late (CPL_FAULT_LATE) or with a wrong byte count, then an
  // FLR once the fetch has failed and its slot is quarantined
  task t_flr_quarantine(int fault);
    int f = 6;
    int done_before;
    longint since;
    longint unsigned key;
    longint unsigned start;
    bit [31:0] v;
    bit [31:0] info;
    host_cmd c;
    env.fw_setup();
    env.be.apb_write('h0010, 32'd4000);
    env.be.apb_write('h0014, 32'd200_000);
    env.pcie.late_delay = 150000;
    start_bystanders();
    setup_fn(f, 2);
    rm.allow_errors(f, 1);
    hold_commands(f, 4);

    key = dma_guard::key(f, host.fns[f].sqs[2].base >> 12);
    env.pcie.fault_page[key] = fault;
    c = host.flush_cmd(f, 2);
    host.submit(c);
    start = cyc;
    while (env.pcie.fault_page.exists(key)) begin
      cycles(1);
      if (cyc - start > 20000) tb_fail("the SQE fetch of SQ 2 never left");
    end
    wait_csts(f, 32'h2, 32'h2, 40000, "SQE fetch failed", v);
    wait_event(f, EV_FATAL, 4000, info);
    tb_check(info == 32'h40, $sformatf("f%0d EV_FATAL info 0x%0h, expected 0x40", f, info));
    tb_info($sformatf("f%0d: SQE fetch failed %0d cycles after its submission", f, cyc - start));
    cycles(500);

    mark_bystanders();
    halted[f] = 1;
    done_before = done_count(f);
    since = longint'(cyc);
    env.pcie.flr_pulse(f);
    wait_fn_reset(f, done_before, since, "FLR");
    stop_bystanders("during the FLR");
    wait_event(f, EV_RESET_DONE, 4000, info);
    tb_check(info == 32'h2, $sformatf("f%0d EV_RESET_DONE info 0x%0h, expected 0x2", f, info));
    check_cleared(f, "FLR");
    rm.allow_errors(f, 0);
    env.be.latency_of.delete(f);
    host.forget_fn(f);

    // The function fetches again while the late completion is still to come, so a fetch tag
    // freed too early would take it as SQE data
    halted.delete(f);
    setup_fn(f, 1);
    fork_stream(f, 1, 100000, 4, 2, 1, 16);
    start = cyc;
    while (late_read_pending(f)) begin
      cycles(100);
      if (cyc - start > 200000) tb_fail("the late completion was never sent");
    end
    cycles(2000);
    halted[f] = 1;
    wait_streams(4, 2000000);
    env.drain(200000, fault == CPL_FAULT_LATE ? "flr_fetch_timeout" : "flr_fetch_badcpl");
  endtask

  function bit late_read_pending(int f);
    foreach (env.pcie.pending[i])
      if (env.pcie.pending[i].func == f && env.pcie.pending[i].fault == CPL_FAULT_LATE) return 1;
    return 0;
  endfunction

  // Accesses placed at the head of RX in the cycle after a reset is seen to end: a write of
  // MSI-X vector 7 message data, an SQ 0 tail doorbell when the function is disabled, and reads
  // of that entry and of CSTS
  longint probe_trigger;
  tlp_t probe_write;
  tlp_t probe_doorbell;
  tlp_t probe_data;
  tlp_t probe_status;
  int data_tag;
  int status_tag;

  function tlp_t first_write(int f, int off, bit [31:0] value);
    tlp_t t = env.pcie.mk_mem(1, f, env.pcie.bar_base(f) + off, 1, 4'hf, 4'h0, 8'h00);
    t.data.push_back(value);
    t.is_mmio_write = 1;
    t.mmio_off = off;
    t.mmio_value = {32'h0, value};
    t.mmio_ndw = 1;
    env.pcie.rx_first.push_back(t);
    return t;
  endfunction

  function void offer_probes(int f, bit doorbell, bit [31:0] value);
    probe_trigger = longint'(cyc);
    probe_write = first_write(f, MSIX_DATA_7, value);
    probe_doorbell = doorbell ? first_write(f, 32'h1000, 32'h1) : null;
    probe_data = probe_read(f, MSIX_DATA_7, data_tag);
    probe_status = probe_read(f, 32'h1c, status_tag);
  endfunction

  task check_probes(int f, bit [31:0] value, bit [31:0] csts, string what);
    longint unsigned start = cyc;
    while (!env.pcie.mmio_done[data_tag] || !env.pcie.mmio_done[status_tag]) begin
      cycles(1);
      if (cyc - start > 5000) tb_fail($sformatf("%s: reads after the reset got no completion", what));
    end
    tb_info($sformatf("f%0d %s: MSI-X write taken %0d cycles after the end was seen", f, what,
                      probe_write.accept_cycle - probe_trigger));
    tb_check(probe_write.accept_cycle - probe_trigger <= 3, $sformatf(
             "%s: the first write was taken %0d cycles after the end", what,
             probe_write.accept_cycle - probe_trigger));
    tb_check(env.pcie.mmio_status[data_tag] == CPL_SC &&
             env.pcie.mmio_data[data_tag][31:0] == value, $sformatf(
             "f%0d %s: MSI-X data read status %0d data 0x%08h, written 0x%08h", f, what,
             env.pcie.mmio_status[data_tag], env.pcie.mmio_data[data_tag][31:0], value));
    tb_check(env.pcie.mmio_status[status_tag] == CPL_SC &&
             env.pcie.mmio_data[status_tag][31:0] == csts, $sformatf(
             "f%0d %s: CSTS read status %0d data 0x%08h, expected 0x%08h", f, what,
             env.pcie.mmio_status[status_tag], env.pcie.mmio_data[status_tag][31:0], csts));
    env.pcie.mmio_busy[data_tag] = 0;
    env.pcie.mmio_busy[status_tag] = 0;
    cycles(2000);
    tb_check(event_count(f, EV_BAD_DOORBELL) == 0, $sformatf(
             "f%0d %s: the doorbell of a disabled function raised EV_BAD_DOORBELL", f, what));
  endtask

  // The end of a CC.EN reset or an abrupt shutdown is seen when EV_RESET_DONE raises fw_irq
  task wait_irq_rise(int limit, string what);
    longint unsigned start = cyc;
    bit last_irq = vif.fw_irq;
    forever begin
      @(posedge vif.clk);
      if (vif.fw_irq && !last_irq) return;
      last_irq = vif.fw_irq;
      if (cyc - start > limit) tb_fail($sformatf("%s: fw_irq never rose", what));
    end
  endtask

  // The end of a normal shutdown is the APB write of SHN_ACK
  task wait_shn_ack(int f, int limit);
    longint unsigned start = cyc;
    forever begin
      @(posedge vif.clk);
      if (vif.apb_psel && vif.apb_penable && vif.apb_pwrite && vif.apb_pready &&
          vif.apb_paddr == 16'h0034 && vif.apb_pwdata[5:0] == 6'(f))
        return;
      if (cyc - start > limit) tb_fail($sformatf("f%0d SHN_ACK never written", f));
    end
  endtask

  // kind 0 FLR, 1 VF disable, 2 CC.EN cleared, 3 abrupt shutdown, 4 normal shutdown
  task t_first_access(int kind);
    int f = 7;
    bit [31:0] v;
    bit [31:0] info;
    bit [31:0] value = 32'h5a00_0000 | 32'(rng.range(0, 32'hffff));
    string what;
    case (kind)
      0: what = "FLR";
      1: what = "VF disable";
      2: what = "CC.EN reset";
      3: what = "abrupt shutdown";
      default: what = "normal shutdown";
    endcase
    env.fw_setup();
    start_bystanders();
    start_victim(f);
    wait_reads_pending(f, 8, 200000);
    mark_bystanders();
    halted[f] = 1;
    tb_info($sformatf("f%0d: %s with %0d host reads outstanding", f, what, reads_pending(f)));
    case (kind)
      0: begin
        env.pcie.flr_pulse(f);
        wait_fn_done(f);
        offer_probes(f, 1, value);
      end
      1: begin
        @(negedge vif.clk);
        vif.fn_vf_en[f] = 1'b0;
        wait_fn_done(f);
        offer_probes(f, 1, value);
        @(negedge vif.clk);
        vif.fn_vf_en[f] = 1'b1;
      end
      2: begin
        host.reg_write32(f, 32'h14, CC_OFF);
        wait_irq_rise(200000, what);
        offer_probes(f, 1, value);
      end
      3: begin
        host.reg_write32(f, 32'h14, CC_ON | SHN_ABRUPT);
        wait_irq_rise(200000, what);
        offer_probes(f, 0, value);
      end
      default: begin
        host.reg_write32(f, 32'h14, CC_ON | SHN_NORMAL);
        wait_shn_ack(f, 400000);
        offer_probes(f, 0, value);
      end
    endcase
    check_probes(f, value, kind >= 3 ? 32'h9 : 32'h0, what);
    stop_bystanders($sformatf("during the %s", what));

    case (kind)
      0, 1: begin
        wait_event(f, EV_RESET_DONE, 4000, info);
        tb_check(info == (kind ? 32'h4 : 32'h2), $sformatf("f%0d EV_RESET_DONE info 0x%0h", f, info));
      end
      2: begin
        wait_event(f, EV_RESET_DONE, 4000, info);
        tb_check(info == 32'h1, $sformatf("f%0d EV_RESET_DONE info 0x%0h", f, info));
      end
      3: begin
        wait_event(f, EV_RESET_DONE, 4000, info);
        tb_check(info == 32'h8, $sformatf("f%0d EV_RESET_DONE info 0x%0h", f, info));
      end
      default: wait_event(f, EV_SHUTDOWN, 4000, info);
    endcase
    if (kind >= 3) begin
      host.reg_write32(f, 32'h14, CC_OFF);
      wait_csts(f, 32'hf, 32'h0, 200000, $sformatf("CC.EN reset after the %s", what), v);
      wait_event(f, EV_RESET_DONE, 4000, info);
    end
    host.forget_fn(f);
    reuse_and_finish(f, 5, $sformatf("first access after the %s", what));
  endtask

  task wait_fn_done(int f);
    longint unsigned start = cyc;
    forever begin
      @(posedge vif.clk);
      if (vif.fn_flr_done[f] === 1'b1) return;
      if (cyc - start > 200000) tb_fail($sformatf("f%0d reset not done in 200000 cycles", f));
    end
  endtask

  // rst_n mid-traffic, then from the first cycle out of reset: a register write, a doorbell and
  // two reads on RX, an invalidation on ats_in and an APB write
  task t_first_access_rst();
    int f = 3;
    int id;
    bit [31:0] v;
    bit [31:0] value = 32'h5b00_0000 | 32'(rng.range(0, 32'hffff));
    longint unsigned start;
    setup_fn(0, 2);
    setup_fn(f, 1);
    fork
      stream(0, 1, 200, 8, 2, 1, 64);
      stream(0, 2, 200, 8, 2, 1, 64);
      stream(f, 1, 200, 8, 2, 1, 64);
    join_none
    cycles(int'(rng.range(3000, 9000)));
    tb_info("asserting rst_n mid-traffic");
    disable fork;
    env.reset_dut(int'(rng.range(3, 20)));

    // rst_n rose at this falling edge, so RX offers the accesses from the next cycle on and the
    // block takes the first one on the third rising edge
    offer_probes(f, 1, value);
    probe_trigger = longint'(cyc) + 2;
    env.ats.invalidate(f, 64'h12345, 0, id);
    repeat (2) @(posedge vif.clk);
    env.be.apb_write(16'h0004, 32'd5);
    check_probes(f, value, 32'h0, "rst_n");
    start = cyc;
    while (env.ats.inval_pending.exists(id)) begin
      cycles(1);
      if (cyc - start > 2000) tb_fail("invalidation offered at reset release never completed");
    end
    env.be.apb_read(16'h0004, v);
    tb_check(v == 5, $sformatf("QSCALE 0x%08h after a write in the first cycle out of reset", v));

    streams_done = 0;
    env.fw_setup();
    setup_fn(0, 1);
    setup_fn(f, 1);
    fork_stream(0, 1, 16, 4, 2, 1, 16);
    fork_stream(f, 1, 16, 4, 2, 1, 16);
    wait_streams(2, 400000);
    env.drain(10000, "first_access_rst");
  endtask
endclass
