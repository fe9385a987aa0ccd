// PRP list reads under faults, stops and TX holds

class tb_tests_vprp extends tb_tests_err;
  // quar_list_tag
  localparam int QUAR_READ_TIMEOUT = 3000;
  localparam int QUAR_COMMANDS = 20;
  localparam int QUAR_CMD_BOUND = 10000;
  // prp_bad_first_beat: an 80 KiB command has 19 list entries, so its first list read at an
  // MRRS of 128 bytes is 128 bytes long
  localparam int BEAT_BLOCKS = 160;
  localparam int BEAT_LIST_READ = 128;
  localparam int BEAT_WARMUP = 8;
  // reset_xlat_status
  localparam int XLAT_BLOCKS = 72;
  // prp_read_after_done: a hold of a read from the host outlasts its round trip
  localparam int C2H_HOLD = 8;
  localparam int H2C_HOLD = 700;
  int runs;

  function new(tb_env env);
    super.new(env);
  endfunction

  virtual task run_named(string name, output bit found);
    found = 1;
    case (name)
      "quar_list_tag": t_quar_list_tag();
      "prp_bad_first_beat": t_prp_bad_first_beat();
      "reset_xlat_status": t_reset_xlat_status();
      "prp_read_after_done": t_prp_read_after_done();
      "prp_read_after_done_mix": t_prp_read_after_done_mix();
      default: found = 0;
    endcase
  endtask

  function int list_reads_of(int f, longint since);
    int n = 0;
    foreach (env.pcie.req_log[i])
    if (env.pcie.req_log[i].func == f && is_list_read(env.pcie.req_log[i]) &&
        env.pcie.req_log[i].sop_cycle >= since)
      n++;
    return n;
  endfunction

  // A PRP list read of f0 that is never answered holds its own tag in quarantine and nothing
  // else, so another function's list-based commands run at their usual pace
  task t_quar_list_tag();
    int other = TB_NUM_FUNC - 1;
    host_cmd lost;
    host_read_t dropped;
    longint unsigned list;
    longint worst = 0;
    env.fw_setup();
    env.be.apb_write(16'h0010, QUAR_READ_TIMEOUT);
    knobs.lba_size = 512;
    knobs.be_xfer_chunk = 0;
    env.pcie.log_requests = 1;
    @(negedge vif.clk);
    vif.fn_mps[0] = 3'd1;
    vif.fn_mrrs[0] = 3'd1;
    vif.fn_mps[other] = 3'd1;
    vif.fn_mrrs[other] = 3'd1;
    setup_fn(0, 1);
    setup_fn(other, 1);
    rm.allow_errors(0, 1);

    // f0's list read times out
    lost = host.io_cmd(0, 1, 0, rng.range(0, 1 << 20), 64, 0, 0);
    list = lost.sqe[8*32+:64];
    expect_fault(lost, ST_DATA_XFER_ERROR);
    env.pcie.fault_page[dma_guard::key(0, list >> 12)] = CPL_FAULT_DROP;
    host.submit(lost);
    expect_status(lost, ST_DATA_XFER_ERROR, "quar_list_tag: 32 KiB write whose list read is never answered");
    tb_check(env.pcie.fault_log.size() == 1 && env.pcie.fault_log[0].tag >= PRP_TAG_BASE &&
             env.pcie.fault_log[0].tag < DATA_TAG_BASE, $sformatf(
             "quar_list_tag: f0's list at 0x%0h was not read with a list tag", list));
    dropped = env.pcie.fault_log[0];
    tb_info($sformatf("quar_list_tag: f0 list read tag %0d sent at %0d, command failed at %0d",
                      dropped.tag, dropped.mrd_cycle, lost.done_cycle));

    // The other function, one command at a time
    for (int i = 0; i < QUAR_COMMANDS; i++) begin
      bit to_host = (i % 2 == 1);
      int list_off = (i % 4 >= 2) ? int'(rng.range(0, 500)) * 8 : 0;
      host_cmd c = host.io_cmd(other, 1, to_host, rng.range(0, 1 << 20), 48, 0, list_off);
      longint start = longint'(cyc);
      host.submit(c);
      while (!c.done) begin
        cycles(1);
        if (longint'(cyc) - start > QUAR_CMD_BOUND)
          tb_fail($sformatf(
                  "quar_list_tag: f%0d 24 KiB %s %0d of %0d (list at 0x%0h) not completed %0d cycles after submission, bound %0d, with %0d list reads of it sent and f0's list read (tag %0d) unanswered since cycle %0d",
                  other, to_host ? "read" : "write", i + 1, QUAR_COMMANDS, c.sqe[8*32+:64],
                  longint'(cyc) - start, QUAR_CMD_BOUND, list_reads_of(other, start), dropped.tag,
                  dropped.mrd_cycle));
      end
      tb_check(c.status == ST_SUCCESS, $sformatf("quar_list_tag: f%0d command %0d status 0x%04h",
                                                 other, i + 1, c.status));
      if (longint'(cyc) - start > worst) worst = longint'(cyc) - start;
    end
    tb_info($sformatf("quar_list_tag: f%0d's %0d commands done, slowest %0d cycles (bound %0d)",
                      other, QUAR_COMMANDS, worst, QUAR_CMD_BOUND));
    env.pcie.log_requests = 0;
    env.drain(100000, "quar_list_tag");
  endtask

  // Function b walks lists on the transfer contexts, then function a's list read is answered by
  // one CplD of a header and two payload beats in consecutive cycles, with a bad first beat. The
  // read must end with an error: a's command fails and no DMA leaves a's own PRPs (the DMA guard),
  // and the translation cache's epoch checker stays quiet.
  task t_prp_bad_first_beat();
    int a = 1;
    int b = 2;
    int faults[3] = '{CPL_FAULT_COUNT, CPL_FAULT_COUNT_LOW, CPL_FAULT_RID};
    string fault_names[3] = '{
        "byte count 132 for 128 bytes of payload",
        "byte count 124 for 128 bytes of payload",
        "the requester ID of another function"
    };
    env.fw_setup();
    knobs.lba_size = 512;
    knobs.be_xfer_chunk = 0;
    knobs.cpl_max_bytes = 128;
    // Without the link model the two payload beats follow the header back to back
    knobs.link_limit = 0;
    knobs.rx_gap_pct = 0;
    @(negedge vif.clk);
    vif.fn_mps[a] = 3'd1;
    vif.fn_mrrs[a] = 3'd0;
    vif.fn_mps[b] = 3'd1;
    setup_fn(a, 1);
    setup_fn(b, 1);
    rm.allow_errors(a, 1);

    for (int i = 0; i < 6; i++) begin
      int fault = faults[i%3];
      bit to_host = (i >= 3);
      string what;
      host_cmd warm[$];
      host_cmd c;
      longint unsigned list;
      host_read_t r;
      int logged = env.pcie.fault_log.size();

      // b's lists of 12 to 80 KiB, half of them at an offset
      @(negedge vif.clk);
      vif.fn_mrrs[b] = 3'(rng.range(0, 3));
      for (int j = 0; j < BEAT_WARMUP; j++) begin
        int list_off = rng.chance(50) ? int'(rng.range(1, 500)) * 8 : 0;
        host_cmd w = host.io_cmd(b, 1, rng.chance(50), rng.range(0, 1 << 20),
                                 int'(rng.range(24, 160)), 0, list_off);
        host.submit(w);
        warm.push_back(w);
      end
      foreach (warm[j]) expect_status(warm[j], ST_SUCCESS, "prp_bad_first_beat: warm-up of b");

      // a's list read with the bad first beat
      c = host.io_cmd(a, 1, to_host, rng.range(0, 1 << 20), BEAT_BLOCKS, 0, 0);
      list = c.sqe[8*32+:64];
      what = $sformatf("prp_bad_first_beat: f%0d 80 KiB %s whose first list read (0x%0h) gets one CplD with %s",
                       a, to_host ? "read" : "write", list, fault_names[i%3]);
      tb_info(what);
      expect_fault(c, ST_DATA_XFER_ERROR);
      env.pcie.fault_page[dma_guard::key(a, list >> 12)] = fault;
      host.submit(c);
      expect_status(c, ST_DATA_XFER_ERROR, what);
      tb_check(env.pcie.fault_log.size() == logged + 1, $sformatf("%s: the fault was not used", what));
      r = env.pcie.fault_log[$];
      tb_check(r.bytes == BEAT_LIST_READ && r.iova == list && r.tag >= PRP_TAG_BASE &&
               r.tag < DATA_TAG_BASE, $sformatf(
               "%s: the faulty read is %0d bytes at 0x%0h with tag %0d, expected a %0d-byte list read",
               what, r.bytes, r.iova, r.tag, BEAT_LIST_READ));

      // Stray DMA would show up here
      cycles(3000);
      clean_cmd(a, 1, $sformatf("%s: next command of f%0d", what, a));
    end
    env.drain(100000, "prp_bad_first_beat");
  endtask

  // A host-to-controller transfer is stopped by CC.EN cleared a few cycles after its XFER is
  // taken, while its first data translation is outstanding, and must be answered with Command
  // Abort Requested
  task t_reset_xlat_status();
    int f = 1;
    int delays[8] = '{0, 1, 2, 3, 4, 6, 9, 14};
    env.fw_setup();
    knobs.lba_size = 512;
    knobs.be_xfer_chunk = 0;
    knobs.ats_latency = 30;
    env.mmu.offset[f] = 64'h0000_0300_0000_0000;
    @(negedge vif.clk);
    vif.fn_ats_en[f] = 1'b1;
    foreach (delays[i]) begin
      host_cmd c;
      tlp_t stop;
      longint start;
      longint xlat_req;
      setup_fn(f, 1);
      clean_cmd(f, 1, "reset_xlat_status: warm-up");

      // 36 KiB write with a list, one XFER
      c = host.io_cmd(f, 1, 0, rng.range(0, 1 << 20), XLAT_BLOCKS, 0, 0);
      host.submit(c);
      start = longint'(cyc);
      while (c.xfer_cycle < 0) begin
        cycles(1);
        if (longint'(cyc) - start > 20000) tb_fail("reset_xlat_status: XFER never taken");
      end
      cycles(delays[i]);

      // CC.EN cleared ahead of any completion on RX
      @(negedge vif.clk);
      stop = env.pcie.mmio_write(f, 32'h14, {32'h0, 32'h0046_0000}, 1);
      void'(env.pcie.rx_q.pop_back());
      env.pcie.rx_first.push_back(stop);
      start = longint'(cyc);
      while (c.xfer_done_cycle < 0) begin
        cycles(1);
        if (longint'(cyc) - start > 40000) tb_fail("reset_xlat_status: XFER never answered");
      end
      xlat_req = env.ats.last_req_cycle.exists(f) ? env.ats.last_req_cycle[f] : -1;
      tb_info($sformatf(
              "reset_xlat_status: XFER taken at %0d, CC.EN write at %0d, last translation request at %0d, XFER_DONE 0x%04h at %0d",
              c.xfer_cycle, stop.accept_cycle, xlat_req, c.xfer_done_status, c.xfer_done_cycle));
      tb_check(stop.accept_cycle >= 0 && c.xfer_done_cycle > stop.accept_cycle, $sformatf(
               "reset_xlat_status: XFER answered at %0d, before the CC.EN write at %0d",
               c.xfer_done_cycle, stop.accept_cycle));
      tb_check(c.xfer_done_status == ST_ABORT_REQUESTED, $sformatf(
               "reset_xlat_status: f%0d 36 KiB write with ATS, CC.EN cleared %0d cycles after its XFER was taken: XFER_DONE status 0x%04h, expected 0x%04h",
               f, stop.accept_cycle - c.xfer_cycle, c.xfer_done_status, ST_ABORT_REQUESTED));
      wait_csts(f, 32'hf, 32'h0, 60000, "reset_xlat_status: CC.EN cleared");
      host.forget_fn(f);
    end
  endtask

  // One command with a PRP list at a time. Each XFER arms a trigger on the TX request that
  // carries the data byte back requests before the XFER's last byte. From the cycle after that
  // request is taken, TX and be_cmd are both held for hold cycles, which lets the XFER_DONE wait
  // on be_cmd. be_cmd is then released, and TX one cycle later, so a list read chosen before the
  // hold reaches TX after the XFER_DONE and the TX check of list reads must see it. With late
  // set, the next read of the first list page is answered that many cycles after its MRd.
  task hold_run(int f, bit to_host, int bytes, int off1, int list_off, int chunk, int back,
                int hold, int late = 0);
    host_cmd c;
    longint start;
    longint armed = -1;
    longint fired = -1;
    longint unsigned list_key;
    int unit = 128 << (to_host ? vif.fn_mps[f] : vif.fn_mrrs[f]);
    knobs.be_xfer_chunk = chunk;
    c = host.io_cmd(f, 1, to_host, rng.range(0, 1 << 20), bytes / knobs.lba_size, off1, list_off);
    list_key = dma_guard::key(f, c.sqe[8*32+12+:52]);
    env.pcie.late_delay = late;
    host.submit(c);
    start = longint'(cyc);
    while (!c.done) begin
      if (c.xfer_cycle >= 0 && c.xfer_cycle != armed) begin
        be_tag_t t = env.be.tags[c.be_tag];
        int last = t.xfer_off + t.xfer_len - 1 - back * unit;
        armed = c.xfer_cycle;
        env.pcie.tx_trigger_func = f;
        env.pcie.tx_trigger_iova = host.data_iova(c, (last < t.xfer_off) ? t.xfer_off : last);
        env.pcie.tx_trigger_len = hold + 1;
        env.pcie.tx_trigger_armed = 1;
        if (late > 0) env.pcie.fault_page[list_key] = CPL_FAULT_LATE;
      end
      if (env.pcie.tx_trigger_cycle != fired && env.pcie.tx_trigger_cycle >= armed) begin
        fired = env.pcie.tx_trigger_cycle;
        env.be.cmd_hold_until = fired + 1 + hold;
        env.pcie.tx_hold_until = env.be.cmd_hold_until + 1;
      end
      cycles(1);
      if (longint'(cyc) - start > 100000)
        tb_fail($sformatf("prp_read_after_done: f%0d command of %0d bytes not done", f, bytes));
    end
    tb_check(c.status == ST_SUCCESS, $sformatf(
             "prp_read_after_done: f%0d %0d bytes, PRP1 offset 0x%0h, list offset 0x%0h, XFERs of %0d bytes: status 0x%04h",
             f, bytes, off1, list_off, chunk, c.status));
    env.pcie.tx_trigger_armed = 0;
    env.pcie.fault_page.delete(list_key);
    runs++;
  endtask

  // The main case has XFERs of 1 KiB or 1,664 bytes that lie inside the page of the first list
  // entry. Each of them asks again for the entry of the next page, which it does not need, and
  // the previous XFER's read of that entry may still hold the list tag. The host round trip, or
  // the delay of that list read, is swept so that the tag comes free at every point of the XFER.
  // Writes to the host are held after the last MWr and after the one before it, with a hold just
  // long enough for the XFER_DONE. A read from the host ends only once all its MRds have left,
  // so it is held after its last MRd until its data is back. The writes then run once more with
  // random TX and AXI stalls. A chained list whose first page holds 12 qwords (11 entries and the
  // pointer), split near the half of that block, is run too.
  task t_prp_read_after_done();
    int f = 1;
    int chunks[2] = '{1024, 1664};
    int bytes = 7600;
    int off1 = 32'hc10;
    int list_off = 32'h1a0;
    runs = 0;
    env.fw_setup();
    knobs.lba_size = 4;
    knobs.host_rt_jitter = 0;
    env.pcie.log_requests = 1;
    @(negedge vif.clk);
    vif.fn_mps[f] = 3'd1;
    vif.fn_mrrs[f] = 3'd2;
    setup_fn(f, 1);

    // Writes to the host
    for (int rt = 40; rt <= 232; rt += 12) begin
      knobs.host_rt = rt;
      foreach (chunks[k])
        for (int back = 0; back < 2; back++)
          hold_run(f, 1, bytes, off1, list_off, chunks[k], back, C2H_HOLD);
    end
    tb_info($sformatf("prp_read_after_done: %0d commands, %0d list reads of f%0d checked", runs,
                      list_reads_of(f, 0), f));

    // Reads from the host
    knobs.host_rt = 400;
    for (int late = 450; late <= 850; late += 100)
      foreach (chunks[k]) hold_run(f, 0, bytes, off1, list_off, chunks[k], 0, H2C_HOLD, late);
    tb_info($sformatf("prp_read_after_done: %0d commands, %0d list reads of f%0d checked", runs,
                      list_reads_of(f, 0), f));

    // Writes to the host again, with TX ready in 70% of cycles and AXI ready in 60%
    knobs.tx_stall_pct = 30;
    knobs.axi_stall_pct = 40;
    for (int rt = 40; rt <= 400; rt += 24) begin
      knobs.host_rt = rt;
      foreach (chunks[k]) hold_run(f, 1, bytes, off1, list_off, chunks[k], 1, C2H_HOLD);
    end
    knobs.tx_stall_pct = 0;
    knobs.axi_stall_pct = 0;
    knobs.host_rt = 400;
    tb_info($sformatf("prp_read_after_done: %0d commands, %0d list reads of f%0d checked", runs,
                      list_reads_of(f, 0), f));

    // Chained list
    for (int split = 5; split <= 9; split++) begin
      hold_run(f, 1, 14 * 4096, 0, 4096 - 8 * 12, split * 4096, 1, C2H_HOLD);
      hold_run(f, 0, 14 * 4096, 0, 4096 - 8 * 12, split * 4096, 0, H2C_HOLD);
    end
    tb_info($sformatf("prp_read_after_done: %0d commands, %0d list reads of f%0d checked", runs,
                      list_reads_of(f, 0), f));
    env.pcie.log_requests = 0;
    env.drain(100000, "prp_read_after_done");
  endtask

  // Six functions with commands of 4 bytes to 64 KiB in both directions, 30% of them split into
  // 2 to 4 XFERs and 30% with a list offset, MPS and MRRS of 128 bytes to 4 KiB, and in half of
  // the seeds TX ready in 70% of cycles and AXI ready in 60%
  task mix_stream(int f, int count);
    host_cmd inflight[$];
    for (int i = 0; i < count; i++) begin
      int shift = int'(rng.range(2, 16));
      int bytes = int'(rng.range(longint'(1) << (shift - 1), longint'(1) << shift)) & ~3;
      int list_off = rng.chance(30) ? int'(rng.range(0, 511)) * 8 : 0;
      host_cmd c;
      if (bytes < 4) bytes = 4;
      while (inflight.size() >= 4) begin
        for (int j = inflight.size() - 1; j >= 0; j--) if (inflight[j].done) inflight.delete(j);
        if (inflight.size() >= 4) cycles(1);
      end
      c = host.io_cmd(f, 1, rng.chance(50), rng.range(0, 1 << 20), bytes / 4,
                      int'(rng.range(0, 1023)) * 4, list_off);
      host.submit(c);
      inflight.push_back(c);
    end
    foreach (inflight[j]) host.wait_done(inflight[j], 400000);
    streams_done++;
  endtask

  task t_prp_read_after_done_mix();
    int fns[6] = '{1, 4, 17, 30, 45, 62};
    bit slow = rng.chance(50);
    env.fw_setup();
    knobs.lba_size = 4;
    knobs.be_xfer_chunk = 0;
    env.be.xfer_split_pct = 30;
    if (slow) begin
      knobs.tx_stall_pct = 30;
      knobs.axi_stall_pct = 40;
    end
    tb_info($sformatf("prp_read_after_done_mix: TX ready %0d%%, AXI ready %0d%%",
                      100 - knobs.tx_stall_pct, 100 - knobs.axi_stall_pct));
    @(negedge vif.clk);
    foreach (fns[i]) begin
      vif.fn_mps[fns[i]%TB_NUM_FUNC] = 3'(rng.range(0, 5));
      vif.fn_mrrs[fns[i]%TB_NUM_FUNC] = 3'(rng.range(0, 5));
    end
    foreach (fns[i]) setup_fn(fns[i] % TB_NUM_FUNC, 1);
    foreach (fns[i]) begin
      fork
        automatic int fn = fns[i] % TB_NUM_FUNC;
        mix_stream(fn, 40);
      join_none
    end
    wait_streams(6, 3000000);
    env.drain(100000, "prp_read_after_done_mix");
    env.report();
  endtask
endclass
