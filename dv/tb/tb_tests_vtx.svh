// PRP list reads of transfers that fail or stop during a long TX stall

class tb_tests_vtx extends tb_tests_err;
  // Command shape: PRP1 on a page start and a list whose first page ends with lead qwords (the
  // entries of data pages 1 to lead - 1 and the pointer), so the second list page holds the entry
  // of data page lead + j in qword j. At an MRRS of 128 bytes its blocks are qwords 0 to 15 and 16
  // to 31, and the read of the second block is due once qword 8 is reached.
  localparam int LEAD_QWORDS = 6;
  localparam int CMD_PAGES = 28;
  localparam int HOLD_MIN = 1000;
  localparam int HOLD_MAX = 3000;
  localparam int CMD_LIMIT = 60000;
  // A held data completion is let go this long after the first read of its page at the latest
  localparam int RELEASE_LIMIT = 2500;
  // Another function keeps two 4 KiB commands in flight, so its TLPs share the transmit path
  localparam int BACKGROUND = 2;
  localparam int BACKGROUND_COMMANDS = 1000000;

  // Fault kinds of prp_read_after_fail
  localparam int FAIL_C2H_OFFSET = 0;
  localparam int FAIL_C2H_AXI = 1;
  localparam int FAIL_H2C_OFFSET = 2;
  localparam int FAIL_H2C_READ = 3;
  localparam int FAIL_H2C_AXI = 4;
  localparam int FAIL_KINDS = 5;

  // Stops of prp_read_after_stop
  localparam int STOP_SQ = 0;
  localparam int STOP_FLR = 1;
  localparam int STOP_BME = 2;
  localparam int STOP_KINDS = 3;

  // One run: its command, the hold and what was seen
  host_cmd cmd;
  longint unsigned second_page;
  longint hold_from;
  longint hold_until;
  longint run_start;
  int trials;
  int held;
  int waited;
  int done_in_hold;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "prp_read_after_fail": t_prp_read_after_fail();
      "prp_read_after_stop": t_prp_read_after_stop();
      default: found = 0;
    endcase
  endtask

  // Command with the chained list, and the address of its second list page
  function host_cmd chained_cmd(int f, bit to_host, int lead);
    int blocks = CMD_PAGES * 4096 / knobs.lba_size;
    host_cmd c = host.io_cmd(f, 1, to_host, rng.range(0, 1 << 20), blocks, 0, 4096 - 8 * lead);
    longint unsigned link = c.sqe[8*32+:64] + 8 * (lead - 1);
    second_page = {host.rd32(f, link + 4), host.rd32(f, link)};
    return c;
  endfunction

  // List entry of data page 1 or later
  function longint unsigned entry_addr(host_cmd c, int lead, int page);
    if (page < lead) return c.sqe[8*32+:64] + 8 * (page - 1);
    return second_page + 8 * (page - lead);
  endfunction

  function longint unsigned page_iova(host_cmd c, int page);
    return host.data_iova(c, page * 4096);
  endfunction

  function void arm_list_hold(int f, longint unsigned lo, int hold);
    env.pcie.tx_list_hold_lo = lo;
    env.pcie.tx_list_hold_hi = second_page + 4096;
    env.pcie.tx_list_hold_len = hold;
    env.pcie.tx_list_hold_cycle = -1;
    env.pcie.tx_list_hold_func = f;
  endfunction

  function void arm_trigger(int f, longint unsigned iova, int delay, int hold);
    env.pcie.tx_trigger_func = f;
    env.pcie.tx_trigger_iova = iova;
    env.pcie.tx_trigger_len = hold;
    env.pcie.tx_trigger_delay = delay;
    env.pcie.tx_trigger_cycle = -1;
    env.pcie.tx_trigger_armed = 1;
  endfunction

  function bit hold_started();
    return env.pcie.tx_list_hold_cycle >= run_start || env.pcie.tx_trigger_cycle >= run_start;
  endfunction

  function void disarm();
    env.pcie.tx_list_hold_func = -1;
    env.pcie.tx_trigger_armed = 0;
    env.pcie.tx_trigger_delay = 0;
  endfunction

  function bit own_list_read(tx_req_t r, host_cmd c);
    longint unsigned k;
    if (r.func != c.func || !is_list_read(r)) return 0;
    k = dma_guard::key(r.func, req_iova(r) >> 12);
    return host.list_cmd.exists(k) && host.list_cmd[k] == c;
  endfunction

  // No list read of the command left TX after its XFER_DONE was taken on be_cmd. The request log
  // holds only this run, and the run ends after the hold.
  function void check_run(string what, longint stop_cycle = -1);
    string reads = "";
    bit waited_here = 0;
    int late = -1;
    hold_from  = -1;
    hold_until = -1;
    if (hold_started()) begin
      held++;
      hold_from  = longint'(env.pcie.tx_hold_from);
      hold_until = longint'(env.pcie.tx_hold_until);
      if (cmd.xfer_done_cycle >= hold_from && cmd.xfer_done_cycle < hold_until) done_in_hold++;
    end
    foreach (env.pcie.req_log[i]) begin
      tx_req_t r = env.pcie.req_log[i];
      longint unsigned iova;
      if (!own_list_read(r, cmd)) continue;
      iova = req_iova(r);
      reads = {
        reads,
        $sformatf(
            " %s page qword %0d at %0d/%0d",
            (iova >> 12 == second_page >> 12) ? string'("second") : string'("first"),
            (iova & 12'hfff) / 8,
            r.offer_cycle,
            r.sop_cycle
        )
      };
      if (hold_from >= 0 && r.offer_cycle < hold_until && r.sop_cycle >= hold_until)
        waited_here = 1;
      if (late < 0 && (cmd.xfer_done_cycle < 0 || r.sop_cycle > cmd.xfer_done_cycle)) late = i;
    end
    if (waited_here) waited++;
    trials++;
    tb_info($sformatf(
            "%s: TX held from %0d to %0d, stop at %0d, XFER_DONE 0x%04h at %0d, list reads offered/taken:%s",
            what, hold_from, hold_until, stop_cycle, cmd.xfer_done_status, cmd.xfer_done_cycle,
            reads));
    if (late >= 0) begin
      tx_req_t r = env.pcie.req_log[late];
      tb_fail($sformatf(
              "%s: f%0d list MRd at 0x%0h (tag %0d) offered at cycle %0d and taken at %0d, after the XFER_DONE (status 0x%04h) of sq%0d cid %0d taken on be_cmd at cycle %0d, TX held from %0d to %0d",
              what, r.func, req_iova(r), r.tag, r.offer_cycle, r.sop_cycle, cmd.xfer_done_status,
              cmd.sqid, cmd.cid, cmd.xfer_done_cycle, hold_from, hold_until));
    end
  endfunction

  function void begin_run();
    env.pcie.req_log.delete();
    run_start = longint'(cyc);
  endfunction

  // Let a hold run out, so a list read that waited in the block has left before the check
  task finish_hold();
    while (hold_started() && cyc < env.pcie.tx_hold_until + 300) cycles(1);
    cycles(300);
    disarm();
  endtask

  function void summary(string test, string what);
    tb_info($sformatf(
            "%s: %s: %0d runs, %0d with a TX hold, %0d with a list read of the command waiting on the port through the hold, %0d with the XFER_DONE inside the hold",
            test, what, trials, held, waited, done_in_hold));
    trials = 0;
    held = 0;
    waited = 0;
    done_in_hold = 0;
  endfunction

  // One failing command whose data page number page is bad: its list entry is off its page, or its
  // data fails on the host read or on AXI. With trigger_page < 0 the hold starts when a list read
  // past the entry of that page is offered (any list read for page 0), else delay cycles after the
  // request carrying the first byte of data page trigger_page is taken. A data read fault is
  // held back until release_after cycles into the hold when release_after is not negative.
  task fail_run(int f, int kind, int lead, int page, int trigger_page, int delay, int hold,
                int release_after);
    bit to_host = (kind == FAIL_C2H_OFFSET || kind == FAIL_C2H_AXI);
    bit [STATUS_W-1:0] status = (kind == FAIL_C2H_OFFSET || kind == FAIL_H2C_OFFSET) ?
        ST_INVALID_PRP_OFFSET : ST_DATA_XFER_ERROR;
    string kinds[FAIL_KINDS] = '{
        "read with a list entry at offset 200h",
        "read with an AXI read error",
        "write with a list entry at offset 200h",
        "write with a data read completed with UR",
        "write with an AXI write error"
    };
    longint unsigned data_key;
    longint unsigned entry;
    longint first_read = -1;
    string what;
    cmd = chained_cmd(f, to_host, lead);
    data_key = dma_guard::key(f, cmd.pages[page] >> 12);
    entry = (page > 0) ? entry_addr(cmd, lead, page) : cmd.sqe[8*32+:64] - 8;
    what = $sformatf(
        "prp_read_after_fail: f%0d %s on data page %0d, %0d qwords on the first list page, %s, hold %0d",
        f, kinds[kind], page, lead,
        (trigger_page < 0) ? string'("hold at a list read past its entry") :
        $sformatf("hold %0d cycles after data page %0d", delay, trigger_page), hold);
    tb_info(what);

    // Fault
    case (kind)
      FAIL_C2H_OFFSET, FAIL_H2C_OFFSET: host.wr32(f, entry, host.rd32(f, entry) + 32'h200);
      FAIL_C2H_AXI, FAIL_H2C_AXI: begin
        cmd.axi_fault = to_host ? 1 : 3;
        cmd.axi_fault_from = page * 4096;
      end
      default: begin
        env.pcie.fault_page[data_key] = CPL_FAULT_UR;
        if (release_after >= 0) env.pcie.cpl_hold_page[data_key] = 1;
      end
    endcase
    expect_fault(cmd, status);

    begin_run();
    if (trigger_page < 0) arm_list_hold(f, entry + 8, hold);
    else arm_trigger(f, page_iova(cmd, trigger_page), delay, hold);
    host.submit(cmd);
    while (!cmd.done) begin
      if (env.pcie.cpl_hold_page.exists(data_key)) begin
        if (first_read < 0 && !env.pcie.fault_page.exists(data_key)) first_read = longint'(cyc);
        if ((env.pcie.tx_list_hold_cycle >= run_start &&
             longint'(cyc) >= env.pcie.tx_list_hold_cycle + release_after) ||
            (first_read >= 0 && longint'(cyc) > first_read + RELEASE_LIMIT))
          env.pcie.cpl_hold_page.delete(data_key);
      end
      cycles(1);
      if (longint'(cyc) - run_start > CMD_LIMIT)
        tb_fail($sformatf("%s: no CQE within %0d cycles", what, CMD_LIMIT));
    end
    env.pcie.cpl_hold_page.delete(data_key);
    env.pcie.fault_page.delete(data_key);
    finish_hold();
    tb_check(cmd.status == status, $sformatf("%s: status 0x%04h, expected 0x%04h", what,
                                             cmd.status, status));
    check_run(what);
  endtask

  // Commands with a chained PRP list at an MPS and MRRS of 128 bytes, each with one bad data
  // page: its list entry is off its page, or its data fails on the host read or on AXI. TX is
  // held for 1,000 to 3,000 cycles from the moment a list read past the bad entry is offered, or
  // from a swept offset after the data of an earlier page. The bad page is the first one, while
  // the first list read waits, or one whose entry lies near the point where the read of the next
  // list block is due, with a first list page of 2 to 6 qwords. AXI faults on the second data
  // page are also run with the buffer latency swept from 8 to 300 cycles. Without +full_sweep
  // only the short first pages and the AXI latency sweep run, which is where the design before
  // the walk waited for its read to leave was caught.
  task t_prp_read_after_fail();
    bit full = $test$plusargs("full_sweep");
    int f = 5;
    int offsets[4] = '{0, 64, 128, 192};
    int bads[3] = '{8, 9, 10};
    int read_bads[3] = '{6, 7, 8};
    int latencies[4] = '{8, 40, 120, 300};
    int axi_latency = knobs.axi_latency;
    string names[FAIL_KINDS] = '{
        "read, entry off its page",
        "read, AXI read error",
        "write, entry off its page",
        "write, data read UR",
        "write, AXI write error"
    };
    env.fw_setup();
    knobs.lba_size = 512;
    knobs.be_xfer_chunk = 0;
    host.fill_reads = 0;
    env.pcie.log_requests = 1;
    @(negedge vif.clk);
    vif.fn_mps[f] = 3'd0;
    vif.fn_mrrs[f] = 3'd0;
    setup_fn(f, 1);
    setup_fn(BACKGROUND, 1);
    rm.allow_errors(f, 1);
    fork_stream(BACKGROUND, 1, BACKGROUND_COMMANDS, 2, 2, 8, 8);

    for (int kind = 0; kind < FAIL_KINDS; kind++) begin
      int n = 0;
      bit data_fault = (kind == FAIL_C2H_AXI || kind == FAIL_H2C_READ || kind == FAIL_H2C_AXI);

      // The first data page fails while the first list read waits on the port
      if (full && data_fault)
        for (int i = 0; i < 3; i++)
          fail_run(f, kind, LEAD_QWORDS, 0, -1, 0, int'(rng.range(HOLD_MIN, HOLD_MAX)),
                   (kind == FAIL_H2C_READ) ? 2 + 30 * i : -1);

      // Short first list pages, so the read of the second page is due early in the walk
      for (int lead = 2; lead <= 4; lead++)
        for (int page = 1; page < lead; page++)
          fail_run(f, kind, lead, page, -1, 0, int'(rng.range(HOLD_MIN, HOLD_MAX)),
                   (kind == FAIL_H2C_READ) ? 10 : -1);

      // Hold from the list read past the bad entry
      if (full)
        for (int bad = 5; bad <= 10; bad++)
          fail_run(f, kind, LEAD_QWORDS, LEAD_QWORDS + bad, -1, 0,
                   int'(rng.range(HOLD_MIN, HOLD_MAX)),
                   (kind == FAIL_H2C_READ) ? 2 + 20 * (bad - 5) : -1);

      // Hold from a swept offset after the data of one of the three pages before the bad one
      if (full)
        for (int back = 1; back <= 3; back++)
          foreach (offsets[j]) begin
            int bad = (kind == FAIL_H2C_READ) ? read_bads[n%3] : bads[n%3];
            fail_run(f, kind, LEAD_QWORDS, LEAD_QWORDS + bad, LEAD_QWORDS + bad - back,
                     offsets[j], int'(rng.range(HOLD_MIN, HOLD_MAX)), -1);
            n++;
          end
      summary("prp_read_after_fail", names[kind]);
    end

    // AXI faults from data page 1 with the buffer latency swept, so that the error lands at
    // different points of the hold on the read of the second list page
    foreach (latencies[i]) begin
      knobs.axi_latency = latencies[i];
      for (int lead = 2; lead <= LEAD_QWORDS; lead++) begin
        fail_run(f, FAIL_C2H_AXI, lead, 1, -1, 0, int'(rng.range(HOLD_MIN, HOLD_MAX)), -1);
        fail_run(f, FAIL_H2C_AXI, lead, 1, -1, 0, int'(rng.range(HOLD_MIN, HOLD_MAX)), -1);
      end
    end
    knobs.axi_latency = axi_latency;
    summary("prp_read_after_fail", "AXI faults from data page 1, AXI latency of 8 to 300 cycles");

    halted[BACKGROUND] = 1;
    wait_streams(1, 400000);
    clean_cmd(f, 1, "prp_read_after_fail: after the faults");
    env.pcie.log_requests = 0;
    env.drain(100000, "prp_read_after_fail");
  endtask

  // Admin SQ fetch of f outstanding on the host, with its completion held
  function bit admin_fetch_held(int f);
    longint unsigned k = dma_guard::key(f, host.fns[f].sqs[0].base >> 12);
    foreach (env.pcie.pending[i])
      if (env.pcie.pending[i].func == f && dma_guard::key(f, env.pcie.pending[i].iova >> 12) == k)
        return 1;
    return 0;
  endfunction

  // One command stopped during a hold. With trigger_page < 0 the hold starts when a list read at
  // or past qword first_qword of the second list page is offered, else delay cycles after the
  // request carrying the first byte of data page trigger_page. The stop comes stop_after cycles
  // into the hold. An SQ deletion is fetched before the hold, and the stop is the arrival of its
  // SQE.
  task stop_run(int f, int kind, bit to_host, int lead, int first_qword, int trigger_page,
                int delay, int stop_after, int hold);
    string kinds[STOP_KINDS] = '{"SQ deletion", "FLR", "bus master enable cleared"};
    longint unsigned admin_key = dma_guard::key(f, host.fns[f].sqs[0].base >> 12);
    bit deleted = 0;
    longint stop_cycle = -1;
    string what;
    cmd = chained_cmd(f, to_host, lead);
    what = $sformatf("prp_read_after_stop: f%0d %s stopped by %s %0d cycles into the hold, %0d qwords on the first list page, %s, hold %0d",
                     f, to_host ? "read" : "write", kinds[kind], stop_after, lead,
                     (trigger_page < 0) ?
                     $sformatf("hold at a list read from qword %0d", first_qword) :
                     $sformatf("hold %0d cycles after data page %0d", delay, trigger_page), hold);
    tb_info(what);

    begin_run();
    host.submit(cmd);
    while (cmd.xfer_cycle < 0) begin
      cycles(1);
      if (longint'(cyc) - run_start > CMD_LIMIT) tb_fail($sformatf("%s: XFER never taken", what));
    end
    if (kind == STOP_SQ) begin
      env.pcie.cpl_hold_page[admin_key] = 1;
      fork
        begin
          host.delete_sq(f, 1);
          deleted = 1;
        end
      join_none
      while (!admin_fetch_held(f)) begin
        cycles(1);
        if (longint'(cyc) - run_start > CMD_LIMIT)
          tb_fail($sformatf("%s: Delete I/O SQ never fetched", what));
      end
    end
    if (trigger_page < 0) arm_list_hold(f, second_page + 8 * first_qword, hold);
    else arm_trigger(f, page_iova(cmd, trigger_page), delay, hold);

    // Stop inside the hold, or after the command when no hold came
    while (stop_cycle < 0) begin
      if (cmd.done || (hold_started() && cyc >= env.pcie.tx_hold_from + longint'(stop_after))) begin
        stop_cycle = longint'(cyc);
        case (kind)
          STOP_SQ: env.pcie.cpl_hold_page.delete(admin_key);
          STOP_FLR: env.pcie.flr_pulse(f);
          default: begin
            @(negedge vif.clk);
            vif.fn_bme[f] = 1'b0;
          end
        endcase
      end else begin
        cycles(1);
      end
      if (longint'(cyc) - run_start > CMD_LIMIT)
        tb_fail($sformatf("%s: command neither held nor done", what));
    end
    finish_hold();
    while (cmd.xfer_done_cycle < cmd.xfer_cycle && !cmd.done) begin
      cycles(1);
      if (longint'(cyc) - run_start > CMD_LIMIT)
        tb_fail($sformatf("%s: XFER never answered", what));
    end
    cycles(300);
    check_run(what, stop_cycle);

    // Back to one enabled SQ
    case (kind)
      STOP_SQ: begin
        while (!deleted) begin
          cycles(1);
          if (longint'(cyc) - run_start > CMD_LIMIT)
            tb_fail($sformatf("%s: Delete I/O SQ not completed", what));
        end
        tb_check(cmd.done && (cmd.status == ST_ABORT_SQ_DELETION || cmd.status == ST_SUCCESS),
                 $sformatf("%s: command done %0b status 0x%04h", what, cmd.done, cmd.status));
        host.create_sq(f, 1, 64, 1);
      end
      STOP_FLR: begin
        while (env.pcie.last_flr_done_cycle(f) < stop_cycle) begin
          cycles(1);
          if (longint'(cyc) - stop_cycle > 100000)
            tb_fail($sformatf("%s: FLR not done in 100000 cycles", what));
        end
        host.forget_fn(f);
        setup_fn(f, 1);
      end
      default: begin
        wait_csts(f, 32'h2, 32'h2, 20000, what);
        expect_event(f, EV_FATAL, 32'h20, 5000);
        cc_reset(f);
        @(negedge vif.clk);
        vif.fn_bme[f] = 1'b1;
        setup_fn(f, 1);
      end
    endcase
  endtask

  // Commands with a chained PRP list are stopped while TX is held for 1,000 to 3,000 cycles: by
  // deleting their SQ, by an FLR of their function and by clearing its bus master enable. The
  // hold starts when a list read of the second list page is offered, or at an offset after the
  // data of a page near the point where the read of the second block is due. Short first list
  // pages of 2 to 4 qwords put the read of the second page early in the transfer. Without
  // +full_sweep the SQ deletions and FLRs run on the short first pages only.
  task t_prp_read_after_stop();
    bit full = $test$plusargs("full_sweep");
    int f = 9;
    int firsts[2] = '{0, 1};
    int stops[2] = '{3, 50};
    string names[STOP_KINDS] = '{"SQ deletion", "FLR", "bus master enable cleared"};
    env.fw_setup();
    env.pcie.bme_check = 1;
    knobs.lba_size = 512;
    knobs.be_xfer_chunk = 0;
    host.fill_reads = 0;
    env.pcie.log_requests = 1;
    @(negedge vif.clk);
    vif.fn_mps[f] = 3'd0;
    vif.fn_mrrs[f] = 3'd0;
    setup_fn(f, 1);
    setup_fn(BACKGROUND, 1);
    rm.allow_errors(f, 1);
    fork_stream(BACKGROUND, 1, BACKGROUND_COMMANDS, 2, 2, 8, 8);

    for (int kind = 0; kind < STOP_KINDS; kind++) begin
      for (int to_host = 0; to_host < 2; to_host++) begin
        if (full || kind == STOP_BME) begin
          foreach (firsts[i])
            foreach (stops[j])
              stop_run(f, kind, to_host, LEAD_QWORDS, firsts[i], -1, 0, stops[j],
                       int'(rng.range(HOLD_MIN, HOLD_MAX)));
          stop_run(f, kind, to_host, LEAD_QWORDS, 0, LEAD_QWORDS + 7, 0, 20,
                   int'(rng.range(HOLD_MIN, HOLD_MAX)));
          stop_run(f, kind, to_host, LEAD_QWORDS, 0, LEAD_QWORDS + 8, 80, 20,
                   int'(rng.range(HOLD_MIN, HOLD_MAX)));
        end

        // Short first list pages, so the read of the second page is due early in the transfer
        for (int lead = 2; lead <= 4; lead++)
          foreach (stops[j])
            stop_run(f, kind, to_host, lead, 0, -1, 0, stops[j] / 2,
                     int'(rng.range(HOLD_MIN, HOLD_MAX)));
      end
      summary("prp_read_after_stop", names[kind]);
    end

    halted[BACKGROUND] = 1;
    wait_streams(1, 400000);
    clean_cmd(f, 1, "prp_read_after_stop: after the stops");
    env.pcie.log_requests = 0;
    env.drain(100000, "prp_read_after_stop");
  endtask
endclass
