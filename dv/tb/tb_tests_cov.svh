// Reset causes in the less common function states, fatal states of the PF, idle invalidations

class tb_tests_cov extends tb_tests_reset;
  localparam bit [31:0] CC_ON = 32'h0046_0001;
  localparam bit [31:0] CC_OFF = 32'h0046_0000;
  localparam bit [31:0] SHN_NORMAL = 32'h4000;
  localparam bit [31:0] SHN_ABRUPT = 32'h8000;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "reset_walk_flr": t_reset_walk(0, 0);
      "reset_walk_vf": t_reset_walk(1, 0);
      "reset_walk_flr_xfer": t_reset_walk(0, 1);
      "reset_walk_vf_xfer": t_reset_walk(1, 1);
      "cc_clear_xfer": t_cc_clear_xfer();
      "reset_walk_rst": t_reset_walk_rst();
      "flr_enable_sweep": t_flr_enable_sweep();
      "fatal_walk": t_fatal_walk();
      "bme_enabling": t_bme_enabling();
      "ats_inval_idle": t_ats_inval_idle();
      "abort_stop": t_abort_stop();
      default: found = 0;
    endcase
  endtask

  // Admin queues and CC.EN = 1 without waiting for CSTS.RDY, giving the CC write
  function tlp_t enable_start(int f);
    longint unsigned asq = host.alloc(f, 4096);
    longint unsigned acq = host.alloc(f, 4096);
    void'(host.add_sq(f, 0, asq, 32, 0, 0));
    void'(host.add_cq(f, 0, acq, 32, 0, 1));
    host.reg_write32(f, 32'h24, 32'h001f_001f);
    host.reg_write64(f, 32'h28, asq);
    host.reg_write64(f, 32'h30, acq);
    return env.pcie.mmio_write(f, 32'h14, {32'h0, CC_ON}, 1);
  endfunction

  task wait_taken(tlp_t t, string what);
    longint unsigned start = cyc;
    while (t.accept_cycle < 0) begin
      cycles(1);
      if (cyc - start > 20000) tb_fail($sformatf("%s never taken on RX", what));
    end
  endtask

  function int done_count(int f);
    return env.pcie.flr_done_count.exists(f) ? env.pcie.flr_done_count[f] : 0;
  endfunction

  function int event_count(int f, fw_event_code_e code);
    int n = 0;
    foreach (env.fw.events[i]) if (env.fw.events[i].func == f && env.fw.events[i].code == code) n++;
    return n;
  endfunction

  // Functions 1 to 31 each get an FLR a different number of cycles after the last beat of their
  // CC.EN = 1 write was taken on RX, so that one of them meets the write on its way from the
  // register target to the lifecycle unit. The count starts at the last beat because RX gaps
  // move the first one.
  int sweep_left;

  task t_flr_enable_sweep();
    env.fw_setup();
    sweep_left = 31;
    for (int offset = 0; offset <= 30; offset++) begin
      automatic int f = offset + 1;
      automatic int delay = offset;
      fork
        flr_after_enable(f, delay);
      join_none
    end
    while (sweep_left > 0) cycles(16);

    // A held enable waits for the queue store behind the other resets, so look again later
    cycles(4000);
    for (int f = 1; f <= 31; f++) begin
      check_cleared(f, $sformatf("an FLR %0d cycles after CC.EN = 1", f - 1));
      tb_check(event_count(f, EV_FATAL) == 0 && event_count(f, EV_RESET_DONE) == 0, $sformatf(
               "f%0d raised another event after its FLR", f));
      host.forget_fn(f);
    end
    env.drain(200000, "flr_enable_sweep");
  endtask

  task flr_after_enable(int f, int offset);
    int funcs[$];
    int done_before = done_count(f);
    longint unsigned start;
    longint after;
    bit [31:0] info;
    string what = $sformatf("an FLR %0d cycles after CC.EN = 1", offset);
    tlp_t cc_write = enable_start(f);
    funcs.push_back(f);
    wait_taken(cc_write, "CC.EN write");
    start = cyc;
    while (cc_write.last_cycle < 0) begin
      cycles(1);
      if (cyc - start > 20000) tb_fail($sformatf("f%0d CC.EN write never ended on RX", f));
    end
    cycles(offset);
    after = longint'(cyc) - cc_write.last_cycle;
    tb_info($sformatf("f%0d: FLR %0d cycles after the last beat of CC.EN = 1", f, after));
    fn_reset_now(0, funcs);
    start = cyc;
    while (done_count(
        f
    ) <= done_before) begin
      cycles(1);
      if (cyc - start > 100000) tb_fail($sformatf("f%0d: %s not done in 100000 cycles", f, what));
    end
    wait_event(f, EV_RESET_DONE, 4000, info);
    tb_check(info == 32'h2, $sformatf("f%0d EV_RESET_DONE info 0x%0h after %s", f, info, what));
    sweep_left--;
  endtask

  // Latest acknowledged function ABORT of f sent at or after since
  function longint abort_ack(int f, longint since);
    longint ack = -1;
    foreach (env.be.aborts[i])
    if (env.be.aborts[i].func == f && !env.be.aborts[i].sq && env.be.aborts[i].cmd_cycle >= since &&
          env.be.aborts[i].ack_cycle > ack)
      ack = env.be.aborts[i].ack_cycle;
    return ack;
  endfunction

  // FLR (kind 0) or VF disable (kind 1) of every listed function in the same cycle
  task fn_reset_now(int kind, int funcs[$]);
    @(negedge vif.clk);
    foreach (funcs[i]) begin
      if (kind == 0) vif.fn_flr_req[funcs[i]] = 1'b1;
      else vif.fn_vf_en[funcs[i]] = 1'b0;
    end
    @(negedge vif.clk);
    foreach (funcs[i]) vif.fn_flr_req[funcs[i]] = 1'b0;
  endtask

  task set_bme(int f, bit value);
    @(negedge vif.clk);
    vif.fn_bme[f] = value;
  endtask

  // Registers that an FLR, a VF disable and rst_n return to their reset values
  task check_cleared(int f, string what);
    bit [31:0] v;
    bit [63:0] q;
    host.reg_read32(f, 32'h1c, v);
    tb_check(v == 0, $sformatf("f%0d CSTS 0x%08h after %s", f, v, what));
    host.reg_read32(f, 32'h14, v);
    tb_check(v == 0, $sformatf("f%0d CC 0x%08h after %s", f, v, what));
    host.reg_read32(f, 32'h24, v);
    tb_check(v == 0, $sformatf("f%0d AQA 0x%08h after %s", f, v, what));
    host.reg_read64(f, 32'h28, q);
    tb_check(q == 0, $sformatf("f%0d ASQ 0x%016h after %s", f, q, what));
    host.reg_read64(f, 32'h30, q);
    tb_check(q == 0, $sformatf("f%0d ACQ 0x%016h after %s", f, q, what));
    host.reg_read32(f, 32'h400c, v);
    tb_check(v == 1, $sformatf("f%0d MSI-X vector 0 control 0x%08h after %s", f, v, what));
  endtask

  // Commands that the back end holds for a long time, so that a shutdown stays in progress
  task hold_commands(int f, int count);
    host_cmd held[$];
    longint unsigned start = cyc;
    env.be.latency_of[f] = 200000;
    for (int i = 0; i < count; i++) begin
      host_cmd c = host.flush_cmd(f, 1);
      host.submit(c, i == count - 1);
      held.push_back(c);
    end
    foreach (held[i]) begin
      while (!held[i].dispatched) begin
        cycles(1);
        if (cyc - start > 20000) tb_fail($sformatf("f%0d held command never dispatched", f));
      end
    end
  endtask

  task shut_down(int f, bit abrupt);
    bit [31:0] v;
    bit [31:0] info;
    host.reg_write32(f, 32'h14, CC_ON | (abrupt ? SHN_ABRUPT : SHN_NORMAL));
    wait_csts(f, 32'hf, 32'h9, 100000, abrupt ? "abrupt shutdown" : "normal shutdown", v);
    if (abrupt) begin
      wait_event(f, EV_RESET_DONE, 4000, info);
      tb_check(info == 32'h8, $sformatf("f%0d EV_RESET_DONE info 0x%0h, expected 0x8", f, info));
    end else begin
      wait_event(f, EV_SHUTDOWN, 4000, info);
    end
  endtask

  // Open XFERs of f by tag, with their direction
  function void open_xfers(int f, ref bit to_ctrl[int]);
    to_ctrl.delete();
    foreach (env.be.tags[t]) begin
      be_tag_t rec = env.be.tags[t];
      if (rec.busy && rec.func == f && rec.xfer_out) to_ctrl[t] = rec.to_ctrl;
    end
  endfunction

  task wait_xfer_open(int f, int limit);
    bit to_ctrl[int];
    longint unsigned start = cyc;
    forever begin
      open_xfers(f, to_ctrl);
      if (to_ctrl.size() > 0) return;
      if (cyc - start > limit) tb_fail($sformatf("f%0d never had a transfer open", f));
      cycles(1);
    end
  endtask

  // Each XFER open at cycle open_cycle was answered, with success where it ended before its
  // ABORT took effect and with Command Abort Requested otherwise
  function void check_answered(bit to_ctrl[int], longint open_cycle, string what);
    int stopped = 0;
    foreach (to_ctrl[t]) begin
      int k = -1;
      if (cov.xfer_done_cycle.exists(t))
        foreach (cov.xfer_done_cycle[t][i])
        if (k < 0 && cov.xfer_done_cycle[t][i] > open_cycle) k = i;
      tb_check(k >= 0, $sformatf("%s: XFER of tag %0d never answered", what, t));
      tb_check(
          cov.xfer_done_status[t][k] inside {ST_SUCCESS, ST_ABORT_REQUESTED}, $sformatf(
          "%s: XFER of tag %0d answered with status 0x%04h", what, t, cov.xfer_done_status[t][k]));
      if (cov.xfer_done_status[t][k] == ST_ABORT_REQUESTED) stopped++;
    end
    tb_info($sformatf(
            "%s: %0d XFERs open, %0d answered with Command Abort Requested",
            what,
            to_ctrl.size(),
            stopped
            ));
  endfunction

  // Four VFs meet an FLR (kind 0) or a VF disable (kind 1) in the same cycle, one while enabling,
  // one during another reset, one shutting down and one shut down, beside two functions that
  // keep moving data
  task t_reset_walk(int kind, bit with_xfer);
    int fe = 8;
    int fr = 9;
    int fs = 10;
    int fd = 11;
    int victims[$];
    int done_before[int];
    bit to_ctrl[int];
    longint since;
    longint trigger;
    tlp_t first_write;
    tlp_t cc_write;
    bit [31:0] v;
    bit [31:0] info;
    bit [31:0] cause = kind ? 32'h4 : 32'h2;
    string what = kind ? "VF disable" : "FLR";
    victims.push_back(fe);
    victims.push_back(fr);
    victims.push_back(fs);
    victims.push_back(fd);
    env.fw_setup();
    start_bystanders(0, 2);

    // Shut down, after a normal shutdown (FLR) or an abrupt one (VF disable)
    setup_fn(fd, 1);
    stream(fd, 1, 12, 4, 2, 1, 16);
    shut_down(fd, kind == 1);

    // Shutting down, held there by commands the back end keeps
    setup_fn(fs, 1);
    hold_commands(fs, 4);
    host.reg_write32(fs, 32'h14, CC_ON | SHN_NORMAL);
    wait_csts(fs, 32'hf, 32'h5, 20000, "shutdown in progress", v);

    // Resetting, by CC.EN cleared and set again (FLR) or by an abrupt shutdown (VF disable),
    // with host reads outstanding so that the reset lasts, and with_xfer with a transfer open
    start_victim(fr);
    wait_reads_pending(fr, 8, 200000);
    if (with_xfer) wait_xfer_open(fr, 200000);
    mark_bystanders();
    halted[fr] = 1;
    since = longint'(cyc);
    open_xfers(fr, to_ctrl);
    if (kind == 0) begin
      host.reg_write32(fr, 32'h14, CC_OFF);
      first_write = env.pcie.mmio_write(fr, 32'h14, {32'h0, CC_ON}, 1);
    end else begin
      first_write = env.pcie.mmio_write(fr, 32'h14, {32'h0, CC_ON | SHN_ABRUPT}, 1);
    end

    // Enabling
    cc_write = enable_start(fe);
    wait_taken(first_write, "reset write");
    wait_taken(cc_write, "CC.EN write");
    cycles(int'(rng.range(0, 24)));

    foreach (victims[i]) done_before[victims[i]] = done_count(victims[i]);
    tb_info($sformatf(
            "%s of f%0d to f%0d: %0d cycles after the reset write of f%0d",
            what,
            fe,
            fd,
            longint'(cyc) - first_write.accept_cycle,
            fr
            ));
    tb_info($sformatf(
            "%0d cycles after CC.EN = 1 of f%0d, %0d host reads of f%0d outstanding",
            longint'(cyc) - cc_write.accept_cycle,
            fe,
            reads_pending(
                fr
            ),
            fr
            ));
    fn_reset_now(kind, victims);
    trigger = longint'(cyc);

    // One fn_flr_done each, within 20,000 cycles of the ABORT_ACK
    foreach (victims[i]) begin
      int f = victims[i];
      longint ack;
      longint done;
      while (done_count(
          f
      ) == done_before[f]) begin
        cycles(1);
        if (longint'(cyc) - trigger > 200000)
          tb_fail($sformatf("f%0d %s not done in 200000 cycles", f, what));
      end
      done = env.pcie.flr_done_at[f];
      ack  = abort_ack(f, f == fr ? since : trigger);
      tb_check(ack >= 0, $sformatf("f%0d: no function ABORT acknowledged for the %s", f, what));
      tb_info($sformatf(
              "f%0d: %s done %0d cycles after the ABORT_ACK (limit 20000)", f, what, done - ack));
      tb_check(done - ack <= 20000, $sformatf(
               "f%0d %s took %0d cycles after ABORT_ACK", f, what, done - ack));
    end
    if (kind == 1) begin
      @(negedge vif.clk);
      foreach (victims[i]) vif.fn_vf_en[victims[i]] = 1'b1;
    end
    stop_bystanders($sformatf("during the %s of four functions", what));
    check_answered(to_ctrl, since, $sformatf("f%0d reset with transfers open", fr));

    // One EV_RESET_DONE each; the reset of f9 that was already running finishes as the new one
    foreach (victims[i]) begin
      int f = victims[i];
      bit [31:0] want = cause;
      if (f == fr) want = cause | (kind ? 32'h8 : 32'h1);
      wait_event(f, EV_RESET_DONE, 4000, info);
      tb_check(info == want, $sformatf(
               "f%0d EV_RESET_DONE info 0x%0h, expected 0x%0h", f, info, want));
    end
    cycles(2000);
    foreach (victims[i]) begin
      int f = victims[i];
      tb_check(done_count(f) == done_before[f] + 1, $sformatf(
               "f%0d pulsed fn_flr_done %0d times", f, done_count(f) - done_before[f]));
      tb_check(event_count(f, EV_RESET_DONE) == 0, $sformatf("f%0d raised a second EV_RESET_DONE", f
               ));
      check_cleared(f, what);
    end

    // The held CC.EN = 1 of f9 was dropped by the FLR
    if (kind == 0) begin
      cycles(2000);
      host.reg_read32(fr, 32'h1c, v);
      tb_check(v == 0, $sformatf("f%0d CSTS 0x%08h, the FLR must drop the held CC.EN = 1", fr, v));
    end

    // Every function works again
    env.be.latency_of.delete(fs);
    foreach (victims[i]) begin
      int f = victims[i];
      host.forget_fn(f);
      halted.delete(f);
      setup_fn(f, 1);
      fork_stream(f, 1, 16, 4, 2, 1, 16);
    end
    wait_streams(10, 2000000);
    env.drain(200000, what);
    foreach (bystander[i]) begin
      wait_csts(bystander[i], 32'hf, 32'h1, 1000, "other function after the resets", v);
      tb_check(event_count(bystander[i], EV_RESET_DONE) == 0 && event_count(bystander[i], EV_FATAL
               ) == 0, $sformatf("f%0d raised a reset or fatal event", bystander[i]));
    end
  endtask

  // CC.EN cleared on its own while a transfer of the function is open
  task t_cc_clear_xfer();
    int f = 9;
    bit to_ctrl[int];
    longint since;
    bit [31:0] v;
    bit [31:0] info;
    env.fw_setup();
    start_bystanders(0, 2);
    start_victim(f);
    wait_reads_pending(f, 8, 200000);
    wait_xfer_open(f, 200000);
    mark_bystanders();
    halted[f] = 1;
    since = longint'(cyc);
    open_xfers(f, to_ctrl);
    host.reg_write32(f, 32'h14, CC_OFF);
    wait_csts(f, 32'hf, 32'h0, 200000, "CC.EN reset with a transfer open", v);
    stop_bystanders("during the reset");
    check_answered(to_ctrl, since, $sformatf("f%0d CC.EN reset with transfers open", f));
    wait_event(f, EV_RESET_DONE, 4000, info);
    tb_check(info == 32'h1, $sformatf("f%0d EV_RESET_DONE info 0x%0h, expected 0x1", f, info));
    host.forget_fn(f);
    halted.delete(f);
    setup_fn(f, 1);
    fork_stream(f, 1, 16, 4, 2, 1, 16);
    wait_streams(6, 2000000);
    env.drain(200000, "cc_clear_xfer");
  endtask

  // Bus mastering cleared on the PF while ready and on f13 while it shuts down, beside two
  // functions that keep moving data, and the PF shut down before that
  task t_fatal_walk();
    bit [31:0] v;
    env.fw_setup();
    env.pcie.bme_check = 1;
    start_bystanders(1, 2);
    mark_bystanders();
    fork
      pf_walk();
      bme_in_shutdown(13);
    join
    stop_bystanders("while two functions failed");
    wait_streams(7, 2000000);
    env.drain(200000, "fatal_walk");
    foreach (bystander[i]) begin
      wait_csts(bystander[i], 32'hf, 32'h1, 1000, "other function after the fatal errors", v);
      tb_check(event_count(bystander[i], EV_FATAL) == 0, $sformatf(
               "f%0d raised a fatal event", bystander[i]));
    end
  endtask

  // Fatal error and its reset by CC.EN cleared, then the function is used again
  task fatal_reset(int f, string what);
    bit [31:0] v;
    bit [31:0] info;
    wait_csts(f, 32'h2, 32'h2, 20000, what, v);
    wait_event(f, EV_FATAL, 4000, info);
    tb_check(info == 32'h20, $sformatf("f%0d EV_FATAL info 0x%0h, expected 0x20", f, info));
    cycles(2000);
    reset_and_reuse(f, what);
  endtask

  task reset_and_reuse(int f, string what);
    bit [31:0] v;
    bit [31:0] info;
    host.reg_write32(f, 32'h14, CC_OFF);
    wait_csts(f, 32'hf, 32'h0, 200000, $sformatf("CC.EN reset after %s", what), v);
    wait_event(f, EV_RESET_DONE, 4000, info);
    tb_check(info[0], $sformatf("f%0d EV_RESET_DONE info 0x%0h after CC.EN cleared", f, info));
    host.forget_fn(f);
    set_bme(f, 1'b1);
    cycles(10);
    halted.delete(f);
    setup_fn(f, 1);
    stream(f, 1, 16, 4, 2, 1, 16);
  endtask

  task pf_walk();
    bit [31:0] v;
    bit [31:0] info;
    setup_fn(0, 1);
    stream(0, 1, 16, 4, 2, 1, 16);
    shut_down(0, 0);
    host.reg_write32(0, 32'h14, CC_OFF);
    wait_csts(0, 32'hf, 32'h0, 200000, "CC.EN reset after the shutdown", v);
    wait_event(0, EV_RESET_DONE, 4000, info);
    tb_check(info == 32'h1, $sformatf("f0 EV_RESET_DONE info 0x%0h, expected 0x1", info));
    host.forget_fn(0);

    setup_fn(0, 1);
    fork_stream(0, 1, 400, 8, 2, 1, 64);
    cycles(int'(rng.range(2000, 4000)));
    halted[0] = 1;
    set_bme(0, 1'b0);
    fatal_reset(0, "bus master cleared on the PF");
  endtask

  // fn_bme cleared on four functions at different points of their enable, beside two functions
  // that keep moving data. Every one of them must end in the fatal state.
  int enabling_left;
  string enabling_missed;

  task t_bme_enabling();
    int offsets[4] = '{0, 8, 16, 48};
    env.fw_setup();
    env.pcie.bme_check = 1;
    start_bystanders(1, 2);
    mark_bystanders();
    enabling_left   = 4;
    enabling_missed = "";
    for (int i = 0; i < 4; i++) begin
      automatic int f = 12 + i;
      automatic int offset = offsets[i];
      fork
        bme_in_enabling(f, offset);
      join_none
    end
    while (enabling_left > 0) cycles(16);
    stop_bystanders("while four functions failed");
    wait_streams(7, 2000000);
    env.drain(200000, "bme_enabling");
    tb_check(enabling_missed == "", $sformatf("CSTS.CFS never set:%s", enabling_missed));
  endtask

  task bme_in_enabling(int f, int offset);
    bit [31:0] v;
    bit [31:0] info;
    longint unsigned start;
    longint after;
    tlp_t cc_write = enable_start(f);
    wait_taken(cc_write, "CC.EN write");
    cycles(offset);
    set_bme(f, 1'b0);
    after = longint'(cyc) - cc_write.accept_cycle;
    tb_info($sformatf("f%0d: fn_bme cleared %0d cycles after CC.EN = 1 was taken", f, after));
    start = cyc;
    forever begin
      host.reg_read32(f, 32'h1c, v);
      if (v[1] || cyc - start > 20000) break;
      cycles(20);
    end
    if (v[1]) begin
      wait_event(f, EV_FATAL, 4000, info);
      tb_check(info == 32'h20, $sformatf("f%0d EV_FATAL info 0x%0h, expected 0x20", f, info));
    end else begin
      tb_info($sformatf("f%0d: CSTS 0x%08h 20000 cycles after fn_bme fell", f, v));
      enabling_missed = {
        enabling_missed,
        $sformatf(" f%0d (fn_bme low %0d cycles after CC.EN = 1, CSTS 0x%0h)", f, after, v)
      };
    end
    reset_and_reuse(f, "bus master cleared while enabling");
    enabling_left--;
  endtask

  task bme_in_shutdown(int f);
    bit [31:0] v;
    setup_fn(f, 1);
    hold_commands(f, 4);
    host.reg_write32(f, 32'h14, CC_ON | SHN_NORMAL);
    wait_csts(f, 32'hf, 32'h5, 20000, "shutdown in progress", v);
    set_bme(f, 1'b0);
    env.be.latency_of.delete(f);
    fatal_reset(f, "bus master cleared while shutting down");
  endtask

  // rst_n while functions enable, reset by CC.EN and by FLR, shut down, sit shut down, sit in
  // the fatal state and run traffic
  task t_reset_walk_rst();
    int fe = 8;
    int fr = 9;
    int fq = 10;
    int fs = 11;
    int fd = 12;
    int ff = 13;
    int all[$];
    tlp_t reset_write;
    tlp_t cc_write;
    longint out_of_reset;
    bit [31:0] v;
    all.push_back(0);
    all.push_back(fe);
    all.push_back(fr);
    all.push_back(fq);
    all.push_back(fs);
    all.push_back(fd);
    all.push_back(ff);
    env.fw_setup();
    env.be.apb_write(16'h0004, 32'd3);
    setup_fn(0, 2);
    fork_stream(0, 1, 100000, 8, 2, 1, 64);
    fork_stream(0, 2, 100000, 4, 1, 16, 128);

    setup_fn(fd, 1);
    stream(fd, 1, 12, 4, 2, 1, 16);
    shut_down(fd, rng.chance(50));

    setup_fn(ff, 1);
    set_bme(ff, 1'b0);
    wait_csts(ff, 32'h2, 32'h2, 20000, "bus master cleared", v);

    setup_fn(fs, 1);
    hold_commands(fs, 4);
    host.reg_write32(fs, 32'h14, CC_ON | SHN_NORMAL);
    wait_csts(fs, 32'hf, 32'h5, 20000, "shutdown in progress", v);

    start_victim(fr);
    start_victim(fq);
    wait_reads_pending(fr, 8, 200000);
    wait_reads_pending(fq, 8, 200000);
    wait_xfer_open(fr, 200000);
    wait_xfer_open(fq, 200000);
    halted[fr]  = 1;
    halted[fq]  = 1;
    reset_write = env.pcie.mmio_write(fr, 32'h14, {32'h0, CC_OFF}, 1);
    env.pcie.flr_pulse(fq);
    cc_write = enable_start(fe);
    wait_taken(reset_write, "CC.EN cleared");
    wait_taken(cc_write, "CC.EN write");
    cycles(int'(rng.range(0, 16)));
    tb_info($sformatf(
            "asserting rst_n %0d cycles after CC.EN = 1 of f%0d was taken",
            longint'(cyc) - cc_write.accept_cycle,
            fe
            ));
    disable fork;
    env.be.latency_of.delete(fs);
    set_bme(ff, 1'b1);
    env.reset_dut(int'(rng.range(3, 20)));
    out_of_reset = longint'(cyc);
    streams_done = 0;

    // An enable inside the queue table clear completes only after it
    cc_write = enable_start(fe);
    forever begin
      host.reg_read32(fe, 32'h1c, v);
      if (v[0]) break;
      if (longint'(cyc) - out_of_reset > 40000)
        tb_fail($sformatf("f%0d not ready after rst_n", fe));
      cycles(8);
    end
    tb_info($sformatf(
            "f%0d: CSTS.RDY read %0d cycles after rst_n went high", fe, longint'(cyc) - out_of_reset
            ));
    tb_check(longint'(cyc) - out_of_reset >= 1088, $sformatf(
             "f%0d ready %0d cycles after rst_n, inside the 1,088-cycle queue table clear",
             fe,
             longint'(cyc) - out_of_reset
             ));
    host.fns[fe].ready = 1;

    // Every other function and the firmware registers are back at their reset values
    foreach (all[i]) if (all[i] != fe) check_cleared(all[i], "rst_n");
    env.be.apb_read(16'h002c, v);
    tb_check(v == 0, $sformatf("IRQ_EN 0x%08h after rst_n", v));
    env.be.apb_read(16'h0020, v);
    tb_check(v == 0, $sformatf("EVQ_STATUS 0x%08h after rst_n", v));
    env.be.apb_read(16'h0004, v);
    tb_check(v == 1, $sformatf("QSCALE 0x%08h after rst_n", v));

    // Every function works again
    env.fw_setup();
    host.create_cq(fe, 1, 64, 1, 0);
    host.create_sq(fe, 1, 64, 1);
    foreach (all[i]) begin
      if (all[i] != fe) setup_fn(all[i], 1);
      halted.delete(all[i]);
      fork_stream(all[i], 1, 16, 4, 2, 1, 16);
    end
    wait_streams(all.size(), 2000000);
    env.drain(200000, "reset_walk_rst");
  endtask

  function bit queue_page(int f, longint unsigned page);
    foreach (host.fns[f].sqs[q]) if (host.fns[f].sqs[q].base >> 12 == page) return 1;
    foreach (host.fns[f].cqs[q]) if (host.fns[f].cqs[q].base >> 12 == page) return 1;
    return 0;
  endfunction

  // Invalidations of an ATS function with nothing of it in flight, while another translated
  // function keeps moving data
  task t_ats_inval_idle();
    longint worst = 0;
    env.mmu.offset[0] = 64'h0000_0300_0000_0000;
    env.mmu.offset[1] = 64'h0000_0310_0000_0000;
    @(negedge vif.clk);
    vif.fn_ats_en[0] = 1'b1;
    vif.fn_ats_en[1] = 1'b1;
    setup_fn(0, 2);
    setup_fn(1, 1);
    env.pcie.log_requests = 1;
    fork_stream(1, 1, 100000, 8, 2, 8, 128);
    stream(0, 1, 24, 8, 2, 8, 64);
    stream(0, 2, 24, 8, 2, 8, 64);

    for (int i = 0; i < 8; i++) begin
      longint unsigned page;
      int range_log2 = 0;
      int id;
      int used = 0;
      longint start;
      longint took;
      string what;
      host_cmd burst[$];

      // The completion engine gives up an idle CQ page translation within 32 cycles
      cycles(int'(rng.range(100, 400)));
      foreach (env.be.tags[t])
      tb_check(!(env.be.tags[t].busy && env.be.tags[t].func == 0 && env.be.tags[t].xfer_out),
               $sformatf("f0 transfer of tag %0d still open before invalidation %0d", t, i));
      case (i % 4)
        0: begin
          page = 0;
          range_log2 = 52;
          what = "every page";
        end
        1: begin
          page = host.fns[0].sqs[1+i/4].base >> 12;
          what = "SQ page";
        end
        2: begin
          page = host.fns[0].cqs[1+i/4].base >> 12;
          what = "CQ page";
        end
        default: begin
          page = 0;
          for (int r = env.pcie.req_log.size() - 1; r >= 0 && page == 0; r--) begin
            longint unsigned p = env.mmu.to_iova(0, env.pcie.req_log[r].addr) >> 12;
            if (env.pcie.req_log[r].func == 0 && env.pcie.req_log[r].at && !queue_page(0, p))
              page = p;
          end
          tb_check(page != 0, "no translated data TLP of f0 in the last burst");
          what = "last data page";
        end
      endcase
      env.ats.invalidate(0, page, range_log2, id);
      start = longint'(cyc);
      // Nothing of f0 is in flight, so 2,000 cycles is a liveness limit and no figure of the
      // specification
      while (env.ats.inval_pending.exists(
          id
      )) begin
        cycles(1);
        if (longint'(cyc) - start > 2000)
          tb_fail($sformatf("idle invalidation of the f0 %s not completed in 2000 cycles", what));
      end
      took = longint'(cyc) - start;
      if (took > worst) worst = took;
      tb_info(
          $sformatf(
          "f0 idle invalidation %0d (%s, page 0x%0h) completed in %0d cycles", i, what, page, took
          ));

      // Commands after the completion reach the invalidated range through new translations
      env.pcie.req_log.delete();
      for (int c = 0; c < 8; c++) begin
        host_cmd cmd = host.io_cmd(0, 1 + i / 4, rng.chance(50), rng.range(0, 1 << 20), 8);
        host.submit(cmd);
        burst.push_back(cmd);
      end
      foreach (burst[c]) host.wait_done(burst[c], 200000);
      foreach (env.pcie.req_log[r]) begin
        longint unsigned p = env.mmu.to_iova(0, env.pcie.req_log[r].addr) >> 12;
        if (env.pcie.req_log[r].func == 0 && env.pcie.req_log[r].at &&
            (range_log2 >= 52 || p == page))
          used++;
      end
      if (i % 4 != 3)
        tb_check(used > 0, $sformatf(
                 "no translated TLP of f0 reached the %s after its invalidation", what));
    end
    tb_info($sformatf("f0 idle invalidations: worst %0d cycles", worst));
    halted[1] = 1;
    env.pcie.log_requests = 0;
    wait_streams(3, 2000000);
    env.drain(200000, "ats_inval_idle");
  endtask

  // Two 128 KiB writes and two 128 KiB reads on one SQ, returned once the back end has an XFER
  // open for each, with the direction of each open XFER by tag
  task long_transfers(int f, int sqid, ref host_cmd cmds[$], ref bit to_ctrl[int]);
    longint unsigned start;
    cmds.delete();
    to_ctrl.delete();
    for (int i = 0; i < 4; i++) begin
      host_cmd c = host.io_cmd(f, sqid, i >= 2, rng.range(0, 1 << 20), 256, 0);
      host.submit(c, i == 3);
      cmds.push_back(c);
    end
    start = cyc;
    while (to_ctrl.size() < 4) begin
      cycles(1);
      if (cyc - start > 40000) tb_fail($sformatf("f%0d: four XFERs never open at once", f));
      to_ctrl.delete();
      foreach (env.be.tags[t]) begin
        be_tag_t rec = env.be.tags[t];
        if (rec.busy && rec.func == f && rec.sqid == sqid && rec.xfer_out) to_ctrl[t] = rec.to_ctrl;
      end
    end
  endtask

  function longint abort_sent(int f, bit sq, longint since);
    foreach (env.be.aborts[i]) begin
      be_abort_t a = env.be.aborts[i];
      if (a.func == f && a.sq == sq && a.cmd_cycle >= since) return a.cmd_cycle;
    end
    return -1;
  endfunction

  // Each XFER open at cycle open_cycle was answered once after the ABORT, with Command Abort
  // Requested (only those from the host when reads_only is set)
  function void check_stopped(bit to_ctrl[int], longint open_cycle, longint abort_cycle,
                              bit reads_only, string what);
    foreach (to_ctrl[t]) begin
      string dir = to_ctrl[t] ? "host to controller" : "controller to host";
      int k = -1;
      if (cov.xfer_done_cycle.exists(t))
        foreach (cov.xfer_done_cycle[t][i])
        if (k < 0 && cov.xfer_done_cycle[t][i] > open_cycle) k = i;
      tb_check(k >= 0, $sformatf("%s: XFER of tag %0d (%s) never answered", what, t, dir));
      if (!to_ctrl[t] && reads_only) continue;
      tb_check(cov.xfer_done_cycle[t][k] > abort_cycle, $sformatf(
               "%s: XFER of tag %0d (%s) answered before the ABORT", what, t, dir));
      tb_check(cov.xfer_done_status[t][k] == ST_ABORT_REQUESTED, $sformatf(
               "%s: XFER of tag %0d (%s) answered with status 0x%04h, expected 0x%04h",
               what,
               t,
               dir,
               cov.xfer_done_status[t][k],
               ST_ABORT_REQUESTED
               ));
    end
  endfunction

  // Long transfers of f20 stopped by an SQ deletion and by an FLR while f21 moves its own long
  // transfers to the end. A host round trip of 4,000 cycles keeps a 128 KiB read from the host
  // open for several round trips, so every one of them that is open at the ABORT must stop.
  task t_abort_stop();
    int f = 20;
    int other = 21;
    host_cmd cmds[$];
    bit to_ctrl[int];
    longint opened;
    longint abort_cycle;
    longint done;
    int late = 0;
    int done_before;
    env.fw_setup();
    setup_fn(f, 2);
    setup_fn(other, 1);
    knobs.host_rt = 4000;
    knobs.host_rt_jitter = 100;
    knobs.lba_size = 512;
    knobs.be_xfer_chunk = 0;
    fork_stream(other, 1, 4, 2, 2, 256, 256);

    // SQ deletion: the Delete waits a host round trip for its fetch, by which time the reads
    // from the host are still open and the writes to the host may have ended
    long_transfers(f, 1, cmds, to_ctrl);
    opened = longint'(cyc);
    host.delete_sq(f, 1);
    abort_cycle = abort_sent(f, 1, opened);
    tb_check(abort_cycle >= 0, "no SQ-scope ABORT for the deletion");
    check_stopped(to_ctrl, opened, abort_cycle, 1, "SQ deletion");
    foreach (cmds[i]) begin
      host_cmd c = cmds[i];
      bit ok = c.done && (c.status == ST_ABORT_SQ_DELETION || (c.to_host && c.status == ST_SUCCESS));
      tb_check(ok, $sformatf(
               "deleted SQ 1 cid %0d (%s): done %0b status 0x%04h",
               c.cid,
               c.to_host ? "read" : "write",
               c.done,
               c.status
               ));
    end

    // FLR right after the four XFERs open: none of them can have ended
    long_transfers(f, 2, cmds, to_ctrl);
    opened = longint'(cyc);
    env.pcie.log_requests = 1;
    env.pcie.req_log.delete();
    done_before = done_count(f);
    halted[f]   = 1;
    env.pcie.flr_pulse(f);
    while (done_count(
        f
    ) == done_before) begin
      cycles(1);
      if (longint'(cyc) - opened > 400000) tb_fail($sformatf("f%0d FLR not done", f));
    end
    done = env.pcie.flr_done_at[f];
    abort_cycle = abort_sent(f, 0, opened);
    tb_check(abort_cycle >= 0, "no function ABORT for the FLR");
    check_stopped(to_ctrl, opened, abort_cycle, 0, "FLR");

    // Nothing of f20 starts on TX once its transfers have stopped. The 1,000 cycles of slack
    // are the test's own and no figure of the specification.
    foreach (env.pcie.req_log[i])
      if (env.pcie.req_log[i].func == f && env.pcie.req_log[i].sop_cycle > abort_cycle + 1000 &&
        env.pcie.req_log[i].sop_cycle < done)
        late++;
    tb_info($sformatf(
            "f%0d: ABORT at %0d, fn_flr_done at %0d, %0d requests in between",
            f,
            abort_cycle,
            done,
            late
            ));
    tb_check(late == 0, $sformatf(
             "f%0d started %0d requests more than 1000 cycles after its ABORT", f, late));
    env.pcie.log_requests = 0;

    knobs.host_rt = 400;
    knobs.host_rt_jitter = 40;
    host.forget_fn(f);
    halted.delete(f);
    setup_fn(f, 1);
    fork_stream(f, 1, 8, 4, 2, 1, 16);
    wait_streams(2, 2000000);
    env.drain(200000, "abort_stop");
  endtask
endclass
